// Transmit link layer: class queues, flit packer and replay controller.
module kd_link_tx
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_tx_en,
    input  logic     i_init,
    input  logic     i_abort,
    input  logic     i_link_down,
    input  kd_mode_t i_mode,
    input  logic     i_sw_req,
    input  kd_mode_t i_sw_mode,
    output logic     o_sw_done,
    output kd_mode_t o_tx_mode,
    output logic     o_retrain_req,

    input  logic [31:0] i_wrr_weights,
    input  logic [15:0] i_replay_timeout,
    input  logic [ 7:0] i_replay_limit,
    output logic        o_evt_replay,
    output logic        o_evt_bad_ack,

    // class line streams
    input  logic     [NUM_CLASSES-1:0] i_cls_valid,
    output logic     [NUM_CLASSES-1:0] o_cls_ready,
    input  kd_line_t [NUM_CLASSES-1:0] i_cls_line,

    // LL holding register
    input  logic                i_ll_valid,
    input  logic [    LL_W-1:0] i_ll_data,
    input  logic [LL_TAG_W-1:0] i_ll_tag,
    input  logic [LL_LEN_W-1:0] i_ll_len,
    output logic                o_ll_take,
    output logic                o_ll_block,
    output logic                o_ll_drop,

    // from the receive side
    input  logic                                    i_peer_ack_valid,
    input  logic    [      ACK_W-1:0]               i_peer_ack,
    input  logic                                    i_peer_nak,
    input  logic                                    i_peer_credit_valid,
    input  logic    [            2:0]               i_peer_credit_class,
    input  logic    [   CREDIT_W-1:0]               i_peer_credit_count,
    // verilator lint_off UNUSEDSIGNAL
    // The header carries only the low bits of the ack.
    input  kd_seq_t                                 i_local_ack,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    i_local_ack_valid,
    input  logic                                    i_nak_pending,
    output logic                                    o_nak_sent,
    input  logic    [NUM_CLASSES-1:0][CREDIT_W-1:0] i_freed_count,

    // to the encoder
    output logic                       o_beat_valid,
    output kd_beat_t                   o_beat,
    output logic      [BEAT_IDX_W-1:0] o_beat_idx,
    output kd_fec_e                    o_fec,
    output kd_width_e                  o_width
);

  // CLASS QUEUES
  kd_txq_t      [NUM_CLASSES-1:0]                win;
  logic         [NUM_CLASSES-1:0][          4:0] take;
  logic                                          take_en;
  logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] plan_msg;
  logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] sent_msg;
  kd_msg_desc_t [NUM_CLASSES-1:0]                desc0;
  kd_msg_desc_t [NUM_CLASSES-1:0]                desc1;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic [          1:0]                  msg_exists;
    logic [          1:0]                  msg_done;
    logic [          1:0][MSG_WORDS_W-1:0] msg_words;
    logic [          1:0][            1:0] msg_bytes;
    logic [MSG_PTR_W-1:0]                  msg_head;

    kd_tx_msgq #(
        .DEPTH(MSGQ_DEPTH)
    ) u_msgq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_link_down (i_link_down),
        .i_valid     (i_cls_valid[c]),
        .o_ready     (o_cls_ready[c]),
        .i_line      (i_cls_line[c]),
        .o_win       (win[c]),
        .i_take      (take[c]),
        .i_take_en   (take_en),
        .i_plan_msg  (plan_msg[c]),
        .o_msg_exists(msg_exists),
        .o_msg_done  (msg_done),
        .o_msg_words (msg_words),
        .o_msg_bytes (msg_bytes),
        .o_msg_head  (msg_head)
    );

    assign desc0[c] = '{msg_exists[0], msg_done[0], msg_words[0], msg_bytes[0]};
    assign desc1[c] = '{msg_exists[1], msg_done[1], msg_words[1], msg_bytes[1]};

    // ASSERTIONS
`ifndef SYNTHESIS
    a_plan_not_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down)
        MSG_PTR_W'(sent_msg[c] - msg_head) <= MSG_PTR_W'(MSGQ_DEPTH));
`endif
  end

  // PACKER AND REPLAY
  kd_seq_t                   next_seq;
  kd_seq_t                   last_acked;
  logic                      hold_new;
  logic                      rp_valid;
  kd_seq_t                   rp_seq;
  logic                      rp_ll;
  logic     [WORD_IDX_W-1:0] rp_end;
  logic                      rp_take;
  logic                      rp_rd_en;
  kd_seq_t                   rp_rd_seq;
  logic     [BEAT_IDX_W-1:0] rp_rd_beat;
  kd_beat_t                  rp_data;
  logic                      new_valid;
  logic     [WORD_IDX_W-1:0] new_end;
  logic                      new_ll;
  logic                      st_valid;
  kd_seq_t                   st_seq;
  logic     [BEAT_IDX_W-1:0] st_idx;
  kd_beat_t                  st_data;

  kd_flit_packer u_packer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tx_en            (i_tx_en),
      .i_init             (i_init),
      .i_abort            (i_abort),
      .i_mode             (i_mode),
      .i_sw_req           (i_sw_req),
      .i_sw_mode          (i_sw_mode),
      .o_sw_done          (o_sw_done),
      .o_tx_mode          (o_tx_mode),
      .i_wrr_weights      (i_wrr_weights),
      .i_win              (win),
      .o_take             (take),
      .o_take_en          (take_en),
      .o_plan_msg         (plan_msg),
      .o_sent_msg         (sent_msg),
      .i_desc0            (desc0),
      .i_desc1            (desc1),
      .i_link_down        (i_link_down),
      .i_ll_valid         (i_ll_valid),
      .i_ll_data          (i_ll_data),
      .i_ll_tag           (i_ll_tag),
      .i_ll_len           (i_ll_len),
      .o_ll_take          (o_ll_take),
      .o_ll_block         (o_ll_block),
      .o_ll_drop          (o_ll_drop),
      .i_peer_credit_valid(i_peer_credit_valid),
      .i_peer_credit_class(i_peer_credit_class),
      .i_peer_credit_count(i_peer_credit_count),
      .i_local_ack        (i_local_ack[ACK_W-1:0]),
      .i_local_ack_valid  (i_local_ack_valid),
      .i_nak_pending      (i_nak_pending),
      .o_nak_sent         (o_nak_sent),
      .i_freed_count      (i_freed_count),
      .i_next_seq         (next_seq),
      .i_last_acked       (last_acked),
      .i_hold_new         (hold_new),
      .i_rp_valid         (rp_valid),
      .i_rp_seq           (rp_seq),
      .i_rp_ll            (rp_ll),
      .i_rp_end           (rp_end),
      .o_rp_take          (rp_take),
      .o_rp_rd_en         (rp_rd_en),
      .o_rp_rd_seq        (rp_rd_seq),
      .o_rp_rd_beat       (rp_rd_beat),
      .i_rp_data          (rp_data),
      .o_new_valid        (new_valid),
      .o_new_end          (new_end),
      .o_new_ll           (new_ll),
      .o_st_valid         (st_valid),
      .o_st_seq           (st_seq),
      .o_st_idx           (st_idx),
      .o_st_data          (st_data),
      .o_beat_valid       (o_beat_valid),
      .o_beat             (o_beat),
      .o_beat_idx         (o_beat_idx),
      .o_fec              (o_fec),
      .o_width            (o_width)
  );

  kd_retry u_retry (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_en         (i_tx_en),
      .i_init          (i_init),
      .i_abort         (i_abort),
      .i_replay_timeout(i_replay_timeout),
      .i_replay_limit  (i_replay_limit),
      .o_retrain_req   (o_retrain_req),
      .o_evt_replay    (o_evt_replay),
      .o_evt_bad_ack   (o_evt_bad_ack),
      .i_peer_ack_valid(i_peer_ack_valid),
      .i_peer_ack      (i_peer_ack),
      .i_peer_nak      (i_peer_nak),
      .o_next_seq      (next_seq),
      .o_last_acked    (last_acked),
      .o_hold_new      (hold_new),
      .o_rp_valid      (rp_valid),
      .o_rp_seq        (rp_seq),
      .o_rp_ll         (rp_ll),
      .o_rp_end        (rp_end),
      .i_rp_take       (rp_take),
      .i_rp_rd_en      (rp_rd_en),
      .i_rp_rd_seq     (rp_rd_seq),
      .i_rp_rd_beat    (rp_rd_beat),
      .o_rp_data       (rp_data),
      .i_new_valid     (new_valid),
      .i_new_end       (new_end),
      .i_new_ll        (new_ll),
      .i_st_valid      (st_valid),
      .i_st_seq        (st_seq),
      .i_st_idx        (st_idx),
      .i_st_data       (st_data)
  );

endmodule
