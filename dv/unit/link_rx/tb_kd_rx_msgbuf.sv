// Line plan and one class buffer: random fragments at the packer limits, backpressure and init.
module tb_kd_rx_msgbuf;
  import kd_pkg::*;

  localparam kd_class_e CLASS = CL_RREQ;
  localparam int DEPTH = 32;
  localparam int BEATS = 30000;
  localparam longint WATCHDOG = 200_000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_init;
  kd_frag_t [FRAGS_PER_BEAT-1:0] i_frag;
  logic [FRAGS_PER_BEAT-1:0][3:0] i_frag_offset;  // expected line position of this class's fragments
  kd_beat_t [FRAGS_PER_BEAT-1:0] i_frag_data;
  kd_frag_t [FRAGS_PER_BEAT-1:0] plan_frag;
  logic [FRAGS_PER_BEAT-1:0][3:0] plan_offset;
  kd_line_plan_t [NUM_CLASSES-1:0] plan;
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_data_r;
  logic o_line_valid;
  logic i_line_ready;
  kd_line_t o_line;
  logic [CREDIT_W-1:0] o_freed_count;

  // Fragments of other classes reach the plan without their valid bit, because their random
  // descriptors do not follow the message rules that the plan checks. Their slots still shift the
  // fragments of this class.
  always_comb begin
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      plan_frag[j] = i_frag[j];
      plan_frag[j].valid = i_frag[j].valid && (i_frag[j].cls == CLASS);
    end
  end

  kd_rx_line_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_frag       (plan_frag),
      .i_deliver    (1'b1),
      .o_frag_offset(plan_offset),
      .o_plan       (plan)
  );

  // The data of a beat meets its plan one cycle later, as from the unpacker's registers
  always_ff @(posedge i_clk) frag_data_r <= i_frag_data;

  kd_rx_msgbuf #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_plan       (plan[CLASS]),
      .i_frag_data  (frag_data_r),
      .o_line_valid (o_line_valid),
      .i_line_ready (i_line_ready),
      .o_line       (o_line),
      .o_freed_count(o_freed_count)
  );

  always #1 i_clk = ~i_clk;

  longint cycle = 0;
  int errors = 0;
  int seed = 1;
  int ready_pct;
  bit running;
  bit inject;  // drive inject_frag alone in the next cycle
  kd_frag_t inject_frag;

  // Message source and reference lines
  logic [31:0] msg_words[$];
  int msg_last_bytes;
  int msg_pos;  // words of the open message already sent
  bit msg_open;
  kd_line_t expected[$];
  logic [31:0] line_words[$];
  bit line_first;
  longint placed_lines;
  longint consumed;
  int flit_lines;
  int beat_in_flit;
  int three_line_beats;
  int full_cycles;
  longint lines_out;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // LINE TRACE
  // With +TRACE=<file> every cycle writes the line port, the freed count and the RAM write, so that two
  // versions of the RTL can be compared cycle by cycle.
  int trace_fd = 0;

  // Bytes of a line beyond its byte count carry no data, so they are left out
  function automatic kd_line_t trace_line(kd_line_t line);
    kd_line_t r;
    r = line;
    for (int b = 0; b < LINE_W / 8; b++) if (b > int'(line.bytes)) r.data[8*b+:8] = '0;
    return r;
  endfunction

  initial begin
    string trace_file;
    if ($value$plusargs("TRACE=%s", trace_file)) trace_fd = $fopen(trace_file, "w");
  end

  always @(posedge i_clk) begin
    if (trace_fd != 0) begin
      $fwrite(trace_fd, "%0d %b %b%b %h %b %h", cycle, i_rst_n, o_line_valid, i_line_ready,
              o_freed_count, dut.ram_wr_en, dut.ram_wr_addr_r);
      if (o_line_valid && i_line_ready) $fwrite(trace_fd, " line %h", trace_line(o_line));
      $fwrite(trace_fd, "\n");
    end
  end

  function automatic void new_message();
    int n = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 3) : $urandom_range(4, 70);
    msg_words.delete();
    for (int i = 0; i < n; i++) msg_words.push_back($urandom);
    msg_last_bytes = $urandom_range(0, 3);
    msg_pos = 0;
    msg_open = 1;
    line_first = 1;
  endfunction

  // Words of the open message that the line and credit limits allow now
  function automatic int allowed_words(int want);
    int n = 0;
    int lines = flit_lines;
    longint credit = DEPTH - (placed_lines - consumed);
    while (n < want && msg_pos + n < msg_words.size()) begin
      if ((msg_pos + n) % 16 == 0) begin
        if (lines + 1 > MAX_LINES_PER_FLIT || credit <= 0) break;
        lines++;
        credit--;
      end
      n++;
    end
    return n;
  endfunction

  // Take n words of the open message into a fragment and the reference lines
  function automatic void take(int n, output kd_frag_t f, output logic [3:0] off,
                               output kd_beat_t data);
    off = 4'(msg_pos % 16);
    f = '0;
    f.valid = 1'b1;
    f.cls = CLASS;
    f.first = 4'($urandom);
    f.words = 5'(n);
    f.som = (msg_pos == 0);
    f.eom = (msg_pos + n == msg_words.size());
    f.last_bytes = f.eom ? 2'(msg_last_bytes) : 2'd3;
    for (int w = 0; w < BEAT_WORDS; w++) data[32*w+:32] = $urandom;
    for (int k = 0; k < n; k++) begin
      int w = (int'(off) + k) % 16;
      bit last = f.eom && (k == n - 1);
      data[32*w+:32] = msg_words[msg_pos+k];
      if ((msg_pos + k) % 16 == 0) begin
        placed_lines++;
        flit_lines++;
      end
      line_words.push_back(msg_words[msg_pos+k]);
      if (line_words.size() == 16 || last) begin
        kd_line_t l;
        l = '0;
        foreach (line_words[i]) l.data[32*i+:32] = line_words[i];
        l.som   = line_first;
        l.eom   = last;
        l.bytes = last ? 6'(4 * (line_words.size() - 1) + msg_last_bytes) : 6'd63;
        expected.push_back(l);
        line_words.delete();
        line_first = 0;
      end
    end
    msg_pos += n;
    if (f.eom) msg_open = 0;
  endfunction

  function automatic kd_frag_t other_frag();
    kd_frag_t f;
    f = kd_frag_t'($urandom);
    f.valid = 1'b1;
    do f.cls = kd_class_e'($urandom_range(0, 7)); while (f.cls == CLASS);
    f.words = 5'($urandom_range(1, 16));
    return f;
  endfunction

  // FRAGMENT DRIVER
  // A beat holds at most one header per class, so this class gets at most a
  // continuation and one new message, in word order, among other classes.
  always @(posedge i_clk) begin
    kd_frag_t mine[$];
    logic [3:0] mine_off[$];
    kd_beat_t mine_data[$];
    kd_frag_t f;
    logic [3:0] off;
    kd_beat_t data;
    int used;
    int lines_before;
    int n;
    int slot;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      i_frag[j] <= '0;
      i_frag_offset[j] <= '0;
      i_frag_data[j] <= '0;
    end
    if (inject) begin
      i_frag[0] <= inject_frag;
      i_frag_data[0] <= '1;
    end
    if (running && $urandom_range(0, 9) != 0) begin
      used = 0;
      lines_before = expected.size();
      if (msg_open && $urandom_range(0, 4) != 0) begin
        n = allowed_words($urandom_range(1, 16));
        if (n > 0) begin
          take(n, f, off, data);
          mine.push_back(f);
          mine_off.push_back(off);
          mine_data.push_back(data);
          used = n;
        end
      end
      if (!msg_open && used < 15 && $urandom_range(0, 2) != 0) begin
        new_message();
        n = allowed_words($urandom_range(1, 15 - used));
        if (n > 0) begin
          take(n, f, off, data);
          mine.push_back(f);
          mine_off.push_back(off);
          mine_data.push_back(data);
        end
      end
      if (expected.size() - lines_before == 3) three_line_beats++;
      slot = 0;
      for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
        if (mine.size() > 0 && (FRAGS_PER_BEAT - j <= mine.size() || $urandom_range(
                0, 1
            ) == 0)) begin
          i_frag[j] <= mine.pop_front();
          i_frag_offset[j] <= mine_off.pop_front();
          i_frag_data[j] <= mine_data.pop_front();
        end else if ($urandom_range(0, 1) == 0) begin
          i_frag[j] <= other_frag();
          i_frag_offset[j] <= 4'($urandom);
          for (int w = 0; w < BEAT_WORDS; w++) data[32*w+:32] = $urandom;
          i_frag_data[j] <= data;
        end
      end
      if (++beat_in_flit == FLIT_BEATS) begin
        beat_in_flit = 0;
        flit_lines   = 0;
      end
    end
  end

  // OFFSET AND PICK CHECK
  // The plan may pick only slots that carried a fragment of this class in its beat
  logic [FRAGS_PER_BEAT-1:0] mine_prev;
  always @(posedge i_clk) begin
    for (int j = 0; j < FRAGS_PER_BEAT; j++) mine_prev[j] <= plan_frag[j].valid;
    if (i_rst_n && !i_init && ((plan[CLASS].first | plan[CLASS].second) & ~mine_prev) != '0)
      fail($sformatf(
           "plan picks slots %b and %b of %b", plan[CLASS].first, plan[CLASS].second, mine_prev));
    if (i_rst_n && !i_init) begin
      for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
        if (plan_frag[j].valid && plan_offset[j] != i_frag_offset[j])
          fail($sformatf("slot %0d offset %0d, expected %0d", j, plan_offset[j], i_frag_offset[j]));
      end
    end
  end

  // LINE MONITOR
  always @(posedge i_clk) begin
    i_line_ready <= ($urandom_range(0, 99) < ready_pct);
    if (i_rst_n && o_line_valid && i_line_ready) begin
      consumed++;
      lines_out++;
      if (expected.size() == 0) fail("unexpected line");
      else begin
        kd_line_t e;
        bit same;
        e = expected.pop_front();
        same = (e.som == o_line.som) && (e.eom == o_line.eom) && (e.bytes == o_line.bytes);
        for (int b = 0; b <= int'(e.bytes); b++)
        if (e.data[8*b+:8] !== o_line.data[8*b+:8]) same = 0;
        if (!same)
          fail($sformatf(
               "line: som %0d eom %0d bytes %0d, expected som %0d eom %0d bytes %0d",
               o_line.som,
               o_line.eom,
               o_line.bytes,
               e.som,
               e.eom,
               e.bytes
               ));
      end
    end
    if (i_rst_n && (placed_lines - consumed) == DEPTH) full_cycles++;
  end

  task automatic drain();
    int waited = 0;
    while (expected.size() > 0 && waited < 5000) begin
      @(posedge i_clk);
      waited++;
    end
    if (expected.size() > 0) fail($sformatf("%0d lines never came out", expected.size()));
    repeat (5) @(posedge i_clk);
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    i_init = 1'b0;
    running = 0;
    ready_pct = 90;
    msg_open = 0;
    inject = 0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    // First cycle after reset: nothing valid
    if (o_line_valid) fail("line valid right after reset");

    // Full rate, then a slow reader that keeps the buffer full
    running = 1;
    repeat (BEATS / 3) @(posedge i_clk);
    ready_pct = 15;
    repeat (BEATS / 3) @(posedge i_clk);
    ready_pct = 60;
    repeat (BEATS / 3) @(posedge i_clk);

    // Finish the open message, drain, then init
    while (msg_open) @(posedge i_clk);
    running   = 0;
    ready_pct = 100;
    drain();
    if (int'(o_freed_count) != int'(consumed % 256))
      fail($sformatf("freed %0d, expected %0d", o_freed_count, consumed % 256));
    i_init <= 1'b1;
    @(posedge i_clk);
    i_init <= 1'b0;
    consumed = 0;
    placed_lines = 0;
    @(posedge i_clk);
    if (o_freed_count != 0) fail("freed count not cleared by init");
    running   = 1;
    ready_pct = 50;
    repeat (3000) @(posedge i_clk);
    while (msg_open) @(posedge i_clk);
    running   = 0;
    ready_pct = 100;
    drain();
    if (int'(o_freed_count) != int'(consumed % 256))
      fail($sformatf("freed %0d, expected %0d", o_freed_count, consumed % 256));

    // Init in the cycle a line-closing fragment reaches the plan, then in the cycle its plan is applied.
    // Neither line may leave, and the freed count stays cleared.
    for (int at = 0; at < 2; at++) begin
      inject_frag <= '0;
      inject_frag.valid <= 1'b1;
      inject_frag.cls <= CLASS;
      inject_frag.words <= 5'd16;
      inject_frag.som <= 1'b1;
      inject_frag.eom <= 1'b1;
      inject_frag.last_bytes <= 2'd3;
      inject <= 1'b1;
      @(posedge i_clk);
      inject <= 1'b0;
      i_init <= (at == 0);
      @(posedge i_clk);
      i_init <= (at == 1);
      @(posedge i_clk);
      i_init <= 1'b0;
      repeat (10) @(posedge i_clk);
      if (o_freed_count != 0) fail($sformatf("freed count %0d after init", o_freed_count));
    end
    consumed = 0;
    placed_lines = 0;

    // One short message into the empty buffer with the reader ready: the line must leave intact
    begin
      kd_line_t l;
      l = '0;
      l.data[95:0] = '1;
      l.som = 1'b1;
      l.eom = 1'b1;
      l.bytes = 6'd11;
      expected.push_back(l);
      inject_frag <= '0;
      inject_frag.valid <= 1'b1;
      inject_frag.cls <= CLASS;
      inject_frag.words <= 5'd3;
      inject_frag.som <= 1'b1;
      inject_frag.eom <= 1'b1;
      inject_frag.last_bytes <= 2'd3;
      inject <= 1'b1;
      @(posedge i_clk);
      inject <= 1'b0;
      drain();
    end

    if (three_line_beats == 0) fail("no beat completed three lines");
    if (full_cycles == 0) fail("buffer never full");
    $display("RESULT link_rx_msgbuf: lines %0d, beats with three lines %0d, cycles full %0d",
             lines_out, three_line_beats, full_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
