// Transmit striping, lane map, spare mirroring and training words.
module kd_lane_tx
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  kd_txc_e                                 i_txc,
    input  kd_tx_map_t                              i_tx_map,
    input  logic                                    i_beat_valid,
    input  kd_beat_t                                i_beat,
    input  logic       [BEAT_IDX_W-1:0]             i_beat_idx,
    input  kd_width_e                               i_width,
    output logic       [ PHY_LANES-1:0][LANE_W-1:0] o_phy_tx_data,
    output logic                                    o_tx_flit_start
);

  localparam int unsigned HALF_LANES = DATA_LANES / 2;
  localparam int unsigned HALF_W = BEAT_W / 2;

  // STRIPING STAGE
  logic [DATA_LANES-1:0][LANE_W-1:0] lane_data_r;
  logic [DATA_LANES-1:0][LANE_W-1:0] lane_data_nxt;
  logic [HALF_W-1:0] high_half_r;
  logic high_pending_r;
  logic stripe_valid_r;
  logic stripe_start_r;

  always_comb begin
    lane_data_nxt = '0;
    if (i_beat_valid) begin
      for (int l = 0; l < DATA_LANES; l++) begin
        if (i_width == WIDTH_X16 || l < HALF_LANES) lane_data_nxt[l] = i_beat[LANE_W*l+:LANE_W];
      end
    end else if (high_pending_r) begin
      for (int l = 0; l < HALF_LANES; l++) lane_data_nxt[l] = high_half_r[LANE_W*l+:LANE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_pending_r <= 1'b0;
      stripe_valid_r <= 1'b0;
      stripe_start_r <= 1'b0;
    end else begin
      high_pending_r <= i_beat_valid && (i_width == WIDTH_X8);
      stripe_valid_r <= i_beat_valid || high_pending_r;
      stripe_start_r <= i_beat_valid && (i_beat_idx == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    lane_data_r <= lane_data_nxt;
    if (i_beat_valid) high_half_r <= i_beat[BEAT_W-1:HALF_W];
  end

  // PATTERN COUNT
  logic [7:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_r + 8'd1;
  end

  // FIRST FLIT
  // End words fill the lanes until the first flit, so the receiver finds the
  // flit boundary at the last end word.
  logic started_r;
  logic data_now;

  assign data_now = (i_txc == TXC_DATA) && (started_r || (stripe_valid_r && stripe_start_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) started_r <= 1'b0;
    else started_r <= data_now;
  end

  // LANE MAP AND OUTPUT REGISTER
  logic [PHY_LANES-1:0][LANE_W-1:0] phy_nxt;
  logic [PHY_LANES-1:0][LANE_W-1:0] phy_r;
  logic flit_start_r;

  always_comb begin
    for (int p = 0; p < PHY_LANES; p++) begin
      unique case (i_txc)
        TXC_TRAIN: phy_nxt[p] = tw_make(TW_TRAIN, PHY_LANE_W'(p), count_r);
        TXC_END:   phy_nxt[p] = tw_make(TW_END, PHY_LANE_W'(p), count_r);
        TXC_DATA: begin
          if (!data_now) phy_nxt[p] = tw_make(TW_END, PHY_LANE_W'(p), count_r);
          else if (i_tx_map[p].en) phy_nxt[p] = lane_data_r[i_tx_map[p].lane];
          else phy_nxt[p] = '0;
        end
        default:   phy_nxt[p] = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phy_r        <= '0;
      flit_start_r <= 1'b0;
    end else begin
      phy_r        <= phy_nxt;
      flit_start_r <= data_now && stripe_valid_r && stripe_start_r;
    end
  end

  assign o_phy_tx_data   = phy_r;
  assign o_tx_flit_start = flit_start_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // x8 beats leave a cycle free for the high half
  a_x8_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_pending_r |-> !i_beat_valid);
  // beats of a flit arrive in order
  logic [BEAT_IDX_W-1:0] last_idx_r;
  always_ff @(posedge i_clk) begin
    if (i_beat_valid) last_idx_r <= i_beat_idx;
  end
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && (i_beat_idx != '0) |-> (last_idx_r == i_beat_idx - 1'b1));
`endif

endmodule
