// AXI manager side: the peer's requests issued locally, responses sent back as message lines.
module kd_axi_mgr
  import kd_pkg::*;
  import kd_axi_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_link_down,
    // AW
    output logic                        o_awvalid,
    input  logic                        i_awready,
    output kd_axi_ax_t                  o_aw,
    // W
    output logic                        o_wvalid,
    input  logic                        i_wready,
    output logic       [AXI_DATA_W-1:0] o_wdata,
    output logic       [AXI_STRB_W-1:0] o_wstrb,
    output logic                        o_wlast,
    // B
    input  logic                        i_bvalid,
    output logic                        o_bready,
    input  logic       [  AXI_ID_W-1:0] i_bid,
    input  logic       [           1:0] i_bresp,
    // AR
    output logic                        o_arvalid,
    input  logic                        i_arready,
    output kd_axi_ax_t                  o_ar,
    // R
    input  logic                        i_rvalid,
    output logic                        o_rready,
    input  logic       [  AXI_ID_W-1:0] i_rid,
    input  logic       [AXI_DATA_W-1:0] i_rdata,
    input  logic       [           1:0] i_rresp,
    input  logic                        i_rlast,
    // request lines from the link
    input  logic                        i_wreq_valid,
    output logic                        o_wreq_ready,
    input  kd_line_t                    i_wreq_line,
    input  logic                        i_rreq_valid,
    output logic                        o_rreq_ready,
    input  kd_line_t                    i_rreq_line,
    // response lines to the link
    output logic                        o_rresp_valid,
    input  logic                        i_rresp_ready,
    output kd_line_t                    o_rresp_line,
    output logic                        o_wresp_valid,
    input  logic                        i_wresp_ready,
    output kd_line_t                    o_wresp_line,
    // transactions issued and not yet answered
    output logic       [ AXI_CNT_W-1:0] o_rd_count,
    output logic       [ AXI_CNT_W-1:0] o_wr_count
);

  localparam int unsigned AX_W = $bits(kd_axi_ax_t);
  localparam int unsigned W_OUT_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned WREQ_WORDS = REC_ADDR_WORDS + REC_BEAT_WORDS;  // AW with its first W beat

  // RESET GUARD AND LINK STATE
  // Responses of requests issued before a link-down are dropped until all of them have completed.
  // The decision reads i_link_down in the same cycle as the link side handshakes.
  logic ready_en_r;
  logic port_en;
  logic drop_r;  // the previous cycle dropped responses
  logic drop;
  logic idle;
  logic [AXI_CNT_W-1:0] rd_count_r;
  logic [AXI_CNT_W-1:0] wr_count_r;
  logic [BEATS_W-1:0] w_left_r;  // W beats still owed for the last AW parsed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_en_r <= 1'b0;
      drop_r     <= 1'b1;
    end else begin
      ready_en_r <= 1'b1;
      drop_r     <= drop;
    end
  end

  assign port_en = ready_en_r && i_rst_n;
  assign idle = (rd_count_r == '0) && (wr_count_r == '0) && (w_left_r == '0);
  assign drop = i_link_down || (drop_r && !idle);
  assign o_rd_count = rd_count_r;
  assign o_wr_count = wr_count_r;

  // ===================== READS =====================
  logic rreq_line_ready;
  logic [REC_ADDR_WORDS*32-1:0] rreq_window;
  logic [5:0] rreq_count;
  logic ar_push;
  logic ar_full;
  logic ar_empty;
  logic [AX_W-1:0] ar_data;

  // While down, request lines are read out and dropped; after link-up they wait
  // until every transaction issued before the link-down has completed.
  assign o_rreq_ready = port_en && (i_link_down || (!drop && rreq_line_ready));

  kd_axi_unpack #(
      .REC_WORDS(REC_ADDR_WORDS),
      .SINGLE   (1'b1)
  ) u_rreq_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (drop),
      .i_line_valid(i_rreq_valid && !drop),
      .o_line_ready(rreq_line_ready),
      .i_line      (i_rreq_line),
      .o_window    (rreq_window),
      .o_count     (rreq_count),
      .i_take      (ar_push ? REC_WORDS_W'(REC_ADDR_WORDS) : '0)
  );

  assign ar_push = !drop && (rreq_count >= 6'(REC_ADDR_WORDS)) && !ar_full;

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(AX_W),
      .DEPTH(2)
  ) u_ar_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (ar_push),
      .i_data (rec_to_ax(kd_axi_addr_rec_t'(rreq_window))),
      .o_full (ar_full),
      .i_pop  (o_arvalid && i_arready),
      .o_data (ar_data),
      .o_empty(ar_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_arvalid = !ar_empty && i_rst_n;
  assign o_ar = ar_data;

  // R to the link
  logic r_hs;
  logic rresp_rec_ready;
  logic [3:0] r_beats_r;  // beat records in the current message
  logic r_msg_full;
  kd_axi_r_rec_t r_rec;
  logic rresp_line_valid;

  assign o_rready = port_en && (drop || rresp_rec_ready);
  assign r_hs = i_rvalid && o_rready;
  assign r_msg_full = (r_beats_r == 4'(MSG_MAX_BEATS - 1));

  always_comb begin
    r_rec = '0;
    r_rec.data = i_rdata;
    r_rec.info.id = i_rid;
    r_rec.info.resp = i_rresp;
    r_rec.info.last = i_rlast;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_down) begin
      r_beats_r <= '0;
    end else if (r_hs && !drop) begin
      r_beats_r <= (i_rlast || r_msg_full) ? '0 : r_beats_r + 1'b1;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // One of the two room outputs is used.
  kd_axi_pack #(
      .REC_WORDS(REC_BEAT_WORDS)
  ) u_rresp_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_link_down),
      .i_rec_valid (r_hs && !drop),
      .o_rec_ready (rresp_rec_ready),
      .o_room      (),
      .i_rec_data  (r_rec),
      .i_rec_words (REC_WORDS_W'(REC_BEAT_WORDS)),
      .i_rec_eom   (i_rlast || r_msg_full),
      .o_line_valid(rresp_line_valid),
      .i_line_ready(i_rresp_ready && !i_link_down),
      .o_line      (o_rresp_line)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_rresp_valid = rresp_line_valid && !i_link_down;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r <= '0;
    end else begin
      rd_count_r <= rd_count_r + AXI_CNT_W'(ar_push) - AXI_CNT_W'(r_hs && i_rlast);
    end
  end

  // ===================== WRITES =====================
  logic wreq_line_ready;
  logic [WREQ_WORDS*32-1:0] wreq_window;
  logic [5:0] wreq_count;
  logic [3:0] wreq_take;
  kd_axi_addr_rec_t aw_rec;
  kd_axi_w_rec_t w_rec;
  kd_axi_w_rec_t w_first_rec;
  logic aw_push;
  logic aw_full;
  logic aw_empty;
  logic [AX_W-1:0] aw_data;
  logic w_push;
  logic w_full;
  logic w_empty;
  logic [W_OUT_W-1:0] w_push_data;

  assign o_wreq_ready = port_en && (i_link_down || (!drop && wreq_line_ready));

  kd_axi_unpack #(
      .REC_WORDS  (WREQ_WORDS),
      .SHORT_WORDS(REC_BEAT_WORDS)
  ) u_wreq_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (drop),
      .i_line_valid(i_wreq_valid && !drop),
      .o_line_ready(wreq_line_ready),
      .i_line      (i_wreq_line),
      .o_window    (wreq_window),
      .o_count     (wreq_count),
      .i_take      (wreq_take)
  );

  assign aw_rec = kd_axi_addr_rec_t'(wreq_window[REC_ADDR_WORDS*32-1:0]);
  assign w_rec = wreq_window[REC_BEAT_WORDS*32-1:0];
  assign w_first_rec = wreq_window[WREQ_WORDS*32-1:REC_ADDR_WORDS*32];

  // An AW record is parsed only once the previous burst has all its W beats, and always together
  // with its first W beat, which follows it in the same message.
  // After link-down the W beats still owed are sent with no strobes.
  always_comb begin
    aw_push = 1'b0;
    w_push = 1'b0;
    wreq_take = '0;
    w_push_data = {w_rec.data, w_rec.strb, (w_left_r == BEATS_W'(1))};
    if (w_left_r == '0) begin
      if (!drop && (wreq_count >= 6'(WREQ_WORDS)) && !aw_full && !w_full) begin
        aw_push     = 1'b1;
        w_push      = 1'b1;
        wreq_take   = REC_WORDS_W'(WREQ_WORDS);
        w_push_data = {w_first_rec.data, w_first_rec.strb, (aw_rec.len == '0)};
      end
    end else if (!w_full) begin
      if (drop) begin
        w_push = 1'b1;
        w_push_data = {{AXI_DATA_W{1'b0}}, {AXI_STRB_W{1'b0}}, (w_left_r == BEATS_W'(1))};
      end else if (wreq_count >= 6'(REC_BEAT_WORDS)) begin
        w_push    = 1'b1;
        wreq_take = REC_WORDS_W'(REC_BEAT_WORDS);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_left_r   <= '0;
      wr_count_r <= '0;
    end else begin
      if (aw_push) w_left_r <= BEATS_W'(aw_rec.len);
      else if (w_push) w_left_r <= w_left_r - 1'b1;
      wr_count_r <= wr_count_r + AXI_CNT_W'(aw_push) - AXI_CNT_W'(i_bvalid && o_bready);
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(AX_W),
      .DEPTH(2)
  ) u_aw_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (aw_push),
      .i_data (rec_to_ax(aw_rec)),
      .o_full (aw_full),
      .i_pop  (o_awvalid && i_awready),
      .o_data (aw_data),
      .o_empty(aw_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_awvalid = !aw_empty && i_rst_n;
  assign o_aw = aw_data;

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(W_OUT_W),
      .DEPTH(2)
  ) u_w_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (w_push),
      .i_data (w_push_data),
      .o_full (w_full),
      .i_pop  (o_wvalid && i_wready),
      .o_data ({o_wdata, o_wstrb, o_wlast}),
      .o_empty(w_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_wvalid = !w_empty && i_rst_n;

  // B to the link
  logic b_hs;
  logic wresp_rec_ready;
  logic wresp_line_valid;
  kd_axi_b_rec_t b_rec;

  assign o_bready = port_en && (drop || wresp_rec_ready);
  assign b_hs = i_bvalid && o_bready;

  always_comb begin
    b_rec = '0;
    b_rec.id = i_bid;
    b_rec.resp = i_bresp;
  end

  // verilator lint_off PINCONNECTEMPTY
  // One of the two room outputs is used.
  kd_axi_pack #(
      .REC_WORDS(REC_RESP_WORDS),
      .SINGLE   (1'b1)
  ) u_wresp_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_link_down),
      .i_rec_valid (b_hs && !drop),
      .o_rec_ready (wresp_rec_ready),
      .o_room      (),
      .i_rec_data  (b_rec),
      .i_rec_words (REC_WORDS_W'(REC_RESP_WORDS)),
      .i_rec_eom   (1'b1),
      .o_line_valid(wresp_line_valid),
      .i_line_ready(i_wresp_ready && !i_link_down),
      .o_line      (o_wresp_line)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_wresp_valid = wresp_line_valid && !i_link_down;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_count_r) <= AXI_MAX_OUTSTANDING);
  a_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_count_r) <= AXI_MAX_OUTSTANDING);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_hs && i_rlast |-> rd_count_r != '0);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_hs |-> wr_count_r != '0);
  // No ready or valid in reset or in the first cycle after it
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) |-> !o_rready && !o_bready && !o_wreq_ready && !o_rreq_ready);
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) |-> !o_awvalid && !o_wvalid && !o_arvalid);
  // Valids towards the link layer may stay up in the first cycle of reset, which the link layer spends
  // in reset too, so the reset input does not reach its logic. The flag skips the first edge of a run,
  // before any register has seen reset.
  bit reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) reset_edge_seen <= 1'b1;
  a_no_link_valid_after_reset :
  assert property (@(posedge i_clk) reset_edge_seen && !$past(i_rst_n) |-> !o_rresp_valid && !o_wresp_valid);
`endif

endmodule
