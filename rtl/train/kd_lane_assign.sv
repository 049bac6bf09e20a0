// Assignment of logical lanes to transmit lanes around the bad ones.
module kd_lane_assign
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input kd_lane_mask_t i_bad,  // transmit lane numbering
    input kd_width_e i_width,
    output logic o_done,
    output logic o_ok,
    output logic [DATA_LANES-1:0][PHY_LANE_W-1:0] o_assign  // transmit lane of each logical lane
);

  localparam int unsigned POOL = PHY_LANES - DATA_LANES / 2;  // 10 replacement candidates

  // Replacement order: spares 16 and 17 first, then lanes 15 down to 8 (x8 only)
  function automatic logic [PHY_LANE_W-1:0] pool_lane(int k);
    if (k < 2) return PHY_LANE_W'(DATA_LANES + k);
    return PHY_LANE_W'(DATA_LANES + 1 - k);
  endfunction

  logic busy_r;
  logic [LOG_LANE_W:0] step_r;
  logic [POOL-1:0] pool_r;
  logic ok_r;
  logic done_r;
  kd_width_e width_r;
  kd_lane_mask_t bad_r;
  logic [DATA_LANES-1:0][PHY_LANE_W-1:0] assign_r;
  logic [POOL-1:0] pool_init;
  logic [PHY_LANE_W-1:0] pick_lane;
  logic [POOL-1:0] pick_onehot;
  logic pick_found;
  logic [LOG_LANE_W:0] last_step;

  always_comb begin
    for (int k = 0; k < POOL; k++) begin
      pool_init[k] = !i_bad[pool_lane(k)] && (k < 2 || i_width == WIDTH_X8);
    end
  end

  always_comb begin
    pick_found  = 1'b0;
    pick_lane   = '0;
    pick_onehot = '0;
    for (int k = POOL - 1; k >= 0; k--) begin
      if (pool_r[k]) begin
        pick_found  = 1'b1;
        pick_lane   = pool_lane(k);
        pick_onehot = POOL'(1) << k;
      end
    end
  end

  assign last_step = (width_r == WIDTH_X8) ? (LOG_LANE_W + 1)'(DATA_LANES / 2 - 1)
                                           : (LOG_LANE_W + 1)'(DATA_LANES - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      ok_r   <= 1'b0;
      step_r <= '0;
      pool_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        ok_r    <= 1'b1;
        step_r  <= '0;
        pool_r  <= pool_init;
        bad_r   <= i_bad;
        width_r <= i_width;
        for (int l = 0; l < DATA_LANES; l++) assign_r[l] <= PHY_LANE_W'(l);
      end else if (busy_r) begin
        if (bad_r[step_r]) begin
          if (pick_found) begin
            assign_r[step_r[LOG_LANE_W-1:0]] <= pick_lane;
            pool_r <= pool_r & ~pick_onehot;
          end else begin
            ok_r <= 1'b0;
          end
        end
        if (step_r == last_step) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end else begin
          step_r <= step_r + 1'b1;
        end
      end
    end
  end

  assign o_done   = done_r;
  assign o_ok     = ok_r;
  assign o_assign = assign_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_assign_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> 32'(assign_r[0]) < PHY_LANES && 32'(assign_r[DATA_LANES-1]) < PHY_LANES);
`endif

endmodule
