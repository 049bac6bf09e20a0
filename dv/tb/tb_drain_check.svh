// AXI LINK-DOWN DRAIN
// Included in tb_top. At each link-down the requests open at the subordinate port are counted from
// the port alone: R beats owed and writes without a B. They must end within the drain bound of
// interface.rst, no new request may be taken before they have, and the next bring-up waits for
// them.
localparam int DC_SLACK = 2;

bit dc_down_q[2];
int dc_r_owed[2];  // R beats owed by every open read
int dc_w_open[2];  // writes without a B
bit dc_r_on[2];
bit dc_w_on[2];
longint unsigned dc_r_from[2];
int dc_r_beats[2];
int dc_r_left[2];
int dc_r_stalls[2];
longint unsigned dc_w_from[2];  // the link-down or a later W beat of an open write
int dc_w_count[2];
int dc_w_left[2];  // writes open at dc_w_from
int dc_b_stalls[2];
int dc_drains[2];
int dc_longest[2];
int dc_worst[2];  // cycles over beats and stalls

function automatic void dc_finish(int s, bit is_read, longint unsigned from, int n, int stalls);
  int used;
  used = int'(kd_tb_pkg::tb_cycle - from);
  if (used > dc_longest[s]) dc_longest[s] = used;
  if (used - n - stalls > dc_worst[s]) dc_worst[s] = used - n - stalls;
  if (used > n + stalls + DC_SLACK)
    kd_tb_pkg::tb_error($sformatf(
                        "%s: %s open at the link-down ended after %0d cycles, bound %0d + %0d + %0d",
                        s ? "B" : "A",
                        is_read ? "reads" : "writes",
                        used,
                        DC_SLACK,
                        n,
                        stalls
                        ));
endfunction

// One clock edge of side s: the handshakes of the cycle that ends at it, then the link-down level
function automatic void dc_step(int s, bit rst_n, bit link_down, bit ar_hs, int ar_len, bit aw_hs,
                                bit w_hs, bit r_hs, bit r_stall, bit b_hs, bit b_stall);
  if (!rst_n) begin
    dc_down_q[s] = 1;
    dc_r_owed[s] = 0;
    dc_w_open[s] = 0;
    dc_r_on[s]   = 0;
    dc_w_on[s]   = 0;
    return;
  end
  if (dc_r_on[s] && r_stall) dc_r_stalls[s]++;
  if (dc_w_on[s] && b_stall) dc_b_stalls[s]++;
  if (ar_hs) begin
    if (dc_r_on[s])
      kd_tb_pkg::tb_error($sformatf("%s: read taken during the link-down drain", s ? "B" : "A"));
    dc_r_owed[s] += ar_len + 1;
  end
  if (aw_hs) begin
    if (dc_w_on[s])
      kd_tb_pkg::tb_error($sformatf("%s: write taken during the link-down drain", s ? "B" : "A"));
    dc_w_open[s]++;
  end
  if (w_hs && dc_w_on[s]) begin
    dc_w_from[s]   = kd_tb_pkg::tb_cycle;
    dc_w_left[s]   = dc_w_count[s];
    dc_b_stalls[s] = 0;
  end
  if (r_hs) begin
    dc_r_owed[s]--;
    if (dc_r_on[s]) begin
      dc_r_left[s]--;
      if (dc_r_left[s] == 0) begin
        dc_r_on[s] = 0;
        dc_finish(s, 1, dc_r_from[s], dc_r_beats[s], dc_r_stalls[s]);
      end
    end
  end
  if (b_hs) begin
    dc_w_open[s]--;
    if (dc_w_on[s]) begin
      dc_w_count[s]--;
      if (dc_w_count[s] == 0) begin
        dc_w_on[s] = 0;
        dc_finish(s, 0, dc_w_from[s], dc_w_left[s], dc_b_stalls[s]);
      end
    end
  end

  // the link-down cycle ends at this edge
  if (link_down && !dc_down_q[s]) begin
    dc_r_on[s] = (dc_r_owed[s] != 0);
    dc_r_from[s] = kd_tb_pkg::tb_cycle;
    dc_r_beats[s] = dc_r_owed[s];
    dc_r_left[s] = dc_r_owed[s];
    dc_r_stalls[s] = 0;
    dc_w_on[s] = (dc_w_open[s] != 0);
    dc_w_from[s] = kd_tb_pkg::tb_cycle;
    dc_w_count[s] = dc_w_open[s];
    dc_w_left[s] = dc_w_open[s];
    dc_b_stalls[s] = 0;
    if (dc_r_on[s] || dc_w_on[s]) dc_drains[s]++;
  end
  // the ports see the link up again from the cycle in which link_down falls
  if (!link_down && dc_down_q[s] && (dc_r_on[s] || dc_w_on[s]))
    kd_tb_pkg::tb_error($sformatf(
                        "%s: link up again with %0d R beats and %0d writes of the link-down drain open",
                        s ? "B" : "A",
                        dc_r_left[s],
                        dc_w_count[s]
                        ));
  dc_down_q[s] = link_down;
endfunction

always @(posedge clk) begin
  dc_step(0, side_if[0].rst_n, g_side[0].u_adapter.link_down,
          side_if[0].s_arvalid && side_if[0].s_arready, int'(side_if[0].s_arlen),
          side_if[0].s_awvalid && side_if[0].s_awready, side_if[0].s_wvalid && side_if[0].s_wready,
          side_if[0].s_rvalid && side_if[0].s_rready, side_if[0].s_rvalid && !side_if[0].s_rready,
          side_if[0].s_bvalid && side_if[0].s_bready, side_if[0].s_bvalid && !side_if[0].s_bready);
  dc_step(1, side_if[1].rst_n, g_side[1].u_adapter.link_down,
          side_if[1].s_arvalid && side_if[1].s_arready, int'(side_if[1].s_arlen),
          side_if[1].s_awvalid && side_if[1].s_awready, side_if[1].s_wvalid && side_if[1].s_wready,
          side_if[1].s_rvalid && side_if[1].s_rready, side_if[1].s_rvalid && !side_if[1].s_rready,
          side_if[1].s_bvalid && side_if[1].s_bready, side_if[1].s_bvalid && !side_if[1].s_bready);
end

final begin
  for (int s = 0; s < 2; s++)
  if (dc_drains[s] != 0)
    $display(
        "RESULT axi_drain %s: %0d link-down drains, longest %0d cycles, worst %0d cycles over beats and stalls (bound %0d)",
        s ? "B" : "A",
        dc_drains[s],
        dc_longest[s],
        dc_worst[s],
        DC_SLACK
    );
end
