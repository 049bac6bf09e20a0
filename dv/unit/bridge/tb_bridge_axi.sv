// AXI loopback: subordinate lines to the manager through a link model, manager on a responder model.
module tb_bridge_axi;
  import kd_pkg::*;
  import kd_axi_pkg::*;

  localparam int unsigned CLASSES = 4;
  localparam int unsigned TXNS = 3000;  // transactions per direction after the first link-up
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned ID_POOL = 12;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  // ===================== DUT =====================
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_link_down = 1'b1;

  logic s_awvalid, s_awready;
  kd_axi_ax_t s_aw;
  logic s_wvalid, s_wready;
  logic [AXI_DATA_W-1:0] s_wdata;
  logic [AXI_STRB_W-1:0] s_wstrb;
  logic s_wlast;
  logic s_bvalid, s_bready;
  logic [AXI_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid, s_arready;
  kd_axi_ax_t s_ar;
  logic s_rvalid, s_rready;
  logic [AXI_ID_W-1:0] s_rid;
  logic [AXI_DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;

  logic m_awvalid, m_awready;
  kd_axi_ax_t m_aw;
  logic m_wvalid, m_wready;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid, m_bready;
  logic [AXI_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_arvalid, m_arready;
  kd_axi_ax_t m_ar;
  logic m_rvalid, m_rready;
  logic [AXI_ID_W-1:0] m_rid;
  logic [AXI_DATA_W-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;

  logic [3:0] tx_valid;
  logic [3:0] tx_ready;
  kd_line_t [3:0] tx_line;
  logic [3:0] rx_valid;
  logic [3:0] rx_ready;
  kd_line_t [3:0] rx_line;

  kd_axi_bridge dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_down     (i_link_down),
      .i_s_axi_awvalid (s_awvalid),
      .o_s_axi_awready (s_awready),
      .i_s_axi_awid    (s_aw.id),
      .i_s_axi_awaddr  (s_aw.addr),
      .i_s_axi_awlen   (s_aw.len),
      .i_s_axi_awsize  (s_aw.size),
      .i_s_axi_awburst (s_aw.burst),
      .i_s_axi_awlock  (s_aw.lock),
      .i_s_axi_awcache (s_aw.cache),
      .i_s_axi_awprot  (s_aw.prot),
      .i_s_axi_awqos   (s_aw.qos),
      .i_s_axi_awregion(s_aw.region),
      .i_s_axi_wvalid  (s_wvalid),
      .o_s_axi_wready  (s_wready),
      .i_s_axi_wdata   (s_wdata),
      .i_s_axi_wstrb   (s_wstrb),
      .i_s_axi_wlast   (s_wlast),
      .o_s_axi_bvalid  (s_bvalid),
      .i_s_axi_bready  (s_bready),
      .o_s_axi_bid     (s_bid),
      .o_s_axi_bresp   (s_bresp),
      .i_s_axi_arvalid (s_arvalid),
      .o_s_axi_arready (s_arready),
      .i_s_axi_arid    (s_ar.id),
      .i_s_axi_araddr  (s_ar.addr),
      .i_s_axi_arlen   (s_ar.len),
      .i_s_axi_arsize  (s_ar.size),
      .i_s_axi_arburst (s_ar.burst),
      .i_s_axi_arlock  (s_ar.lock),
      .i_s_axi_arcache (s_ar.cache),
      .i_s_axi_arprot  (s_ar.prot),
      .i_s_axi_arqos   (s_ar.qos),
      .i_s_axi_arregion(s_ar.region),
      .o_s_axi_rvalid  (s_rvalid),
      .i_s_axi_rready  (s_rready),
      .o_s_axi_rid     (s_rid),
      .o_s_axi_rdata   (s_rdata),
      .o_s_axi_rresp   (s_rresp),
      .o_s_axi_rlast   (s_rlast),
      .o_m_axi_awvalid (m_awvalid),
      .i_m_axi_awready (m_awready),
      .o_m_axi_awid    (m_aw.id),
      .o_m_axi_awaddr  (m_aw.addr),
      .o_m_axi_awlen   (m_aw.len),
      .o_m_axi_awsize  (m_aw.size),
      .o_m_axi_awburst (m_aw.burst),
      .o_m_axi_awlock  (m_aw.lock),
      .o_m_axi_awcache (m_aw.cache),
      .o_m_axi_awprot  (m_aw.prot),
      .o_m_axi_awqos   (m_aw.qos),
      .o_m_axi_awregion(m_aw.region),
      .o_m_axi_wvalid  (m_wvalid),
      .i_m_axi_wready  (m_wready),
      .o_m_axi_wdata   (m_wdata),
      .o_m_axi_wstrb   (m_wstrb),
      .o_m_axi_wlast   (m_wlast),
      .i_m_axi_bvalid  (m_bvalid),
      .o_m_axi_bready  (m_bready),
      .i_m_axi_bid     (m_bid),
      .i_m_axi_bresp   (m_bresp),
      .o_m_axi_arvalid (m_arvalid),
      .i_m_axi_arready (m_arready),
      .o_m_axi_arid    (m_ar.id),
      .o_m_axi_araddr  (m_ar.addr),
      .o_m_axi_arlen   (m_ar.len),
      .o_m_axi_arsize  (m_ar.size),
      .o_m_axi_arburst (m_ar.burst),
      .o_m_axi_arlock  (m_ar.lock),
      .o_m_axi_arcache (m_ar.cache),
      .o_m_axi_arprot  (m_ar.prot),
      .o_m_axi_arqos   (m_ar.qos),
      .o_m_axi_arregion(m_ar.region),
      .i_m_axi_rvalid  (m_rvalid),
      .o_m_axi_rready  (m_rready),
      .i_m_axi_rid     (m_rid),
      .i_m_axi_rdata   (m_rdata),
      .i_m_axi_rresp   (m_rresp),
      .i_m_axi_rlast   (m_rlast),
      .o_tx_valid      (tx_valid),
      .i_tx_ready      (tx_ready),
      .o_tx_line       (tx_line),
      .i_rx_valid      (rx_valid),
      .o_rx_ready      (rx_ready),
      .i_rx_line       (rx_line)
  );

  always #1 i_clk = ~i_clk;

  // ===================== SHARED STATE =====================
  typedef struct {
    int unsigned serial;
    kd_axi_ax_t  ax;
    int unsigned beats;   // beats seen so far
    bit          w_done;
    int unsigned epoch;   // link-downs before the subordinate took it
    bit          down;    // the link was down in the cycle the subordinate took it
  } txn_t;

  int unsigned errors = 0;
  int seed = 1;
  int unsigned cycle = 0;
  int unsigned link_epoch = 0;  // link-downs so far

  // subordinate side (local manager model)
  kd_axi_ax_t aw_plan[$];  // AWs not yet issued
  kd_axi_ax_t ar_plan[$];
  txn_t w_plan[$];  // AWs issued whose W beats are still to be sent
  int unsigned w_beat = 0;
  txn_t rd_out[AXI_IDS][$];
  txn_t wr_out[AXI_IDS][$];
  txn_t wr_by_serial[int unsigned];
  txn_t rd_by_serial[int unsigned];
  int unsigned next_serial = 1;
  int unsigned rd_issued = 0, wr_issued = 0, rd_done = 0, wr_done = 0;
  int unsigned rd_slverr = 0, wr_slverr = 0, rd_ok = 0, wr_ok = 0;
  int unsigned rd_peak = 0, wr_peak = 0;
  int unsigned ar_plan_total = 0, aw_plan_total = 0;

  // manager side (responder model)
  txn_t m_aw_q[$];  // AWs accepted, W beats pending
  int unsigned m_w_beat = 0;
  bit m_w_zeroing = 0;
  txn_t m_b_q[AXI_IDS][$];
  txn_t m_r_q[AXI_IDS][$];
  int unsigned m_last_wserial = 0, m_last_rserial = 0;
  bit m_r_busy = 0;
  logic [AXI_ID_W-1:0] m_r_cur;
  int unsigned m_zero_beats = 0;
  bit hold_responses = 0;
  bit hold_requests = 0;  // the local manager offers nothing
  bit req_up = 0;  // bring the link up at the next drive edge and offer requests in that cycle
  bit force_show = 0;
  int unsigned edge_reads = 0, edge_writes = 0;  // requests taken in the first cycle of link-up
  int unsigned aw_count = 0, ar_count = 0;
  int unsigned aw0_mark = 0, ar0_mark = 0;

  // link model, one queue per class
  kd_line_t link_q[CLASSES][$];
  bit tx_open[CLASSES];  // a message is open on the transmit side
  int unsigned lines_moved = 0;

  // traffic shaping
  int unsigned bp_pct = 30;
  int fixed_len = -1;  // burst length for the throughput phase
  int unsigned w_beats = 0;  // backpressure percentage on every channel

  // ===================== HELPERS =====================
  function automatic bit chance(int unsigned pct);
    return ($urandom_range(0, 99) < pct);
  endfunction

  function automatic logic [63:0] beat_addr(kd_axi_ax_t ax, int unsigned n);
    logic [63:0] bytes;
    logic [63:0] aligned;
    logic [63:0] wrap_bytes;
    logic [63:0] lower;
    bytes   = 64'(1) << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    case (ax.burst)
      2'b00:   return ax.addr;
      2'b10: begin
        wrap_bytes = bytes * (64'(ax.len) + 1);
        lower = ax.addr & ~(wrap_bytes - 1);
        return lower + ((ax.addr - lower + 64'(n) * bytes) & (wrap_bytes - 1));
      end
      default: return (n == 0) ? ax.addr : aligned + 64'(n) * bytes;
    endcase
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_data(logic [63:0] addr, logic [5:0] id);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < AXI_DATA_W / 64; k++) begin
      d[64*k+:64] = (addr + 64'(k)) * 64'h9E37_79B9_7F4A_7C15 ^ {58'd0, id};
    end
    return d;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] write_data(int unsigned serial, int unsigned n);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < AXI_DATA_W / 32; k++) begin
      d[32*k+:32] = serial * 32'd2654435761 + n * 32'd40503 + 32'(k);
    end
    return d;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] write_strb(int unsigned serial, int unsigned n);
    logic [31:0] h;
    h = serial * 32'd747796405 + n * 32'd2891336453;
    return ((serial + n) % 3 == 0) ? '1 : h;
  endfunction

  function automatic logic [1:0] good_resp(kd_axi_ax_t ax);
    return ax.lock ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  // Random request; the serial rides in the top address bits
  function automatic kd_axi_ax_t make_request(int unsigned serial, bit is_read);
    kd_axi_ax_t  ax;
    int unsigned bytes;
    int unsigned span;
    ax.id = AXI_ID_W'($urandom_range(0, ID_POOL - 1));
    if (chance(3)) ax.id = '1;
    ax.size  = 3'($urandom_range(0, 5));
    ax.burst = 2'($urandom_range(0, 2));
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: ax.len = 8'd0;
      3, 4, 5: ax.len = 8'($urandom_range(1, 7));
      6, 7: ax.len = 8'($urandom_range(8, 31));
      8: ax.len = 8'($urandom_range(32, 127));
      default: ax.len = 8'($urandom_range(0, 255));
    endcase
    if (ax.burst == 2'b10) begin
      case ($urandom_range(
          0, 3
      ))
        0: ax.len = 8'd1;
        1: ax.len = 8'd3;
        2: ax.len = 8'd7;
        default: ax.len = 8'd15;
      endcase
    end
    if (ax.burst == 2'b00 && ax.len > 15) ax.len = 8'($urandom_range(0, 15));
    if (fixed_len >= 0) begin
      ax.burst = 2'b01;
      ax.size  = 3'd5;
      ax.len   = 8'(fixed_len);
    end
    bytes = 1 << ax.size;
    // INCR bursts stay inside a 4 KiB page
    if (ax.burst == 2'b01 && (32'(ax.len) + 1) * bytes > 4096) ax.len = 8'(4096 / bytes - 1);
    span = (32'(ax.len) + 1) * bytes;
    ax.addr = {24'(serial), 1'b0, is_read, 26'($urandom), 12'd0};
    if (ax.burst == 2'b01) ax.addr[11:0] = 12'(($urandom_range(0, (4096 - span) / bytes)) * bytes);
    else ax.addr[11:0] = 12'($urandom_range(0, 4096 / bytes - 1) * bytes);
    if (chance(20)) ax.addr[11:0] = ax.addr[11:0] | 12'($urandom_range(0, bytes - 1));
    if (ax.burst == 2'b10) ax.addr[11:0] = ax.addr[11:0] & ~12'(bytes - 1);
    ax.lock = chance(10);
    ax.cache = 4'($urandom);
    ax.prot = 3'($urandom);
    ax.qos = 4'($urandom);
    ax.region = 4'($urandom);
    return ax;
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic void clear_sub_side();
    aw_plan.delete();
    ar_plan.delete();
    w_plan.delete();
    w_beat = 0;
    for (int i = 0; i < AXI_IDS; i++) begin
      rd_out[i].delete();
      wr_out[i].delete();
    end
  endfunction

  function automatic void clear_mgr_side();
    m_aw_q.delete();
    m_w_beat = 0;
    m_w_zeroing = 0;
    for (int i = 0; i < AXI_IDS; i++) begin
      m_b_q[i].delete();
      m_r_q[i].delete();
    end
    m_r_busy = 0;
  endfunction

  function automatic void clear_link();
    for (int c = 0; c < CLASSES; c++) begin
      link_q[c].delete();
      tx_open[c] = 0;
    end
  endfunction

  function automatic int unsigned outstanding_reads();
    int unsigned n = 0;
    for (int i = 0; i < AXI_IDS; i++) n += rd_out[i].size();
    return n;
  endfunction

  function automatic int unsigned outstanding_writes();
    int unsigned n = 0;
    for (int i = 0; i < AXI_IDS; i++) n += wr_out[i].size();
    return n;
  endfunction

  // ===================== DRAIN BOUND =====================
  // Every request open at a link-down ends within DRAIN_SLACK cycles plus one cycle per response
  // beat owed, not counting cycles in which the response channel is held by its ready.
  localparam int unsigned DRAIN_SLACK = 2;
  bit drain_rd[int unsigned];  // serials of reads open at the last link-down
  bit drain_wr[int unsigned];
  int unsigned drain_t0 = 0;
  int unsigned drain_r_beats = 0;
  int unsigned drain_r_stalls = 0;
  int unsigned drain_w_from = 0;  // the link-down or the last W beat of an open write after it
  int unsigned drain_w_left = 0;  // open writes at that point
  int unsigned drain_b_stalls = 0;
  int unsigned drain_r_worst = 0;  // cycles over the beat count, worst drain
  int unsigned drain_w_worst = 0;
  int unsigned drain_r_longest = 0;
  int unsigned drain_count = 0;

  function automatic void drain_start();
    drain_rd.delete();
    drain_wr.delete();
    drain_t0 = cycle;
    drain_r_beats = 0;
    drain_r_stalls = 0;
    drain_b_stalls = 0;
    for (int i = 0; i < AXI_IDS; i++) begin
      foreach (rd_out[i][k]) begin
        drain_rd[rd_out[i][k].serial] = 1;
        drain_r_beats += 32'(rd_out[i][k].ax.len) + 1 - rd_out[i][k].beats;
      end
      foreach (wr_out[i][k]) drain_wr[wr_out[i][k].serial] = 1;
    end
    drain_w_from = cycle;
    drain_w_left = drain_wr.num();
    if (drain_rd.num() + drain_wr.num() != 0) drain_count++;
  endfunction

  task automatic drain_read_done(int unsigned serial);
    int unsigned used;
    if (!drain_rd.exists(serial)) return;
    drain_rd.delete(serial);
    if (drain_rd.num() != 0) return;
    used = cycle - drain_t0;
    if (used > drain_r_longest) drain_r_longest = used;
    if (used > drain_r_beats + drain_r_stalls + DRAIN_SLACK)
      fail($sformatf(
           "reads open at the link-down took %0d cycles for %0d beats and %0d stalls",
           used,
           drain_r_beats,
           drain_r_stalls
           ));
    if (used > drain_r_beats + drain_r_stalls && used - drain_r_beats - drain_r_stalls > drain_r_worst)
      drain_r_worst = used - drain_r_beats - drain_r_stalls;
  endtask

  task automatic drain_write_done(int unsigned serial);
    int unsigned used;
    if (!drain_wr.exists(serial)) return;
    drain_wr.delete(serial);
    if (drain_wr.num() != 0) return;
    used = cycle - drain_w_from;
    if (used > drain_w_left + drain_b_stalls + DRAIN_SLACK)
      fail($sformatf(
           "writes open at the link-down took %0d cycles after their last W beat for %0d B and %0d stalls",
           used,
           drain_w_left,
           drain_b_stalls
           ));
    if (used > drain_w_left + drain_b_stalls && used - drain_w_left - drain_b_stalls > drain_w_worst)
      drain_w_worst = used - drain_w_left - drain_b_stalls;
  endtask

  // ===================== OBSERVE AT THE CLOCK EDGE =====================
  bit rx_presented[CLASSES];
  bit aw_shown = 0, ar_shown = 0, w_shown = 0, r_shown = 0, b_shown = 0;
  bit rst_seen = 1'b0;  // reset value at the previous edge
  bit link_was_down = 1'b1;
  bit down_seen = 1'b1;  // link-down level at the previous edge
  int unsigned reset_edges = 0;

  always @(posedge i_clk) begin
    cycle++;
    // Outputs are defined from the first edge in reset
    if (reset_edges > 0 && (!i_rst_n || !rst_seen)) begin
      if (s_awready || s_wready || s_arready || m_rready || m_bready || (rx_ready != '0))
        fail("ready high in reset or the first cycle after");
      if (s_rvalid || s_bvalid || m_awvalid || m_wvalid || m_arvalid)
        fail("valid high in reset or the first cycle after");
    end
    // valids towards the link layer are low from the second edge in reset
    if (reset_edges > 0 && !rst_seen && (tx_valid != '0)) fail("link valid high after an edge in reset");
    rst_seen = i_rst_n;
    if (!i_rst_n) reset_edges++;
    if (i_rst_n) begin
      // subordinate AW
      if (s_awvalid && s_awready) begin
        automatic txn_t t;
        t.serial = 32'(s_aw.addr[63:40]);
        t.ax = s_aw;
        t.beats = 0;
        t.w_done = 0;
        t.epoch = link_epoch;
        t.down = i_link_down;
        if (down_seen && !i_link_down) edge_writes++;
        if (drain_wr.num() != 0) fail("write accepted while writes open at the link-down remain");
        aw_count++;
        wr_out[s_aw.id].push_back(t);
        wr_by_serial[t.serial] = t;
        w_plan.push_back(t);
        void'(aw_plan.pop_front());
        aw_shown = 0;
        wr_issued++;
        if (outstanding_writes() > wr_peak) wr_peak = outstanding_writes();
        if (outstanding_writes() > AXI_MAX_OUTSTANDING) fail("more than 32 writes accepted");
      end
      // subordinate W
      if (s_wvalid && s_wready) begin
        w_beats++;
        if (drain_wr.num() != 0) begin
          drain_w_from   = cycle;
          drain_w_left   = drain_wr.num();
          drain_b_stalls = 0;
        end
        if (s_wlast != (w_beat == 32'(w_plan[0].ax.len))) fail("TB W sequence");
        if (s_wlast) begin
          foreach (wr_out[w_plan[0].ax.id][k]) begin
            if (wr_out[w_plan[0].ax.id][k].serial == w_plan[0].serial) begin
              wr_out[w_plan[0].ax.id][k].w_done = 1;
            end
          end
          void'(w_plan.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
        w_shown = 0;
      end
      // subordinate AR
      if (s_arvalid && s_arready) begin
        automatic txn_t t;
        t.serial = 32'(s_ar.addr[63:40]);
        t.ax = s_ar;
        t.beats = 0;
        t.w_done = 0;
        t.epoch = link_epoch;
        t.down = i_link_down;
        if (down_seen && !i_link_down) edge_reads++;
        if (drain_rd.num() != 0) fail("read accepted while reads open at the link-down remain");
        ar_count++;
        rd_out[s_ar.id].push_back(t);
        rd_by_serial[t.serial] = t;
        void'(ar_plan.pop_front());
        ar_shown = 0;
        rd_issued++;
        if (outstanding_reads() > rd_peak) rd_peak = outstanding_reads();
        if (outstanding_reads() > AXI_MAX_OUTSTANDING)
          fail($sformatf("more than 32 reads accepted (dut %0d)", dut.sub_rd_count));
      end
      // subordinate R
      if (s_rvalid && s_rready) begin
        if (rd_out[s_rid].size() == 0) begin
          fail($sformatf("R beat for ID %0d with no read outstanding", s_rid));
        end else begin
          automatic txn_t t = rd_out[s_rid][0];
          if (s_rlast != (t.beats == 32'(t.ax.len)))
            fail($sformatf("RLAST %0d at beat %0d of len %0d", s_rlast, t.beats, t.ax.len));
          // the link state in the cycle of acceptance decides, unless a link-down follows
          if (s_rresp == AXI_RESP_SLVERR) begin
            rd_slverr++;
            if (!t.down && t.epoch == link_epoch)
              fail($sformatf("SLVERR for read serial %0d taken while the link was up", t.serial));
          end else begin
            rd_ok++;
            if (t.down) fail($sformatf("read serial %0d taken while down was carried", t.serial));
            if (s_rresp != good_resp(t.ax)) fail("R response");
            if (s_rdata != read_data(beat_addr(t.ax, t.beats), t.ax.id))
              fail($sformatf("R data, serial %0d beat %0d", t.serial, t.beats));
          end
          rd_out[s_rid][0].beats++;
          if (s_rlast) begin
            void'(rd_out[s_rid].pop_front());
            rd_done++;
            drain_read_done(t.serial);
          end
        end
      end
      // subordinate B
      if (s_bvalid && s_bready) begin
        if (wr_out[s_bid].size() == 0) begin
          fail($sformatf("B for ID %0d with no write outstanding", s_bid));
        end else begin
          automatic txn_t t = wr_out[s_bid][0];
          if (!t.w_done) fail("B before the last W beat");
          if (s_bresp == AXI_RESP_SLVERR) begin
            wr_slverr++;
            if (!t.down && t.epoch == link_epoch)
              fail($sformatf("SLVERR for write serial %0d taken while the link was up", t.serial));
          end else begin
            wr_ok++;
            if (t.down) fail($sformatf("write serial %0d taken while down was carried", t.serial));
            if (s_bresp != good_resp(t.ax)) fail("B response");
          end
          void'(wr_out[s_bid].pop_front());
          wr_done++;
          drain_write_done(t.serial);
        end
      end

      // manager AW
      if (m_awvalid && m_awready) begin
        automatic txn_t t;
        t.serial = 32'(m_aw.addr[63:40]);
        t.ax = m_aw;
        t.beats = 0;
        if (!wr_by_serial.exists(t.serial)) fail("AW at the manager port never issued");
        else if (wr_by_serial[t.serial].ax != m_aw) fail("AW fields changed");
        if (t.serial <= m_last_wserial) fail("AW order");
        m_last_wserial = t.serial;
        m_aw_q.push_back(t);
      end
      // manager W
      if (m_wvalid && m_wready) begin
        automatic txn_t t = m_aw_q[0];
        if (m_wlast != (m_w_beat == 32'(t.ax.len))) fail("WLAST at the manager port");
        if (m_wstrb == '0 && m_wdata == '0) begin
          // only a link-down since the subordinate took the write may leave beats owed
          m_zero_beats++;
          if (wr_by_serial[t.serial].epoch == link_epoch)
            fail("W beat without strobes while the link stayed up");
          m_w_zeroing = 1;
        end else begin
          if (m_w_zeroing) fail("real W beat after a beat sent without strobes");
          if (m_wdata != write_data(t.serial, m_w_beat)) fail("W data at the manager port");
          if (m_wstrb != write_strb(t.serial, m_w_beat)) fail("W strobes at the manager port");
        end
        if (m_wlast) begin
          m_b_q[t.ax.id].push_back(t);
          void'(m_aw_q.pop_front());
          m_w_beat = 0;
          m_w_zeroing = 0;
        end else begin
          m_w_beat++;
        end
      end
      // manager AR
      if (m_arvalid && m_arready) begin
        automatic txn_t t;
        t.serial = 32'(m_ar.addr[63:40]);
        t.ax = m_ar;
        t.beats = 0;
        if (!rd_by_serial.exists(t.serial)) fail("AR at the manager port never issued");
        else if (rd_by_serial[t.serial].ax != m_ar) fail("AR fields changed");
        if (t.serial <= m_last_rserial) fail("AR order");
        m_last_rserial = t.serial;
        m_r_q[t.ax.id].push_back(t);
      end
      // manager R
      if (m_rvalid && m_rready) begin
        m_r_q[m_rid][0].beats++;
        if (m_rlast) begin
          void'(m_r_q[m_rid].pop_front());
          m_r_busy = 0;
        end
        r_shown = 0;
      end
      // manager B
      if (m_bvalid && m_bready) begin
        void'(m_b_q[m_bid].pop_front());
        b_shown = 0;
      end

      // link model
      for (int c = 0; c < CLASSES; c++) begin
        if (tx_valid[c] && tx_ready[c]) begin
          if (tx_line[c].som == tx_open[c]) fail($sformatf("class %0d SOM sequence", c));
          if (!tx_line[c].eom && tx_line[c].bytes != 6'd63) fail("partial line before EOM");
          if (tx_line[c].bytes[1:0] != 2'b11) fail("line not whole words");
          tx_open[c] = !tx_line[c].eom;
          if (!i_link_down) link_q[c].push_back(tx_line[c]);
          lines_moved++;
        end
        if (rx_valid[c] && rx_ready[c]) begin
          void'(link_q[c].pop_front());
          rx_presented[c] = 0;
        end
      end
    end
    // stalls of the response channels while a drain is open
    if (i_rst_n && drain_rd.num() != 0 && s_rvalid && !s_rready) drain_r_stalls++;
    if (i_rst_n && drain_wr.num() != 0 && s_bvalid && !s_bready) drain_b_stalls++;
    if (i_rst_n && i_link_down && !down_seen) drain_start();
    if (!i_rst_n) begin
      drain_rd.delete();
      drain_wr.delete();
    end
    down_seen = i_link_down;
  end

  // ===================== DRIVE BETWEEN EDGES =====================
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      s_awvalid <= 0;
      s_wvalid  <= 0;
      s_arvalid <= 0;
      s_bready  <= 0;
      s_rready  <= 0;
      m_awready <= 0;
      m_wready  <= 0;
      m_arready <= 0;
      m_bvalid  <= 0;
      m_rvalid  <= 0;
      tx_ready  <= '0;
      rx_valid  <= '0;
      for (int c = 0; c < CLASSES; c++) rx_presented[c] = 0;
      aw_shown = 0;
      ar_shown = 0;
      w_shown = 0;
      r_shown = 0;
      b_shown = 0;
      link_was_down = 1'b1;
    end else begin
      // requests offered in the cycle the link comes up
      force_show = 0;
      if (req_up) begin
        req_up = 0;
        hold_requests = 0;
        force_show = 1;
        i_link_down <= 0;
      end

      // fresh link queues at link-up, as after init
      if (link_was_down && !i_link_down) begin
        clear_link();
        for (int c = 0; c < CLASSES; c++) rx_presented[c] = 0;
      end
      link_was_down = i_link_down;

      // local manager: requests held until taken
      if (!aw_shown && !hold_requests && aw_plan.size() != 0 && (force_show || chance(
              100 - bp_pct
          ))) begin
        aw_shown = 1;
        s_aw <= aw_plan[0];
      end
      s_awvalid <= aw_shown;
      if (!ar_shown && !hold_requests && ar_plan.size() != 0 && (force_show || chance(
              100 - bp_pct
          ))) begin
        ar_shown = 1;
        s_ar <= ar_plan[0];
      end
      s_arvalid <= ar_shown;
      if (!w_shown && w_plan.size() != 0 && chance(100 - bp_pct)) begin
        w_shown = 1;
        s_wdata <= write_data(w_plan[0].serial, w_beat);
        s_wstrb <= write_strb(w_plan[0].serial, w_beat);
        s_wlast <= (w_beat == 32'(w_plan[0].ax.len));
      end
      s_wvalid <= w_shown;
      s_bready <= chance(100 - bp_pct);
      s_rready <= chance(100 - bp_pct);

      // responder: address and data acceptance; a W beat may be taken with its AW
      begin
        automatic bit aw_take = chance(100 - bp_pct);
        m_awready <= aw_take;
        m_arready <= chance(100 - bp_pct);
        m_wready  <= ((m_aw_q.size() != 0) || (m_awvalid && aw_take)) && chance(100 - bp_pct);
      end

      // responder: R beats interleaved across IDs, in order within an ID
      if (!r_shown) begin
        if (!m_r_busy && !hold_responses) begin
          automatic int unsigned start = $urandom_range(0, AXI_IDS - 1);
          for (int k = 0; k < AXI_IDS; k++) begin
            automatic int unsigned i = (start + k) % AXI_IDS;
            if (!m_r_busy && m_r_q[i].size() != 0) begin
              m_r_busy = 1;
              m_r_cur  = AXI_ID_W'(i);
            end
          end
        end
        if (m_r_busy && chance(100 - bp_pct)) begin
          automatic txn_t t = m_r_q[m_r_cur][0];
          r_shown = 1;
          m_rid   <= m_r_cur;
          m_rdata <= read_data(beat_addr(t.ax, t.beats), t.ax.id);
          m_rresp <= good_resp(t.ax);
          m_rlast <= (t.beats == 32'(t.ax.len));
          // another ID may follow this beat
          if (t.beats != 32'(t.ax.len) && chance(30)) m_r_busy = 0;
        end
      end
      m_rvalid <= r_shown;
      if (!b_shown && !hold_responses && chance(100 - bp_pct)) begin
        automatic int unsigned start = $urandom_range(0, AXI_IDS - 1);
        for (int k = 0; k < AXI_IDS; k++) begin
          automatic int unsigned i = (start + k) % AXI_IDS;
          if (!b_shown && m_b_q[i].size() != 0) begin
            b_shown = 1;
            m_bid   <= AXI_ID_W'(i);
            m_bresp <= good_resp(m_b_q[i][0].ax);
          end
        end
      end
      m_bvalid <= b_shown;

      // link model: lines are delivered while the link is up; a line shown is held until taken
      for (int c = 0; c < CLASSES; c++) begin
        tx_ready[c] <= chance(100 - bp_pct);
        if (!rx_presented[c] && link_q[c].size() != 0 && !i_link_down && chance(100 - bp_pct)) begin
          rx_presented[c] = 1;
        end
        rx_valid[c] <= rx_presented[c];
        if (rx_presented[c]) rx_line[c] <= link_q[c][0];
      end
    end
  end

  // ===================== SEQUENCE =====================
  task automatic plan(int unsigned reads, int unsigned writes);
    for (int n = 0; n < reads; n++) begin
      ar_plan.push_back(make_request(next_serial, 1'b1));
      next_serial++;
    end
    for (int n = 0; n < writes; n++) begin
      aw_plan.push_back(make_request(next_serial, 1'b0));
      next_serial++;
    end
  endtask

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited = 0;
    while ((aw_plan.size() != 0 || ar_plan.size() != 0 || w_plan.size() != 0 ||
            outstanding_reads() != 0 || outstanding_writes() != 0) && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  task automatic do_reset(int unsigned cycles);
    i_rst_n <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    clear_sub_side();
    clear_mgr_side();
    clear_link();
    i_link_down <= 1'b1;
    i_rst_n <= 1'b1;
  endtask

  task automatic link_up();
    i_link_down <= 1'b0;
  endtask

  // Bring the link up with requests offered in its first cycle, once the tables have drained
  task automatic link_up_with_requests();
    int unsigned waited = 0;
    hold_requests = 1;
    plan(2, 2);
    while ((outstanding_reads() != 0 || outstanding_writes() != 0) && waited < 20000) begin
      @(posedge i_clk);
      waited++;
    end
    repeat (2) @(posedge i_clk);
    req_up = 1;
    while (req_up) @(posedge i_clk);
  endtask

  task automatic link_down_for(int unsigned cycles);
    i_link_down <= 1'b1;
    link_epoch++;
    repeat (cycles) @(posedge i_clk);
    if (cycles % 2 == 0) begin
      link_up_with_requests();
    end else begin
      @(negedge i_clk);
      link_up();
    end
  endtask

  // Accepted requests per cycle over a window, single beats and no backpressure
  task automatic single_beat_rate(bit is_read);
    int unsigned n0, t0, w0;
    plan(is_read ? 400 : 0, is_read ? 0 : 400);
    while ((is_read ? ar_count : aw_count) < (is_read ? ar0_mark : aw0_mark) + 60) @(posedge i_clk);
    n0 = is_read ? ar_count : aw_count;
    w0 = w_beats;
    t0 = cycle;
    repeat (200) @(posedge i_clk);
    $display("RESULT axi single-beat %s: %0d accepted in %0d cycles%s",
             is_read ? "reads" : "writes", (is_read ? ar_count : aw_count) - n0, cycle - t0,
             is_read ? "" : $sformatf(", %0d W beats", w_beats - w0));
    if ((is_read ? ar_count : aw_count) - n0 < cycle - t0)
      fail($sformatf("single-beat %s below one per cycle", is_read ? "reads" : "writes"));
    if (!is_read && (w_beats - w0 < cycle - t0)) fail("single-beat W beats below one per cycle");
    wait_quiet(100000);
  endtask

  initial begin
    int unsigned slverr_before;
    int unsigned waited;
    int unsigned t0, r0, w0;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    do_reset(4);

    // Requests while the link is down after reset, the first one right after reset
    plan(4, 4);
    wait_quiet(20000);
    if (rd_slverr == 0 || wr_slverr != 4)
      fail("requests after reset were not answered with SLVERR");
    @(negedge i_clk);
    link_up();
    repeat (10) @(posedge i_clk);

    // Clean traffic with backpressure everywhere
    slverr_before = rd_slverr + wr_slverr;
    plan(TXNS / 3, TXNS / 3);
    wait_quiet(200000);
    if (rd_slverr + wr_slverr != slverr_before) fail("SLVERR while the link was up");

    // 32 outstanding each way: responses held until the subordinate stops accepting
    bp_pct = 5;
    hold_responses = 1;
    plan(48, 48);
    waited = 0;
    while ((rd_peak < AXI_MAX_OUTSTANDING || wr_peak < AXI_MAX_OUTSTANDING) && waited < 20000) begin
      @(posedge i_clk);
      waited++;
    end
    repeat (50) @(posedge i_clk);
    if (!(outstanding_reads() == AXI_MAX_OUTSTANDING && !s_arready))
      fail("subordinate did not stop at 32 reads");
    if (!(outstanding_writes() == AXI_MAX_OUTSTANDING && !s_awready))
      fail("subordinate did not stop at 32 writes");
    hold_responses = 0;
    wait_quiet(100000);

    // Throughput with 16-beat bursts and no backpressure
    bp_pct = 0;
    fixed_len = 15;
    plan(200, 200);
    t0 = cycle;
    r0 = rd_ok;
    w0 = w_beats;
    wait_quiet(100000);
    $display(
        "RESULT axi 16-beat bursts, no backpressure: %0d R beats and %0d W beats in %0d cycles",
        rd_ok - r0, w_beats - w0, cycle - t0);

    // Single-beat writes, then single-beat reads, at one per cycle
    fixed_len = 0;
    aw0_mark  = aw_count;
    single_beat_rate(1'b0);
    ar0_mark = ar_count;
    single_beat_rate(1'b1);
    fixed_len = -1;
    bp_pct = 30;

    // Link-down at random points of random traffic
    for (int episode = 0; episode < 12; episode++) begin
      plan(TXNS / 30, TXNS / 30);
      repeat ($urandom_range(20, 1500)) @(posedge i_clk);
      if (episode % 4 == 3) hold_responses = 1;
      repeat ($urandom_range(0, 200)) @(posedge i_clk);
      @(negedge i_clk);
      link_down_for($urandom_range(4, 400));
      hold_responses = 0;
    end
    wait_quiet(200000);

    // Reset in mid-traffic, then clean traffic again
    plan(TXNS / 30, TXNS / 30);
    repeat ($urandom_range(300, 900)) @(posedge i_clk);
    @(negedge i_clk);
    do_reset(3);
    plan(2, 2);
    wait_quiet(20000);
    // requests taken in the first cycle of link-up are carried
    plan(2, 2);
    link_up_with_requests();
    slverr_before = rd_slverr + wr_slverr;
    plan(TXNS / 10, TXNS / 10);
    wait_quiet(200000);
    if (rd_slverr + wr_slverr != slverr_before) fail("SLVERR while the link was up after reset");

    $display(
        "RESULT axi reads %0d (%0d ok beats, %0d slverr beats) writes %0d (%0d ok, %0d slverr)",
        rd_done, rd_ok, rd_slverr, wr_done, wr_ok, wr_slverr);
    $display(
        "RESULT axi peak outstanding reads %0d writes %0d, zero-strobe beats %0d, link lines %0d",
        rd_peak, wr_peak, m_zero_beats, lines_moved);
    $display("RESULT axi requests taken in the first cycle of link-up: %0d reads, %0d writes",
             edge_reads, edge_writes);
    $display(
        "RESULT axi link-down drains %0d, longest read drain %0d cycles, worst cycles over beats and stalls: reads %0d, writes %0d (limit %0d)",
        drain_count, drain_r_longest, drain_r_worst, drain_w_worst, DRAIN_SLACK);
    if (edge_reads == 0 || edge_writes == 0) fail("no request taken in the first cycle of link-up");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
