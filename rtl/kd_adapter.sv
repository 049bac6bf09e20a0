// Die-to-die adapter top level.
module kd_adapter
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_leader,
    // PHY lanes
    output logic [PHY_LANES-1:0][31:0] o_phy_tx_data,
    input  logic [PHY_LANES-1:0][31:0] i_phy_rx_data,
    // sideband
    output logic                       o_sb_tx_valid,
    output logic [          7:0]       o_sb_tx_data,
    input  logic                       i_sb_rx_valid,
    input  logic [          7:0]       i_sb_rx_data,
    // AXI4 subordinate
    input  logic                       i_s_axi_awvalid,
    output logic                       o_s_axi_awready,
    input  logic [          5:0]       i_s_axi_awid,
    input  logic [         63:0]       i_s_axi_awaddr,
    input  logic [          7:0]       i_s_axi_awlen,
    input  logic [          2:0]       i_s_axi_awsize,
    input  logic [          1:0]       i_s_axi_awburst,
    input  logic                       i_s_axi_awlock,
    input  logic [          3:0]       i_s_axi_awcache,
    input  logic [          2:0]       i_s_axi_awprot,
    input  logic [          3:0]       i_s_axi_awqos,
    input  logic [          3:0]       i_s_axi_awregion,
    input  logic                       i_s_axi_wvalid,
    output logic                       o_s_axi_wready,
    input  logic [        255:0]       i_s_axi_wdata,
    input  logic [         31:0]       i_s_axi_wstrb,
    input  logic                       i_s_axi_wlast,
    output logic                       o_s_axi_bvalid,
    input  logic                       i_s_axi_bready,
    output logic [          5:0]       o_s_axi_bid,
    output logic [          1:0]       o_s_axi_bresp,
    input  logic                       i_s_axi_arvalid,
    output logic                       o_s_axi_arready,
    input  logic [          5:0]       i_s_axi_arid,
    input  logic [         63:0]       i_s_axi_araddr,
    input  logic [          7:0]       i_s_axi_arlen,
    input  logic [          2:0]       i_s_axi_arsize,
    input  logic [          1:0]       i_s_axi_arburst,
    input  logic                       i_s_axi_arlock,
    input  logic [          3:0]       i_s_axi_arcache,
    input  logic [          2:0]       i_s_axi_arprot,
    input  logic [          3:0]       i_s_axi_arqos,
    input  logic [          3:0]       i_s_axi_arregion,
    output logic                       o_s_axi_rvalid,
    input  logic                       i_s_axi_rready,
    output logic [          5:0]       o_s_axi_rid,
    output logic [        255:0]       o_s_axi_rdata,
    output logic [          1:0]       o_s_axi_rresp,
    output logic                       o_s_axi_rlast,
    // AXI4 manager
    output logic                       o_m_axi_awvalid,
    input  logic                       i_m_axi_awready,
    output logic [          5:0]       o_m_axi_awid,
    output logic [         63:0]       o_m_axi_awaddr,
    output logic [          7:0]       o_m_axi_awlen,
    output logic [          2:0]       o_m_axi_awsize,
    output logic [          1:0]       o_m_axi_awburst,
    output logic                       o_m_axi_awlock,
    output logic [          3:0]       o_m_axi_awcache,
    output logic [          2:0]       o_m_axi_awprot,
    output logic [          3:0]       o_m_axi_awqos,
    output logic [          3:0]       o_m_axi_awregion,
    output logic                       o_m_axi_wvalid,
    input  logic                       i_m_axi_wready,
    output logic [        255:0]       o_m_axi_wdata,
    output logic [         31:0]       o_m_axi_wstrb,
    output logic                       o_m_axi_wlast,
    input  logic                       i_m_axi_bvalid,
    output logic                       o_m_axi_bready,
    input  logic [          5:0]       i_m_axi_bid,
    input  logic [          1:0]       i_m_axi_bresp,
    output logic                       o_m_axi_arvalid,
    input  logic                       i_m_axi_arready,
    output logic [          5:0]       o_m_axi_arid,
    output logic [         63:0]       o_m_axi_araddr,
    output logic [          7:0]       o_m_axi_arlen,
    output logic [          2:0]       o_m_axi_arsize,
    output logic [          1:0]       o_m_axi_arburst,
    output logic                       o_m_axi_arlock,
    output logic [          3:0]       o_m_axi_arcache,
    output logic [          2:0]       o_m_axi_arprot,
    output logic [          3:0]       o_m_axi_arqos,
    output logic [          3:0]       o_m_axi_arregion,
    input  logic                       i_m_axi_rvalid,
    output logic                       o_m_axi_rready,
    input  logic [          5:0]       i_m_axi_rid,
    input  logic [        255:0]       i_m_axi_rdata,
    input  logic [          1:0]       i_m_axi_rresp,
    input  logic                       i_m_axi_rlast,
    // AXI4-Stream in and out
    input  logic                       i_s_axis_tvalid,
    output logic                       o_s_axis_tready,
    input  logic [        511:0]       i_s_axis_tdata,
    input  logic [         63:0]       i_s_axis_tkeep,
    input  logic                       i_s_axis_tlast,
    input  logic [          1:0]       i_s_axis_tdest,
    output logic                       o_m_axis_tvalid,
    input  logic                       i_m_axis_tready,
    output logic [        511:0]       o_m_axis_tdata,
    output logic [         63:0]       o_m_axis_tkeep,
    output logic                       o_m_axis_tlast,
    output logic [          1:0]       o_m_axis_tdest,
    output logic                       o_m_axis_tuser,
    // LL in, out and verdicts
    input  logic                       i_ll_valid,
    output logic                       o_ll_ready,
    input  logic [     LL_W-1:0]       i_ll_data,
    input  logic [ LL_TAG_W-1:0]       i_ll_tag,
    input  logic [ LL_LEN_W-1:0]       i_ll_len,
    output logic                       o_llo_valid,
    output logic [ LL_OUT_W-1:0]       o_llo_data,
    output logic                       o_llo_last,
    output logic                       o_llo_final,
    output logic [ LL_TAG_W-1:0]       o_llo_tag,
    output logic [ LL_LEN_W-1:0]       o_llo_len,
    output logic [ LL_IDX_W-1:0]       o_llo_index,
    output logic                       o_llv_valid,
    output logic [ LL_IDX_W-1:0]       o_llv_index,
    output logic [ LL_TAG_W-1:0]       o_llv_tag,
    output logic                       o_llv_commit,
    output logic [          1:0]       o_llv_reason,
    output logic                       o_llv2_valid,
    output logic [ LL_IDX_W-1:0]       o_llv2_index,
    output logic [ LL_TAG_W-1:0]       o_llv2_tag,
    output logic                       o_llv2_commit,
    output logic [          1:0]       o_llv2_reason,
    // APB4
    input  logic                       i_apb_psel,
    input  logic                       i_apb_penable,
    input  logic                       i_apb_pwrite,
    input  logic [         11:0]       i_apb_paddr,
    input  logic [         31:0]       i_apb_pwdata,
    input  logic [          3:0]       i_apb_pstrb,
    input  logic [          2:0]       i_apb_pprot,
    output logic                       o_apb_pready,
    output logic [         31:0]       o_apb_prdata,
    output logic                       o_apb_pslverr,
    // status
    output logic                       o_irq,
    output logic                       o_link_up,
    output logic                       o_tx_flit_start
);

  // Cycles from beat in to beat out of kd_tx_fec
  localparam int unsigned TX_FEC_LATENCY = 1;

  // LINK CONTROL
  logic tx_en;
  logic rx_en;
  logic init;
  logic abort;
  logic link_down;
  logic axi_drain_busy;
  logic rx_drained;
  logic rs_dec_idle;
  logic link_rx_idle;
  logic link_rx_drained;
  kd_mode_t mode;
  logic sw_req;
  kd_mode_t sw_mode;
  logic sw_done;
  kd_mode_t tx_mode;
  logic retrain_req;

  // REGISTER FIELDS
  logic link_en;
  logic retrain_cmd;
  kd_mode_t mode_req;
  logic mode_req_wr;
  logic mode_agreed_wr;
  kd_mode_t mode_agreed;
  logic [31:0] wrr_weights;
  logic [15:0] replay_timeout;
  logic [7:0] replay_limit;
  logic [15:0] repair_thresh;

  // CLASS LINE STREAMS
  logic [NUM_CLASSES-1:0] tx_cls_valid;
  logic [NUM_CLASSES-1:0] tx_cls_ready;
  kd_line_t [NUM_CLASSES-1:0] tx_cls_line;
  logic [NUM_CLASSES-1:0] rx_cls_valid;
  logic [NUM_CLASSES-1:0] rx_cls_ready;
  kd_line_t [NUM_CLASSES-1:0] rx_cls_line;

  // LL HOLDING REGISTER
  logic ll_tx_valid;
  logic [LL_W-1:0] ll_tx_data;
  logic [LL_TAG_W-1:0] ll_tx_tag;
  logic [LL_LEN_W-1:0] ll_tx_len;
  logic ll_take;
  logic ll_block;
  kd_ll_meta_t ll_meta;
  kd_ll_meta_t ll_meta2;
  logic vd2_valid;
  logic [LL_IDX_W-1:0] vd2_index;
  logic [LL_TAG_W-1:0] vd2_tag;
  kd_llv_reason_e vd2_reason;

  // PEER HEADER FIELDS
  logic peer_ack_valid;
  logic [ACK_W-1:0] peer_ack;
  logic peer_nak;
  logic peer_credit_valid;
  logic [2:0] peer_credit_class;
  logic [CREDIT_W-1:0] peer_credit_count;
  kd_seq_t local_ack;
  logic local_ack_valid;
  logic nak_pending;
  logic nak_sent;
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] freed_count;

  // TRANSMIT BEATS
  logic pack_valid;
  kd_beat_t pack_beat;
  logic [BEAT_IDX_W-1:0] pack_idx;
  kd_fec_e pack_fec;
  kd_width_e pack_width;
  logic fec_valid;
  kd_beat_t fec_beat;
  logic [BEAT_IDX_W-1:0] fec_idx;
  // verilator lint_off UNUSEDSIGNAL
  kd_fec_e fec_mode;  // the lane layer needs only the width
  // verilator lint_on UNUSEDSIGNAL
  kd_width_e [TX_FEC_LATENCY:0] width_pipe;

  // RECEIVE BEATS
  logic raw_valid;
  kd_beat_t raw_beat;
  logic [BEAT_IDX_W-1:0] raw_idx;
  kd_fec_e raw_fec;
  kd_width_e raw_width;
  logic [7:0] raw_flit_num;
  logic raw_tap_ahead;
  logic dec_status_valid;
  kd_dec_status_t dec_status;
  logic dec_beat_valid;
  kd_beat_t dec_beat;
  logic [BEAT_IDX_W-1:0] dec_beat_idx;
  logic [RX_SLOT_W-1:0] dec_beat_slot;
  logic dec_beat_last;
  logic rx_sw_valid;
  kd_mode_t rx_sw_mode;
  logic [7:0] rx_sw_flit_num;

  // LL VERDICTS AND FINAL COPIES
  logic vd_valid;
  logic [LL_IDX_W-1:0] vd_index;
  logic [LL_TAG_W-1:0] vd_tag;
  kd_llv_reason_e vd_reason;
  logic fc_valid;
  logic fc_ready;
  logic fc_hidden;
  logic [LL_IDX_W-1:0] fc_index;
  logic [LL_TAG_W-1:0] fc_tag;
  logic [LL_LEN_W-1:0] fc_len;
  logic [LL_W-1:0] fc_data;

  // LANE AND TRAINING
  kd_txc_e txc;
  kd_tx_map_t tx_map;
  logic train_clear;
  logic deskew_start;
  logic deskew_done;
  kd_lane_mask_t lane_lock;
  kd_lane_mask_t lane_good;
  logic lane_reversed;
  logic align_en;
  kd_mode_t rx_mode_init;
  kd_rx_sel_t rx_sel_set;
  logic rx_sel_load;
  logic rx_sel_flit;
  logic sel_applied;
  kd_rx_sel_t rx_sel;
  logic [PHY_LANE_W-1:0] mirror_a;
  logic [PHY_LANE_W-1:0] mirror_b;
  logic mirror_match;
  logic aligned;
  logic align_lost;
  kd_mode_t rx_mode;
  logic [PHY_LANES-1:0][SYM_CNT_W-1:0] lane_syms;

  // STATUS AND EVENTS
  kd_link_state_e link_state;
  logic sw_busy;
  kd_lane_mask_t lane_bad;
  logic reversed;
  logic [1:0] spare_valid;
  logic [1:0][LOG_LANE_W-1:0] spare_lane;
  logic evt_link_up;
  logic evt_link_down;
  logic evt_retrain;
  logic evt_sw_done;
  logic evt_repair;
  logic evt_replay;
  logic evt_bad_ack;
  logic evt_crc_fail;
  logic evt_uncorr;
  logic [4:0] evt_corr_symbols;
  logic evt_ll_poison;
  logic evt_ll_poison2;
  // verilator lint_off UNUSEDSIGNAL
  logic link_rx_poison;  // counted at the verdict port instead, which also sees the aborted copies
  // verilator lint_on UNUSEDSIGNAL
  logic evt_stream_drop;
  logic evt_ll_flush;
  logic evt_ll_drop;  // a held window message dropped at a link-down

  // REGISTERS
  kd_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_apb_psel),
      .i_penable         (i_apb_penable),
      .i_pwrite          (i_apb_pwrite),
      .i_paddr           (i_apb_paddr),
      .i_pwdata          (i_apb_pwdata),
      .i_pstrb           (i_apb_pstrb),
      .i_pprot           (i_apb_pprot),
      .o_pready          (o_apb_pready),
      .o_prdata          (o_apb_prdata),
      .o_pslverr         (o_apb_pslverr),
      .o_link_en         (link_en),
      .o_retrain         (retrain_cmd),
      .o_mode_req        (mode_req),
      .o_mode_req_wr     (mode_req_wr),
      .i_mode_agreed_wr  (mode_agreed_wr),
      .i_mode_agreed     (mode_agreed),
      .o_wrr_weights     (wrr_weights),
      .o_replay_timeout  (replay_timeout),
      .o_replay_limit    (replay_limit),
      .o_repair_thresh   (repair_thresh),
      .i_link_state      (link_state),
      .i_link_up         (o_link_up),
      .i_sw_busy         (sw_busy),
      .i_tx_mode         (tx_mode),
      .i_rx_mode         (rx_mode),
      .i_leader          (i_leader),
      .i_lane_bad        (lane_bad),
      .i_reversed        (reversed),
      .i_spare_valid     (spare_valid),
      .i_spare_lane      (spare_lane),
      .i_evt_link_up     (evt_link_up),
      .i_evt_link_down   (evt_link_down),
      .i_evt_uncorr      (evt_uncorr),
      .i_evt_crc_fail    (evt_crc_fail),
      .i_evt_replay      (evt_replay),
      .i_evt_retrain     (evt_retrain),
      .i_evt_ll_poison   (evt_ll_poison),
      .i_evt_ll_poison2  (evt_ll_poison2),
      .i_evt_sw_done     (evt_sw_done),
      .i_evt_repair      (evt_repair),
      .i_evt_bad_ack     (evt_bad_ack),
      .i_evt_stream_drop (evt_stream_drop),
      .i_evt_ll_flush    (evt_ll_flush),
      .i_evt_ll_drop     (evt_ll_drop),
      .i_evt_corr_symbols(evt_corr_symbols),
      .i_lane_syms       (lane_syms),
      .o_irq             (o_irq)
  );

  // TRAINING AND LINK CONTROL
  kd_train u_train (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_leader        (i_leader),
      .o_sb_tx_valid   (o_sb_tx_valid),
      .o_sb_tx_data    (o_sb_tx_data),
      .i_sb_rx_valid   (i_sb_rx_valid),
      .i_sb_rx_data    (i_sb_rx_data),
      .i_link_en       (link_en),
      .i_retrain_cmd   (retrain_cmd),
      .i_mode_req      (mode_req),
      .i_mode_req_wr   (mode_req_wr),
      .i_repair_thresh (repair_thresh),
      .i_drain_busy    (axi_drain_busy),
      .o_tx_en         (tx_en),
      .o_rx_en         (rx_en),
      .o_init          (init),
      .o_abort         (abort),
      .o_link_down     (link_down),
      .o_mode          (mode),
      .o_sw_req        (sw_req),
      .o_sw_mode       (sw_mode),
      .i_sw_done       (sw_done),
      .i_retrain_req   (retrain_req),
      .o_txc           (txc),
      .o_tx_map        (tx_map),
      .o_train_clear   (train_clear),
      .o_deskew_start  (deskew_start),
      .i_deskew_done   (deskew_done),
      .i_lock          (lane_lock),
      .i_lane_good     (lane_good),
      .i_reversed      (lane_reversed),
      .o_align_en      (align_en),
      .o_rx_mode_init  (rx_mode_init),
      .o_rx_sel        (rx_sel_set),
      .o_rx_sel_load   (rx_sel_load),
      .o_rx_sel_flit   (rx_sel_flit),
      .i_sel_applied   (sel_applied),
      .i_rx_sel        (rx_sel),
      .o_mirror_a      (mirror_a),
      .o_mirror_b      (mirror_b),
      .i_mirror_match  (mirror_match),
      .i_aligned       (aligned),
      .i_align_lost    (align_lost),
      .i_rx_mode       (rx_mode),
      .i_lane_syms     (lane_syms),
      .o_link_state    (link_state),
      .o_link_up       (o_link_up),
      .o_sw_busy       (sw_busy),
      .o_mode_agreed_wr(mode_agreed_wr),
      .o_mode_agreed   (mode_agreed),
      .o_lane_bad      (lane_bad),
      .o_reversed      (reversed),
      .o_spare_valid   (spare_valid),
      .o_spare_lane    (spare_lane),
      .o_evt_link_up   (evt_link_up),
      .o_evt_link_down (evt_link_down),
      .o_evt_retrain   (evt_retrain),
      .o_evt_sw_done   (evt_sw_done),
      .o_evt_repair    (evt_repair)
  );

  // AXI BRIDGE
  kd_axi_bridge u_axi_bridge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_down     (link_down),
      .o_drain_busy    (axi_drain_busy),
      .i_s_axi_awvalid (i_s_axi_awvalid),
      .o_s_axi_awready (o_s_axi_awready),
      .i_s_axi_awid    (i_s_axi_awid),
      .i_s_axi_awaddr  (i_s_axi_awaddr),
      .i_s_axi_awlen   (i_s_axi_awlen),
      .i_s_axi_awsize  (i_s_axi_awsize),
      .i_s_axi_awburst (i_s_axi_awburst),
      .i_s_axi_awlock  (i_s_axi_awlock),
      .i_s_axi_awcache (i_s_axi_awcache),
      .i_s_axi_awprot  (i_s_axi_awprot),
      .i_s_axi_awqos   (i_s_axi_awqos),
      .i_s_axi_awregion(i_s_axi_awregion),
      .i_s_axi_wvalid  (i_s_axi_wvalid),
      .o_s_axi_wready  (o_s_axi_wready),
      .i_s_axi_wdata   (i_s_axi_wdata),
      .i_s_axi_wstrb   (i_s_axi_wstrb),
      .i_s_axi_wlast   (i_s_axi_wlast),
      .o_s_axi_bvalid  (o_s_axi_bvalid),
      .i_s_axi_bready  (i_s_axi_bready),
      .o_s_axi_bid     (o_s_axi_bid),
      .o_s_axi_bresp   (o_s_axi_bresp),
      .i_s_axi_arvalid (i_s_axi_arvalid),
      .o_s_axi_arready (o_s_axi_arready),
      .i_s_axi_arid    (i_s_axi_arid),
      .i_s_axi_araddr  (i_s_axi_araddr),
      .i_s_axi_arlen   (i_s_axi_arlen),
      .i_s_axi_arsize  (i_s_axi_arsize),
      .i_s_axi_arburst (i_s_axi_arburst),
      .i_s_axi_arlock  (i_s_axi_arlock),
      .i_s_axi_arcache (i_s_axi_arcache),
      .i_s_axi_arprot  (i_s_axi_arprot),
      .i_s_axi_arqos   (i_s_axi_arqos),
      .i_s_axi_arregion(i_s_axi_arregion),
      .o_s_axi_rvalid  (o_s_axi_rvalid),
      .i_s_axi_rready  (i_s_axi_rready),
      .o_s_axi_rid     (o_s_axi_rid),
      .o_s_axi_rdata   (o_s_axi_rdata),
      .o_s_axi_rresp   (o_s_axi_rresp),
      .o_s_axi_rlast   (o_s_axi_rlast),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_awid    (o_m_axi_awid),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_awlen   (o_m_axi_awlen),
      .o_m_axi_awsize  (o_m_axi_awsize),
      .o_m_axi_awburst (o_m_axi_awburst),
      .o_m_axi_awlock  (o_m_axi_awlock),
      .o_m_axi_awcache (o_m_axi_awcache),
      .o_m_axi_awprot  (o_m_axi_awprot),
      .o_m_axi_awqos   (o_m_axi_awqos),
      .o_m_axi_awregion(o_m_axi_awregion),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wstrb   (o_m_axi_wstrb),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp),
      .o_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .o_m_axi_arid    (o_m_axi_arid),
      .o_m_axi_araddr  (o_m_axi_araddr),
      .o_m_axi_arlen   (o_m_axi_arlen),
      .o_m_axi_arsize  (o_m_axi_arsize),
      .o_m_axi_arburst (o_m_axi_arburst),
      .o_m_axi_arlock  (o_m_axi_arlock),
      .o_m_axi_arcache (o_m_axi_arcache),
      .o_m_axi_arprot  (o_m_axi_arprot),
      .o_m_axi_arqos   (o_m_axi_arqos),
      .o_m_axi_arregion(o_m_axi_arregion),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .o_m_axi_rready  (o_m_axi_rready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast),
      .o_tx_valid      (tx_cls_valid[3:0]),
      .i_tx_ready      (tx_cls_ready[3:0]),
      .o_tx_line       (tx_cls_line[3:0]),
      .i_rx_valid      (rx_cls_valid[3:0]),
      .o_rx_ready      (rx_cls_ready[3:0]),
      .i_rx_line       (rx_cls_line[3:0])
  );

  // STREAM CHANNELS
  kd_stream u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_down    (link_down),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .o_s_axis_tready(o_s_axis_tready),
      .i_s_axis_tdata (i_s_axis_tdata),
      .i_s_axis_tkeep (i_s_axis_tkeep),
      .i_s_axis_tlast (i_s_axis_tlast),
      .i_s_axis_tdest (i_s_axis_tdest),
      .o_m_axis_tvalid(o_m_axis_tvalid),
      .i_m_axis_tready(i_m_axis_tready),
      .o_m_axis_tdata (o_m_axis_tdata),
      .o_m_axis_tkeep (o_m_axis_tkeep),
      .o_m_axis_tlast (o_m_axis_tlast),
      .o_m_axis_tdest (o_m_axis_tdest),
      .o_m_axis_tuser (o_m_axis_tuser),
      .o_tx_valid     (tx_cls_valid[7:4]),
      .i_tx_ready     (tx_cls_ready[7:4]),
      .o_tx_line      (tx_cls_line[7:4]),
      .i_rx_valid     (rx_cls_valid[7:4]),
      .o_rx_ready     (rx_cls_ready[7:4]),
      .i_rx_line      (rx_cls_line[7:4]),
      .o_evt_drop     (evt_stream_drop)
  );

  // LL PORT
  // No verdict can follow for a flit of the last link-down once the receive link layer has
  // retired it, or once the decoder and the receive link layer hold no flit at all
  assign rx_drained = link_rx_drained || (rs_dec_idle && link_rx_idle);

  kd_ll_port u_ll_port (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_down  (link_down),
      .i_abort      (abort),
      .i_rx_en      (rx_en),
      .i_rx_drained (rx_drained),
      .i_ll_valid   (i_ll_valid),
      .o_ll_ready   (o_ll_ready),
      .i_ll_data    (i_ll_data),
      .i_ll_tag     (i_ll_tag),
      .i_ll_len     (i_ll_len),
      .o_tx_valid   (ll_tx_valid),
      .o_tx_data    (ll_tx_data),
      .o_tx_tag     (ll_tx_tag),
      .o_tx_len     (ll_tx_len),
      .i_tx_take    (ll_take),
      .i_tx_block   (ll_block),
      .i_raw_valid  (raw_valid),
      .i_raw_beat   (raw_beat),
      .i_raw_idx    (raw_idx),
      .i_raw_width  (raw_width),
      .i_tap_ahead  (raw_tap_ahead),
      .o_ll_meta    (ll_meta),
      .o_ll_meta2   (ll_meta2),
      .i_vd_valid   (vd_valid),
      .i_vd_index   (vd_index),
      .i_vd_tag     (vd_tag),
      .i_vd_reason  (vd_reason),
      .i_vd2_valid  (vd2_valid),
      .i_vd2_index  (vd2_index),
      .i_vd2_tag    (vd2_tag),
      .i_vd2_reason (vd2_reason),
      .i_fc_valid   (fc_valid),
      .o_fc_ready   (fc_ready),
      .i_fc_hidden  (fc_hidden),
      .i_fc_index   (fc_index),
      .i_fc_tag     (fc_tag),
      .i_fc_len     (fc_len),
      .i_fc_data    (fc_data),
      .o_llo_valid  (o_llo_valid),
      .o_llo_data   (o_llo_data),
      .o_llo_last   (o_llo_last),
      .o_llo_final  (o_llo_final),
      .o_llo_tag    (o_llo_tag),
      .o_llo_len    (o_llo_len),
      .o_llo_index  (o_llo_index),
      .o_llv_valid  (o_llv_valid),
      .o_llv_index  (o_llv_index),
      .o_llv_tag    (o_llv_tag),
      .o_llv_commit (o_llv_commit),
      .o_llv_reason (o_llv_reason),
      .o_llv2_valid (o_llv2_valid),
      .o_llv2_index (o_llv2_index),
      .o_llv2_tag   (o_llv2_tag),
      .o_llv2_commit(o_llv2_commit),
      .o_llv2_reason(o_llv2_reason),
      .o_evt_flush  (evt_ll_flush)
  );

  // LINK TRANSMIT
  kd_link_tx u_link_tx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tx_en            (tx_en),
      .i_init             (init),
      .i_abort            (abort),
      .i_link_down        (link_down),
      .i_mode             (mode),
      .i_sw_req           (sw_req),
      .i_sw_mode          (sw_mode),
      .o_sw_done          (sw_done),
      .o_tx_mode          (tx_mode),
      .o_retrain_req      (retrain_req),
      .i_wrr_weights      (wrr_weights),
      .i_replay_timeout   (replay_timeout),
      .i_replay_limit     (replay_limit),
      .o_evt_replay       (evt_replay),
      .o_evt_bad_ack      (evt_bad_ack),
      .i_cls_valid        (tx_cls_valid),
      .o_cls_ready        (tx_cls_ready),
      .i_cls_line         (tx_cls_line),
      .i_ll_valid         (ll_tx_valid),
      .i_ll_data          (ll_tx_data),
      .i_ll_tag           (ll_tx_tag),
      .i_ll_len           (ll_tx_len),
      .o_ll_take          (ll_take),
      .o_ll_block         (ll_block),
      .o_ll_drop          (evt_ll_drop),
      .i_peer_ack_valid   (peer_ack_valid),
      .i_peer_ack         (peer_ack),
      .i_peer_nak         (peer_nak),
      .i_peer_credit_valid(peer_credit_valid),
      .i_peer_credit_class(peer_credit_class),
      .i_peer_credit_count(peer_credit_count),
      .i_local_ack        (local_ack),
      .i_local_ack_valid  (local_ack_valid),
      .i_nak_pending      (nak_pending),
      .o_nak_sent         (nak_sent),
      .i_freed_count      (freed_count),
      .o_beat_valid       (pack_valid),
      .o_beat             (pack_beat),
      .o_beat_idx         (pack_idx),
      .o_fec              (pack_fec),
      .o_width            (pack_width)
  );

  // CRC AND PARITY
  kd_tx_fec u_tx_fec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(pack_valid),
      .i_beat      (pack_beat),
      .i_beat_idx  (pack_idx),
      .i_fec       (pack_fec),
      .o_beat_valid(fec_valid),
      .o_beat      (fec_beat),
      .o_beat_idx  (fec_idx),
      .o_fec       (fec_mode)
  );

  // Every poison verdict at the LL verdict port is counted, whichever unit gave it
  assign evt_ll_poison  = o_llv_valid && !o_llv_commit;
  assign evt_ll_poison2 = o_llv2_valid && !o_llv2_commit;

  // The width rides beside the encoder with the same delay
  assign width_pipe[0]  = pack_width;

  always_ff @(posedge i_clk) begin
    for (int d = 1; d <= TX_FEC_LATENCY; d++) width_pipe[d] <= width_pipe[d-1];
  end

  // LANES
  kd_lane u_lane (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tx_valid         (fec_valid),
      .i_tx_beat          (fec_beat),
      .i_tx_idx           (fec_idx),
      .i_tx_width         (width_pipe[TX_FEC_LATENCY]),
      .o_phy_tx_data      (o_phy_tx_data),
      .o_tx_flit_start    (o_tx_flit_start),
      .i_phy_rx_data      (i_phy_rx_data),
      .o_rx_valid         (raw_valid),
      .o_rx_beat          (raw_beat),
      .o_rx_idx           (raw_idx),
      .o_rx_fec           (raw_fec),
      .o_rx_width         (raw_width),
      .o_rx_flit_num      (raw_flit_num),
      .o_rx_tap_ahead     (raw_tap_ahead),
      .i_rx_sw_valid      (rx_sw_valid),
      .i_rx_sw_mode       (rx_sw_mode),
      .i_rx_sw_flit_num   (rx_sw_flit_num),
      .i_dec_valid        (dec_status_valid),
      .i_dec_uncorrectable(dec_status.uncorrectable),
      .i_dec_errs         (dec_status.errs),
      .i_dec_flit_num     (dec_status.flit_num[FLIT_HIST_W-1:0]),
      .i_crc_fail         (evt_crc_fail),
      .o_lane_syms        (lane_syms),
      .i_txc              (txc),
      .i_tx_map           (tx_map),
      .i_train_clear      (train_clear),
      .i_deskew_start     (deskew_start),
      .o_deskew_done      (deskew_done),
      .o_lock             (lane_lock),
      .o_lane_good        (lane_good),
      .o_reversed         (lane_reversed),
      .i_align_en         (align_en),
      .i_rx_mode_init     (rx_mode_init),
      .i_rx_sel           (rx_sel_set),
      .i_rx_sel_load      (rx_sel_load),
      .i_rx_sel_flit      (rx_sel_flit),
      .o_sel_applied      (sel_applied),
      .o_rx_sel           (rx_sel),
      .i_mirror_a         (mirror_a),
      .i_mirror_b         (mirror_b),
      .o_mirror_match     (mirror_match),
      .o_aligned          (aligned),
      .o_align_lost       (align_lost),
      .o_rx_mode          (rx_mode)
  );

  // DECODER
  kd_rs_dec u_rs_dec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (abort),
      .i_beat_valid  (raw_valid),
      .i_beat        (raw_beat),
      .i_beat_idx    (raw_idx),
      .i_fec         (raw_fec),
      .i_width       (raw_width),
      .i_flit_num    (raw_flit_num),
      .i_ll_meta     (ll_meta),
      .o_status_valid(dec_status_valid),
      .o_status      (dec_status),
      .o_beat_valid  (dec_beat_valid),
      .o_beat        (dec_beat),
      .o_beat_idx    (dec_beat_idx),
      .o_beat_slot   (dec_beat_slot),
      .o_beat_last   (dec_beat_last),
      .o_idle        (rs_dec_idle)
  );

  // LINK RECEIVE
  kd_link_rx u_link_rx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rx_en            (rx_en),
      .i_init             (init),
      .i_abort            (abort),
      .i_link_down        (link_down),
      .i_raw_valid        (raw_valid),
      .i_raw_beat         (raw_beat),
      .i_raw_idx          (raw_idx),
      .i_raw_fec          (raw_fec),
      .i_raw_width        (raw_width),
      .i_ll_meta2         (ll_meta2),
      .i_dec_status_valid (dec_status_valid),
      .i_dec_status       (dec_status),
      .i_dec_beat_valid   (dec_beat_valid),
      .i_dec_beat         (dec_beat),
      .i_dec_beat_idx     (dec_beat_idx),
      .i_dec_beat_slot    (dec_beat_slot),
      .i_dec_beat_last    (dec_beat_last),
      .o_peer_ack_valid   (peer_ack_valid),
      .o_peer_ack         (peer_ack),
      .o_peer_nak         (peer_nak),
      .o_peer_credit_valid(peer_credit_valid),
      .o_peer_credit_class(peer_credit_class),
      .o_peer_credit_count(peer_credit_count),
      .o_local_ack        (local_ack),
      .o_local_ack_valid  (local_ack_valid),
      .o_nak_pending      (nak_pending),
      .i_nak_sent         (nak_sent),
      .o_freed_count      (freed_count),
      .o_vd_valid         (vd_valid),
      .o_vd_index         (vd_index),
      .o_vd_tag           (vd_tag),
      .o_vd_reason        (vd_reason),
      .o_vd2_valid        (vd2_valid),
      .o_vd2_index        (vd2_index),
      .o_vd2_tag          (vd2_tag),
      .o_vd2_reason       (vd2_reason),
      .o_fc_valid         (fc_valid),
      .i_fc_ready         (fc_ready),
      .o_fc_hidden        (fc_hidden),
      .o_fc_index         (fc_index),
      .o_fc_tag           (fc_tag),
      .o_fc_len           (fc_len),
      .o_fc_data          (fc_data),
      .o_rx_sw_valid      (rx_sw_valid),
      .o_rx_sw_mode       (rx_sw_mode),
      .o_rx_sw_flit_num   (rx_sw_flit_num),
      .o_cls_valid        (rx_cls_valid),
      .i_cls_ready        (rx_cls_ready),
      .o_cls_line         (rx_cls_line),
      .o_evt_crc_fail     (evt_crc_fail),
      .o_evt_uncorr       (evt_uncorr),
      .o_evt_corr_symbols (evt_corr_symbols),
      .o_evt_ll_poison    (link_rx_poison),
      .o_idle             (link_rx_idle),
      .o_drained          (link_rx_drained)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tx_needs_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_en |-> rx_en);
  a_link_down_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_down |-> !tx_en);
  a_up_flows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_up |-> tx_en && !link_down);
  a_reset_quiet :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_apb_pready && !o_link_up);
  // A link-up must find the receive path empty, because the refusal of old flits in kd_ll_join and
  // kd_rx_order does not cover a flit decided at the link-up. The bring-up time guarantees it.
  a_init_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init |-> link_rx_drained);
  a_init_rx_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init |-> rs_dec_idle && link_rx_idle);
`endif

endmodule
