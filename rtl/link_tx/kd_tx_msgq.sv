// Transmit class queue: word ring in RAM, word window for the packer and message descriptors for its planner.
module kd_tx_msgq
  import kd_pkg::*;
  import kd_ltx_pkg::*;
#(
    parameter  int unsigned DEPTH = MSGQ_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned MSG_W = PTR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_down, // drop every line and message held

    // line stream from the bridge
    input  logic     i_valid,
    output logic     o_ready,
    input  kd_line_t i_line,

    // word window to the packer; a take moves the window seen two cycles later
    output kd_txq_t       o_win,
    input  logic    [4:0] i_take,    // words to take, valid ahead of i_take_en
    input  logic          i_take_en, // late decision, picks taken or held state

    // message descriptors for the planner
    input logic [MSG_W-1:0] i_plan_msg,
    output logic [1:0] o_msg_exists,  // [0] message at i_plan_msg, [1] the one after
    output logic [1:0] o_msg_done,
    output logic [1:0][MSG_WORDS_W-1:0] o_msg_words,  // words queued so far
    output logic [1:0][1:0] o_msg_bytes,  // bytes in the last word minus one
    output logic [MSG_W-1:0] o_msg_head  // oldest message still in the FIFO
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WORDS = BEAT_WORDS;
  localparam int unsigned COL_W = $clog2(WORDS);
  localparam int unsigned SLOT_W = PTR_W + COL_W;

  typedef logic [WORDS-1:0][31:0] words_t;

  // LINES
  logic [4:0] line_words_r[DEPTH];  // 1 to 16
  logic line_eom_r[DEPTH];
  logic [1:0] line_bytes_r[DEPTH];  // bytes in the last word minus one

  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic [3:0] offset_r;  // words already taken from the head line

  logic ready_en_r;
  logic push;
  logic [4:0] push_words;

  // INPUT
  assign o_ready = ready_en_r && (count_r != CNT_W'(DEPTH));
  assign push = i_valid && o_ready;
  assign push_words = i_line.eom ? 5'(i_line.bytes[5:2]) + 5'd1 : 5'd16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) ready_en_r <= 1'b0;
    else ready_en_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      line_words_r[tail_r] <= push_words;
      line_eom_r[tail_r]   <= i_line.eom;
      line_bytes_r[tail_r] <= i_line.bytes[1:0];
    end
  end

  // POINTER UPDATE
  // Up to three lines can empty in one cycle: the tail of one message crossing a line end, then a short next message.
  // The state after a take of i_take words is computed beside the held state, and i_take_en picks one
  // at the registers. The enable comes from the late slot decision and passes no arithmetic.
  logic [PTR_W-1:0] idx[5];
  logic [4:0] words_at[5];
  logic [6:0] cum[5];  // words from the head position to the end of line k
  logic [1:0] pops;
  logic [3:0] offset_take;
  logic [3:0] offset_nxt;
  logic [PTR_W-1:0] head_take;
  logic [PTR_W-1:0] head_nxt;
  logic [CNT_W-1:0] count_nxt;
  logic [CNT_W-1:0] count_after_pop;
  logic [CNT_W-1:0] count_after_take;
  logic [2:0] eom_pops_take;
  logic [6:0] rem0_take;
  logic [6:0] rem01_take;
  logic [6:0] rem0_nxt;
  logic [6:0] rem01_nxt;

  always_comb begin
    for (int k = 0; k < 5; k++) begin
      idx[k] = head_r + PTR_W'(k);
      words_at[k] = (count_r > CNT_W'(k)) ? line_words_r[idx[k]] : 5'd0;
    end
    cum[0] = (count_r != '0) ? 7'(words_at[0]) - 7'(offset_r) : 7'd0;
    for (int k = 1; k < 5; k++) cum[k] = cum[k-1] + 7'(words_at[k]);
  end

  always_comb begin
    pops = 2'd0;
    offset_take = offset_r + i_take[3:0];
    eom_pops_take = 3'd0;
    if (i_take != 5'd0 && 7'(i_take) >= cum[2] && count_r >= CNT_W'(3)) begin
      pops = 2'd3;
      offset_take = 4'd0;
      eom_pops_take = 3'(line_eom_r[idx[0]]) + 3'(line_eom_r[idx[1]]) + 3'(line_eom_r[idx[2]]);
    end else if (i_take != 5'd0 && 7'(i_take) >= cum[1] && count_r >= CNT_W'(2)) begin
      pops = 2'd2;
      offset_take = 4'(7'(i_take) - cum[1]);
      eom_pops_take = 3'(line_eom_r[idx[0]]) + 3'(line_eom_r[idx[1]]);
    end else if (i_take != 5'd0 && 7'(i_take) >= cum[0]) begin
      pops = 2'd1;
      offset_take = 4'(7'(i_take) - cum[0]);
      eom_pops_take = 3'(line_eom_r[idx[0]]);
    end
    rem0_take  = cum[3'(pops)] - 7'(i_take);
    rem01_take = cum[3'(pops)+3'd1] - 7'(i_take);
  end

  assign head_take = head_r + PTR_W'(pops);
  assign count_after_take = count_r - CNT_W'(pops);

  // held or taken
  assign offset_nxt = i_take_en ? offset_take : offset_r;
  assign rem0_nxt = i_take_en ? rem0_take : cum[0];
  assign rem01_nxt = i_take_en ? rem01_take : cum[1];
  assign head_nxt = i_take_en ? head_take : head_r;
  assign count_after_pop = i_take_en ? count_after_take : count_r;
  assign count_nxt = i_take_en ? count_after_take + CNT_W'(push) : count_r + CNT_W'(push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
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

  // WORD RING
  // Words are stored back to back in sixteen column RAMs, word slot s in column s mod 16, so the
  // sixteen words of a window always lie in different columns. Each column reads the row of its
  // window word from the next read slot, so the data arrives with the window registers.
  logic [SLOT_W-1:0] wr_slot_r;  // slot of the next word pushed
  logic [SLOT_W-1:0] rd_slot_r;  // slot of the next word taken
  logic [SLOT_W-1:0] rd_slot_take;
  logic [SLOT_W-1:0] rd_slot_nxt;
  logic [WORDS-1:0] col_wr_en;
  logic [WORDS-1:0][PTR_W-1:0] col_wr_row;
  words_t col_wr_data;
  logic [WORDS-1:0] col_rd_en;
  logic [WORDS-1:0][PTR_W-1:0] col_rd_row;
  logic [WORDS-1:0][COL_W-1:0] col_sel_nxt;
  words_t col_rd_data;

  assign rd_slot_take = rd_slot_r + SLOT_W'(i_take);
  assign rd_slot_nxt  = i_take_en ? rd_slot_take : rd_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
      wr_slot_r <= '0;
      rd_slot_r <= '0;
    end else begin
      rd_slot_r <= rd_slot_nxt;
      if (push) wr_slot_r <= wr_slot_r + SLOT_W'(push_words);
    end
  end

  // A column skips its read when it is written in the same cycle. Its word was pushed in this
  // cycle, so no window shows it yet, and the macros leave such a read undefined. Read rows, read
  // enables and column selects are formed for both slots and picked by the take enable last.
  always_comb begin
    for (int c = 0; c < WORDS; c++) begin
      logic [COL_W-1:0] word;
      logic [PTR_W-1:0] row_hold;
      logic [PTR_W-1:0] row_take;
      logic en_hold;
      logic en_take;
      word = COL_W'(c) - wr_slot_r[COL_W-1:0];
      col_wr_en[c] = push && (5'(word) < push_words);
      col_wr_row[c] = wr_slot_r[SLOT_W-1:COL_W] + PTR_W'(COL_W'(c) < wr_slot_r[COL_W-1:0]);
      col_wr_data[c] = i_line.data[32*word+:32];
      row_hold = rd_slot_r[SLOT_W-1:COL_W] + PTR_W'(COL_W'(c) < rd_slot_r[COL_W-1:0]);
      row_take = rd_slot_take[SLOT_W-1:COL_W] + PTR_W'(COL_W'(c) < rd_slot_take[COL_W-1:0]);
      en_hold = !(col_wr_en[c] && col_wr_row[c] == row_hold);
      en_take = !(col_wr_en[c] && col_wr_row[c] == row_take);
      col_rd_row[c] = i_take_en ? row_take : row_hold;
      col_rd_en[c] = i_take_en ? en_take : en_hold;
      col_sel_nxt[c] = i_take_en ? rd_slot_take[COL_W-1:0] + COL_W'(c) : rd_slot_r[COL_W-1:0] + COL_W'(c);
    end
  end

  for (genvar c = 0; c < WORDS; c++) begin : g_col
    kd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(32),
        .WRITE_ON_FALL(1'b1)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (col_wr_en[c]),
        .i_wr_addr(col_wr_row[c]),
        .i_wr_data(col_wr_data[c]),
        .i_rd_en  (col_rd_en[c]),
        .i_rd_addr(col_rd_row[c]),
        .o_rd_data(col_rd_data[c])
    );
  end

  // WINDOW REGISTERS
  // Each window word has its own copy of the column select. A line pushed in the last cycle
  // shows a cycle later.
  logic [PTR_W-1:0] head_win_r;
  logic [WORDS-1:0][COL_W-1:0] col_sel_r;
  logic [6:0] rem0_r;
  logic [6:0] rem01_r;
  logic [CNT_W-1:0] count_win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
      head_win_r <= '0;
      for (int j = 0; j < WORDS; j++) col_sel_r[j] <= COL_W'(j);
      rem0_r <= '0;
      rem01_r <= '0;
      count_win_r <= '0;
    end else begin
      head_win_r <= head_nxt;
      col_sel_r <= col_sel_nxt;
      rem0_r <= rem0_nxt;
      rem01_r <= rem01_nxt;
      count_win_r <= count_after_pop;
    end
  end

  // WINDOW
  words_t win_words;

  always_comb begin
    for (int j = 0; j < WORDS; j++) win_words[j] = col_rd_data[col_sel_r[j]];
  end

  // Valid words and the first message end in the window, for checks
  logic [PTR_W-1:0] wh0;
  logic [PTR_W-1:0] wh1;
  logic [PTR_W-1:0] wh2;
  logic [6:0] rem012;
  kd_txq_t win_nxt;

  assign wh0 = head_win_r;
  assign wh1 = head_win_r + PTR_W'(1);
  assign wh2 = head_win_r + PTR_W'(2);
  assign rem012 = rem01_r + ((count_win_r >= CNT_W'(3)) ? 7'(line_words_r[wh2]) : 7'd0);

  always_comb begin
    win_nxt = '0;
    win_nxt.data = win_words;
    win_nxt.avail = (rem012 >= 7'd16) ? 5'd16 : 5'(rem012);
    if (rem0_r != 7'd0 && line_eom_r[wh0]) begin
      win_nxt.eom = (rem0_r <= 7'd16);
      win_nxt.eom_word = 4'(rem0_r - 7'd1);
      win_nxt.eom_bytes = line_bytes_r[wh0];
    end else if (rem01_r != rem0_r && line_eom_r[wh1] && rem01_r <= 7'd16) begin
      win_nxt.eom = 1'b1;
      win_nxt.eom_word = 4'(rem01_r - 7'd1);
      win_nxt.eom_bytes = line_bytes_r[wh1];
    end else if (rem012 != rem01_r && line_eom_r[wh2] && rem012 <= 7'd16) begin
      win_nxt.eom = 1'b1;
      win_nxt.eom_word = 4'(rem012 - 7'd1);
      win_nxt.eom_bytes = line_bytes_r[wh2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) o_win <= '0;
    else o_win <= win_nxt;
  end

  // MESSAGE DESCRIPTORS
  logic [MSG_WORDS_W-1:0] msg_words_r[DEPTH];
  logic msg_done_r[DEPTH];
  logic [1:0] msg_bytes_r[DEPTH];
  logic [MSG_W-1:0] msg_head_r;
  logic [MSG_W-1:0] msg_tail_r;
  logic [PTR_W-1:0] msg_open;
  logic msg_open_valid;
  logic [MSG_W-1:0] msg_head_take;

  assign msg_open = PTR_W'(msg_tail_r - MSG_W'(1));
  assign msg_open_valid = (msg_tail_r != msg_head_r) && !msg_done_r[msg_open];
  assign msg_head_take = msg_head_r + MSG_W'(eom_pops_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
      msg_head_r <= '0;
      msg_tail_r <= '0;
    end else begin
      if (i_take_en) msg_head_r <= msg_head_take;
      if (push && i_line.som) msg_tail_r <= msg_tail_r + MSG_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      if (i_line.som) begin
        msg_words_r[PTR_W'(msg_tail_r)] <= MSG_WORDS_W'(push_words);
        msg_done_r[PTR_W'(msg_tail_r)]  <= i_line.eom;
        msg_bytes_r[PTR_W'(msg_tail_r)] <= i_line.bytes[1:0];
      end else begin
        msg_words_r[msg_open] <= msg_words_r[msg_open] + MSG_WORDS_W'(push_words);
        msg_done_r[msg_open]  <= i_line.eom;
        msg_bytes_r[msg_open] <= i_line.bytes[1:0];
      end
    end
  end

  // A planner left behind by a link-down sees no message until its init
  logic [MSG_W-1:0] msg_live;
  logic [MSG_W-1:0] plan_rel;
  logic [PTR_W-1:0] plan_idx0;
  logic [PTR_W-1:0] plan_idx1;

  assign msg_live = msg_tail_r - msg_head_r;
  assign plan_rel = i_plan_msg - msg_head_r;
  assign plan_idx0 = PTR_W'(i_plan_msg);
  assign plan_idx1 = PTR_W'(i_plan_msg + MSG_W'(1));
  assign o_msg_exists[0] = (plan_rel < msg_live);
  assign o_msg_exists[1] = (plan_rel + MSG_W'(1) < msg_live);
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
  a_take_le_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down) i_take_en |-> 7'(i_take) <= cum[2]);
  // without the enable every read pointer holds, whatever the amount
  a_hold_without_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down) !i_take_en |=> $stable(
      head_r
  ) && $stable(
      offset_r
  ) && $stable(
      rd_slot_r
  ) && $stable(
      msg_head_r
  ));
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
  // the bridge withdraws a line at link-down
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down)
      i_valid && !o_ready |=> i_valid && $stable(
      i_line
  ));
  a_empty_after_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_down |=> count_r == '0 && msg_tail_r == msg_head_r && !o_ready);
`endif

endmodule
