// Flit packer: the slot engine, the bulk planner, the credit report and the beat assembly.
module kd_flit_packer
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // link control
    input  logic     i_tx_en,
    input  logic     i_init,
    input  logic     i_abort,
    input  kd_mode_t i_mode,
    input  logic     i_sw_req,
    input  kd_mode_t i_sw_mode,
    output logic     o_sw_done,
    output kd_mode_t o_tx_mode,

    input logic [31:0] i_wrr_weights,

    // class queues
    input  kd_txq_t      [NUM_CLASSES-1:0]                i_win,
    output logic         [NUM_CLASSES-1:0][          4:0] o_take,      // words, ahead of o_take_en
    output logic                                          o_take_en,
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_plan_msg,
    output logic         [NUM_CLASSES-1:0][MSG_PTR_W-1:0] o_sent_msg,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc0,
    input  kd_msg_desc_t [NUM_CLASSES-1:0]                i_desc1,

    // LL holding register
    input  logic                i_link_down,
    input  logic                i_ll_valid,
    input  logic [    LL_W-1:0] i_ll_data,
    input  logic [LL_TAG_W-1:0] i_ll_tag,
    input  logic [LL_LEN_W-1:0] i_ll_len,
    output logic                o_ll_take,
    output logic                o_ll_block,
    output logic                o_ll_drop,    // a held window message dropped at a link-down

    // receive side
    input  logic                                 i_peer_credit_valid,
    input  logic [            2:0]               i_peer_credit_class,
    input  logic [   CREDIT_W-1:0]               i_peer_credit_count,
    input  logic [      ACK_W-1:0]               i_local_ack,
    input  logic                                 i_local_ack_valid,
    input  logic                                 i_nak_pending,
    output logic                                 o_nak_sent,
    input  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] i_freed_count,

    // replay buffer and sequence
    input  kd_seq_t                   i_next_seq,
    input  kd_seq_t                   i_last_acked,
    input  logic                      i_hold_new,
    input  logic                      i_rp_valid,
    input  kd_seq_t                   i_rp_seq,
    input  logic                      i_rp_ll,
    input  logic     [WORD_IDX_W-1:0] i_rp_end,
    output logic                      o_rp_take,
    output logic                      o_rp_rd_en,
    output kd_seq_t                   o_rp_rd_seq,
    output logic     [BEAT_IDX_W-1:0] o_rp_rd_beat,
    input  kd_beat_t                  i_rp_data,
    output logic                      o_new_valid,
    output logic     [WORD_IDX_W-1:0] o_new_end,
    output logic                      o_new_ll,
    output logic                      o_st_valid,
    output kd_seq_t                   o_st_seq,
    output logic     [BEAT_IDX_W-1:0] o_st_idx,
    output kd_beat_t                  o_st_data,

    // beats to the encoder
    output logic                       o_beat_valid,
    output kd_beat_t                   o_beat,
    output logic      [BEAT_IDX_W-1:0] o_beat_idx,
    output kd_fec_e                    o_fec,
    output kd_width_e                  o_width
);

  // SLOT ENGINE
  logic ll_place;
  logic win_take;
  logic held;
  logic [WORD_IDX_W-1:0] pack_end;
  logic pack_x8;
  logic consume2;
  logic plan_ready;
  logic plan_ready_ll;
  logic plan_ready2;
  logic plan_x8;
  logic plan_open;
  logic [WORD_IDX_W-1:0] plan_end;
  kd_plan_beat_t [FLIT_BEATS-1:0] plan;
  kd_plan_beat_t [FLIT_BEATS-1:0] plan_ll;
  logic p_valid;
  logic [BEAT_IDX_W-1:0] p_beat;
  kd_slot_flit_t p_flit;
  kd_plan_beat_t plan_sel;

  kd_pack_slot u_slot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tx_en        (i_tx_en),
      .i_init         (i_init),
      .i_abort        (i_abort),
      .i_mode         (i_mode),
      .i_sw_req       (i_sw_req),
      .i_sw_mode      (i_sw_mode),
      .o_sw_done      (o_sw_done),
      .o_tx_mode      (o_tx_mode),
      .i_ll_valid     (i_ll_valid),
      .i_held         (held),
      .o_ll_take      (o_ll_take),
      .o_ll_block     (o_ll_block),
      .o_ll_place     (ll_place),
      .o_win_take     (win_take),
      .i_next_seq     (i_next_seq),
      .i_last_acked   (i_last_acked),
      .i_hold_new     (i_hold_new),
      .i_rp_valid     (i_rp_valid),
      .i_rp_seq       (i_rp_seq),
      .i_rp_ll        (i_rp_ll),
      .i_rp_end       (i_rp_end),
      .o_rp_take      (o_rp_take),
      .o_rp_rd_en     (o_rp_rd_en),
      .o_rp_rd_seq    (o_rp_rd_seq),
      .o_rp_rd_beat   (o_rp_rd_beat),
      .o_new_valid    (o_new_valid),
      .o_new_end      (o_new_end),
      .o_new_ll       (o_new_ll),
      .o_pack_end     (pack_end),
      .o_pack_x8      (pack_x8),
      .o_consume2     (consume2),
      .i_plan_ready   (plan_ready),
      .i_plan_ready_ll(plan_ready_ll),
      .i_plan_ready2  (plan_ready2),
      .i_plan_x8      (plan_x8),
      .i_plan_open    (plan_open),
      .i_plan_end     (plan_end),
      .i_plan         (plan),
      .i_plan_ll      (plan_ll),
      .o_take         (o_take),
      .o_take_en      (o_take_en),
      .o_valid        (p_valid),
      .o_beat         (p_beat),
      .o_flit         (p_flit),
      .o_plan         (plan_sel)
  );

  // PLANNER
  kd_pack_plan u_plan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init             (i_init),
      .o_plan_msg         (o_plan_msg),
      .o_sent_msg         (o_sent_msg),
      .i_desc0            (i_desc0),
      .i_desc1            (i_desc1),
      .i_peer_credit_valid(i_peer_credit_valid),
      .i_peer_credit_class(i_peer_credit_class),
      .i_peer_credit_count(i_peer_credit_count),
      .i_wrr_weights      (i_wrr_weights),
      .i_plan_en          (i_tx_en),
      .i_pack_end         (pack_end),
      .i_pack_x8          (pack_x8),
      .i_consume          (o_new_valid),
      .i_consume_ll       (o_new_ll),
      .i_consume_x8       (pack_x8),
      .i_consume2         (consume2),
      .i_consume2_ll      (win_take),
      .o_ready            (plan_ready),
      .o_ready_ll         (plan_ready_ll),
      .o_ready2           (plan_ready2),
      .o_plan_x8          (plan_x8),
      .o_plan_open        (plan_open),
      .o_plan_end         (plan_end),
      .o_plan             (plan),
      .o_plan_ll          (plan_ll)
  );

  // CREDIT REPORT
  logic report;
  logic [2:0] credit_class;
  logic [CREDIT_W-1:0] credit_count;

  kd_credit_report u_credit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_freed_count(i_freed_count),
      .i_report     (report),
      .o_class      (credit_class),
      .o_count      (credit_count)
  );

  // BEAT ASSEMBLY
  kd_beat_t [NUM_CLASSES-1:0] win_data;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) win_data[c] = i_win[c].data;
  end

  kd_pack_assembly u_assembly (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (i_init),
      .i_abort          (i_abort),
      .i_link_down      (i_link_down),
      .i_valid          (p_valid),
      .i_beat           (p_beat),
      .i_flit           (p_flit),
      .i_plan_use       (o_take_en),
      .i_plan           (plan_sel),
      .i_ll_place       (ll_place),
      .i_win_take       (win_take),
      .i_ll_data        (i_ll_data),
      .i_ll_tag         (i_ll_tag),
      .i_ll_len         (i_ll_len),
      .o_held           (held),
      .o_ll_drop        (o_ll_drop),
      .i_win_data       (win_data),
      .i_rp_data        (i_rp_data),
      .i_local_ack      (i_local_ack),
      .i_local_ack_valid(i_local_ack_valid),
      .i_nak_pending    (i_nak_pending),
      .o_nak_sent       (o_nak_sent),
      .o_report         (report),
      .i_credit_class   (credit_class),
      .i_credit_count   (credit_count),
      .o_beat_valid     (o_beat_valid),
      .o_beat           (o_beat),
      .o_beat_idx       (o_beat_idx),
      .o_fec            (o_fec),
      .o_width          (o_width),
      .o_store          (o_st_valid),
      .o_store_seq      (o_st_seq)
  );

  // Payload beats go to the replay buffer as they leave
  assign o_st_idx  = o_beat_idx;
  assign o_st_data = o_beat;

endmodule
