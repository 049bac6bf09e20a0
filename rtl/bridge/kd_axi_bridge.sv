// AXI4 bridge: subordinate and manager ports carried over the four AXI classes.
module kd_axi_bridge
  import kd_pkg::*;
  import kd_axi_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_link_down,
    output logic                      o_drain_busy,      // requests from before a link-down open
    // SUBORDINATE PORT
    input  logic                      i_s_axi_awvalid,
    output logic                      o_s_axi_awready,
    input  logic     [  AXI_ID_W-1:0] i_s_axi_awid,
    input  logic     [AXI_ADDR_W-1:0] i_s_axi_awaddr,
    input  logic     [ AXI_LEN_W-1:0] i_s_axi_awlen,
    input  logic     [           2:0] i_s_axi_awsize,
    input  logic     [           1:0] i_s_axi_awburst,
    input  logic                      i_s_axi_awlock,
    input  logic     [           3:0] i_s_axi_awcache,
    input  logic     [           2:0] i_s_axi_awprot,
    input  logic     [           3:0] i_s_axi_awqos,
    input  logic     [           3:0] i_s_axi_awregion,
    input  logic                      i_s_axi_wvalid,
    output logic                      o_s_axi_wready,
    input  logic     [AXI_DATA_W-1:0] i_s_axi_wdata,
    input  logic     [AXI_STRB_W-1:0] i_s_axi_wstrb,
    input  logic                      i_s_axi_wlast,
    output logic                      o_s_axi_bvalid,
    input  logic                      i_s_axi_bready,
    output logic     [  AXI_ID_W-1:0] o_s_axi_bid,
    output logic     [           1:0] o_s_axi_bresp,
    input  logic                      i_s_axi_arvalid,
    output logic                      o_s_axi_arready,
    input  logic     [  AXI_ID_W-1:0] i_s_axi_arid,
    input  logic     [AXI_ADDR_W-1:0] i_s_axi_araddr,
    input  logic     [ AXI_LEN_W-1:0] i_s_axi_arlen,
    input  logic     [           2:0] i_s_axi_arsize,
    input  logic     [           1:0] i_s_axi_arburst,
    input  logic                      i_s_axi_arlock,
    input  logic     [           3:0] i_s_axi_arcache,
    input  logic     [           2:0] i_s_axi_arprot,
    input  logic     [           3:0] i_s_axi_arqos,
    input  logic     [           3:0] i_s_axi_arregion,
    output logic                      o_s_axi_rvalid,
    input  logic                      i_s_axi_rready,
    output logic     [  AXI_ID_W-1:0] o_s_axi_rid,
    output logic     [AXI_DATA_W-1:0] o_s_axi_rdata,
    output logic     [           1:0] o_s_axi_rresp,
    output logic                      o_s_axi_rlast,
    // MANAGER PORT
    output logic                      o_m_axi_awvalid,
    input  logic                      i_m_axi_awready,
    output logic     [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic     [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic     [ AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic     [           2:0] o_m_axi_awsize,
    output logic     [           1:0] o_m_axi_awburst,
    output logic                      o_m_axi_awlock,
    output logic     [           3:0] o_m_axi_awcache,
    output logic     [           2:0] o_m_axi_awprot,
    output logic     [           3:0] o_m_axi_awqos,
    output logic     [           3:0] o_m_axi_awregion,
    output logic                      o_m_axi_wvalid,
    input  logic                      i_m_axi_wready,
    output logic     [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic     [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                      o_m_axi_wlast,
    input  logic                      i_m_axi_bvalid,
    output logic                      o_m_axi_bready,
    input  logic     [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic     [           1:0] i_m_axi_bresp,
    output logic                      o_m_axi_arvalid,
    input  logic                      i_m_axi_arready,
    output logic     [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic     [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic     [ AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic     [           2:0] o_m_axi_arsize,
    output logic     [           1:0] o_m_axi_arburst,
    output logic                      o_m_axi_arlock,
    output logic     [           3:0] o_m_axi_arcache,
    output logic     [           2:0] o_m_axi_arprot,
    output logic     [           3:0] o_m_axi_arqos,
    output logic     [           3:0] o_m_axi_arregion,
    input  logic                      i_m_axi_rvalid,
    output logic                      o_m_axi_rready,
    input  logic     [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic     [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic     [           1:0] i_m_axi_rresp,
    input  logic                      i_m_axi_rlast,
    // CLASS LINE STREAMS (index = kd_class_e)
    output logic     [           3:0] o_tx_valid,
    input  logic     [           3:0] i_tx_ready,
    output kd_line_t [           3:0] o_tx_line,
    input  logic     [           3:0] i_rx_valid,
    output logic     [           3:0] o_rx_ready,
    input  kd_line_t [           3:0] i_rx_line
);

  localparam int unsigned IX_WREQ = int'(CL_WREQ);
  localparam int unsigned IX_RREQ = int'(CL_RREQ);
  localparam int unsigned IX_RRESP = int'(CL_RRESP);
  localparam int unsigned IX_WRESP = int'(CL_WRESP);

  kd_axi_ax_t s_aw;
  kd_axi_ax_t s_ar;
  kd_axi_ax_t m_aw;
  kd_axi_ax_t m_ar;
  logic [AXI_CNT_W-1:0] sub_rd_count;
  logic [AXI_CNT_W-1:0] sub_wr_count;
  logic [AXI_CNT_W-1:0] mgr_rd_count;
  logic [AXI_CNT_W-1:0] mgr_wr_count;

  // ADDRESS CHANNEL BUNDLES
  always_comb begin
    s_aw.id     = i_s_axi_awid;
    s_aw.addr   = i_s_axi_awaddr;
    s_aw.len    = i_s_axi_awlen;
    s_aw.size   = i_s_axi_awsize;
    s_aw.burst  = i_s_axi_awburst;
    s_aw.lock   = i_s_axi_awlock;
    s_aw.cache  = i_s_axi_awcache;
    s_aw.prot   = i_s_axi_awprot;
    s_aw.qos    = i_s_axi_awqos;
    s_aw.region = i_s_axi_awregion;
    s_ar.id     = i_s_axi_arid;
    s_ar.addr   = i_s_axi_araddr;
    s_ar.len    = i_s_axi_arlen;
    s_ar.size   = i_s_axi_arsize;
    s_ar.burst  = i_s_axi_arburst;
    s_ar.lock   = i_s_axi_arlock;
    s_ar.cache  = i_s_axi_arcache;
    s_ar.prot   = i_s_axi_arprot;
    s_ar.qos    = i_s_axi_arqos;
    s_ar.region = i_s_axi_arregion;
  end

  assign o_m_axi_awid     = m_aw.id;
  assign o_m_axi_awaddr   = m_aw.addr;
  assign o_m_axi_awlen    = m_aw.len;
  assign o_m_axi_awsize   = m_aw.size;
  assign o_m_axi_awburst  = m_aw.burst;
  assign o_m_axi_awlock   = m_aw.lock;
  assign o_m_axi_awcache  = m_aw.cache;
  assign o_m_axi_awprot   = m_aw.prot;
  assign o_m_axi_awqos    = m_aw.qos;
  assign o_m_axi_awregion = m_aw.region;
  assign o_m_axi_arid     = m_ar.id;
  assign o_m_axi_araddr   = m_ar.addr;
  assign o_m_axi_arlen    = m_ar.len;
  assign o_m_axi_arsize   = m_ar.size;
  assign o_m_axi_arburst  = m_ar.burst;
  assign o_m_axi_arlock   = m_ar.lock;
  assign o_m_axi_arcache  = m_ar.cache;
  assign o_m_axi_arprot   = m_ar.prot;
  assign o_m_axi_arqos    = m_ar.qos;
  assign o_m_axi_arregion = m_ar.region;

  // SUBORDINATE SIDE
  kd_axi_sub u_sub (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_down  (i_link_down),
      .i_awvalid    (i_s_axi_awvalid),
      .o_awready    (o_s_axi_awready),
      .i_aw         (s_aw),
      .i_wvalid     (i_s_axi_wvalid),
      .o_wready     (o_s_axi_wready),
      .i_wdata      (i_s_axi_wdata),
      .i_wstrb      (i_s_axi_wstrb),
      .i_wlast      (i_s_axi_wlast),
      .o_bvalid     (o_s_axi_bvalid),
      .i_bready     (i_s_axi_bready),
      .o_bid        (o_s_axi_bid),
      .o_bresp      (o_s_axi_bresp),
      .i_arvalid    (i_s_axi_arvalid),
      .o_arready    (o_s_axi_arready),
      .i_ar         (s_ar),
      .o_rvalid     (o_s_axi_rvalid),
      .i_rready     (i_s_axi_rready),
      .o_rid        (o_s_axi_rid),
      .o_rdata      (o_s_axi_rdata),
      .o_rresp      (o_s_axi_rresp),
      .o_rlast      (o_s_axi_rlast),
      .o_wreq_valid (o_tx_valid[IX_WREQ]),
      .i_wreq_ready (i_tx_ready[IX_WREQ]),
      .o_wreq_line  (o_tx_line[IX_WREQ]),
      .o_rreq_valid (o_tx_valid[IX_RREQ]),
      .i_rreq_ready (i_tx_ready[IX_RREQ]),
      .o_rreq_line  (o_tx_line[IX_RREQ]),
      .i_rresp_valid(i_rx_valid[IX_RRESP]),
      .o_rresp_ready(o_rx_ready[IX_RRESP]),
      .i_rresp_line (i_rx_line[IX_RRESP]),
      .i_wresp_valid(i_rx_valid[IX_WRESP]),
      .o_wresp_ready(o_rx_ready[IX_WRESP]),
      .i_wresp_line (i_rx_line[IX_WRESP]),
      .o_rd_count   (sub_rd_count),
      .o_wr_count   (sub_wr_count),
      .o_drain_busy (o_drain_busy)
  );

  // MANAGER SIDE
  kd_axi_mgr u_mgr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_down  (i_link_down),
      .o_awvalid    (o_m_axi_awvalid),
      .i_awready    (i_m_axi_awready),
      .o_aw         (m_aw),
      .o_wvalid     (o_m_axi_wvalid),
      .i_wready     (i_m_axi_wready),
      .o_wdata      (o_m_axi_wdata),
      .o_wstrb      (o_m_axi_wstrb),
      .o_wlast      (o_m_axi_wlast),
      .i_bvalid     (i_m_axi_bvalid),
      .o_bready     (o_m_axi_bready),
      .i_bid        (i_m_axi_bid),
      .i_bresp      (i_m_axi_bresp),
      .o_arvalid    (o_m_axi_arvalid),
      .i_arready    (i_m_axi_arready),
      .o_ar         (m_ar),
      .i_rvalid     (i_m_axi_rvalid),
      .o_rready     (o_m_axi_rready),
      .i_rid        (i_m_axi_rid),
      .i_rdata      (i_m_axi_rdata),
      .i_rresp      (i_m_axi_rresp),
      .i_rlast      (i_m_axi_rlast),
      .i_wreq_valid (i_rx_valid[IX_WREQ]),
      .o_wreq_ready (o_rx_ready[IX_WREQ]),
      .i_wreq_line  (i_rx_line[IX_WREQ]),
      .i_rreq_valid (i_rx_valid[IX_RREQ]),
      .o_rreq_ready (o_rx_ready[IX_RREQ]),
      .i_rreq_line  (i_rx_line[IX_RREQ]),
      .o_rresp_valid(o_tx_valid[IX_RRESP]),
      .i_rresp_ready(i_tx_ready[IX_RRESP]),
      .o_rresp_line (o_tx_line[IX_RRESP]),
      .o_wresp_valid(o_tx_valid[IX_WRESP]),
      .i_wresp_ready(i_tx_ready[IX_WRESP]),
      .o_wresp_line (o_tx_line[IX_WRESP]),
      .o_rd_count   (mgr_rd_count),
      .o_wr_count   (mgr_wr_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Valid is held until ready, with a stable payload
  a_s_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axi_awvalid && !o_s_axi_awready |=> i_s_axi_awvalid && $stable(
      s_aw
  ));
  a_s_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axi_wvalid && !o_s_axi_wready |=> i_s_axi_wvalid
                   && $stable(
      {i_s_axi_wdata, i_s_axi_wstrb, i_s_axi_wlast}
  ));
  a_s_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axi_arvalid && !o_s_axi_arready |=> i_s_axi_arvalid && $stable(
      s_ar
  ));
  a_s_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s_axi_bvalid && !i_s_axi_bready |=> o_s_axi_bvalid
                   && $stable(
      {o_s_axi_bid, o_s_axi_bresp}
  ));
  a_s_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s_axi_rvalid && !i_s_axi_rready |=> o_s_axi_rvalid
                   && $stable(
      {o_s_axi_rid, o_s_axi_rdata, o_s_axi_rresp, o_s_axi_rlast}
  ));
  a_m_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      m_aw
  ));
  a_m_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid
                   && $stable(
      {o_m_axi_wdata, o_m_axi_wstrb, o_m_axi_wlast}
  ));
  a_m_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      m_ar
  ));
  a_m_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_m_axi_bvalid && !o_m_axi_bready |=> i_m_axi_bvalid
                   && $stable(
      {i_m_axi_bid, i_m_axi_bresp}
  ));
  a_m_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_m_axi_rvalid && !o_m_axi_rready |=> i_m_axi_rvalid
                   && $stable(
      {i_m_axi_rid, i_m_axi_rdata, i_m_axi_rresp, i_m_axi_rlast}
  ));

  // Class lines are held until taken, except that link-down withdraws them
  for (genvar c = 0; c < 4; c++) begin : g_line_assert
    a_tx_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_down)
                     o_tx_valid[c] && !i_tx_ready[c] |=> $past(
        i_link_down
    ) || (o_tx_valid[c] && $stable(
        o_tx_line[c]
    )));
  end

  // Outstanding limits
  a_sub_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(sub_rd_count) <= AXI_MAX_OUTSTANDING);
  a_sub_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(sub_wr_count) <= AXI_MAX_OUTSTANDING);
  a_sub_ar_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(sub_rd_count) == AXI_MAX_OUTSTANDING |-> !o_s_axi_arready);
  a_sub_aw_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(sub_wr_count) == AXI_MAX_OUTSTANDING |-> !o_s_axi_awready);
  a_mgr_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(mgr_rd_count) <= AXI_MAX_OUTSTANDING);
  a_mgr_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(mgr_wr_count) <= AXI_MAX_OUTSTANDING);
`endif

endmodule
