// Transmit class queue: line staging FIFO, word window for the packer and message descriptors for its planner.
module kd_tx_msgq
  import kd_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned MSG_W = PTR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // line stream from the bridge
    input  logic     i_valid,
    output logic     o_ready,
    input  kd_line_t i_line,

    // word window to the packer
    output kd_txq_t       o_win,
    input  logic    [4:0] i_take,

    // message descriptors for the planner
    input  logic [MSG_W-1:0]      i_plan_msg,
    output logic [      1:0]      o_msg_exists,  // [0] message at i_plan_msg, [1] the one after
    output logic [      1:0]      o_msg_done,
    output logic [      1:0][7:0] o_msg_words,   // words queued so far, mod 256
    output logic [      1:0][1:0] o_msg_bytes,   // bytes in the last word minus one
    output logic [MSG_W-1:0]      o_msg_head     // oldest message still in the FIFO
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WIN_WORDS = BEAT_WORDS;

  typedef logic [WIN_WORDS-1:0][31:0] words_t;

  // STORAGE
  logic [LINE_W-1:0] line_data_r[DEPTH];
  logic [4:0] line_words_r[DEPTH];  // 1 to 16
  logic line_eom_r[DEPTH];

  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic [3:0] offset_r;  // words already taken from the head line

  logic [7:0] msg_words_r[DEPTH];
  logic msg_done_r[DEPTH];
  logic [1:0] msg_bytes_r[DEPTH];
  logic [MSG_W-1:0] msg_head_r;
  logic [MSG_W-1:0] msg_tail_r;

  logic ready_en_r;
  logic push;
  logic [4:0] push_words;

  // INPUT
  assign o_ready = ready_en_r && (count_r != CNT_W'(DEPTH));
  assign push = i_valid && o_ready;
  assign push_words = i_line.eom ? 5'(i_line.bytes[5:2]) + 5'd1 : 5'd16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_en_r <= 1'b0;
    else ready_en_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      line_data_r[tail_r]  <= i_line.data;
      line_words_r[tail_r] <= push_words;
      line_eom_r[tail_r]   <= i_line.eom;
    end
  end

  // WINDOW ADVANCE
  // Up to three lines can empty in one cycle: the tail of one message crossing a line end, then a short next message.
  logic [4:0] rem0;
  logic [5:0] rem01;
  logic [6:0] rem012;
  logic [PTR_W-1:0] idx1;
  logic [PTR_W-1:0] idx2;
  logic [1:0] pops;
  logic [3:0] offset_nxt;
  logic [PTR_W-1:0] head_nxt;
  logic [CNT_W-1:0] count_nxt;
  logic [CNT_W-1:0] count_after_pop;
  logic [2:0] eom_pops;

  assign idx1   = head_r + PTR_W'(1);
  assign idx2   = head_r + PTR_W'(2);
  assign rem0   = (count_r >= CNT_W'(1)) ? line_words_r[head_r] - 5'(offset_r) : 5'd0;
  assign rem01  = 6'(rem0) + ((count_r >= CNT_W'(2)) ? 6'(line_words_r[idx1]) : 6'd0);
  assign rem012 = 7'(rem01) + ((count_r >= CNT_W'(3)) ? 7'(line_words_r[idx2]) : 7'd0);

  always_comb begin
    pops = 2'd0;
    offset_nxt = offset_r + i_take[3:0];
    eom_pops = 3'd0;
    if (i_take != 5'd0 && 7'(i_take) >= rem012 && count_r >= CNT_W'(3)) begin
      pops = 2'd3;
      offset_nxt = 4'd0;
      eom_pops = 3'(line_eom_r[head_r]) + 3'(line_eom_r[idx1]) + 3'(line_eom_r[idx2]);
    end else if (i_take != 5'd0 && 6'(i_take) >= rem01 && count_r >= CNT_W'(2)) begin
      pops = 2'd2;
      offset_nxt = 4'(7'(i_take) - 7'(rem01));
      eom_pops = 3'(line_eom_r[head_r]) + 3'(line_eom_r[idx1]);
    end else if (i_take != 5'd0 && i_take >= rem0) begin
      pops = 2'd1;
      offset_nxt = 4'(i_take - rem0);
      eom_pops = 3'(line_eom_r[head_r]);
    end
  end

  assign head_nxt = head_r + PTR_W'(pops);
  assign count_after_pop = count_r - CNT_W'(pops);
  assign count_nxt = count_after_pop + CNT_W'(push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      count_r  <= '0;
      offset_r <= '0;
    end else begin
      head_r   <= head_nxt;
      count_r  <= count_nxt;
      offset_r <= offset_nxt;
      if (push) tail_r <= tail_r + PTR_W'(1);
    end
  end

  // NEXT WINDOW
  // Built from lines already stored, so a line pushed this cycle shows one cycle later, as its descriptor does.
  logic [PTR_W-1:0] nidx0;
  logic [PTR_W-1:0] nidx1;
  logic [PTR_W-1:0] nidx2;
  logic [4:0] nw0;
  logic [4:0] nw1;
  logic [4:0] nw2;
  logic [4:0] nrem0;
  logic [5:0] nrem01;
  logic [6:0] nrem012;
  words_t line0;
  words_t line1;
  words_t line2;
  words_t part0;
  words_t part1;
  words_t part2;
  words_t win_words;
  kd_txq_t win_nxt;

  assign nidx0 = head_nxt;
  assign nidx1 = head_nxt + PTR_W'(1);
  assign nidx2 = head_nxt + PTR_W'(2);
  assign nw0 = (count_after_pop >= CNT_W'(1)) ? line_words_r[nidx0] : 5'd0;
  assign nw1 = (count_after_pop >= CNT_W'(2)) ? line_words_r[nidx1] : 5'd0;
  assign nw2 = (count_after_pop >= CNT_W'(3)) ? line_words_r[nidx2] : 5'd0;
  assign nrem0 = (nw0 == 5'd0) ? 5'd0 : nw0 - 5'(offset_nxt);
  assign nrem01 = 6'(nrem0) + 6'(nw1);
  assign nrem012 = 7'(nrem01) + 7'(nw2);
  assign line0 = line_data_r[nidx0];
  assign line1 = line_data_r[nidx1];
  assign line2 = line_data_r[nidx2];

  always_comb begin
    part0 = '0;
    part1 = '0;
    part2 = '0;
    for (int i = 0; i < WIN_WORDS; i++) begin
      if (5'(i) + 5'(offset_nxt) < 5'(WIN_WORDS)) part0[i] = line0[i+32'(offset_nxt)];
      if (i >= 32'(nrem0) && 6'(i) < 6'(nrem0) + 6'd16) part1[i] = line1[i-32'(nrem0)];
      if (7'(i) >= 7'(nrem01) && 7'(i) < 7'(nrem01) + 7'd16) part2[i] = line2[i-32'(nrem01)];
    end
  end

  always_comb begin
    for (int i = 0; i < WIN_WORDS; i++) begin
      if (5'(i) < nrem0) win_words[i] = part0[i];
      else if (6'(i) < nrem01) win_words[i] = part1[i];
      else win_words[i] = part2[i];
    end
  end

  always_comb begin
    win_nxt = '0;
    win_nxt.data = win_words;
    win_nxt.avail = (nrem012 >= 7'd16) ? 5'd16 : 5'(nrem012);
    if (nrem0 != 5'd0 && line_eom_r[nidx0]) begin
      win_nxt.eom = 1'b1;
      win_nxt.eom_word = 4'(nrem0 - 5'd1);
    end else if (nw1 != 5'd0 && line_eom_r[nidx1] && nrem01 <= 6'd16) begin
      win_nxt.eom = 1'b1;
      win_nxt.eom_word = 4'(nrem01 - 6'd1);
    end else if (nw2 != 5'd0 && line_eom_r[nidx2] && nrem012 <= 7'd16) begin
      win_nxt.eom = 1'b1;
      win_nxt.eom_word = 4'(nrem012 - 7'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_win <= '0;
    else o_win <= win_nxt;
  end

  // MESSAGE DESCRIPTORS
  logic [PTR_W-1:0] msg_open;
  logic msg_open_valid;

  assign msg_open = PTR_W'(msg_tail_r - MSG_W'(1));
  assign msg_open_valid = (msg_tail_r != msg_head_r) && !msg_done_r[msg_open];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_head_r <= '0;
      msg_tail_r <= '0;
    end else begin
      msg_head_r <= msg_head_r + MSG_W'(eom_pops);
      if (push && i_line.som) msg_tail_r <= msg_tail_r + MSG_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      if (i_line.som) begin
        msg_words_r[PTR_W'(msg_tail_r)] <= 8'(push_words);
        msg_done_r[PTR_W'(msg_tail_r)]  <= i_line.eom;
        msg_bytes_r[PTR_W'(msg_tail_r)] <= i_line.bytes[1:0];
      end else begin
        msg_words_r[msg_open] <= msg_words_r[msg_open] + 8'(push_words);
        msg_done_r[msg_open]  <= i_line.eom;
        msg_bytes_r[msg_open] <= i_line.bytes[1:0];
      end
    end
  end

  logic [MSG_W-1:0] plan_ahead;
  logic [PTR_W-1:0] plan_idx0;
  logic [PTR_W-1:0] plan_idx1;

  assign plan_ahead = msg_tail_r - i_plan_msg;
  assign plan_idx0 = PTR_W'(i_plan_msg);
  assign plan_idx1 = PTR_W'(i_plan_msg + MSG_W'(1));
  assign o_msg_exists[0] = (plan_ahead >= MSG_W'(1));
  assign o_msg_exists[1] = (plan_ahead >= MSG_W'(2));
  assign o_msg_done[0] = msg_done_r[plan_idx0];
  assign o_msg_done[1] = msg_done_r[plan_idx1];
  assign o_msg_words[0] = msg_words_r[plan_idx0];
  assign o_msg_words[1] = msg_words_r[plan_idx1];
  assign o_msg_bytes[0] = msg_bytes_r[plan_idx0];
  assign o_msg_bytes[1] = msg_bytes_r[plan_idx1];
  assign o_msg_head = msg_head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ready);
  a_take_le_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take <= o_win.avail);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_msg_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (msg_tail_r - msg_head_r) <= MSG_W'(DEPTH));
  a_full_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !i_line.eom |-> i_line.bytes == 6'd63);
  a_som_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !i_line.som |-> msg_open_valid);
  a_open_before_som :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && i_line.som |-> !msg_open_valid);
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready |=> i_valid && $stable(
      i_line
  ));
`endif

endmodule
