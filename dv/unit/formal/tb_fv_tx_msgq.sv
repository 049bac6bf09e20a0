// Random messages and takes into the kd_tx_msgq proof harness; every word is also checked against its label.
module tb_fv_tx_msgq;
  import kd_pkg::*;
  import kd_ltx_pkg::*;

  localparam int unsigned DEPTH = 4;
  localparam int unsigned MSG_W = $clog2(DEPTH) + 1;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned EPOCHS = 60;
  localparam int unsigned EPOCH_CYCLES = 1500;
  localparam int unsigned WATCHDOG = EPOCHS * (EPOCH_CYCLES + 10) + 100;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_link_down;
  logic i_valid;
  kd_line_t i_line;
  logic [4:0] i_take;
  logic i_take_en;
  logic [MSG_W-1:0] i_plan_msg;
  logic [IDX_W-1:0] i_probe_index;
  logic [31:0] i_probe_value;

  kd_fv_tx_msgq #(
      .DEPTH(DEPTH)
  ) harness (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_down  (i_link_down),
      .i_valid      (i_valid),
      .i_line       (i_line),
      .i_take       (i_take),
      .i_take_en    (i_take_en),
      .i_plan_msg   (i_plan_msg),
      .i_probe_index(i_probe_index),
      .i_probe_value(i_probe_value)
  );

  always #1 i_clk = ~i_clk;

  int unsigned cycles = 0;
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
  end

  // Word label: the stream position, inverted in the upper half and marked with the stream number,
  // except the probed word, which keeps the probe value
  int unsigned stream = 0;

  function automatic logic [31:0] label(int unsigned index);
    if (index == 32'(i_probe_index)) return i_probe_value;
    return {~16'(index) ^ 16'(stream * 32'h3B1), 16'(index)};
  endfunction

  // COVERAGE
  int unsigned probes_shown = 0;
  int unsigned probes_last = 0;
  int unsigned full_cycles = 0;
  int unsigned three_line_takes = 0;
  int unsigned words_checked = 0;
  int unsigned errors = 0;
  int unsigned cuts = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (harness.probe_shown) probes_shown++;
      if (harness.probe_shown && harness.probe_last_r) probes_last++;
      if (i_valid && !harness.ready) full_cycles++;
      if (harness.ends_taken >= 3'd2) three_line_takes++;
    end
  end

  int seed = 1;

  initial begin
    int unsigned in_index;
    int unsigned out_index;
    int unsigned msg_left;
    int unsigned words;
    int unsigned prev_take;
    int unsigned room;
    int unsigned msg_start;
    int unsigned cut_at;
    logic will_accept;
    logic [31:0] expect_word;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    i_link_down = 1'b0;
    i_valid = 1'b0;
    i_line = '0;
    i_take = '0;
    i_take_en = 1'b0;
    i_plan_msg = '0;
    words = 0;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      @(negedge i_clk);
      i_rst_n = 1'b0;
      i_valid = 1'b0;
      i_take = '0;
      i_take_en = 1'b0;
      i_probe_index = IDX_W'($urandom_range(0, 600));
      i_probe_value = {~i_probe_index, i_probe_index};
      stream = 0;
      msg_start = 0;
      // every other run takes the link down once, in a message whose start has been taken
      cut_at = (epoch % 2 == 1) ? $urandom_range(100, EPOCH_CYCLES - 200) : EPOCH_CYCLES;
      in_index = 0;
      out_index = 0;
      msg_left = 0;
      prev_take = 0;
      will_accept = 1'b0;
      @(negedge i_clk);
      i_rst_n = 1'b1;
      for (int cycle = 0; cycle < EPOCH_CYCLES; cycle++) begin
        @(negedge i_clk);

        // link-down: the source withdraws, stray takes are ignored, and the next stream starts on a
        // message boundary with nothing of the cut message left
        if (cycle >= int'(cut_at) && msg_left != 0 && out_index > msg_start) begin
          int unsigned down;
          down   = $urandom_range(1, 4);
          cut_at = EPOCH_CYCLES;
          cuts++;
          i_valid = 1'b0;
          i_link_down = 1'b1;
          for (int d = 0; d < int'(down); d++) begin
            i_take = 5'($urandom_range(0, 16));
            i_take_en = 1'($urandom);
            @(negedge i_clk);
          end
          i_link_down = 1'b0;
          i_take = '0;
          i_take_en = 1'b0;
          stream++;
          in_index = 0;
          out_index = 0;
          msg_left = 0;
          msg_start = 0;
          prev_take = 0;
          will_accept = 1'b0;
          @(negedge i_clk);
          if (harness.ready != 1'b1 || harness.win.avail != '0 || harness.msg_exists != '0 ||
              harness.msg_head != '0) begin
            $display(
                "TEST FAILED: queue not empty after the link-down: avail %0d exists %b head %0d",
                harness.win.avail, harness.msg_exists, harness.msg_head);
            errors++;
          end
        end

        // words taken at the last edge are at the front of this window
        for (int j = 0; j < int'(prev_take); j++) begin
          expect_word = label(out_index + j);
          if (harness.win.data[32*j+:32] != expect_word) begin
            $display("TEST FAILED: word %0d is %h, expected %h", out_index + j,
                     harness.win.data[32*j+:32], expect_word);
            errors++;
          end
          words_checked++;
        end
        out_index += prev_take;

        // line source: a line is held until it is accepted
        if (will_accept) in_index += words;
        if (will_accept || !i_valid) begin
          i_valid = ($urandom_range(0, 3) != 0);
          if (i_valid) begin
            i_line.som = (msg_left == 0);
            if (msg_left == 0) begin
              msg_start = in_index;
              msg_left = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : $urandom_range(1, 70);
              // now and then end a message on the probe
              if (32'(i_probe_index) >= in_index && 32'(i_probe_index) - in_index < 70 &&
                  $urandom_range(
                      0, 1
                  ) == 0)
                msg_left = 32'(i_probe_index) - in_index + 1;
            end
            words = (msg_left > 16) ? 16 : msg_left;
            msg_left -= words;
            i_line.eom   = (msg_left == 0);
            i_line.bytes = i_line.eom ? {4'(words - 1), 2'($urandom)} : 6'd63;
            i_line.data  = {16{32'($urandom)}};
            for (int w = 0; w < int'(words); w++) i_line.data[32*w+:32] = label(in_index + w);
          end
        end
        will_accept = i_valid && harness.ready;

        // packer: only words that the next window shows, which are those beyond the last take
        room = (32'(harness.win.avail) > prev_take) ? 32'(harness.win.avail) - prev_take : 0;
        // an amount without the enable is any value and takes nothing
        i_take_en = ($urandom_range(0, 2) != 0);
        i_take = i_take_en ? 5'($urandom_range(0, room)) : 5'($urandom_range(0, 16));
        prev_take = i_take_en ? i_take : 5'd0;
        i_plan_msg = MSG_W'($urandom);
      end
    end
    @(negedge i_clk);
    $display(
        "RESULT formal_tx_msgq words_checked=%0d probes_shown=%0d probes_last=%0d full_cycles=%0d two_ends=%0d cuts=%0d",
        words_checked, probes_shown, probes_last, full_cycles, three_line_takes, cuts);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d word errors", errors);
    if (probes_shown == 0 || probes_last == 0 || full_cycles == 0 || three_line_takes == 0 ||
        cuts == 0)
      $fatal(1, "TEST FAILED: coverage not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
