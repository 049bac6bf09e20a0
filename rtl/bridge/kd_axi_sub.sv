// AXI subordinate side: local requests out as message lines, responses back from the peer.
module kd_axi_sub
  import kd_pkg::*;
  import kd_axi_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_link_down,
    // AW
    input  logic                        i_awvalid,
    output logic                        o_awready,
    input  kd_axi_ax_t                  i_aw,
    // W
    input  logic                        i_wvalid,
    output logic                        o_wready,
    input  logic       [AXI_DATA_W-1:0] i_wdata,
    input  logic       [AXI_STRB_W-1:0] i_wstrb,
    input  logic                        i_wlast,
    // B
    output logic                        o_bvalid,
    input  logic                        i_bready,
    output logic       [  AXI_ID_W-1:0] o_bid,
    output logic       [           1:0] o_bresp,
    // AR
    input  logic                        i_arvalid,
    output logic                        o_arready,
    input  kd_axi_ax_t                  i_ar,
    // R
    output logic                        o_rvalid,
    input  logic                        i_rready,
    output logic       [  AXI_ID_W-1:0] o_rid,
    output logic       [AXI_DATA_W-1:0] o_rdata,
    output logic       [           1:0] o_rresp,
    output logic                        o_rlast,
    // request lines to the link
    output logic                        o_wreq_valid,
    input  logic                        i_wreq_ready,
    output kd_line_t                    o_wreq_line,
    output logic                        o_rreq_valid,
    input  logic                        i_rreq_ready,
    output kd_line_t                    o_rreq_line,
    // response lines from the link
    input  logic                        i_rresp_valid,
    output logic                        o_rresp_ready,
    input  kd_line_t                    i_rresp_line,
    input  logic                        i_wresp_valid,
    output logic                        o_wresp_ready,
    input  kd_line_t                    i_wresp_line,
    // outstanding transactions
    output logic       [ AXI_CNT_W-1:0] o_rd_count,
    output logic       [ AXI_CNT_W-1:0] o_wr_count,
    output logic                        o_drain_busy
);

  localparam int unsigned AW_Q_W = $bits(kd_axi_ax_t) + AXI_TAB_W;
  localparam int unsigned WREQ_WORDS = REC_ADDR_WORDS + REC_BEAT_WORDS;  // AW with its first W beat
  localparam int unsigned R_OUT_W = AXI_ID_W + AXI_DATA_W + 2 + 1;
  localparam int unsigned B_OUT_W = AXI_ID_W + 2;

  // RESET GUARD AND LINK STATE
  // A request is answered locally when the link is down in the cycle it is accepted, and after a
  // link-down until the table has drained. Acceptance and that decision read i_link_down in the
  // same cycle, so a request accepted in the first cycle of link-up goes to the peer.
  logic ready_en_r;  // no ready in the first cycle after reset
  logic port_en;
  logic rd_err_r;  // the previous cycle answered reads locally
  logic wr_err_r;
  logic rd_err;
  logic wr_err;
  logic rtab_empty;
  logic wtab_empty;
  logic [1:0] r_lasts_r;  // RLAST beats in the R output
  logic [1:0] b_waiting;  // responses in the B output
  logic link_down_r;
  logic down_edge;
  logic rd_drain_r;  // reads accepted before the link-down are still being answered
  logic wr_drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_en_r <= 1'b0;
    end else begin
      ready_en_r <= 1'b1;
    end
  end

  assign port_en = ready_en_r && i_rst_n;
  // Local answers end once the last of them has left the R or B output, so a new request is
  // taken from the cycle after that handshake at the earliest, as in the link-down drain.
  assign rd_err = i_link_down || (rd_err_r && !(rtab_empty && r_lasts_r == '0));
  assign wr_err = i_link_down || (wr_err_r && !(wtab_empty && b_waiting == '0));

  // DRAIN AFTER A LINK-DOWN
  // New requests wait until everything accepted up to the link-down cycle has been answered. That
  // bounds the drain by the beats owed at the link-down, and the next bring-up waits for it.
  assign down_edge = i_link_down && !link_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_down_r <= 1'b1;
      rd_drain_r  <= 1'b0;
      wr_drain_r  <= 1'b0;
    end else begin
      link_down_r <= i_link_down;
      if (down_edge) rd_drain_r <= 1'b1;
      else if (o_rd_count == '0) rd_drain_r <= 1'b0;
      if (down_edge) wr_drain_r <= 1'b1;
      else if (o_wr_count == '0) wr_drain_r <= 1'b0;
    end
  end

  assign o_drain_busy = rd_drain_r || wr_drain_r;

  // ===================== READS =====================
  logic rtab_full;
  // Read beats find their entry through the ID list, so the allocated index is unused.
  // verilator lint_off UNUSEDSIGNAL
  logic [AXI_TAB_W-1:0] rtab_alloc_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic ar_hs;
  logic rreq_rec_valid;
  logic rreq_rec_ready;
  kd_axi_addr_rec_t ar_rec;

  // After link-up, new reads wait until every read answered locally has left.
  // A read counts against the limit until its RLAST has been taken, so the
  // last beats waiting in the R output count too.
  logic [AXI_CNT_W-1:0] rtab_count;
  logic rd_limit;

  assign o_rd_count = rtab_count + AXI_CNT_W'(r_lasts_r);
  assign rd_limit = (o_rd_count == AXI_CNT_W'(AXI_MAX_OUTSTANDING));
  assign o_arready = port_en && !rtab_full && !rd_limit && !rd_drain_r && !(rd_err && !i_link_down)
                     && (rd_err || rreq_rec_ready);
  assign ar_hs = i_arvalid && o_arready;
  assign rreq_rec_valid = ar_hs && !rd_err;
  assign ar_rec = ax_to_rec(i_ar);

  // A line not yet taken at link-down is withdrawn; the transmit queue drops it.
  logic rreq_line_valid;
  assign o_rreq_valid = rreq_line_valid && !i_link_down;

  // verilator lint_off PINCONNECTEMPTY
  // One of the two room outputs is used.
  kd_axi_pack #(
      .REC_WORDS(REC_ADDR_WORDS),
      .SINGLE   (1'b1)
  ) u_rreq_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_link_down),
      .i_rec_valid (rreq_rec_valid),
      .o_rec_ready (rreq_rec_ready),
      .o_room      (),
      .i_rec_data  (ar_rec),
      .i_rec_words (REC_WORDS_W'(REC_ADDR_WORDS)),
      .i_rec_eom   (1'b1),
      .o_line_valid(rreq_line_valid),
      .i_line_ready(i_rreq_ready && !i_link_down),
      .o_line      (o_rreq_line)
  );
  // verilator lint_on PINCONNECTEMPTY

  // R records from the link
  logic [REC_BEAT_WORDS*32-1:0] rresp_window;
  logic [5:0] rresp_count;
  logic [3:0] rresp_take;
  kd_axi_r_rec_t r_rec;
  logic r_fifo_full;
  logic r_fifo_empty;
  logic r_push;
  logic [R_OUT_W-1:0] r_push_data;
  logic [R_OUT_W-1:0] r_pop_data;
  logic link_r_beat;

  logic rresp_line_ready;

  // Responses still in the receive buffer at link-down are read out and dropped.
  assign o_rresp_ready = port_en && (rd_err || rresp_line_ready);

  kd_axi_unpack #(
      .REC_WORDS(REC_BEAT_WORDS)
  ) u_rresp_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (rd_err),
      .i_line_valid(i_rresp_valid && !rd_err),
      .o_line_ready(rresp_line_ready),
      .i_line      (i_rresp_line),
      .o_window    (rresp_window),
      .o_count     (rresp_count),
      .i_take      (rresp_take)
  );

  assign r_rec = rresp_window;
  assign link_r_beat = !rd_err && (rresp_count >= 6'(REC_BEAT_WORDS)) && !r_fifo_full;
  assign rresp_take = link_r_beat ? REC_WORDS_W'(REC_BEAT_WORDS) : '0;

  // SLVERR beats for reads left outstanding at link-down
  // The next entry is loaded with the last beat of the current one, so beats leave one per cycle.
  logic rd_pick_valid;
  logic [AXI_TAB_W-1:0] rd_pick_entry;
  logic rd_gen_active_r;
  logic [AXI_TAB_W-1:0] rd_gen_entry_r;
  logic [AXI_ID_W-1:0] rd_gen_id;
  logic rd_gen_last;
  logic rd_gen_load;
  logic gen_r_beat;
  logic rd_check_busy;

  assign gen_r_beat  = rd_err && rd_gen_active_r && !r_fifo_full;
  assign rd_gen_load = rd_err && (!rd_gen_active_r || (gen_r_beat && rd_gen_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_gen_active_r <= 1'b0;
      rd_gen_entry_r  <= '0;
      rd_err_r        <= 1'b1;
    end else begin
      rd_err_r <= rd_err;
      if (rd_gen_load) begin
        rd_gen_active_r <= rd_pick_valid;
        rd_gen_entry_r  <= rd_pick_entry;
      end
    end
  end

  kd_axi_otab #(
      .NEED_WDONE(1'b0)
  ) u_rtab (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc          (ar_hs),
      .i_alloc_id       (i_ar.id),
      .i_alloc_len      (i_ar.len),
      .o_alloc_entry    (rtab_alloc_entry),
      .o_full           (rtab_full),
      .o_empty          (rtab_empty),
      .o_count          (rtab_count),
      .i_wdone          (1'b0),
      .i_wdone_entry    ('0),
      .i_beat           (link_r_beat || gen_r_beat),
      .i_beat_by_entry  (gen_r_beat),
      .i_beat_id        (r_rec.info.id),
      .i_beat_entry     (rd_gen_entry_r),
      .i_beat_last      (gen_r_beat ? rd_gen_last : r_rec.info.last),
      .i_pick_skip      (rd_gen_active_r),
      .i_pick_skip_entry(rd_gen_entry_r),
      .o_pick_valid     (rd_pick_valid),
      .o_pick_entry     (rd_pick_entry),
      .i_query_entry    (rd_gen_entry_r),
      .o_query_id       (rd_gen_id),
      .o_query_last     (rd_gen_last),
      .i_check_id       (r_rec.info.id),
      .o_check_busy     (rd_check_busy)
  );

  // R output
  assign r_push = link_r_beat || gen_r_beat;
  always_comb begin
    if (gen_r_beat) begin
      r_push_data = {rd_gen_id, {AXI_DATA_W{1'b0}}, AXI_RESP_SLVERR, rd_gen_last};
    end else begin
      r_push_data = {r_rec.info.id, r_rec.data, r_rec.info.resp, r_rec.info.last};
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(R_OUT_W),
      .DEPTH(2)
  ) u_r_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (r_push),
      .i_data (r_push_data),
      .o_full (r_fifo_full),
      .i_pop  (o_rvalid && i_rready),
      .o_data (r_pop_data),
      .o_empty(r_fifo_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_rvalid = !r_fifo_empty && i_rst_n;
  assign {o_rid, o_rdata, o_rresp, o_rlast} = r_pop_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_lasts_r <= '0;
    end else begin
      r_lasts_r <= r_lasts_r + 2'(r_push && r_push_data[0]) - 2'(o_rvalid && i_rready && o_rlast);
    end
  end

  // ===================== WRITES =====================
  logic wtab_full;
  logic [AXI_TAB_W-1:0] wtab_alloc_entry;
  logic aw_hs;
  logic awq_full;
  logic awq_empty;
  logic awq_pop;
  kd_axi_ax_t awq_ax;
  logic [AXI_TAB_W-1:0] awq_entry;

  // Responses waiting in the B output count against the limit.
  logic [AXI_CNT_W-1:0] wtab_count;
  logic wr_limit;

  assign o_wr_count = wtab_count + AXI_CNT_W'(b_waiting);
  assign wr_limit = (o_wr_count == AXI_CNT_W'(AXI_MAX_OUTSTANDING));
  assign o_awready = port_en && !wtab_full && !wr_limit && !awq_full && !wr_drain_r
                     && !(wr_err && !i_link_down);
  assign aw_hs = i_awvalid && o_awready;

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(AW_Q_W),
      .DEPTH(2)
  ) u_aw_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (aw_hs),
      .i_data ({i_aw, wtab_alloc_entry}),
      .o_full (awq_full),
      .i_pop  (awq_pop),
      .o_data ({awq_ax, awq_entry}),
      .o_empty(awq_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // W phase: the AW record opens the message, the beats follow. The first W beat may go with
  // its AW record in one cycle, so single-beat writes are taken at one per cycle.
  logic wph_active_r;
  logic [AXI_TAB_W-1:0] wph_entry_r;
  logic [3:0] wph_beats_r;  // beat records in the current message
  logic wreq_rec_valid;
  logic [5:0] wreq_room;
  logic aw_room;  // room for an AW record alone
  logic w_room;  // room for the W record in hand, with its AW record when the phase starts
  logic [WREQ_WORDS*32-1:0] wreq_rec_data;
  logic [3:0] wreq_rec_words;
  logic wreq_rec_eom;
  logic w_hs;
  logic w_with_aw;
  logic w_msg_full;
  logic [AXI_TAB_W-1:0] w_entry;
  kd_axi_w_rec_t w_rec;

  assign aw_room = (wreq_room >= 6'(REC_ADDR_WORDS));
  assign w_room = wph_active_r ? (wreq_room >= 6'(REC_BEAT_WORDS)) : (wreq_room >= 6'(WREQ_WORDS));
  assign awq_pop = !wph_active_r && !awq_empty && (wr_err || aw_room);
  assign o_wready = port_en && (wph_active_r || !awq_empty) && (wr_err || w_room);
  assign w_hs = i_wvalid && o_wready;
  assign w_with_aw = w_hs && !wph_active_r;
  assign w_msg_full = (wph_beats_r == 4'(MSG_MAX_BEATS - 1));
  assign w_entry = wph_active_r ? wph_entry_r : awq_entry;

  assign w_rec.data = i_wdata;
  assign w_rec.strb = i_wstrb;

  always_comb begin
    wreq_rec_valid = 1'b0;
    wreq_rec_data  = '0;
    wreq_rec_words = REC_WORDS_W'(REC_BEAT_WORDS);
    wreq_rec_eom   = 1'b0;
    if (!wr_err) begin
      if (w_with_aw) begin
        wreq_rec_valid = 1'b1;
        wreq_rec_data  = {w_rec, ax_to_rec(awq_ax)};
        wreq_rec_words = REC_WORDS_W'(WREQ_WORDS);
        wreq_rec_eom   = i_wlast;
      end else if (awq_pop) begin
        wreq_rec_valid = 1'b1;
        wreq_rec_data  = (WREQ_WORDS * 32)'(ax_to_rec(awq_ax));
        wreq_rec_words = REC_WORDS_W'(REC_ADDR_WORDS);
      end else if (w_hs) begin
        wreq_rec_valid = 1'b1;
        wreq_rec_data  = (WREQ_WORDS * 32)'(w_rec);
        wreq_rec_eom   = i_wlast || w_msg_full;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wph_active_r <= 1'b0;
      wph_entry_r  <= '0;
      wph_beats_r  <= '0;
    end else begin
      if (awq_pop) begin
        wph_active_r <= !(w_hs && i_wlast);
        wph_entry_r  <= awq_entry;
        wph_beats_r  <= w_hs ? 4'd1 : 4'd0;
      end else if (w_hs) begin
        wph_beats_r <= (i_wlast || w_msg_full) ? '0 : wph_beats_r + 1'b1;
        if (i_wlast) wph_active_r <= 1'b0;
      end
    end
  end

  logic wreq_line_valid;
  assign o_wreq_valid = wreq_line_valid && !i_link_down;

  // verilator lint_off PINCONNECTEMPTY
  // One of the two room outputs is used.
  kd_axi_pack #(
      .REC_WORDS(WREQ_WORDS)
  ) u_wreq_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_link_down),
      .i_rec_valid (wreq_rec_valid),
      .o_rec_ready (),
      .o_room      (wreq_room),
      .i_rec_data  (wreq_rec_data),
      .i_rec_words (wreq_rec_words),
      .i_rec_eom   (wreq_rec_eom),
      .o_line_valid(wreq_line_valid),
      .i_line_ready(i_wreq_ready && !i_link_down),
      .o_line      (o_wreq_line)
  );
  // verilator lint_on PINCONNECTEMPTY

  // B records from the link
  logic [31:0] wresp_window;
  logic [5:0] wresp_count;
  logic wresp_line_ready;
  kd_axi_b_rec_t b_rec;
  logic b_fifo_full;
  logic b_fifo_empty;
  logic link_b;
  logic gen_b;
  logic [B_OUT_W-1:0] b_push_data;
  logic wr_pick_valid;
  logic [AXI_TAB_W-1:0] wr_pick_entry;
  logic wr_gen_valid_r;
  logic [AXI_TAB_W-1:0] wr_gen_entry_r;
  logic [AXI_ID_W-1:0] wr_gen_id;
  logic wr_gen_last;
  logic wr_gen_load;
  logic wr_check_busy;

  assign o_wresp_ready = port_en && (wr_err || wresp_line_ready);

  kd_axi_unpack #(
      .REC_WORDS(REC_RESP_WORDS),
      .SINGLE   (1'b1)
  ) u_wresp_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (wr_err),
      .i_line_valid(i_wresp_valid && !wr_err),
      .o_line_ready(wresp_line_ready),
      .i_line      (i_wresp_line),
      .o_window    (wresp_window),
      .o_count     (wresp_count),
      .i_take      (link_b ? REC_WORDS_W'(REC_RESP_WORDS) : '0)
  );

  assign b_rec = wresp_window;
  assign link_b = !wr_err && (wresp_count != '0) && !b_fifo_full;

  // SLVERR responses for writes left outstanding at link-down, one per cycle
  assign gen_b = wr_err && wr_gen_valid_r && !b_fifo_full;
  assign wr_gen_load = wr_err && (!wr_gen_valid_r || gen_b);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_gen_valid_r <= 1'b0;
      wr_gen_entry_r <= '0;
      wr_err_r       <= 1'b1;
    end else begin
      wr_err_r <= wr_err;
      if (wr_gen_load) begin
        wr_gen_valid_r <= wr_pick_valid;
        wr_gen_entry_r <= wr_pick_entry;
      end
    end
  end

  kd_axi_otab #(
      .NEED_WDONE(1'b1)
  ) u_wtab (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc          (aw_hs),
      .i_alloc_id       (i_aw.id),
      .i_alloc_len      ('0),
      .o_alloc_entry    (wtab_alloc_entry),
      .o_full           (wtab_full),
      .o_empty          (wtab_empty),
      .o_count          (wtab_count),
      .i_wdone          (w_hs && i_wlast),
      .i_wdone_entry    (w_entry),
      .i_beat           (link_b || gen_b),
      .i_beat_by_entry  (gen_b),
      .i_beat_id        (b_rec.id),
      .i_beat_entry     (wr_gen_entry_r),
      .i_beat_last      (1'b1),
      .i_pick_skip      (wr_gen_valid_r),
      .i_pick_skip_entry(wr_gen_entry_r),
      .o_pick_valid     (wr_pick_valid),
      .o_pick_entry     (wr_pick_entry),
      .i_query_entry    (wr_gen_entry_r),
      .o_query_id       (wr_gen_id),
      .o_query_last     (wr_gen_last),
      .i_check_id       (b_rec.id),
      .o_check_busy     (wr_check_busy)
  );

  assign b_push_data = gen_b ? {wr_gen_id, AXI_RESP_SLVERR} : {b_rec.id, b_rec.resp};

  kd_fifo #(
      .WIDTH(B_OUT_W),
      .DEPTH(2)
  ) u_b_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (link_b || gen_b),
      .i_data (b_push_data),
      .o_full (b_fifo_full),
      .i_pop  (o_bvalid && i_bready),
      .o_data ({o_bid, o_bresp}),
      .o_empty(b_fifo_empty),
      .o_count(b_waiting)
  );

  assign o_bvalid = !b_fifo_empty && i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_r_from_link_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_r_beat |-> rd_check_busy);
  a_b_from_link_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_b |-> wr_check_busy);
  a_w_only_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> wph_active_r || awq_pop);
  a_gen_only_in_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gen_r_beat && link_r_beat));
  a_b_reserved_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_b |-> (b_rec.rsvd == '0));
  a_wr_last_is_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_b |-> wr_gen_last);
  // No ready or valid in reset or in the first cycle after it
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) |-> !o_awready && !o_wready && !o_arready && !o_rresp_ready && !o_wresp_ready);
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) |-> !o_rvalid && !o_bvalid);
  // Valids towards the link layer may stay up in the first cycle of reset, which the link layer spends
  // in reset too, so the reset input does not reach its logic. The flag skips the first edge of a run,
  // before any register has seen reset.
  bit reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) reset_edge_seen <= 1'b1;
  a_no_link_valid_after_reset :
  assert property (@(posedge i_clk) reset_edge_seen && !$past(i_rst_n) |-> !o_wreq_valid && !o_rreq_valid);
  // New requests wait for the drain, and the drain of reads has no gap between entries
  a_drain_holds_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_drain_r |-> !o_arready);
  a_drain_holds_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_drain_r |-> !o_awready);
  a_read_drain_full_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_drain_r && $past(
      rd_drain_r
  ) && !rtab_empty |-> rd_gen_active_r);
  a_up_read_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_down && o_arready |-> !rd_err);
  a_up_write_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_down && o_awready |-> !wr_err);
`endif

endmodule
