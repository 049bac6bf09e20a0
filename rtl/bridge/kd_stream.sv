// AXI4-Stream port: four channels to and from the stream classes, one line per beat.
module kd_stream
  import kd_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_link_down,
    // stream in
    input  logic             i_s_axis_tvalid,
    output logic             o_s_axis_tready,
    input  logic     [511:0] i_s_axis_tdata,
    input  logic     [ 63:0] i_s_axis_tkeep,
    input  logic             i_s_axis_tlast,
    input  logic     [  1:0] i_s_axis_tdest,
    // stream out
    output logic             o_m_axis_tvalid,
    input  logic             i_m_axis_tready,
    output logic     [511:0] o_m_axis_tdata,
    output logic     [ 63:0] o_m_axis_tkeep,
    output logic             o_m_axis_tlast,
    output logic     [  1:0] o_m_axis_tdest,
    output logic             o_m_axis_tuser,
    // lines to classes CL_STR0 to CL_STR3
    output logic     [  3:0] o_tx_valid,
    input  logic     [  3:0] i_tx_ready,
    output kd_line_t [  3:0] o_tx_line,
    // lines from classes CL_STR0 to CL_STR3
    input  logic     [  3:0] i_rx_valid,
    output logic     [  3:0] o_rx_ready,
    input  kd_line_t [  3:0] i_rx_line,
    output logic             o_evt_drop
);

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned CH_W = 2;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned IN_W = DATA_W + KEEP_W + 1 + CH_W + 1;
  localparam int unsigned OUT_W = DATA_W + KEEP_W + 1 + CH_W + 1;

  // RESET GUARD
  logic ready_en_r;
  logic port_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_en_r <= 1'b0;
    end else begin
      ready_en_r <= 1'b1;
    end
  end

  assign port_en = ready_en_r && i_rst_n;

  // ===================== TRANSMIT =====================
  logic in_full;
  logic in_empty;
  logic in_pop;
  logic [DATA_W-1:0] head_data;
  logic [KEEP_W-1:0] head_keep;
  logic head_last;
  logic [CH_W-1:0] head_dest;
  logic head_drop;
  logic head_down;  // the beat was accepted while the link was down
  logic [CHANNELS-1:0] mid_r;  // channel is inside a packet at the input
  logic [CHANNELS-1:0] taint_r;  // rest of the current packet is discarded
  logic [6:0] head_bytes;

  assign o_s_axis_tready = port_en && !in_full;

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(IN_W),
      .DEPTH(2)
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (i_s_axis_tvalid && o_s_axis_tready),
      .i_data ({i_s_axis_tdata, i_s_axis_tkeep, i_s_axis_tlast, i_s_axis_tdest, i_link_down}),
      .o_full (in_full),
      .i_pop  (in_pop),
      .o_data ({head_data, head_keep, head_last, head_dest, head_down}),
      .o_empty(in_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Bytes in the beat; tkeep is contiguous from byte 0
  always_comb begin
    head_bytes = '0;
    for (int b = 0; b < KEEP_W; b++) begin
      if (head_keep[b]) head_bytes = 7'(b + 1);
    end
  end

  // A beat is discarded when the link was down as it was accepted, or is down as it leaves.
  assign head_drop = head_down || i_link_down || taint_r[head_dest];

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_tx_valid[c] = !in_empty && !head_drop && (head_dest == CH_W'(c));
      o_tx_line[c].som = !mid_r[c];
      o_tx_line[c].eom = head_last;
      o_tx_line[c].bytes = 6'(head_bytes - 1'b1);
      o_tx_line[c].data = head_data;
    end
  end

  assign in_pop = !in_empty && (head_drop || i_tx_ready[head_dest]);
  assign o_evt_drop = in_pop && head_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_r   <= '0;
      taint_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (in_pop && (head_dest == CH_W'(c))) begin
          mid_r[c] <= !head_last;
          if (head_drop) taint_r[c] <= !head_last;
          else taint_r[c] <= taint_r[c] || (i_link_down && mid_r[c]);
        end else begin
          // A packet cut by link-down loses its tail too.
          taint_r[c] <= taint_r[c] || (i_link_down && mid_r[c]);
        end
      end
    end
  end

  // ===================== RECEIVE =====================
  logic out_full;
  logic out_empty;
  logic out_push;
  logic [OUT_W-1:0] out_data;
  logic busy_r;  // a packet is being delivered on m_axis
  logic [CH_W-1:0] cur_r;  // its channel
  logic [CH_W-1:0] rr_r;  // first channel to consider at the next packet
  logic [CHANNELS-1:0] resync_r;  // drop lines until a message start after link-down
  logic [CH_W-1:0] grant;
  logic grant_valid;
  logic [CHANNELS-1:0] stale;
  logic forward;
  logic cut;
  logic cut_wait_r;  // a cut packet still owes its closing beat
  kd_line_t grant_line;
  logic [KEEP_W-1:0] grant_keep;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      stale[c] = resync_r[c] && i_rx_valid[c] && !i_rx_line[c].som;
    end
  end

  // Round robin among channels with a message start, held to the end of the packet
  always_comb begin
    grant = cur_r;
    grant_valid = busy_r && i_rx_valid[cur_r];
    if (!busy_r) begin
      for (int k = CHANNELS - 1; k >= 0; k--) begin
        if (i_rx_valid[CH_W'(32'(rr_r)+k)] && !stale[CH_W'(32'(rr_r)+k)]) begin
          grant = CH_W'(32'(rr_r) + k);
          grant_valid = 1'b1;
        end
      end
    end
  end

  assign grant_line = i_rx_line[grant];
  // The closing beat of a cut packet waits for room, also past the link-down, and nothing of a new
  // packet goes out before it.
  assign cut = busy_r && (i_link_down || cut_wait_r);
  assign forward = grant_valid && !i_link_down && !cut && !out_full;
  assign out_push = forward || (cut && !out_full);

  always_comb begin
    for (int b = 0; b < KEEP_W; b++) begin
      grant_keep[b] = (b <= 32'(grant_line.bytes));
    end
  end

  always_comb begin
    if (cut) out_data = {{DATA_W{1'b0}}, {KEEP_W{1'b0}}, 1'b1, cur_r, 1'b1};
    else out_data = {grant_line.data, grant_keep, grant_line.eom, grant, 1'b0};
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (!port_en) o_rx_ready[c] = 1'b0;
      else if (i_link_down || stale[c]) o_rx_ready[c] = 1'b1;
      else o_rx_ready[c] = forward && (grant == CH_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      cur_r      <= '0;
      rr_r       <= '0;
      resync_r   <= '1;
      cut_wait_r <= 1'b0;
    end else begin
      cut_wait_r <= cut && out_full;
      if (i_link_down) resync_r <= '1;
      else begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (i_rx_valid[c] && i_rx_line[c].som) resync_r[c] <= 1'b0;
        end
      end
      if (cut && !out_full) begin
        busy_r <= 1'b0;
      end else if (forward) begin
        busy_r <= !grant_line.eom;
        cur_r  <= grant;
        if (grant_line.eom) rr_r <= grant + 1'b1;
      end
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  // Occupancy is not needed; full and empty suffice.
  kd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (out_push),
      .i_data (out_data),
      .o_full (out_full),
      .i_pop  (o_m_axis_tvalid && i_m_axis_tready),
      .o_data ({o_m_axis_tdata, o_m_axis_tkeep, o_m_axis_tlast, o_m_axis_tdest, o_m_axis_tuser}),
      .o_empty(out_empty),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_m_axis_tvalid = !out_empty && i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axis_tvalid && !o_s_axis_tready |=> i_s_axis_tvalid && $stable(
      {i_s_axis_tdata, i_s_axis_tkeep, i_s_axis_tlast, i_s_axis_tdest}
  ));
  a_in_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axis_tvalid |-> i_s_axis_tkeep[0]
                   && ((i_s_axis_tkeep & (i_s_axis_tkeep + 1'b1)) == '0));
  a_in_partial_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axis_tvalid && !i_s_axis_tlast |-> &i_s_axis_tkeep);
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid && $stable(
      {o_m_axis_tdata, o_m_axis_tkeep, o_m_axis_tlast, o_m_axis_tdest, o_m_axis_tuser}
  ));
  a_cut_closes_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_wait_r |-> busy_r && !forward);
  a_packet_starts_with_som :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward && !busy_r |-> grant_line.som);
  // No ready or valid in reset or in the first cycle after it
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(
      i_rst_n
  ) |-> !o_s_axis_tready && (o_rx_ready == '0));
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || !$past(i_rst_n) |-> !o_m_axis_tvalid);
  // Valids towards the link layer may stay up in the first cycle of reset, which the link layer spends
  // in reset too, so the reset input does not reach its logic. The flag skips the first edge of a run,
  // before any register has seen reset.
  bit reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) reset_edge_seen <= 1'b1;
  a_no_link_valid_after_reset :
  assert property (@(posedge i_clk) reset_edge_seen && !$past(i_rst_n) |-> (o_tx_valid == '0));
  a_one_tx_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_tx_valid));
  for (genvar c = 0; c < CHANNELS; c++) begin : g_line_assert
    a_tx_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down)
                     o_tx_valid[c] && !i_tx_ready[c] |=> o_tx_valid[c] && $stable(
        o_tx_line[c]
    ));
    a_rx_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rx_valid[c] && !o_rx_ready[c] |=> i_rx_valid[c] && $stable(
        i_rx_line[c]
    ));
  end
`endif

endmodule
