`timescale 1ns / 1ps

// Two adapters back to back through the lane model.
module tb_top;

  logic clk = 1'b0;

  // 480 MHz modelled as a 2 ns period
  always #1 clk = ~clk;

  kd_tb_if side_if[2] (.clk(clk));

  // ADAPTERS
  for (genvar s = 0; s < 2; s++) begin : g_side
    kd_adapter u_adapter (
        .i_clk           (clk),
        .i_rst_n         (side_if[s].rst_n),
        .i_leader        (side_if[s].leader),
        .o_phy_tx_data   (side_if[s].phy_tx_data),
        .i_phy_rx_data   (side_if[s].phy_rx_data),
        .o_sb_tx_valid   (side_if[s].sb_tx_valid),
        .o_sb_tx_data    (side_if[s].sb_tx_data),
        .i_sb_rx_valid   (side_if[s].sb_rx_valid),
        .i_sb_rx_data    (side_if[s].sb_rx_data),
        .i_s_axi_awvalid (side_if[s].s_awvalid),
        .o_s_axi_awready (side_if[s].s_awready),
        .i_s_axi_awid    (side_if[s].s_awid),
        .i_s_axi_awaddr  (side_if[s].s_awaddr),
        .i_s_axi_awlen   (side_if[s].s_awlen),
        .i_s_axi_awsize  (side_if[s].s_awsize),
        .i_s_axi_awburst (side_if[s].s_awburst),
        .i_s_axi_awlock  (side_if[s].s_awlock),
        .i_s_axi_awcache (side_if[s].s_awcache),
        .i_s_axi_awprot  (side_if[s].s_awprot),
        .i_s_axi_awqos   (side_if[s].s_awqos),
        .i_s_axi_awregion(side_if[s].s_awregion),
        .i_s_axi_wvalid  (side_if[s].s_wvalid),
        .o_s_axi_wready  (side_if[s].s_wready),
        .i_s_axi_wdata   (side_if[s].s_wdata),
        .i_s_axi_wstrb   (side_if[s].s_wstrb),
        .i_s_axi_wlast   (side_if[s].s_wlast),
        .o_s_axi_bvalid  (side_if[s].s_bvalid),
        .i_s_axi_bready  (side_if[s].s_bready),
        .o_s_axi_bid     (side_if[s].s_bid),
        .o_s_axi_bresp   (side_if[s].s_bresp),
        .i_s_axi_arvalid (side_if[s].s_arvalid),
        .o_s_axi_arready (side_if[s].s_arready),
        .i_s_axi_arid    (side_if[s].s_arid),
        .i_s_axi_araddr  (side_if[s].s_araddr),
        .i_s_axi_arlen   (side_if[s].s_arlen),
        .i_s_axi_arsize  (side_if[s].s_arsize),
        .i_s_axi_arburst (side_if[s].s_arburst),
        .i_s_axi_arlock  (side_if[s].s_arlock),
        .i_s_axi_arcache (side_if[s].s_arcache),
        .i_s_axi_arprot  (side_if[s].s_arprot),
        .i_s_axi_arqos   (side_if[s].s_arqos),
        .i_s_axi_arregion(side_if[s].s_arregion),
        .o_s_axi_rvalid  (side_if[s].s_rvalid),
        .i_s_axi_rready  (side_if[s].s_rready),
        .o_s_axi_rid     (side_if[s].s_rid),
        .o_s_axi_rdata   (side_if[s].s_rdata),
        .o_s_axi_rresp   (side_if[s].s_rresp),
        .o_s_axi_rlast   (side_if[s].s_rlast),
        .o_m_axi_awvalid (side_if[s].m_awvalid),
        .i_m_axi_awready (side_if[s].m_awready),
        .o_m_axi_awid    (side_if[s].m_awid),
        .o_m_axi_awaddr  (side_if[s].m_awaddr),
        .o_m_axi_awlen   (side_if[s].m_awlen),
        .o_m_axi_awsize  (side_if[s].m_awsize),
        .o_m_axi_awburst (side_if[s].m_awburst),
        .o_m_axi_awlock  (side_if[s].m_awlock),
        .o_m_axi_awcache (side_if[s].m_awcache),
        .o_m_axi_awprot  (side_if[s].m_awprot),
        .o_m_axi_awqos   (side_if[s].m_awqos),
        .o_m_axi_awregion(side_if[s].m_awregion),
        .o_m_axi_wvalid  (side_if[s].m_wvalid),
        .i_m_axi_wready  (side_if[s].m_wready),
        .o_m_axi_wdata   (side_if[s].m_wdata),
        .o_m_axi_wstrb   (side_if[s].m_wstrb),
        .o_m_axi_wlast   (side_if[s].m_wlast),
        .i_m_axi_bvalid  (side_if[s].m_bvalid),
        .o_m_axi_bready  (side_if[s].m_bready),
        .i_m_axi_bid     (side_if[s].m_bid),
        .i_m_axi_bresp   (side_if[s].m_bresp),
        .o_m_axi_arvalid (side_if[s].m_arvalid),
        .i_m_axi_arready (side_if[s].m_arready),
        .o_m_axi_arid    (side_if[s].m_arid),
        .o_m_axi_araddr  (side_if[s].m_araddr),
        .o_m_axi_arlen   (side_if[s].m_arlen),
        .o_m_axi_arsize  (side_if[s].m_arsize),
        .o_m_axi_arburst (side_if[s].m_arburst),
        .o_m_axi_arlock  (side_if[s].m_arlock),
        .o_m_axi_arcache (side_if[s].m_arcache),
        .o_m_axi_arprot  (side_if[s].m_arprot),
        .o_m_axi_arqos   (side_if[s].m_arqos),
        .o_m_axi_arregion(side_if[s].m_arregion),
        .i_m_axi_rvalid  (side_if[s].m_rvalid),
        .o_m_axi_rready  (side_if[s].m_rready),
        .i_m_axi_rid     (side_if[s].m_rid),
        .i_m_axi_rdata   (side_if[s].m_rdata),
        .i_m_axi_rresp   (side_if[s].m_rresp),
        .i_m_axi_rlast   (side_if[s].m_rlast),
        .i_s_axis_tvalid (side_if[s].s_tvalid),
        .o_s_axis_tready (side_if[s].s_tready),
        .i_s_axis_tdata  (side_if[s].s_tdata),
        .i_s_axis_tkeep  (side_if[s].s_tkeep),
        .i_s_axis_tlast  (side_if[s].s_tlast),
        .i_s_axis_tdest  (side_if[s].s_tdest),
        .o_m_axis_tvalid (side_if[s].m_tvalid),
        .i_m_axis_tready (side_if[s].m_tready),
        .o_m_axis_tdata  (side_if[s].m_tdata),
        .o_m_axis_tkeep  (side_if[s].m_tkeep),
        .o_m_axis_tlast  (side_if[s].m_tlast),
        .o_m_axis_tdest  (side_if[s].m_tdest),
        .o_m_axis_tuser  (side_if[s].m_tuser),
        .i_ll_valid      (side_if[s].ll_valid),
        .o_ll_ready      (side_if[s].ll_ready),
        .i_ll_data       (side_if[s].ll_data),
        .i_ll_tag        (side_if[s].ll_tag),
        .i_ll_len        (side_if[s].ll_len),
        .o_llo_valid     (side_if[s].llo_valid),
        .o_llo_data      (side_if[s].llo_data),
        .o_llo_last      (side_if[s].llo_last),
        .o_llo_final     (side_if[s].llo_final),
        .o_llo_tag       (side_if[s].llo_tag),
        .o_llo_len       (side_if[s].llo_len),
        .o_llo_index     (side_if[s].llo_index),
        .o_llv_valid     (side_if[s].llv_valid),
        .o_llv_index     (side_if[s].llv_index),
        .o_llv_tag       (side_if[s].llv_tag),
        .o_llv_commit    (side_if[s].llv_commit),
        .o_llv_reason    (side_if[s].llv_reason),
        .o_llv2_valid    (side_if[s].llv2_valid),
        .o_llv2_index    (side_if[s].llv2_index),
        .o_llv2_tag      (side_if[s].llv2_tag),
        .o_llv2_commit   (side_if[s].llv2_commit),
        .o_llv2_reason   (side_if[s].llv2_reason),
        .i_apb_psel      (side_if[s].psel),
        .i_apb_penable   (side_if[s].penable),
        .i_apb_pwrite    (side_if[s].pwrite),
        .i_apb_paddr     (side_if[s].paddr),
        .i_apb_pwdata    (side_if[s].pwdata),
        .i_apb_pstrb     (side_if[s].pstrb),
        .i_apb_pprot     (side_if[s].pprot),
        .o_apb_pready    (side_if[s].pready),
        .o_apb_prdata    (side_if[s].prdata),
        .o_apb_pslverr   (side_if[s].pslverr),
        .o_irq           (side_if[s].irq),
        .o_link_up       (side_if[s].link_up),
        .o_tx_flit_start (side_if[s].tx_flit_start)
    );
  end

  // PROBES INSIDE THE ADAPTERS
  // The credit loop probes and the drain and hold checks read wires inside kd_adapter (link_down among
  // them). A netlist does not keep those names, so netlist builds (KD_NETSIM) leave them out.
`ifndef KD_NETSIM
  `include "tb_credit_loop.svh"
  `include "tb_drain_check.svh"

  // Occupancy of the final copy queue in the LL joiner and the held window message of the packer,
  // read at the falling edge so that both carry the cycle number the test loop sees
  for (genvar s = 0; s < 2; s++) begin : g_ll_probe
    always @(negedge clk) begin
      if (side_if[s].rst_n)
        kd_tb_pkg::kd_tests::probe_ll(
            s,
            int'(g_side[s].u_adapter.u_link_rx.u_join.u_fc_fifo.o_count),
            g_side[s].u_adapter.u_link_tx.u_packer.u_assembly.o_held
        );
    end
  end
`endif

  // RESET
  // Every ready and valid output is low while i_rst_n is low and in the first cycle after it rises.
  // The first cycle of the run is left out: no clock edge has reset the logic yet.
  for (genvar s = 0; s < 2; s++) begin : g_reset_check
    logic rst_n_q;
    logic in_reset;

    always_ff @(posedge clk) rst_n_q <= side_if[s].rst_n;
    assign in_reset = !side_if[s].rst_n || !rst_n_q;
    a_pready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].pready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_apb_pready high in reset or the first cycle after", s ? "B" : "A"));
    a_s_awready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].s_awready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_s_axi_awready high in reset or the first cycle after", s ? "B" : "A"));
    a_s_wready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].s_wready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_s_axi_wready high in reset or the first cycle after", s ? "B" : "A"));
    a_s_arready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].s_arready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_s_axi_arready high in reset or the first cycle after", s ? "B" : "A"));
    a_m_bready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].m_bready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_m_axi_bready high in reset or the first cycle after", s ? "B" : "A"));
    a_m_rready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].m_rready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_m_axi_rready high in reset or the first cycle after", s ? "B" : "A"));
    a_s_tready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].s_tready)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_s_axis_tready high in reset or the first cycle after", s ? "B" : "A"));
    a_ll_ready_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].ll_ready)
    else
      kd_tb_pkg::tb_error($sformatf(
                          "%s: o_ll_ready high in reset or the first cycle after", s ? "B" : "A"));
    a_s_bvalid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].s_bvalid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_s_axi_bvalid high in reset or the first cycle after", s ? "B" : "A"));
    a_s_rvalid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].s_rvalid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_s_axi_rvalid high in reset or the first cycle after", s ? "B" : "A"));
    a_m_awvalid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].m_awvalid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_m_axi_awvalid high in reset or the first cycle after", s ? "B" : "A"));
    a_m_wvalid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].m_wvalid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_m_axi_wvalid high in reset or the first cycle after", s ? "B" : "A"));
    a_m_arvalid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].m_arvalid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_m_axi_arvalid high in reset or the first cycle after", s ? "B" : "A"));
    a_m_tvalid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].m_tvalid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_m_axis_tvalid high in reset or the first cycle after", s ? "B" : "A"));
    a_llo_valid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].llo_valid)
    else
      kd_tb_pkg::tb_error($sformatf(
                          "%s: o_llo_valid high in reset or the first cycle after", s ? "B" : "A"));
    a_llv_valid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].llv_valid)
    else
      kd_tb_pkg::tb_error($sformatf(
                          "%s: o_llv_valid high in reset or the first cycle after", s ? "B" : "A"));
    a_sb_tx_valid_reset :
    assert property (@(posedge clk) disable iff (kd_tb_pkg::tb_cycle < 2) in_reset |-> !side_if[s].sb_tx_valid)
    else
      kd_tb_pkg::tb_error(
          $sformatf("%s: o_sb_tx_valid high in reset or the first cycle after", s ? "B" : "A"));
  end

  // TEST
  kd_tb_pkg::kd_env env;

  initial begin
    env = new(side_if[0], side_if[1]);
    env.run_test();
  end

`ifndef KD_NETSIM
  `include "tb_hold_check.svh"
`endif

  // COVERAGE
  `include "tb_cover.svh"

endmodule
