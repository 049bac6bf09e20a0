// Receive lane map, beat assembly, flit alignment and receive mode switch.
module kd_lane_rx
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [PHY_LANES-1:0][LANE_W-1:0] i_desk_data,
    // map and alignment control
    input logic i_align_en,  // search, then stay aligned
    input kd_mode_t i_mode,  // mode of the first flit
    input kd_rx_sel_t i_rx_sel,
    input logic i_rx_sel_load,  // take the map now
    input logic i_rx_sel_flit,  // take the map at the next flit
    output logic o_sel_applied,
    output kd_rx_sel_t o_rx_sel,
    output logic o_aligned,
    // spare mirror check
    input logic [PHY_LANE_W-1:0] i_mirror_a,
    input logic [PHY_LANE_W-1:0] i_mirror_b,
    output logic o_mirror_match,
    // receive mode switch from the link layer
    input logic i_rx_sw_valid,
    input kd_mode_t i_rx_sw_mode,
    input logic [7:0] i_rx_sw_flit_num,
    output kd_mode_t o_rx_mode,
    // flit starts, for error attribution
    output logic o_flit_start,
    output logic [FLIT_HIST_W-1:0] o_flit_start_num,
    output kd_width_e o_flit_start_width,
    output logic o_map_epoch,
    // raw beats
    output logic o_rx_valid,
    output kd_beat_t o_rx_beat,
    output logic [BEAT_IDX_W-1:0] o_rx_idx,
    output kd_fec_e o_rx_fec,
    output kd_width_e o_rx_width,
    output logic [7:0] o_rx_flit_num,
    output logic o_rx_tap_ahead  // a raw beat that can carry an LL copy may come in the next cycle
);

  localparam int unsigned HALF_LANES = DATA_LANES / 2;
  localparam int unsigned HALF_W = BEAT_W / 2;
  localparam int unsigned CYC_W = 3;  // cycle within a flit, 0 to 7

  // LOGICAL LANES
  kd_rx_sel_t sel_r;
  logic [DATA_LANES-1:0][LANE_W-1:0] lane_word;

  always_comb begin
    for (int l = 0; l < DATA_LANES; l++) begin
      lane_word[l] = '0;
      for (int p = 0; p < PHY_LANES; p++) begin
        if (sel_r[l] == PHY_LANE_W'(p)) lane_word[l] = i_desk_data[p];
      end
    end
  end

  // FLIT ALIGNMENT
  logic aligned_r;
  logic seen_end_r;
  kd_mode_t mode_r;
  logic [CYC_W-1:0] cyc_r;
  logic [7:0] flit_num_r;
  logic end_all;
  logic end_low;  // an end word on a lane of the lower half
  logic end_high;
  logic detect;
  logic active;
  logic flit_first;
  logic [CYC_W-1:0] cur_cyc;
  logic [CYC_W-1:0] last_cyc;
  logic [7:0] cur_num;
  kd_mode_t cur_mode;

  always_comb begin
    end_all  = 1'b1;
    end_low  = 1'b0;
    end_high = 1'b0;
    for (int l = 0; l < DATA_LANES; l++) begin
      if (mode_r.width == WIDTH_X16 || l < HALF_LANES) begin
        if (!tw_is(lane_word[l], TW_END)) end_all = 1'b0;
        else if (l < ((mode_r.width == WIDTH_X16) ? HALF_LANES : HALF_LANES / 2)) end_low = 1'b1;
        else end_high = 1'b1;
      end
    end
  end

  // The first cycle in which one half of the lanes carries no end word opens flit 0. A data word of
  // flit 0 can pass for an end word, and an end word can be corrupted, so one lane must not decide.
  assign detect = i_align_en && !aligned_r && seen_end_r && !(end_low && end_high);
  assign active = aligned_r || detect;
  assign cur_cyc = aligned_r ? cyc_r : '0;
  assign flit_first = active && (cur_cyc == '0);
  assign cur_num = aligned_r ? flit_num_r + 8'd1 : 8'd0;

  // MODE SWITCH
  logic pend_valid_r;
  kd_mode_t pend_mode_r;
  logic [7:0] pend_num_r;
  logic pend_hit;

  assign pend_hit = flit_first && pend_valid_r && (pend_num_r == cur_num);
  assign cur_mode = pend_hit ? pend_mode_r : mode_r;
  assign last_cyc = (cur_mode.width == WIDTH_X8) ? CYC_W'(2 * FLIT_BEATS - 1) : CYC_W'(FLIT_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_align_en) begin
      pend_valid_r <= 1'b0;
    end else if (i_rx_sw_valid) begin
      pend_valid_r <= 1'b1;
      pend_mode_r  <= i_rx_sw_mode;
      pend_num_r   <= i_rx_sw_flit_num;
    end else if (pend_hit) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_align_en) begin
      aligned_r  <= 1'b0;
      seen_end_r <= 1'b0;
      cyc_r      <= '0;
      flit_num_r <= '0;
      mode_r     <= i_mode;
    end else begin
      if (!aligned_r && end_all) seen_end_r <= 1'b1;
      if (detect) aligned_r <= 1'b1;
      if (active) begin
        cyc_r <= (cur_cyc == last_cyc) ? '0 : cur_cyc + 1'b1;
        if (flit_first) begin
          flit_num_r <= cur_num;
          mode_r     <= cur_mode;
        end
      end
    end
  end

  // MAP UPDATE
  // A map from repair is taken in the last cycle of a flit, so the next flit
  // is read entirely through it.
  kd_rx_sel_t sel_pend_r;
  logic sel_pend_valid_r;
  logic sel_take;
  logic epoch_r;

  assign sel_take = sel_pend_valid_r && (!aligned_r || (cyc_r == last_cyc));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r            <= '0;
      sel_pend_valid_r <= 1'b0;
      epoch_r          <= 1'b0;
      o_sel_applied    <= 1'b0;
    end else begin
      o_sel_applied <= 1'b0;
      if (i_rx_sel_load) begin
        sel_r            <= i_rx_sel;
        sel_pend_valid_r <= 1'b0;
        epoch_r          <= ~epoch_r;
        o_sel_applied    <= 1'b1;
      end else if (i_rx_sel_flit) begin
        sel_pend_r       <= i_rx_sel;
        sel_pend_valid_r <= 1'b1;
      end else if (sel_take) begin
        sel_r            <= sel_pend_r;
        sel_pend_valid_r <= 1'b0;
        epoch_r          <= ~epoch_r;
        o_sel_applied    <= 1'b1;
      end
    end
  end

  assign o_rx_sel    = sel_r;
  assign o_map_epoch = epoch_r;
  assign o_aligned   = aligned_r;
  assign o_rx_mode   = mode_r;

  // BEAT ASSEMBLY
  logic [HALF_W-1:0] low_r;
  logic valid_r;
  kd_beat_t beat_r;
  logic [BEAT_IDX_W-1:0] idx_r;
  kd_fec_e fec_r;
  kd_width_e width_r;
  logic [7:0] num_r;
  logic [HALF_LANES-1:0][LANE_W-1:0] half_word;
  logic beat_done;

  always_comb begin
    for (int l = 0; l < HALF_LANES; l++) half_word[l] = lane_word[l];
  end

  assign beat_done = active && (cur_mode.width == WIDTH_X16 || cur_cyc[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= beat_done && i_align_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active && cur_mode.width == WIDTH_X8 && !cur_cyc[0]) low_r <= half_word;
    if (beat_done) begin
      if (cur_mode.width == WIDTH_X16) begin
        beat_r <= lane_word;
        idx_r  <= cur_cyc[BEAT_IDX_W-1:0];
      end else begin
        beat_r <= {half_word, low_r};
        idx_r  <= cur_cyc[BEAT_IDX_W:1];
      end
      fec_r   <= cur_mode.fec;
      width_r <= cur_mode.width;
      num_r   <= flit_first ? cur_num : flit_num_r;
    end
  end

  assign o_rx_valid    = valid_r;
  assign o_rx_beat     = beat_r;
  assign o_rx_idx      = idx_r;
  assign o_rx_fec      = fec_r;
  assign o_rx_width    = width_r;
  assign o_rx_flit_num = num_r;

  // LL TAP AHEAD
  // The beat of the next cycle is named from the registers alone, with the mode of a flit that starts
  // now. While the lanes look for flit 0 its first beat cannot be named, so the flag stays high.
  kd_width_e ahead_width;
  logic ahead_beat;
  logic [BEAT_IDX_W-1:0] ahead_idx;

  assign ahead_width = ((cyc_r == '0) && pend_valid_r && (pend_num_r == flit_num_r + 8'd1)) ?
      pend_mode_r.width : mode_r.width;
  assign ahead_beat = (ahead_width == WIDTH_X16) || cyc_r[0];
  assign ahead_idx = (ahead_width == WIDTH_X16) ? cyc_r[BEAT_IDX_W-1:0] : cyc_r[BEAT_IDX_W:1];
  assign o_rx_tap_ahead = i_align_en && (!aligned_r || (ahead_beat && ((ahead_idx == '0) ||
      (ahead_width == WIDTH_X8 && ahead_idx == BEAT_IDX_W'(WIN_BEAT)))));

  // FLIT START REPORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flit_start <= 1'b0;
    end else begin
      o_flit_start <= flit_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flit_first) begin
      o_flit_start_num   <= cur_num[FLIT_HIST_W-1:0];
      o_flit_start_width <= cur_mode.width;
    end
  end

  // MIRROR CHECK
  logic [LANE_W-1:0] mirror_a;
  logic [LANE_W-1:0] mirror_b;

  always_comb begin
    mirror_a = '0;
    mirror_b = '0;
    for (int p = 0; p < PHY_LANES; p++) begin
      if (i_mirror_a == PHY_LANE_W'(p)) mirror_a = i_desk_data[p];
      if (i_mirror_b == PHY_LANE_W'(p)) mirror_b = i_desk_data[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_mirror_match <= 1'b0;
    else o_mirror_match <= (mirror_a == mirror_b);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sel_r[0]) < PHY_LANES && 32'(sel_r[DATA_LANES-1]) < PHY_LANES);
  // a switch is announced ahead of its flit
  a_switch_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_sw_valid && aligned_r |-> (i_rx_sw_flit_num - flit_num_r) != 8'd0
      && (i_rx_sw_flit_num - flit_num_r) <= 8'(SWITCH_SLOTS + 1));
  // x16 beats are back to back, x8 beats every other cycle
  a_x8_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && (mode_r.width == WIDTH_X8) && (o_rx_idx != 2'(FLIT_BEATS - 1)) |=> !valid_r);
  // the tap flag names every beat that can carry a copy a cycle ahead
  a_tap_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_rx_tap_ahead |=> !(valid_r && (idx_r == '0 ||
      (width_r == WIDTH_X8 && idx_r == BEAT_IDX_W'(WIN_BEAT)))));
  // and while aligned it names no other cycle
  a_tap_ahead_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_tap_ahead && aligned_r |=> valid_r && (idx_r == '0 ||
      (width_r == WIDTH_X8 && idx_r == BEAT_IDX_W'(WIN_BEAT))));
  a_load_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rx_sel_load && i_rx_sel_flit));
`endif

endmodule
