// Receive class buffer: fragments into 512-bit lines, line RAM, line stream out.
module kd_rx_msgbuf
  import kd_pkg::*;
#(
    parameter int unsigned DEPTH    = 128,
    parameter int unsigned WQ_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // line plan of this class, and the fragment data of the same beat at its line position
    input kd_line_plan_t                      i_plan,
    input kd_beat_t      [FRAGS_PER_BEAT-1:0] i_frag_data,

    // line stream to the bridge
    output logic     o_line_valid,
    input  logic     i_line_ready,
    output kd_line_t o_line,

    // cumulative lines read from the RAM, mod 256
    output logic [CREDIT_W-1:0] o_freed_count
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned QW = $clog2(WQ_DEPTH);
  localparam int unsigned QCW = $clog2(WQ_DEPTH + 1);
  localparam int unsigned LINE_T_W = $bits(kd_line_t);
  localparam int unsigned LANES = LINES_PER_BEAT;

  typedef logic [QW-1:0] qptr_t;

  function automatic kd_word_t source_word(kd_word_src_e src, kd_word_t open, kd_word_t first,
                                           kd_word_t second);
    case (src)
      SRC_FIRST:  return first;
      SRC_SECOND: return second;
      default:    return open;
    endcase
  endfunction

  // FRAGMENT PICK
  kd_beat_t first_data;
  kd_beat_t second_data;

  always_comb begin
    first_data  = '0;
    second_data = '0;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      if (i_plan.first[j]) first_data = first_data | i_frag_data[j];
      if (i_plan.second[j]) second_data = second_data | i_frag_data[j];
    end
  end

  // LINE ASSEMBLY
  logic [LINE_W-1:0] open_line_r;
  logic [LINE_W-1:0] open_line_nxt;
  kd_line_t direct_line;
  logic [1:0] push_count;

  // Line of one lane of the plan, from the open line and the two picked fragments
  function automatic kd_line_t plan_line(kd_lane_plan_t lane, logic [LINE_W-1:0] open,
                                         kd_beat_t first, kd_beat_t second);
    kd_line_t line;
    line.som   = lane.som;
    line.eom   = lane.eom;
    line.bytes = lane.bytes;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      line.data[32*w+:32] =
          source_word(lane.src[w], open[32*w+:32], first[32*w+:32], second[32*w+:32]);
    end
    return line;
  endfunction

  always_comb begin
    for (int w = 0; w < BEAT_WORDS; w++) begin
      open_line_nxt[32*w+:32] = source_word(i_plan.open_src[w], open_line_r[32*w+:32],
                                            first_data[32*w+:32], second_data[32*w+:32]);
    end
    direct_line = plan_line(i_plan.lane[0], open_line_r, first_data, second_data);
  end

  assign push_count = i_plan.lines;

  always_ff @(posedge i_clk) begin
    open_line_r <= open_line_nxt;
  end

  // WRITE QUEUE
  // One beat can finish three lines while the RAM takes one per cycle. The oldest line goes
  // straight to the RAM when the queue is empty, and the four-line limit per class and flit
  // bounds the backlog at four.
  kd_line_t [WQ_DEPTH-1:0] wq_r;  // flops: three write lanes
  qptr_t wq_wr_r;
  qptr_t wq_rd_r;
  logic [QCW-1:0] wq_count_r;
  logic wq_pop;
  logic direct;
  logic [1:0] wq_push_count;
  logic [WQ_DEPTH-1:0] entry_push;
  kd_line_t entry_line[WQ_DEPTH];

  function automatic qptr_t qptr_add(qptr_t ptr, logic [1:0] inc);
    logic [QW:0] sum;
    sum = (QW + 1)'(ptr) + (QW + 1)'(inc);
    if (sum >= (QW + 1)'(WQ_DEPTH)) sum = sum - (QW + 1)'(WQ_DEPTH);
    return qptr_t'(sum);
  endfunction

  // LINE RAM
  logic [AW-1:0] ram_wr_addr_r;
  logic [AW-1:0] ram_rd_addr_r;
  logic [CW-1:0] ram_count_r;
  logic ram_wr_en;
  logic ram_rd_en;
  kd_line_t ram_wr_data;
  logic [LINE_T_W-1:0] ram_rd_data;

  // Both enables are held low in reset, because the counters start from random
  // state and could point a read and a write at one address.
  assign ram_wr_en = i_rst_n && ((wq_count_r != '0) || (push_count != '0)) &&
      (ram_count_r != CW'(DEPTH));
  assign wq_pop = ram_wr_en && (wq_count_r != '0);
  assign direct = ram_wr_en && (wq_count_r == '0);
  assign wq_push_count = push_count - 2'(direct);
  assign ram_wr_data = (wq_count_r != '0) ? wq_r[wq_rd_r] : direct_line;

  // Each queue entry picks its lane on the word sources and builds its line from the data once
  always_comb begin
    for (int e = 0; e < WQ_DEPTH; e++) begin
      kd_lane_plan_t pick;
      entry_push[e] = 1'b0;
      pick = i_plan.lane[0];
      for (int k = 0; k < LANES; k++) begin
        if ((2'(k) < wq_push_count) && (qptr_add(wq_wr_r, 2'(k)) == qptr_t'(e))) begin
          entry_push[e] = 1'b1;
          pick = i_plan.lane[2'(k)+2'(direct)];
        end
      end
      entry_line[e] = plan_line(pick, open_line_r, first_data, second_data);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      wq_wr_r    <= '0;
      wq_rd_r    <= '0;
      wq_count_r <= '0;
    end else begin
      wq_wr_r <= qptr_add(wq_wr_r, wq_push_count);
      if (wq_pop) wq_rd_r <= qptr_add(wq_rd_r, 2'd1);
      wq_count_r <= wq_count_r + QCW'(wq_push_count) - QCW'(wq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WQ_DEPTH; e++) if (entry_push[e]) wq_r[e] <= entry_line[e];
  end

  // Output register
  logic head_valid_r;  // read register holds a line not yet taken
  logic out_pop;

  assign out_pop   = head_valid_r && i_line_ready;
  // Read when the read register is free or its line leaves in this cycle
  assign ram_rd_en = i_rst_n && !i_init && (ram_count_r != '0) && (!head_valid_r || i_line_ready);

  kd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(LINE_T_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr_r),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr_r),
      .o_rd_data(ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      ram_wr_addr_r <= '0;
      ram_rd_addr_r <= '0;
      ram_count_r   <= '0;
    end else begin
      if (ram_wr_en) ram_wr_addr_r <= ram_wr_addr_r + 1'b1;
      if (ram_rd_en) ram_rd_addr_r <= ram_rd_addr_r + 1'b1;
      ram_count_r <= ram_count_r + CW'(ram_wr_en) - CW'(ram_rd_en);
    end
  end

  // The RAM wrapper keeps its read data until the next read, so the read register drives the port
  // directly and holds a waiting line stable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) head_valid_r <= 1'b0;
    else head_valid_r <= ram_rd_en || (head_valid_r && !i_line_ready);
  end

  assign o_line_valid = head_valid_r;
  assign o_line = kd_line_t'(ram_rd_data);

  // FREED LINES
  // A line is freed when its RAM read is issued. The read register holds it outside the RAM, so
  // credit covers the RAM and the write queue alone.
  logic [CREDIT_W-1:0] freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) freed_r <= '0;
    else if (ram_rd_en) freed_r <= freed_r + 1'b1;
  end

  assign o_freed_count = freed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lines held on credit: open line, write queue and RAM
  logic [31:0] lines_held;
  assign lines_held = 32'(i_plan.held) + 32'(wq_count_r) + 32'(ram_count_r);

  // Every word source names a fragment that the plan picked
  logic sources_ok;
  always_comb begin
    sources_ok = 1'b1;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      if ((i_plan.open_src[w] == SRC_FIRST) && (i_plan.first == '0)) sources_ok = 1'b0;
      if ((i_plan.open_src[w] == SRC_SECOND) && (i_plan.second == '0)) sources_ok = 1'b0;
      if (!(i_plan.open_src[w] inside {SRC_OPEN, SRC_FIRST, SRC_SECOND})) sources_ok = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        if (2'(k) < i_plan.lines) begin
          if ((i_plan.lane[k].src[w] == SRC_FIRST) && (i_plan.first == '0)) sources_ok = 1'b0;
          if ((i_plan.lane[k].src[w] == SRC_SECOND) && (i_plan.second == '0)) sources_ok = 1'b0;
          if (!(i_plan.lane[k].src[w] inside {SRC_OPEN, SRC_FIRST, SRC_SECOND})) sources_ok = 1'b0;
        end
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_held <= DEPTH);
  a_wq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(wq_count_r) + 32'(wq_push_count) - 32'(wq_pop)) <= WQ_DEPTH);
  // A line may close in the cycle whose read frees its credit, so only the queue is checked
  a_ram_not_full_with_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wq_count_r != '0) |-> (ram_count_r != CW'(DEPTH)));
  // One fragment closes at most two lines, and one only if it starts on an empty line. Three lines
  // need a partial line at the start of the beat.
  a_plan_picks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_plan.first
  ) && $onehot0(
      i_plan.second
  ) && ((i_plan.second == '0) || (i_plan.first != '0)));
  a_plan_lines_need_fragment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_plan.first == '0) |-> (i_plan.lines == '0));
  a_plan_lines_one_fragment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_plan.second == '0) |-> (i_plan.lines <= 2'd2));
  a_plan_lines_from_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_plan.held && (i_plan.second == '0)) |-> (i_plan.lines <= 2'd1));
  a_plan_three_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_plan.lines == 2'd3) |-> i_plan.held);
  a_plan_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sources_ok);
  a_head_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rd_en |-> (!head_valid_r || out_pop));
  a_line_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_init)
      (o_line_valid && !i_line_ready) |=> (o_line_valid && $stable(
      o_line
  )));
`endif

endmodule
