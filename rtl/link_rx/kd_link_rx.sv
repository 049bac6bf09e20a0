// Receive link layer: CRC join, LL verdicts, in-order unpacking and class buffers.
module kd_link_rx
  import kd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // The lane layer gates raw beats with the receive enable
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_rx_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_init,
    input logic i_abort,
    input logic i_link_down,

    // raw beats from the lane layer
    input logic                         i_raw_valid,
    input kd_beat_t                     i_raw_beat,
    input logic        [BEAT_IDX_W-1:0] i_raw_idx,
    input kd_fec_e                      i_raw_fec,
    input kd_width_e                    i_raw_width,
    input kd_ll_meta_t                  i_ll_meta2,

    // decoder outputs
    input logic                            i_dec_status_valid,
    input kd_dec_status_t                  i_dec_status,
    input logic                            i_dec_beat_valid,
    input kd_beat_t                        i_dec_beat,
    input logic           [BEAT_IDX_W-1:0] i_dec_beat_idx,
    input logic           [ RX_SLOT_W-1:0] i_dec_beat_slot,
    input logic                            i_dec_beat_last,

    // to the transmitter
    output logic                                    o_peer_ack_valid,
    output logic    [      ACK_W-1:0]               o_peer_ack,
    output logic                                    o_peer_nak,
    output logic                                    o_peer_credit_valid,
    output logic    [            2:0]               o_peer_credit_class,
    output logic    [   CREDIT_W-1:0]               o_peer_credit_count,
    output kd_seq_t                                 o_local_ack,
    output logic                                    o_local_ack_valid,
    output logic                                    o_nak_pending,
    input  logic                                    i_nak_sent,
    output logic    [NUM_CLASSES-1:0][CREDIT_W-1:0] o_freed_count,

    // LL verdicts and final copies
    output logic                          o_vd_valid,
    output logic           [LL_IDX_W-1:0] o_vd_index,
    output logic           [LL_TAG_W-1:0] o_vd_tag,
    output kd_llv_reason_e                o_vd_reason,
    output logic                          o_vd2_valid,
    output logic           [LL_IDX_W-1:0] o_vd2_index,
    output logic           [LL_TAG_W-1:0] o_vd2_tag,
    output kd_llv_reason_e                o_vd2_reason,
    output logic                          o_fc_valid,
    input  logic                          i_fc_ready,
    output logic                          o_fc_hidden,
    output logic           [LL_IDX_W-1:0] o_fc_index,
    output logic           [LL_TAG_W-1:0] o_fc_tag,
    output logic           [LL_LEN_W-1:0] o_fc_len,
    output logic           [    LL_W-1:0] o_fc_data,

    // receive mode switch
    output logic           o_rx_sw_valid,
    output kd_mode_t       o_rx_sw_mode,
    output logic     [7:0] o_rx_sw_flit_num,

    // class line streams to the bridges
    output logic     [NUM_CLASSES-1:0] o_cls_valid,
    input  logic     [NUM_CLASSES-1:0] i_cls_ready,
    output kd_line_t [NUM_CLASSES-1:0] o_cls_line,

    // events
    output logic       o_evt_crc_fail,
    output logic       o_evt_uncorr,
    output logic [4:0] o_evt_corr_symbols,
    output logic       o_evt_ll_poison,

    // no flit held, no verdict or final copy to come
    output logic o_idle,
    // every flit held at the last link-down has left
    output logic o_drained
);

  localparam int unsigned RX_SLOTS = 1 << RX_SLOT_W;

  // RAW CRC
  logic crc_valid;
  logic [31:0] crc_calc;
  logic [31:0] crc_rcvd;
  // verilator lint_off UNUSEDSIGNAL
  // The flit mode comes with the decoder status
  kd_fec_e crc_fec;
  // verilator lint_on UNUSEDSIGNAL

  kd_crc_rx u_crc_rx (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_raw_valid),
      .i_beat    (i_raw_beat),
      .i_beat_idx(i_raw_idx),
      .i_fec     (i_raw_fec),
      .o_valid   (crc_valid),
      .o_crc_calc(crc_calc),
      .o_crc_rcvd(crc_rcvd),
      .o_fec     (crc_fec)
  );

  // CRC CORRECTION TERM
  logic fix_valid;
  logic [31:0] fix_delta;
  logic [RX_SLOT_W-1:0] fix_slot;
  logic fix_next_valid;
  logic [RX_SLOT_W-1:0] fix_next_slot;
  logic fix_idle;

  kd_crc_fix u_crc_fix (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_dec_status_valid),
      .i_status    (i_dec_status),
      .o_valid     (fix_valid),
      .o_delta     (fix_delta),
      .o_slot      (fix_slot),
      .o_next_valid(fix_next_valid),
      .o_next_slot (fix_next_slot),
      .o_idle      (fix_idle)
  );

  // JOIN AND LL VERDICTS
  logic [RX_SLOTS-1:0] slot_known;
  kd_fec_e [RX_SLOTS-1:0] slot_fec;
  logic [RX_SLOTS-1:0][7:0] slot_flit_num;
  // verilator lint_off UNUSEDSIGNAL
  // The in-order decisions keep their own verdict, one cycle sooner than the join's flags
  logic [RX_SLOTS-1:0] slot_done;
  logic [RX_SLOTS-1:0] slot_pass;
  // verilator lint_on UNUSEDSIGNAL
  logic join_idle;
  // verilator lint_off UNUSEDSIGNAL
  // The LL window in the joiner no longer takes sequence retires
  logic seq_retire_valid;
  logic [ACK_W-1:0] seq_retire;
  // verilator lint_on UNUSEDSIGNAL

  kd_ll_join u_join (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init            (i_init),
      .i_link_down       (i_link_down),
      .i_abort           (i_abort),
      .i_raw_valid       (i_raw_valid),
      .i_raw_hdr         (kd_hdr_t'(i_raw_beat[31:0])),
      .i_raw_desc        (kd_ll_desc_t'(i_raw_beat[63:32])),
      .i_raw_idx         (i_raw_idx),
      .i_raw_width       (i_raw_width),
      .i_raw_low         (i_raw_beat[63:0]),
      .i_ll_meta2        (i_ll_meta2),
      .i_crc_valid       (crc_valid),
      .i_crc_calc        (crc_calc),
      .i_crc_rcvd        (crc_rcvd),
      .i_status_valid    (i_dec_status_valid),
      .i_status          (i_dec_status),
      .i_fix_valid       (fix_valid),
      .i_fix_delta       (fix_delta),
      .i_fix_slot        (fix_slot),
      .i_next_valid      (fix_next_valid),
      .i_next_slot       (fix_next_slot),
      .i_beat_valid      (i_dec_beat_valid),
      .i_beat            (i_dec_beat),
      .i_beat_idx        (i_dec_beat_idx),
      .i_beat_slot       (i_dec_beat_slot),
      .o_slot_known      (slot_known),
      .o_slot_fec        (slot_fec),
      .o_slot_flit_num   (slot_flit_num),
      .o_slot_done       (slot_done),
      .o_slot_pass       (slot_pass),
      .o_vd_valid        (o_vd_valid),
      .o_vd_index        (o_vd_index),
      .o_vd_tag          (o_vd_tag),
      .o_vd_reason       (o_vd_reason),
      .o_vd2_valid       (o_vd2_valid),
      .o_vd2_index       (o_vd2_index),
      .o_vd2_tag         (o_vd2_tag),
      .o_vd2_reason      (o_vd2_reason),
      .o_fc_valid        (o_fc_valid),
      .i_fc_ready        (i_fc_ready),
      .o_fc_hidden       (o_fc_hidden),
      .o_fc_index        (o_fc_index),
      .o_fc_tag          (o_fc_tag),
      .o_fc_len          (o_fc_len),
      .o_fc_data         (o_fc_data),
      .o_evt_crc_fail    (o_evt_crc_fail),
      .o_evt_uncorr      (o_evt_uncorr),
      .o_evt_corr_symbols(o_evt_corr_symbols),
      .o_evt_ll_poison   (o_evt_ll_poison),
      .o_idle            (join_idle),
      .o_drained         (o_drained)
  );

  // IN-ORDER FLIT DECISIONS
  logic [RX_SLOTS-1:0] slot_decided;
  logic [RX_SLOTS-1:0] slot_deliver;
  logic [RX_SLOTS-1:0] slot_control;
  logic [RX_SLOTS-1:0] slot_taken_pass;
  logic slot_release;
  logic [RX_SLOT_W-1:0] slot_release_id;
  logic order_idle;

  kd_rx_order u_order (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init             (i_init),
      .i_link_down        (i_link_down),
      .i_abort            (i_abort),
      .i_raw_valid        (i_raw_valid),
      .i_raw_hdr          (kd_hdr_t'(i_raw_beat[31:0])),
      .i_raw_idx          (i_raw_idx),
      .i_crc_valid        (crc_valid),
      .i_crc_calc         (crc_calc),
      .i_crc_rcvd         (crc_rcvd),
      .i_status_valid     (i_dec_status_valid),
      .i_status           (i_dec_status),
      .i_fix_valid        (fix_valid),
      .i_fix_delta        (fix_delta),
      .i_fix_slot         (fix_slot),
      .o_peer_ack_valid   (o_peer_ack_valid),
      .o_peer_ack         (o_peer_ack),
      .o_peer_nak         (o_peer_nak),
      .o_peer_credit_valid(o_peer_credit_valid),
      .o_peer_credit_class(o_peer_credit_class),
      .o_peer_credit_count(o_peer_credit_count),
      .o_local_ack        (o_local_ack),
      .o_local_ack_valid  (o_local_ack_valid),
      .o_nak_pending      (o_nak_pending),
      .i_nak_sent         (i_nak_sent),
      .o_seq_retire_valid (seq_retire_valid),
      .o_seq_retire       (seq_retire),
      .o_slot_decided     (slot_decided),
      .o_slot_deliver     (slot_deliver),
      .o_slot_control     (slot_control),
      .o_slot_pass        (slot_taken_pass),
      .i_slot_release     (slot_release),
      .i_slot_release_id  (slot_release_id),
      .o_idle             (order_idle)
  );

  assign o_idle = join_idle && fix_idle && order_idle;

  // IN-ORDER UNPACK
  kd_line_plan_t [NUM_CLASSES-1:0] plan;
  kd_beat_t [FRAGS_PER_BEAT-1:0] frag_data;

  kd_rx_unpack u_unpack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (i_init),
      .i_beat_valid     (i_dec_beat_valid),
      .i_beat           (i_dec_beat),
      .i_beat_idx       (i_dec_beat_idx),
      .i_beat_slot      (i_dec_beat_slot),
      .i_beat_last      (i_dec_beat_last),
      .i_slot_known     (slot_known),
      .i_slot_fec       (slot_fec),
      .i_slot_flit_num  (slot_flit_num),
      .i_slot_decided   (slot_decided),
      .i_slot_deliver   (slot_deliver),
      .i_slot_control   (slot_control),
      .i_slot_pass      (slot_taken_pass),
      .o_slot_release   (slot_release),
      .o_slot_release_id(slot_release_id),
      .o_rx_sw_valid    (o_rx_sw_valid),
      .o_rx_sw_mode     (o_rx_sw_mode),
      .o_rx_sw_flit_num (o_rx_sw_flit_num),
      .o_plan           (plan),
      .o_frag_data      (frag_data)
  );

  // CLASS BUFFERS
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam kd_class_e CLASS = kd_class_e'(c);

    kd_rx_msgbuf #(
        .DEPTH(32'(class_buf_lines(CLASS)))
    ) u_msgbuf (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_init       (i_init),
        .i_plan       (plan[c]),
        .i_frag_data  (frag_data),
        .o_line_valid (o_cls_valid[c]),
        .i_line_ready (i_cls_ready[c]),
        .o_line       (o_cls_line[c]),
        .o_freed_count(o_freed_count[c])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fc_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fc_valid && !i_fc_ready) |=> o_fc_valid);
  a_peer_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_peer_ack_valid == o_peer_credit_valid);
`endif

endmodule
