// Proof harness for kd_tx_msgq: words leave in the order they came, none lost or repeated, message bounds kept.
module kd_fv_tx_msgq
  import kd_pkg::*;
  import kd_ltx_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PROBE_W = 32,  // probe bits compared
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned SLOT_W = PTR_W + 4,
    localparam int unsigned MSG_W = PTR_W + 1,
    localparam int unsigned IDX_W = 16
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_link_down,
    input logic                   i_valid,
    input kd_line_t               i_line,
    input logic     [        4:0] i_take,
    input logic                   i_take_en,
    input logic     [  MSG_W-1:0] i_plan_msg,
    input logic     [  IDX_W-1:0] i_probe_index,  // stream position of the probed word, held
    input logic     [PROBE_W-1:0] i_probe_value   // its value, held
);

  localparam int unsigned WORDS = BEAT_WORDS;
  localparam int unsigned MSGS = 2 ** MSG_W;

  // The harness has no outputs, so that a proof task keeps only the logic its own properties read.
  logic ready;
  // verilator lint_off UNUSEDSIGNAL
  kd_txq_t win;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] msg_exists;
  logic [1:0] msg_done;
  logic [1:0][MSG_WORDS_W-1:0] msg_words;
  logic [1:0][1:0] msg_bytes;
  logic [MSG_W-1:0] msg_head;

  kd_tx_msgq #(
      .DEPTH(DEPTH)
  ) dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_down (i_link_down),
      .i_valid     (i_valid),
      .o_ready     (ready),
      .i_line      (i_line),
      .o_win       (win),
      .i_take      (i_take),
      .i_take_en   (i_take_en),
      .i_plan_msg  (i_plan_msg),
      .o_msg_exists(msg_exists),
      .o_msg_done  (msg_done),
      .o_msg_words (msg_words),
      .o_msg_bytes (msg_bytes),
      .o_msg_head  (msg_head)
  );

  // Words taken; the amount is free when the enable is low
  logic [4:0] take;

  assign take = i_take_en ? i_take : 5'd0;

  // PROBED WORD
  // One word at any stream position carries a chosen value and the others are free. The queue never looks
  // at data, so a proof for any probe covers every word: a lost, repeated or swapped word moves the probe.
  logic push;
  logic [4:0] push_words;
  logic [IDX_W-1:0] in_index_r;  // words pushed
  logic [IDX_W-1:0] out_index_r;  // words taken
  logic open_r;  // a message has started and not ended
  logic [IDX_W-1:0] probe_in_rel;
  logic probe_in_line;
  logic probe_last_r;  // the probe is the last word of its message
  logic [1:0] probe_bytes_r;  // bytes of the probe's line, for a message end
  logic line_ok;

  assign push = i_valid && ready;
  assign push_words = i_line.eom ? 5'(i_line.bytes[5:2]) + 5'd1 : 5'd16;
  assign probe_in_rel = i_probe_index - in_index_r;
  assign probe_in_line = (probe_in_rel < IDX_W'(push_words));
  assign line_ok = (i_line.eom || i_line.bytes == 6'd63) && (i_line.som == !open_r) &&
      (!probe_in_line || i_line.data[32*probe_in_rel[3:0]+:PROBE_W] == i_probe_value);

  // MESSAGE MODEL
  logic [MSG_W-1:0] msg_tail_r;  // messages started
  logic [MSG_W-1:0] msg_done_r;  // messages whose last word was taken
  logic [MSG_WORDS_W-1:0] msg_words_r[MSGS];
  logic msg_ended_r[MSGS];
  logic [1:0] msg_bytes_r[MSGS];
  logic [IDX_W-1:0] msg_end_r[MSGS];  // stream position of the last word
  logic [MSG_W-1:0] msg_open;
  logic [IDX_W-1:0] msg_end_nxt;
  logic [2:0] ends_taken;

  assign msg_open = msg_tail_r - MSG_W'(1);
  assign msg_end_nxt = in_index_r + IDX_W'(push_words) - IDX_W'(1);

  // Message ends passed by this cycle's take
  always_comb begin
    logic [MSG_W-1:0] msg;
    ends_taken = '0;
    for (int k = 0; k < 4; k++) begin
      msg = msg_done_r + MSG_W'(k);
      if (MSG_W'(msg - msg_done_r) < MSG_W'(msg_tail_r - msg_done_r) && msg_ended_r[msg] &&
          IDX_W'(msg_end_r[msg] - out_index_r) < IDX_W'(take) && ends_taken == 3'(k))
        ends_taken = ends_taken + 3'd1;
    end
  end

  // A link-down drops everything, so the stream starts again at 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
      in_index_r   <= '0;
      out_index_r  <= '0;
      open_r       <= 1'b0;
      probe_last_r <= 1'b0;
      msg_tail_r   <= '0;
      msg_done_r   <= '0;
    end else begin
      out_index_r <= out_index_r + IDX_W'(take);
      msg_done_r  <= msg_done_r + MSG_W'(ends_taken);
      if (push && probe_in_line) begin
        probe_last_r  <= i_line.eom && (probe_in_rel == IDX_W'(push_words - 5'd1));
        probe_bytes_r <= i_line.bytes[1:0];
      end
      if (push) begin
        in_index_r <= in_index_r + IDX_W'(push_words);
        open_r     <= !i_line.eom;
        if (i_line.som) msg_tail_r <= msg_tail_r + MSG_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      if (i_line.som) begin
        msg_words_r[msg_tail_r] <= MSG_WORDS_W'(push_words);
        msg_ended_r[msg_tail_r] <= i_line.eom;
        msg_bytes_r[msg_tail_r] <= i_line.bytes[1:0];
        msg_end_r[msg_tail_r]   <= msg_end_nxt;
      end else begin
        msg_words_r[msg_open] <= msg_words_r[msg_open] + MSG_WORDS_W'(push_words);
        msg_ended_r[msg_open] <= i_line.eom;
        msg_bytes_r[msg_open] <= i_line.bytes[1:0];
        msg_end_r[msg_open]   <= msg_end_nxt;
      end
    end
  end

  // WINDOW TIMING
  // The window seen in a cycle starts after the takes up to two cycles back and shows lines pushed up to
  // three cycles back. A take may use only words that the window of the next cycle shows, which are
  // always words pushed before.
  logic [IDX_W-1:0] win_start_r;
  logic [IDX_W-1:0] pushed_q_r;
  logic [IDX_W-1:0] seen_index_r;
  logic [4:0] take_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
      win_start_r  <= '0;
      pushed_q_r   <= '0;
      seen_index_r <= '0;
      take_q       <= '0;
    end else begin
      win_start_r  <= out_index_r;
      pushed_q_r   <= in_index_r;
      seen_index_r <= pushed_q_r;
      take_q       <= take;
    end
  end

  // CHECKS ON THE WINDOW AND THE DESCRIPTORS
  logic [IDX_W-1:0] stored;  // words the window may show
  logic [IDX_W-1:0] probe_rel;
  logic probe_shown;
  logic window_ok;  // the probe sits at its place in the window
  logic eom_ok;  // the first message end in the window is flagged
  logic desc_ok;

  assign stored = seen_index_r - win_start_r;
  assign probe_rel = i_probe_index - win_start_r;
  assign probe_shown = (probe_rel < IDX_W'(win.avail));
  assign window_ok = !probe_shown || win.data[32*probe_rel[3:0]+:PROBE_W] == i_probe_value;
  assign eom_ok = (!win.eom || 5'(win.eom_word) < win.avail) &&
      (!probe_shown || (probe_last_r ? (win.eom && IDX_W'(win.eom_word) <= probe_rel) :
      !(win.eom && IDX_W'(win.eom_word) == probe_rel))) &&
      (!probe_shown || !probe_last_r || IDX_W'(win.eom_word) != probe_rel ||
      win.eom_bytes == probe_bytes_r);

  always_comb begin
    logic [MSG_W-1:0] msg;
    desc_ok = (msg_head == msg_done_r);
    for (int k = 0; k < 2; k++) begin
      msg = i_plan_msg + MSG_W'(k);
      if (MSG_W'(msg - msg_done_r) < MSG_W'(msg_tail_r - msg_done_r)) begin
        if (!msg_exists[k] || msg_words[k] != msg_words_r[msg] ||
            msg_done[k] != msg_ended_r[msg] ||
            (msg_ended_r[msg] && msg_bytes[k] != msg_bytes_r[msg]))
          desc_ok = 1'b0;
      end
    end
  end

  // INDUCTION INVARIANTS
  // The stored lines, the probe and the message ends against the model, so that the proof closes by
  // induction. They name the queue's own registers.
  logic inv_lines_ok;
  logic inv_probe_ok;
  logic inv_end_ok;
  logic inv_msgs_ok;
  logic inv_pipe_ok;

  // The probe's row of every column RAM
  logic [BEAT_WORDS-1:0][PROBE_W-1:0] probe_col;

  for (genvar c = 0; c < BEAT_WORDS; c++) begin : g_probe
    assign probe_col[c] = dut.g_col[c].u_ram.mem[i_probe_index[SLOT_W-1:4]][PROBE_W-1:0];
  end

  // Window registers: the head position, the column of the first window word and the words left in
  // the first two lines
  always_comb begin
    logic [2:0] lines;
    logic [6:0] rem0;
    logic [6:0] rem01;
    lines = 3'(dut.count_r) - 3'(in_index_r != pushed_q_r);
    inv_pipe_ok = (in_index_r == pushed_q_r) || (dut.count_r != '0 &&
        in_index_r - pushed_q_r == IDX_W'(dut.line_words_r[dut.tail_r-PTR_W'(1)]));
    // model counters in stream order: the window start, then takes and pushes
    if (out_index_r - win_start_r != IDX_W'(take_q) ||
        IDX_W'(out_index_r - win_start_r) > IDX_W'(pushed_q_r - win_start_r) ||
        IDX_W'(seen_index_r - win_start_r) > IDX_W'(pushed_q_r - win_start_r) ||
        IDX_W'(pushed_q_r - win_start_r) > IDX_W'(in_index_r - win_start_r) ||
        IDX_W'(in_index_r - win_start_r) > IDX_W'(8 * WORDS))
      inv_pipe_ok = 1'b0;
    rem0  = (lines >= 3'd1) ? 7'(dut.line_words_r[dut.head_r]) - 7'(dut.offset_r) : 7'd0;
    rem01 = rem0 + ((lines >= 3'd2) ? 7'(dut.line_words_r[dut.head_r+PTR_W'(1)]) : 7'd0);
    if (3'(dut.count_win_r) != lines || dut.rem0_r != rem0 || dut.rem01_r != rem01)
      inv_pipe_ok = 1'b0;
    if (dut.head_win_r != dut.head_r || dut.wr_slot_r != SLOT_W'(in_index_r) ||
        dut.rd_slot_r != SLOT_W'(out_index_r))
      inv_pipe_ok = 1'b0;
    for (int w = 0; w < WORDS; w++) begin
      if (dut.col_sel_r[w] != 4'(out_index_r) + 4'(w)) inv_pipe_ok = 1'b0;
    end
  end

  always_comb begin
    logic [PTR_W-1:0] slot;
    logic [IDX_W-1:0] base;
    logic [IDX_W-1:0] rel;
    logic [MSG_W-1:0] msg;
    logic [4:0] words;
    inv_lines_ok = (32'(dut.count_r) <= DEPTH) &&
        (dut.tail_r == dut.head_r + PTR_W'(dut.count_r)) && (dut.count_r != '0 || dut.offset_r == '0);
    inv_probe_ok = 1'b1;
    inv_end_ok = 1'b1;
    inv_msgs_ok = (dut.msg_tail_r == msg_tail_r) && (dut.msg_head_r == msg_done_r);
    base = out_index_r - IDX_W'(dut.offset_r);
    msg = msg_done_r;
    for (int k = 0; k < DEPTH; k++) begin
      slot  = dut.head_r + PTR_W'(k);
      words = dut.line_words_r[slot];
      rel   = i_probe_index - base;
      if (32'(dut.count_r) > k) begin
        if (words == '0 || words > 5'd16 || (!dut.line_eom_r[slot] && words != 5'd16))
          inv_lines_ok = 1'b0;
        if (k == 0 && 5'(dut.offset_r) >= words) inv_lines_ok = 1'b0;
        if (rel < IDX_W'(words) && (k != 0 || rel >= IDX_W'(dut.offset_r))) begin
          if (probe_col[i_probe_index[3:0]] != i_probe_value) inv_probe_ok = 1'b0;
          if (probe_last_r != (dut.line_eom_r[slot] && rel == IDX_W'(words - 5'd1)))
            inv_end_ok = 1'b0;
          if (probe_last_r && dut.line_bytes_r[slot] != probe_bytes_r) inv_end_ok = 1'b0;
        end
        if (dut.line_eom_r[slot]) begin
          if (!msg_ended_r[msg] || msg_end_r[msg] != base + IDX_W'(words) - IDX_W'(1))
            inv_msgs_ok = 1'b0;
          msg = msg + MSG_W'(1);
        end
        base = base + IDX_W'(words);
      end
    end
    if (base != in_index_r) inv_lines_ok = 1'b0;
    // the column RAM output read for the next window, for a probe pushed before that read
    if (IDX_W'(i_probe_index - out_index_r) < IDX_W'(WORDS) &&
        IDX_W'(i_probe_index - out_index_r) < IDX_W'(pushed_q_r - out_index_r) &&
        dut.col_rd_data[i_probe_index[3:0]][PROBE_W-1:0] != i_probe_value)
      inv_probe_ok = 1'b0;
    if (MSG_W'(msg_tail_r - msg) != MSG_W'(open_r)) inv_msgs_ok = 1'b0;
    for (int m = 0; m < MSGS; m++) begin
      if (MSG_W'(MSG_W'(m) - msg_done_r) < MSG_W'(msg_tail_r - msg_done_r)) begin
        if (dut.msg_words_r[PTR_W'(m)] != msg_words_r[m] || dut.msg_done_r[PTR_W'(m)] != msg_ended_r[m] ||
            (msg_ended_r[m] && dut.msg_bytes_r[PTR_W'(m)] != msg_bytes_r[m]))
          inv_msgs_ok = 1'b0;
        if (msg_ended_r[m] != (MSG_W'(MSG_W'(m) + MSG_W'(1)) != msg_tail_r || !open_r))
          inv_msgs_ok = 1'b0;
      end
    end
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
  u_line_rules :
  assume property (@(posedge i_clk) !i_rst_n || i_link_down || !push || line_ok);
  // A take in the cycle before a link-down still has to fit the window shown next
  u_take_stored :
  assume property (@(posedge i_clk) !i_rst_n || i_link_down || IDX_W'(take) <= in_index_r - out_index_r);
  u_take_shown :
  assume property (@(posedge i_clk) !i_rst_n || take_q <= win.avail);

  a_window_order :
  assert property (@(posedge i_clk) !i_rst_n || window_ok);
  a_window_bound :
  assert property (@(posedge i_clk) !i_rst_n || (32'(win.avail) <= WORDS &&
      IDX_W'(win.avail) <= stored));
  a_window_progress :
  assert property (@(posedge i_clk) !i_rst_n || stored == '0 || win.avail != '0);
  a_window_eom :
  assert property (@(posedge i_clk) !i_rst_n || eom_ok);
  a_descriptors :
  assert property (@(posedge i_clk) !i_rst_n || desc_ok);
  a_inv_lines :
  assert property (@(posedge i_clk) !i_rst_n || inv_lines_ok);
  a_inv_probe :
  assert property (@(posedge i_clk) !i_rst_n || inv_probe_ok);
  a_inv_end :
  assert property (@(posedge i_clk) !i_rst_n || inv_end_ok);
  a_inv_msgs :
  assert property (@(posedge i_clk) !i_rst_n || inv_msgs_ok);
  a_inv_pipe :
  assert property (@(posedge i_clk) !i_rst_n || inv_pipe_ok);

  c_two_ends_taken :
  cover property (@(posedge i_clk) i_rst_n && ends_taken == 3'd2);
  c_full :
  cover property (@(posedge i_clk) i_rst_n && i_valid && !ready && msg_done_r == MSG_W'(2));
  c_probe_shown_late :
  cover property (@(posedge i_clk) i_rst_n && probe_shown && probe_rel == IDX_W'(15) && probe_last_r);
`else
  // CONCURRENT FORM (simulation)
  u_probe_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ##1 $stable(
      i_probe_index
  ) && $stable(
      i_probe_value
  ));
  u_line_rules :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down) push |-> line_ok);
  u_take_stored :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down)
      IDX_W'(take) <= in_index_r - out_index_r);
  u_take_shown :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) take_q <= win.avail);

  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_ok);
  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(win.avail) <= WORDS && IDX_W'(win.avail) <= stored);
  a_window_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored != '0 |-> win.avail != '0);
  a_window_eom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eom_ok);
  a_descriptors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_ok);
  a_inv_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_lines_ok);
  a_inv_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_probe_ok);
  a_inv_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_end_ok);
  a_inv_msgs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_msgs_ok);
  a_inv_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_pipe_ok);
`endif

endmodule
