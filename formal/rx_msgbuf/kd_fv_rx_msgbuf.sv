// Proof harness for the line plan and one kd_rx_msgbuf: fragment words leave as lines in order, none lost or repeated.
module kd_fv_rx_msgbuf
  import kd_pkg::*;
#(
    parameter  kd_class_e   CLASS     = CL_STR0,
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned WQ_DEPTH  = 6,
    parameter  int unsigned STALL_MAX = 3,
    parameter  int unsigned PROBE_W   = 32,       // probe bits compared
    localparam int unsigned IDX_W     = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,
    input logic i_beat,  // a delivered beat is on the fragments
    input kd_frag_t [FRAGS_PER_BEAT-1:0] i_frag,
    input logic [FRAGS_PER_BEAT-1:0][3:0] i_frag_offset,  // line position the sender expects
    input kd_beat_t [FRAGS_PER_BEAT-1:0] i_frag_data,
    input logic i_line_ready,
    input logic [IDX_W-1:0] i_probe_index,  // class stream position of the probe
    input logic [PROBE_W-1:0] i_probe_value  // its value, held
);

  localparam int unsigned CREDIT_CW = $clog2(DEPTH + 1) + 1;
  localparam int unsigned QW = $clog2(WQ_DEPTH);
  localparam int unsigned AW = $clog2(DEPTH);

  // The harness has no outputs, so that a proof task keeps only the logic its own properties read.
  logic line_valid;
  kd_line_t line;
  logic [CREDIT_W-1:0] freed_count;
  kd_frag_t [FRAGS_PER_BEAT-1:0] plan_frag;
  logic [FRAGS_PER_BEAT-1:0][3:0] plan_offset;
  kd_line_plan_t [NUM_CLASSES-1:0] plan;
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_data_r;

  // Only this class reaches the plan; the sender rules say nothing about the others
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
      .DEPTH   (DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_plan       (plan[CLASS]),
      .i_frag_data  (frag_data_r),
      .o_line_valid (line_valid),
      .i_line_ready (i_line_ready),
      .o_line       (line),
      .o_freed_count(freed_count)
  );

  // SENDER MODEL
  // Fragments of this class follow the packer rules: at most two in a beat, in message order, at most
  // four lines closed per class and flit, and lines started only against credit. One word at any stream
  // position carries a chosen value and the others are free; the buffer never looks at data, so a
  // proof for any probe covers every word.
  logic [IDX_W-1:0] in_index_r;  // words delivered
  logic [3:0] msg_pos_r;  // words of the open message modulo a line
  logic msg_open_r;
  logic [1:0] beat_r;  // beat within the delivered flit
  logic [2:0] flit_lines_r;  // lines closed by this flit so far
  logic [CREDIT_CW-1:0] credit_used_r;  // lines started and not yet freed
  logic [IDX_W-1:0] lines_read_r;  // lines read from the RAM, which frees them
  logic [IDX_W-1:0] lines_closed_r;
  logic [IDX_W-1:0] lines_out_r;
  logic probe_first_r;  // the probe starts its message
  logic probe_last_r;  // the probe ends its message
  logic [1:0] probe_bytes_r;  // bytes used in the probe when it ends its message
  // The buffer applies a beat one cycle after the plan takes it, so its state is checked against the
  // model as it stood one beat earlier
  logic [IDX_W-1:0] in_index_d_r;
  logic [3:0] msg_pos_d_r;
  logic [1:0] starts_d_r;
  logic [2:0] closes_d_r;

  logic frag_ok;
  logic offset_ok;
  logic [1:0] matched;
  logic [4:0] beat_words;
  logic [2:0] closes;
  logic [1:0] starts;
  logic [IDX_W-1:0] in_index_nxt;
  logic [3:0] msg_pos_nxt;
  logic msg_open_nxt;
  logic probe_first_nxt;
  logic probe_last_nxt;
  logic [1:0] probe_bytes_nxt;
  logic out_pop;
  logic read_issue;

  assign out_pop = line_valid && i_line_ready;
  assign read_issue = dut.ram_rd_en;

  always_comb begin
    logic [4:0] lo;
    logic [5:0] hi;
    logic [IDX_W-1:0] rel;
    logic [3:0] pos;
    lo = '0;
    hi = '0;
    rel = '0;
    pos = '0;
    frag_ok = 1'b1;
    offset_ok = 1'b1;
    matched = '0;
    beat_words = '0;
    closes = '0;
    starts = '0;
    in_index_nxt = in_index_r;
    msg_pos_nxt = msg_pos_r;
    msg_open_nxt = msg_open_r;
    probe_first_nxt = probe_first_r;
    probe_last_nxt = probe_last_r;
    probe_bytes_nxt = probe_bytes_r;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      if (i_frag[j].valid && i_frag[j].cls == CLASS) begin
        if (matched == 2'd2 || !i_beat || i_init) frag_ok = 1'b0;
        matched = matched + 2'd1;
        if (i_frag[j].words == '0 || i_frag[j].words > 5'd16) frag_ok = 1'b0;
        beat_words = beat_words + i_frag[j].words;
        if (i_frag[j].som == msg_open_nxt) frag_ok = 1'b0;
        lo = i_frag[j].som ? 5'd0 : 5'(msg_pos_nxt);
        hi = 6'(lo) + 6'(i_frag[j].words);
        if (i_frag_offset[j] != 4'(lo)) frag_ok = 1'b0;
        if (plan_offset[j] != i_frag_offset[j]) offset_ok = 1'b0;

        // probe in place, wrapping into the next line
        rel = i_probe_index - in_index_nxt;
        pos = 4'(lo) + rel[3:0];
        if (rel < IDX_W'(i_frag[j].words)) begin
          if (i_frag_data[j][32*pos+:PROBE_W] != i_probe_value) frag_ok = 1'b0;
          probe_first_nxt = i_frag[j].som && (rel == '0);
          probe_last_nxt  = i_frag[j].eom && (rel == IDX_W'(i_frag[j].words - 5'd1));
          probe_bytes_nxt = i_frag[j].last_bytes;
        end

        closes = closes + 3'(hi >= 6'd16) + 3'(i_frag[j].eom && hi != 6'd16);
        starts = starts + 2'(lo == 5'd0) + 2'(hi > 6'd16);
        in_index_nxt = in_index_nxt + IDX_W'(i_frag[j].words);
        msg_pos_nxt = i_frag[j].eom ? 4'd0 : 4'(hi);
        msg_open_nxt = !i_frag[j].eom;
      end
    end
    if (beat_words > 5'd16) frag_ok = 1'b0;
    if ((beat_r == '0 ? 3'd0 : flit_lines_r) + closes > 3'(MAX_LINES_PER_FLIT)) frag_ok = 1'b0;
    if (32'(credit_used_r) + 32'(starts) - 32'(read_issue) > DEPTH) frag_ok = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      in_index_r     <= '0;
      msg_pos_r      <= '0;
      msg_open_r     <= 1'b0;
      beat_r         <= '0;
      flit_lines_r   <= '0;
      credit_used_r  <= '0;
      lines_closed_r <= '0;
      lines_out_r    <= '0;
      lines_read_r   <= '0;
      probe_first_r  <= 1'b0;
      probe_last_r   <= 1'b0;
      probe_bytes_r  <= '0;
      in_index_d_r   <= '0;
      msg_pos_d_r    <= '0;
      starts_d_r     <= '0;
      closes_d_r     <= '0;
    end else begin
      in_index_d_r   <= in_index_r;
      msg_pos_d_r    <= msg_pos_r;
      starts_d_r     <= starts;
      closes_d_r     <= closes;
      in_index_r     <= in_index_nxt;
      msg_pos_r      <= msg_pos_nxt;
      msg_open_r     <= msg_open_nxt;
      credit_used_r  <= credit_used_r + CREDIT_CW'(starts) - CREDIT_CW'(read_issue);
      lines_closed_r <= lines_closed_r + IDX_W'(closes);
      lines_out_r    <= lines_out_r + IDX_W'(out_pop);
      lines_read_r   <= lines_read_r + IDX_W'(read_issue);
      probe_first_r  <= probe_first_nxt;
      probe_last_r   <= probe_last_nxt;
      probe_bytes_r  <= probe_bytes_nxt;
      if (i_beat) begin
        beat_r <= beat_r + 2'd1;
        flit_lines_r <= (beat_r == '0 ? 3'd0 : flit_lines_r) + closes;
      end
    end
  end

  // RECEIVER CHECKS
  // A line holds the words from out_index on; the probe must sit at its place with the right flags.
  logic [IDX_W-1:0] out_index_r;  // words handed out
  logic [2:0] stall_r;  // cycles with a closed line held back and nothing offered
  logic [4:0] line_words;
  logic line_ok;

  typedef struct packed {
    logic ok;
    logic [4:0] words;
  } line_check_t;

  // Words of a line and whether it agrees with the probe, for a line whose word 0 is at base
  function automatic line_check_t check_line(kd_line_t l, logic [IDX_W-1:0] base,
                                             logic [IDX_W-1:0] probe, logic [PROBE_W-1:0] value,
                                             logic first, logic last, logic [1:0] bytes);
    line_check_t r;
    logic [IDX_W-1:0] rel;
    r.words = l.eom ? 5'(l.bytes[5:2]) + 5'd1 : 5'd16;
    r.ok = l.eom || (l.bytes == 6'd63);
    rel = probe - base;
    if (rel < IDX_W'(r.words)) begin
      if (l.data[32*rel[3:0]+:PROBE_W] != value) r.ok = 1'b0;
      if ((rel == '0 && l.som) != first) r.ok = 1'b0;
      if ((l.eom && rel == IDX_W'(r.words - 5'd1)) != last) r.ok = 1'b0;
      if (last && l.bytes[1:0] != bytes) r.ok = 1'b0;
    end
    return r;
  endfunction

  line_check_t out_check;

  assign out_check = check_line(
      line, out_index_r, i_probe_index, i_probe_value, probe_first_r, probe_last_r, probe_bytes_r
  );
  assign line_words = out_check.words;
  assign line_ok = out_check.ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      out_index_r <= '0;
      stall_r <= '0;
    end else begin
      if (out_pop) out_index_r <= out_index_r + IDX_W'(line_words);
      if (line_valid || lines_closed_r == lines_out_r) stall_r <= '0;
      else if (stall_r != '1) stall_r <= stall_r + 3'd1;
    end
  end

  // INDUCTION INVARIANTS
  // Every held line is checked against the model, oldest first (RAM read register, RAM, write queue,
  // open line), so that the proof closes by induction. They name the buffer's and the plan's own
  // registers. The lines of the beat in the plan register are not listed, because they follow from
  // the inputs of the cycle before, which the sender rules constrain.
  logic inv_store_ok;
  logic inv_count_ok;

  always_comb begin
    line_check_t c;
    logic [IDX_W-1:0] base;
    logic [IDX_W-1:0] rel;
    logic [31:0] held;
    logic [QW:0] qsum;
    c = '0;
    rel = '0;
    held = '0;
    qsum = '0;
    inv_count_ok = 1'b1;
    inv_store_ok = 1'b1;
    base = out_index_r;

    if (dut.head_valid_r) begin
      c = check_line(
        kd_line_t'(dut.u_ram.rd_data_r),
        base,
        i_probe_index,
        i_probe_value,
        probe_first_r,
        probe_last_r,
        probe_bytes_r
      );
      inv_store_ok = inv_store_ok && c.ok;
      base = base + IDX_W'(c.words);
    end
    for (int k = 0; k < DEPTH; k++) begin
      if (32'(dut.ram_count_r) > k) begin
        c = check_line(
          kd_line_t'(dut.u_ram.mem[AW'(dut.ram_rd_addr_r+AW'(k))]),
          base,
          i_probe_index,
          i_probe_value,
          probe_first_r,
          probe_last_r,
          probe_bytes_r
        );
        inv_store_ok = inv_store_ok && c.ok;
        base = base + IDX_W'(c.words);
      end
    end
    for (int k = 0; k < WQ_DEPTH; k++) begin
      qsum = (QW + 1)'(dut.wq_rd_r) + (QW + 1)'(k);
      if (qsum >= (QW + 1)'(WQ_DEPTH)) qsum = qsum - (QW + 1)'(WQ_DEPTH);
      if (32'(dut.wq_count_r) > k) begin
        c = check_line(
          dut.wq_r[QW'(qsum)],
          base,
          i_probe_index,
          i_probe_value,
          probe_first_r,
          probe_last_r,
          probe_bytes_r
        );
        inv_store_ok = inv_store_ok && c.ok;
        base = base + IDX_W'(c.words);
      end
    end

    // open line of the buffer: words 0 to the offset one beat back, less one
    rel = i_probe_index - base;
    if (rel < IDX_W'(msg_pos_d_r)) begin
      if (dut.open_line_r[32*rel[3:0]+:PROBE_W] != i_probe_value) inv_store_ok = 1'b0;
    end
    if (base + IDX_W'(msg_pos_d_r) != in_index_d_r) inv_store_ok = 1'b0;

    // open line of the plan: its start flag and offset
    rel = i_probe_index - (in_index_r - IDX_W'(msg_pos_r));
    if (rel < IDX_W'(msg_pos_r)) begin
      if ((rel == '0 && u_plan.open_som_r[CLASS]) != probe_first_r || probe_last_r)
        inv_store_ok = 1'b0;
    end

    // counts and pointers
    held = 32'(dut.head_valid_r) + 32'(dut.ram_count_r) + 32'(dut.wq_count_r);
    qsum = (QW + 1)'(dut.wq_rd_r) + (QW + 1)'(dut.wq_count_r);
    if (qsum >= (QW + 1)'(WQ_DEPTH)) qsum = qsum - (QW + 1)'(WQ_DEPTH);
    inv_count_ok = (32'(dut.ram_count_r) <= DEPTH) &&
        (dut.ram_wr_addr_r == AW'(dut.ram_rd_addr_r + AW'(dut.ram_count_r))) &&
        (32'(dut.wq_count_r) <= WQ_DEPTH) && (32'(dut.wq_rd_r) < WQ_DEPTH) &&
        (dut.wq_wr_r == QW'(qsum)) &&
        (IDX_W'(lines_closed_r - lines_out_r) == IDX_W'(held) + IDX_W'(plan[CLASS].lines)) &&
        (plan[CLASS].lines == 2'(closes_d_r)) &&
        (32'(closes_d_r) + 32'(msg_pos_r != '0) == 32'(msg_pos_d_r != '0) + 32'(starts_d_r)) &&
        (32'(credit_used_r) == 32'(dut.ram_count_r) + 32'(dut.wq_count_r) + 32'(msg_pos_d_r != '0) +
            32'(starts_d_r)) &&
        (IDX_W'(lines_read_r - lines_out_r) == IDX_W'(dut.head_valid_r)) &&
        (plan[CLASS].held == (msg_pos_d_r != '0)) &&
        (u_plan.line_off_r[CLASS] == msg_pos_r) && (msg_pos_r == '0 || msg_open_r) &&
        (!u_plan.open_som_r[CLASS] || msg_pos_r != '0);

    // a held-back line has moved one stage on in every stalled cycle
    if (stall_r >= 3'd1 && held == 32'(dut.wq_count_r)) inv_count_ok = 1'b0;
    if (stall_r >= 3'd2 && !dut.head_valid_r) inv_count_ok = 1'b0;
  end

`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  // Reset in the first cycle; the flag exists only in the proof.
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;

  u_first_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  u_probe_held :
  assume property (@(posedge i_clk) first_r || (i_probe_index == $past(
      i_probe_index
  ) && i_probe_value == $past(
      i_probe_value
  )));
  u_sender_rules :
  assume property (@(posedge i_clk) !i_rst_n || frag_ok);

  a_line_order :
  assert property (@(posedge i_clk) !i_rst_n || i_init || !line_valid || line_ok);
  a_line_progress :
  assert property (@(posedge i_clk) !i_rst_n || 32'(stall_r) <= STALL_MAX);
  a_freed_count :
  assert property (@(posedge i_clk) !i_rst_n || freed_count == CREDIT_W'(lines_read_r));
  a_offset :
  assert property (@(posedge i_clk) !i_rst_n || i_init || offset_ok);
  a_inv_store :
  assert property (@(posedge i_clk) !i_rst_n || i_init || inv_store_ok);
  a_inv_count :
  assert property (@(posedge i_clk) !i_rst_n || i_init || inv_count_ok);

  c_two_fragments_wrap :
  cover property (@(posedge i_clk) i_rst_n && matched == 2'd2 && closes == 3'd3);
  c_credit_full_out :
  cover property (@(posedge i_clk) i_rst_n && 32'(credit_used_r) == DEPTH && out_pop && line.eom);
  c_probe_out_last :
  cover property (@(posedge i_clk) i_rst_n && out_pop && probe_last_r &&
      IDX_W'(i_probe_index - out_index_r) == IDX_W'(line_words - 5'd1) && line_words != 5'd16);
`else
  // CONCURRENT FORM (simulation)
  u_probe_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ##1 $stable(
      i_probe_index
  ) && $stable(
      i_probe_value
  ));
  u_sender_rules :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) frag_ok);

  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init) line_valid |-> line_ok);
  a_line_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(stall_r) <= STALL_MAX);
  a_freed_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_count == CREDIT_W'(lines_read_r));
  a_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init) offset_ok);
  a_inv_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init) inv_store_ok);
  a_inv_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init) inv_count_ok);
`endif

endmodule
