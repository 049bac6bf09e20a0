// AXI HOLD AFTER LINK-UP
// Included in tb_top after the environment. Every request taken at the subordinate port is followed
// from the port alone. One taken while the link is down must end with SLVERR, and after link-up no
// AR (AW) may be taken while one of those reads (writes) is still open.
localparam bit [1:0] HC_SLVERR = 2'd2;

typedef struct {
  bit down;  // taken while the link was down
  bit cut;  // a link-down came while it was open
  bit [5:0] id;
  int beats;
  int left;  // R beats, or W beats, still to come
  longint unsigned taken;
} hc_request_t;

hc_request_t hc_reads[2][$];
hc_request_t hc_writes[2][$];
bit hc_boot[2];
bit hc_down_q[2];
int hc_w_ahead[2];  // W beats taken before their AW
int hc_r_down[2];  // reads taken while down and still open
int hc_w_down[2];
longint unsigned hc_up_at[2];
bit hc_holding[2];
bit hc_trace = $test$plusargs("HC_TRACE");  // print every handshake

// figures
int hc_n_r_down[2];
int hc_n_w_down[2];
int hc_ups_open[2];
int hc_hold_longest[2];
int hc_first_cycle[2];  // requests taken in the first cycle of a link-up

function automatic bit hc_peer_errors(int s);
  if (env == null) return 0;
  return env.mem[1-s].slverr_ppm != 0;
endfunction

// The oldest request of one direction taken while the link was down and still open
function automatic string hc_oldest(int s, bit write);
  hc_request_t q[$];
  q = write ? hc_writes[s] : hc_reads[s];
  foreach (q[k])
  if (q[k].down)
    return $sformatf(
        "id %0d len %0d taken @%0d, %0d beats to come",
        q[k].id,
        q[k].beats - 1,
        q[k].taken,
        q[k].left
    );
  return "none";
endfunction

function automatic void hc_reset(int s);
  hc_reads[s] = {};
  hc_writes[s] = {};
  hc_boot[s] = 1;
  hc_down_q[s] = 1;
  hc_w_ahead[s] = 0;
  hc_r_down[s] = 0;
  hc_w_down[s] = 0;
  hc_holding[s] = 0;
endfunction

function automatic void hc_end_read(int s, int k, bit [1:0] resp, bit last);
  hc_request_t r;
  r = hc_reads[s][k];
  r.left--;
  if (r.down) begin
    if (resp != HC_SLVERR)
      kd_tb_pkg::tb_error($sformatf(
                          "%s: R beat %0d of %0d resp %0d, read id %0d taken @%0d while down",
                          s ? "B" : "A",
                          r.beats - r.left,
                          r.beats,
                          resp,
                          r.id,
                          r.taken
                          ));
    if (last != (r.left == 0))
      kd_tb_pkg::tb_error($sformatf(
                          "%s: RLAST %0d on beat %0d of %0d, read id %0d taken @%0d while down",
                          s ? "B" : "A",
                          last,
                          r.beats - r.left,
                          r.beats,
                          r.id,
                          r.taken
                          ));
  end else if (!r.cut && resp == HC_SLVERR && !hc_peer_errors(s)) begin
    kd_tb_pkg::tb_error($sformatf(
                        "%s: SLVERR for read id %0d taken @%0d while up, no link-down since",
                        s ? "B" : "A",
                        r.id,
                        r.taken
                        ));
  end
  hc_reads[s][k] = r;
  if (last || r.left == 0) begin
    if (r.down) hc_r_down[s]--;
    hc_reads[s].delete(k);
  end
endfunction

function automatic void hc_end_write(int s, int k, bit [1:0] resp);
  hc_request_t w;
  w = hc_writes[s][k];
  if (w.down) begin
    if (resp != HC_SLVERR)
      kd_tb_pkg::tb_error(
          $sformatf(
          "%s: B resp %0d, write id %0d taken @%0d while down", s ? "B" : "A", resp, w.id, w.taken
          ));
    if (w.left != 0)
      kd_tb_pkg::tb_error($sformatf(
                          "%s: B of write id %0d taken @%0d while down, %0d of %0d W beats to come",
                          s ? "B" : "A",
                          w.id,
                          w.taken,
                          w.left,
                          w.beats
                          ));
    hc_w_down[s]--;
  end else if (!w.cut && resp == HC_SLVERR && !hc_peer_errors(s)) begin
    kd_tb_pkg::tb_error($sformatf(
                        "%s: SLVERR for write id %0d taken @%0d while up, no link-down since",
                        s ? "B" : "A",
                        w.id,
                        w.taken
                        ));
  end
  hc_writes[s].delete(k);
endfunction

// One clock edge of side s: the link state and the handshakes of the cycle that ends at it
function automatic void hc_step(int s, bit rst_n, bit link_down, bit flit_start, bit ar_hs,
                                bit [5:0] ar_id, int ar_len, bit aw_hs, bit [5:0] aw_id, int aw_len,
                                bit w_hs, bit r_hs, bit [5:0] r_id, bit [1:0] r_resp, bit r_last,
                                bit b_hs, bit [5:0] b_id, bit [1:0] b_resp);
  bit down;
  int found;
  hc_request_t n;
  if (!rst_n) begin
    hc_reset(s);
    return;
  end

  // Requests are answered with SLVERR from reset until the first flit, whatever link_down holds
  down = link_down || (hc_boot[s] && !flit_start);
  if (link_down || flit_start) hc_boot[s] = 0;

  // link-down cycle
  if (down && !hc_down_q[s]) begin
    for (int k = 0; k < hc_reads[s].size(); k++) hc_reads[s][k].cut = 1;
    for (int k = 0; k < hc_writes[s].size(); k++) hc_writes[s][k].cut = 1;
  end

  // hold, against the requests open at the start of the cycle
  if (!down && ar_hs && hc_r_down[s] != 0)
    kd_tb_pkg::tb_error($sformatf(
                        "%s: AR taken %0d cycles after link-up, %0d SLVERR reads open, oldest %s",
                        s ? "B" : "A",
                        kd_tb_pkg::tb_cycle - hc_up_at[s],
                        hc_r_down[s],
                        hc_oldest(
                            s, 0
                        )
                        ));
  if (!down && aw_hs && hc_w_down[s] != 0)
    kd_tb_pkg::tb_error($sformatf(
                        "%s: AW taken %0d cycles after link-up, %0d SLVERR writes open, oldest %s",
                        s ? "B" : "A",
                        kd_tb_pkg::tb_cycle - hc_up_at[s],
                        hc_w_down[s],
                        hc_oldest(
                            s, 1
                        )
                        ));

  if (hc_trace && (r_hs || b_hs || ar_hs || aw_hs || w_hs))
    $display(
        "HC %0d %s down %0d ar %0d id %0d len %0d aw %0d id %0d len %0d w %0d r %0d id %0d resp %0d last %0d b %0d id %0d resp %0d nr %0d nw %0d",
        kd_tb_pkg::tb_cycle,
        s ? "B" : "A",
        down,
        ar_hs,
        ar_id,
        ar_len,
        aw_hs,
        aw_id,
        aw_len,
        w_hs,
        r_hs,
        r_id,
        r_resp,
        r_last,
        b_hs,
        b_id,
        b_resp,
        hc_reads[s].size(),
        hc_writes[s].size()
    );

  // responses
  if (r_hs) begin
    found = -1;
    for (int k = 0; k < hc_reads[s].size() && found < 0; k++)
    if (hc_reads[s][k].id == r_id) found = k;
    if (found >= 0) hc_end_read(s, found, r_resp, r_last);
  end
  if (b_hs) begin
    found = -1;
    for (int k = 0; k < hc_writes[s].size() && found < 0; k++)
    if (hc_writes[s][k].id == b_id) found = k;
    if (found >= 0) hc_end_write(s, found, b_resp);
  end

  // W beats go to writes in AW order
  if (w_hs) begin
    found = -1;
    for (int k = 0; k < hc_writes[s].size() && found < 0; k++)
    if (hc_writes[s][k].left != 0) found = k;
    if (found >= 0) hc_writes[s][found].left--;
    else hc_w_ahead[s]++;
  end

  // requests
  if (ar_hs) begin
    n.down  = down;
    n.cut   = 0;
    n.id    = ar_id;
    n.beats = ar_len + 1;
    n.left  = ar_len + 1;
    n.taken = kd_tb_pkg::tb_cycle;
    hc_reads[s].push_back(n);
    if (down) begin
      hc_r_down[s]++;
      hc_n_r_down[s]++;
    end
  end
  if (aw_hs) begin
    n.down  = down;
    n.cut   = 0;
    n.id    = aw_id;
    n.beats = aw_len + 1;
    n.left  = aw_len + 1;
    n.taken = kd_tb_pkg::tb_cycle;
    while (hc_w_ahead[s] > 0 && n.left > 0) begin
      hc_w_ahead[s]--;
      n.left--;
    end
    hc_writes[s].push_back(n);
    if (down) begin
      hc_w_down[s]++;
      hc_n_w_down[s]++;
    end
  end

  // link-up, and how long the hold lasts
  if (!down && hc_down_q[s]) begin
    hc_up_at[s] = kd_tb_pkg::tb_cycle;
    if (ar_hs || aw_hs) hc_first_cycle[s]++;
    if (hc_r_down[s] != 0 || hc_w_down[s] != 0) begin
      hc_ups_open[s]++;
      hc_holding[s] = 1;
      kd_tb_pkg::tb_note($sformatf(
                         "%s: link up with %0d reads and %0d writes of SLVERR still open",
                         s ? "B" : "A",
                         hc_r_down[s],
                         hc_w_down[s]
                         ));
    end
  end
  if (hc_holding[s] && hc_r_down[s] == 0 && hc_w_down[s] == 0) begin
    hc_holding[s] = 0;
    if (int'(kd_tb_pkg::tb_cycle - hc_up_at[s]) > hc_hold_longest[s])
      hc_hold_longest[s] = int'(kd_tb_pkg::tb_cycle - hc_up_at[s]);
  end
  hc_down_q[s] = down;
endfunction

always @(posedge clk) begin
  hc_step(0, side_if[0].rst_n, g_side[0].u_adapter.link_down, side_if[0].tx_flit_start,
          side_if[0].s_arvalid && side_if[0].s_arready, side_if[0].s_arid, int'(side_if[0].s_arlen),
          side_if[0].s_awvalid && side_if[0].s_awready, side_if[0].s_awid, int'(side_if[0].s_awlen),
          side_if[0].s_wvalid && side_if[0].s_wready, side_if[0].s_rvalid && side_if[0].s_rready,
          side_if[0].s_rid, side_if[0].s_rresp, side_if[0].s_rlast,
          side_if[0].s_bvalid && side_if[0].s_bready, side_if[0].s_bid, side_if[0].s_bresp);
  hc_step(1, side_if[1].rst_n, g_side[1].u_adapter.link_down, side_if[1].tx_flit_start,
          side_if[1].s_arvalid && side_if[1].s_arready, side_if[1].s_arid, int'(side_if[1].s_arlen),
          side_if[1].s_awvalid && side_if[1].s_awready, side_if[1].s_awid, int'(side_if[1].s_awlen),
          side_if[1].s_wvalid && side_if[1].s_wready, side_if[1].s_rvalid && side_if[1].s_rready,
          side_if[1].s_rid, side_if[1].s_rresp, side_if[1].s_rlast,
          side_if[1].s_bvalid && side_if[1].s_bready, side_if[1].s_bid, side_if[1].s_bresp);
end

final begin
  for (int s = 0; s < 2; s++)
  if (hc_n_r_down[s] + hc_n_w_down[s] != 0)
    $display(
        "RESULT axi_hold %s: %0d reads and %0d writes taken while the link was down, %0d link-ups with some still open, longest hold %0d cycles, %0d requests taken in the first cycle of a link-up",
        s ? "B" : "A",
        hc_n_r_down[s],
        hc_n_w_down[s],
        hc_ups_open[s],
        hc_hold_longest[s],
        hc_first_cycle[s]
    );
end
