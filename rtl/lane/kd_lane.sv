// Lane layer: striping, lane map, spares, deskew and flit alignment.
module kd_lane
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // transmit beats
    input logic i_tx_valid,
    input kd_beat_t i_tx_beat,
    input logic [BEAT_IDX_W-1:0] i_tx_idx,
    input kd_width_e i_tx_width,
    output logic [PHY_LANES-1:0][LANE_W-1:0] o_phy_tx_data,
    output logic o_tx_flit_start,
    // receive beats
    input logic [PHY_LANES-1:0][LANE_W-1:0] i_phy_rx_data,
    output logic o_rx_valid,
    output kd_beat_t o_rx_beat,
    output logic [BEAT_IDX_W-1:0] o_rx_idx,
    output kd_fec_e o_rx_fec,
    output kd_width_e o_rx_width,
    output logic [7:0] o_rx_flit_num,
    output logic o_rx_tap_ahead,  // a raw beat that can carry an LL copy may come in the next cycle
    // receive mode switch from the link layer
    input logic i_rx_sw_valid,
    input kd_mode_t i_rx_sw_mode,
    input logic [7:0] i_rx_sw_flit_num,
    // decoder status
    input logic i_dec_valid,
    input logic i_dec_uncorrectable,
    input kd_err_t [MAX_ERRS-1:0] i_dec_errs,
    input logic [FLIT_HIST_W-1:0] i_dec_flit_num,  // low bits of the flit number
    input logic i_crc_fail,  // CRC failed after correction, CRC_DELAY to CRC_DELAY_MAX after the status
    output logic [PHY_LANES-1:0][SYM_CNT_W-1:0] o_lane_syms,
    // training control
    input kd_txc_e i_txc,
    input kd_tx_map_t i_tx_map,
    input logic i_train_clear,
    input logic i_deskew_start,
    output logic o_deskew_done,
    output kd_lane_mask_t o_lock,
    output kd_lane_mask_t o_lane_good,
    output logic o_reversed,
    input logic i_align_en,
    input kd_mode_t i_rx_mode_init,
    input kd_rx_sel_t i_rx_sel,
    input logic i_rx_sel_load,
    input logic i_rx_sel_flit,
    output logic o_sel_applied,
    output kd_rx_sel_t o_rx_sel,
    input logic [PHY_LANE_W-1:0] i_mirror_a,
    input logic [PHY_LANE_W-1:0] i_mirror_b,
    output logic o_mirror_match,
    output logic o_aligned,
    output logic o_align_lost,
    output kd_mode_t o_rx_mode
);

  logic [PHY_LANES-1:0][LANE_W-1:0] desk_data;
  logic flit_start;
  logic [FLIT_HIST_W-1:0] flit_start_num;
  kd_width_e flit_start_width;
  logic map_epoch;

  // TRANSMIT
  kd_lane_tx u_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_txc          (i_txc),
      .i_tx_map       (i_tx_map),
      .i_beat_valid   (i_tx_valid),
      .i_beat         (i_tx_beat),
      .i_beat_idx     (i_tx_idx),
      .i_width        (i_tx_width),
      .o_phy_tx_data  (o_phy_tx_data),
      .o_tx_flit_start(o_tx_flit_start)
  );

  // DESKEW
  kd_deskew u_deskew (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_phy_rx_data (i_phy_rx_data),
      .o_desk_data   (desk_data),
      .i_train_clear (i_train_clear),
      .i_deskew_start(i_deskew_start),
      .o_deskew_done (o_deskew_done),
      .o_lock        (o_lock),
      .o_lane_good   (o_lane_good),
      .o_reversed    (o_reversed)
  );

  // MAP AND ALIGNMENT
  kd_lane_rx u_rx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desk_data       (desk_data),
      .i_align_en        (i_align_en),
      .i_mode            (i_rx_mode_init),
      .i_rx_sel          (i_rx_sel),
      .i_rx_sel_load     (i_rx_sel_load),
      .i_rx_sel_flit     (i_rx_sel_flit),
      .o_sel_applied     (o_sel_applied),
      .o_rx_sel          (o_rx_sel),
      .o_aligned         (o_aligned),
      .i_mirror_a        (i_mirror_a),
      .i_mirror_b        (i_mirror_b),
      .o_mirror_match    (o_mirror_match),
      .i_rx_sw_valid     (i_rx_sw_valid),
      .i_rx_sw_mode      (i_rx_sw_mode),
      .i_rx_sw_flit_num  (i_rx_sw_flit_num),
      .o_rx_mode         (o_rx_mode),
      .o_flit_start      (flit_start),
      .o_flit_start_num  (flit_start_num),
      .o_flit_start_width(flit_start_width),
      .o_map_epoch       (map_epoch),
      .o_rx_valid        (o_rx_valid),
      .o_rx_beat         (o_rx_beat),
      .o_rx_idx          (o_rx_idx),
      .o_rx_fec          (o_rx_fec),
      .o_rx_width        (o_rx_width),
      .o_rx_flit_num     (o_rx_flit_num),
      .o_rx_tap_ahead    (o_rx_tap_ahead)
  );

  // ERROR ATTRIBUTION
  kd_lane_err u_err (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (!o_aligned),
      .i_flit_start       (flit_start),
      .i_flit_start_num   (flit_start_num),
      .i_flit_start_width (flit_start_width),
      .i_map_epoch        (map_epoch),
      .i_rx_sel           (o_rx_sel),
      .i_dec_valid        (i_dec_valid),
      .i_dec_uncorrectable(i_dec_uncorrectable),
      .i_dec_errs         (i_dec_errs),
      .i_dec_flit_num     (i_dec_flit_num),
      .i_crc_fail         (i_crc_fail),
      .o_lane_syms        (o_lane_syms),
      .o_align_lost       (o_align_lost)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rx_valid_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_valid |-> o_aligned);
  a_load_when_trained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deskew_start |-> !o_aligned);
`endif

endmodule
