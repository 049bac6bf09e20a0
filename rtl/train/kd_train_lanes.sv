// Width decision, lane assignment, transmit map, spare service and lane status.
module kd_train_lanes
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // assignment after the map exchange
    input logic i_start,
    input kd_lane_mask_t i_tx_bad,  // our transmit lanes the peer cannot use
    input kd_lane_mask_t i_rx_bad,  // peer transmit lanes we cannot use
    input logic i_reversed,
    output logic o_done,
    output logic o_ok,
    output logic o_x16_ok,
    output kd_width_e o_width,
    input logic i_load,  // the link starts with this assignment
    // spare service for the peer's repair request
    input logic i_mirror,
    input logic [LOG_LANE_W-1:0] i_mirror_lane,
    output logic o_free_spare,
    output logic o_free_spare_index,
    output kd_tx_map_t o_tx_map,
    // receive map to the lane layer
    input logic i_rp_sel_flit,
    input kd_rx_sel_t i_rp_sel_new,
    output kd_rx_sel_t o_rx_sel,
    output logic o_rx_sel_load,
    output logic o_rx_sel_flit,
    // status
    input kd_rx_sel_t i_rx_sel,
    input kd_width_e i_rx_width,
    input logic i_rx_active,
    input kd_lane_mask_t i_rx_retired,
    output logic [1:0] o_spare_valid,
    output logic [1:0][LOG_LANE_W-1:0] o_spare_lane,
    output kd_lane_mask_t o_lane_bad
);

  localparam int unsigned POP_W = $clog2(PHY_LANES + 1);

  function automatic logic [POP_W-1:0] popcount(logic [PHY_LANES-1:0] bits);
    logic [POP_W-1:0] total;
    total = '0;
    for (int p = 0; p < PHY_LANES; p++) total = total + POP_W'(bits[p]);
    return total;
  endfunction

  function automatic logic fits_x16(kd_lane_mask_t bad);
    return popcount({2'b00, bad[DATA_LANES-1:0]}) <=
        popcount({16'h0, ~bad[PHY_LANES-1:DATA_LANES]});
  endfunction

  function automatic logic fits_x8(kd_lane_mask_t bad);
    return popcount({10'h0, bad[DATA_LANES/2-1:0]}) <=
        popcount({8'h0, ~bad[PHY_LANES-1:DATA_LANES/2]});
  endfunction

  // WIDTH
  // The x16 assignment is kept whenever the lanes allow it, so a later switch
  // from x8 to x16 finds every logical lane placed.
  logic fit16;
  logic fit8;
  kd_width_e width;
  kd_width_e width_r;
  logic x16_ok_r;
  logic ok_r;
  logic tx_seen_r;
  logic rx_seen_r;
  logic tx_done;
  logic rx_done;
  logic tx_ok;
  logic rx_ok;
  logic [DATA_LANES-1:0][PHY_LANE_W-1:0] asg_tx;
  logic [DATA_LANES-1:0][PHY_LANE_W-1:0] asg_rx;

  assign fit16 = fits_x16(i_tx_bad) && fits_x16(i_rx_bad);
  assign fit8  = fits_x8(i_tx_bad) && fits_x8(i_rx_bad);
  assign width = fit16 ? WIDTH_X16 : WIDTH_X8;  // taken by the engines in their start cycle

  kd_lane_assign u_assign_tx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_bad   (i_tx_bad),
      .i_width (width),
      .o_done  (tx_done),
      .o_ok    (tx_ok),
      .o_assign(asg_tx)
  );

  kd_lane_assign u_assign_rx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_bad   (i_rx_bad),
      .i_width (width),
      .o_done  (rx_done),
      .o_ok    (rx_ok),
      .o_assign(asg_rx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_seen_r <= 1'b0;
      rx_seen_r <= 1'b0;
      ok_r      <= 1'b0;
      width_r   <= WIDTH_X16;
      x16_ok_r  <= 1'b1;
    end else begin
      if (i_start) begin
        tx_seen_r <= 1'b0;
        rx_seen_r <= 1'b0;
        width_r   <= width;
        x16_ok_r  <= fit16;
        ok_r      <= fit16 || fit8;
      end
      if (tx_done) begin
        tx_seen_r <= 1'b1;
        if (!tx_ok) ok_r <= 1'b0;
      end
      if (rx_done) begin
        rx_seen_r <= 1'b1;
        if (!rx_ok) ok_r <= 1'b0;
      end
    end
  end

  assign o_done   = tx_seen_r && rx_seen_r;
  assign o_ok     = ok_r;
  assign o_x16_ok = x16_ok_r;
  assign o_width  = width_r;

  // MAPS
  kd_tx_map_t tx_map_asg;
  kd_tx_map_t tx_map_r;
  kd_rx_sel_t rx_sel_asg;

  always_comb begin
    for (int p = 0; p < PHY_LANES; p++) begin
      tx_map_asg[p] = '0;
      for (int l = 0; l < DATA_LANES; l++) begin
        if (asg_tx[l] == PHY_LANE_W'(p) && (width_r == WIDTH_X16 || l < DATA_LANES / 2)) begin
          tx_map_asg[p] = '{en: 1'b1, lane: LOG_LANE_W'(l)};
        end
      end
    end
    for (int l = 0; l < DATA_LANES; l++) begin
      rx_sel_asg[l] = i_reversed ? PHY_LANE_W'(PHY_LANES - 1) - asg_rx[l] : asg_rx[l];
    end
  end

  // SPARE SERVICE
  always_comb begin
    o_free_spare       = 1'b0;
    o_free_spare_index = 1'b0;
    for (int s = 1; s >= 0; s--) begin
      if (!tx_map_r[DATA_LANES+s].en && !i_tx_bad[DATA_LANES+s]) begin
        o_free_spare       = 1'b1;
        o_free_spare_index = s[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_map_r <= '0;
    end else if (i_load) begin
      tx_map_r <= tx_map_asg;
    end else if (i_mirror && o_free_spare) begin
      tx_map_r[DATA_LANES+32'(o_free_spare_index)] <= '{en: 1'b1, lane: i_mirror_lane};
    end
  end

  assign o_tx_map = tx_map_r;

  // Registered so that no path runs from the lane layer through here and back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rx_sel_load <= 1'b0;
      o_rx_sel_flit <= 1'b0;
      o_rx_sel      <= '0;
    end else begin
      o_rx_sel_load <= i_load;
      o_rx_sel_flit <= i_rp_sel_flit && !i_load;
      o_rx_sel      <= i_load ? rx_sel_asg : i_rp_sel_new;
    end
  end

  // STATUS
  // Spare s is the peer's transmit lane 16 + s, received on lane 1 - s when reversed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_spare_valid <= '0;
      o_spare_lane  <= '0;
      o_lane_bad    <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        o_spare_valid[s] <= 1'b0;
        o_spare_lane[s]  <= '0;
        for (int l = DATA_LANES - 1; l >= 0; l--) begin
          if ((i_rx_width == WIDTH_X16 || l < DATA_LANES / 2) && i_rx_active
              && i_rx_sel[l] == (i_reversed ? PHY_LANE_W'(1 - s) : PHY_LANE_W'(DATA_LANES + s))) begin
            o_spare_valid[s] <= 1'b1;
            o_spare_lane[s]  <= LOG_LANE_W'(l);
          end
        end
      end
      o_lane_bad <= i_reversed ? mask_flip(i_rx_bad | i_rx_retired) : (i_rx_bad | i_rx_retired);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_done && o_ok);
  a_mirror_spare_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mirror && o_free_spare |-> !tx_map_r[DATA_LANES+32'(o_free_spare_index)].en);
`endif

endmodule
