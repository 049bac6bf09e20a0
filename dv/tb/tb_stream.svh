class kd_pkt;
  static int unsigned next_uid;
  int unsigned uid;
  int dest;
  byte unsigned data[];
  bit disrupted;
  bit dropped;  // first beat taken while the link was down: must never arrive
  longint unsigned t_first;

  function new();
    uid = next_uid++;
  endfunction
endclass

// STREAM SCOREBOARD (one direction, per channel in order)
class kd_stream_sb;
  string name;
  kd_pkt exp_q[4][$];
  bit disrupt_mode;
  bit link_down;
  bit link_edge;
  kd_pkt recent_down[$];
  longint unsigned early_cut[$];  // cuts seen before the link-down interrupt that explains them
  int cut_grace;
  int unsigned n_dropped;
  int unsigned n_sent;
  int unsigned n_ok;
  int unsigned n_cut;
  int unsigned n_lost;
  longint unsigned bytes_ok;

  function new(string name);
    this.name = name;
    cut_grace = 16;
  endfunction

  function void sent(kd_pkt p);
    if (disrupt_mode || link_edge) p.disrupted = 1;
    if (link_down) begin
      p.disrupted = 1;
      p.dropped   = 1;
      recent_down.push_back(p);
      if (recent_down.size() > 64) void'(recent_down.pop_front());
    end
    exp_q[p.dest].push_back(p);
    n_sent++;
  endfunction

  function void disrupt();
    foreach (exp_q[d]) foreach (exp_q[d][k]) exp_q[d][k].disrupted = 1;
    early_cut = {};
  endfunction

  // The link-down interrupt lags the cut at the output port by a few cycles
  function void age();
    while (early_cut.size() > 0 && tb_cycle > early_cut[0] + longint'(cut_grace)) begin
      tb_error($sformatf(
               "%s: packet cut with tuser @%0d and no link-down interrupt within %0d cycles",
               name,
               early_cut[0],
               cut_grace
               ));
      void'(early_cut.pop_front());
    end
  endfunction

  // Packets started just before the link came up may also go through
  function void relax_recent(longint unsigned since);
    foreach (recent_down[k]) if (recent_down[k].t_first >= since) recent_down[k].dropped = 0;
    recent_down = {};
  endfunction

  function bit equal(const ref byte unsigned a[$], const ref byte unsigned b[]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function bit prefix(const ref byte unsigned a[$], const ref byte unsigned b[]);
    if (a.size() > b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function void received(int dest, const ref byte unsigned d[$], input bit cut);
    kd_pkt p;
    int diff;
    forever begin
      if (exp_q[dest].size() == 0) begin
        tb_error($sformatf(
                 "%s: channel %0d delivered a %0d-byte packet%s that was never sent",
                 name,
                 dest,
                 d.size(),
                 cut ? " (cut)" : ""
                 ));
        return;
      end
      p = exp_q[dest][0];
      if (p.dropped) begin
        void'(exp_q[dest].pop_front());
        if (d.size() > 0 && (equal(d, p.data) || (cut && prefix(d, p.data)))) begin
          tb_error($sformatf(
                   "%s: channel %0d packet #%0d was taken while the link was down and still delivered%s",
                   name,
                   dest,
                   p.uid,
                   cut ? " (cut)" : ""
                   ));
          return;
        end
        n_dropped++;
        continue;
      end
      if (!cut && equal(d, p.data)) begin
        void'(exp_q[dest].pop_front());
        n_ok++;
        bytes_ok += d.size();
        return;
      end
      if (cut && prefix(d, p.data)) begin
        void'(exp_q[dest].pop_front());
        if (!p.disrupted) early_cut.push_back(tb_cycle);
        n_cut++;
        return;
      end
      if (p.disrupted) begin
        void'(exp_q[dest].pop_front());
        n_lost++;
        continue;
      end
      diff = -1;
      foreach (d[i]) begin
        if (i >= p.data.size() || d[i] != p.data[i]) begin
          diff = i;
          break;
        end
      end
      tb_error($sformatf(
               "%s: channel %0d packet #%0d: received %0d bytes%s, sent %0d, first difference at byte %0d",
               name,
               dest,
               p.uid,
               d.size(),
               cut ? " (cut)" : "",
               p.data.size(),
               diff
               ));
      void'(exp_q[dest].pop_front());
      return;
    end
  endfunction

  function int pending(bit count_disrupted);
    int n;
    n = 0;
    foreach (exp_q[d]) foreach (exp_q[d][k]) if (count_disrupted || !exp_q[d][k].disrupted) n++;
    return n;
  endfunction

  function void final_check();
    int n;
    n = pending(0);
    if (n != 0) tb_error($sformatf("%s: %0d packets never delivered", name, n));
    $display(
        "%s: %0d packets sent, %0d delivered whole, %0d cut, %0d lost to link-down, %0d taken while down",
        name, n_sent, n_ok, n_cut, n_lost, n_dropped);
  endfunction
endclass

// STREAM SOURCE
class kd_stream_source;
  string name;
  virtual kd_tb_if vif;
  kd_rng rng;
  kd_stream_sb sb;

  // knobs
  bit en;
  bit stop;
  int dest_mask;
  int len_min;
  int len_max;
  int gap_pct;
  int pkt_gap_pct;
  int limit;

  // state
  kd_pkt cur;
  int beat;
  bit valid;
  bit [511:0] junk;
  int unsigned n_pkts;
  longint unsigned n_bytes;
  longint unsigned n_beats;

  function new(string name, virtual kd_tb_if vif, bit [63:0] seed);
    this.name = name;
    this.vif = vif;
    rng = new(seed);
    dest_mask = 4'hF;
    len_min = 1;
    len_max = 2048;
    gap_pct = 5;
    pkt_gap_pct = 10;
    limit = -1;
  endfunction

  function kd_pkt gen();
    kd_pkt p;
    int n;
    int k;
    p = new();
    do p.dest = rng.below(4); while (((dest_mask >> p.dest) & 1) == 0);
    k = rng.below(100);
    if (len_min == len_max) n = len_min;
    else if (k < 30) n = rng.range(len_min, (len_min + 64 < len_max) ? len_min + 64 : len_max);
    else n = rng.range(len_min, len_max);
    p.data = new[n];
    for (int i = 0; i < n; i += 4) begin
      bit [31:0] w;
      w = rng.word();
      for (int j = 0; j < 4 && i + j < n; j++) p.data[i+j] = w[8*j+:8];
    end
    return p;
  endfunction

  function void drive();
    int base;
    int nb;
    bit [511:0] d;
    if (!vif.rst_n) begin
      vif.s_tvalid = 0;
      vif.s_tdata = 0;
      vif.s_tkeep = 0;
      vif.s_tlast = 0;
      vif.s_tdest = 0;
      cur = null;
      valid = 0;
      return;
    end
    if (cur == null && en && !stop && (limit < 0 || n_pkts < limit) && !rng.chance(
            pkt_gap_pct, 100
        )) begin
      cur  = gen();
      beat = 0;
      n_pkts++;
    end
    // a beat is built once and held until taken; bytes past TKEEP carry junk
    if (cur != null && !valid && !rng.chance(gap_pct, 100)) begin
      valid = 1;
      for (int w = 0; w < 16; w++) junk[32*w+:32] = rng.word();
    end
    vif.s_tvalid = valid;
    if (valid) begin
      base = 64 * beat;
      nb   = cur.data.size() - base;
      if (nb > 64) nb = 64;
      d = junk;
      for (int i = 0; i < nb; i++) d[8*i+:8] = cur.data[base+i];
      vif.s_tdata = d;
      vif.s_tkeep = (nb == 64) ? '1 : ((64'(1) << nb) - 1);
      vif.s_tlast = (base + 64 >= cur.data.size());
      vif.s_tdest = 2'(cur.dest);
    end
  endfunction

  function void observe();
    if (!vif.rst_n) return;
    if (vif.s_tvalid && vif.s_tready) begin
      valid = 0;
      if (beat == 0) begin
        cur.t_first = tb_cycle;
        sb.sent(cur);
      end
      n_beats++;
      beat++;
      if (64 * beat >= cur.data.size()) begin
        n_bytes += cur.data.size();
        cur = null;
      end
    end
  endfunction

  function void local_reset();
    if (cur != null) cur.disrupted = 1;
    cur   = null;
    valid = 0;
  endfunction

  function bit busy();
    return cur != null;
  endfunction
endclass

// STREAM SINK
class kd_stream_sink;
  string name;
  virtual kd_tb_if vif;
  kd_rng rng;
  kd_stream_sb sb;
  int ready_pct;
  byte unsigned part[4][$];
  int open_dest;
  bit tuser_seen;

  // statistics
  longint unsigned n_bytes;
  longint unsigned n_beats;
  int unsigned n_pkts;
  int unsigned n_cut;
  longint unsigned last_progress;
  bit win_on;
  longint unsigned win_bytes;
  longint unsigned win_start;
  longint unsigned win_cycles;

  function new(string name, virtual kd_tb_if vif, bit [63:0] seed);
    this.name = name;
    this.vif = vif;
    rng = new(seed);
    ready_pct = 80;
    open_dest = -1;
  endfunction

  function void drive();
    if (!vif.rst_n) begin
      vif.m_tready = 0;
      return;
    end
    vif.m_tready = rng.chance(ready_pct, 100);
  endfunction

  function void observe();
    int d;
    int nb;
    bit [63:0] keep;
    if (win_on) win_cycles++;
    if (!vif.rst_n) return;
    if (!(vif.m_tvalid && vif.m_tready)) return;
    last_progress = tb_cycle;
    d = int'(vif.m_tdest);
    keep = vif.m_tkeep;
    n_beats++;
    if (open_dest >= 0 && open_dest != d)
      tb_error($sformatf(
               "%s: beat of channel %0d inside a packet of channel %0d", name, d, open_dest));
    nb = 0;
    while (nb < 64 && keep[nb]) nb++;
    for (int i = nb; i < 64; i++)
    if (keep[i]) begin
      tb_error($sformatf("%s: TKEEP %016h is not contiguous from byte 0", name, keep));
      break;
    end
    if (nb < 64 && !vif.m_tlast)
      tb_error($sformatf(
               "%s: partial beat (TKEEP %016h) without TLAST on channel %0d", name, keep, d));
    if (vif.m_tuser && !vif.m_tlast)
      tb_error($sformatf("%s: TUSER without TLAST on channel %0d", name, d));
    for (int i = 0; i < nb; i++) part[d].push_back(vif.m_tdata[8*i+:8]);
    n_bytes += nb;
    if (win_on) win_bytes += nb;
    open_dest = d;
    if (vif.m_tlast) begin
      n_pkts++;
      if (vif.m_tuser) n_cut++;
      sb.received(d, part[d], vif.m_tuser);
      part[d]   = {};
      open_dest = -1;
    end
  endfunction

  function void local_reset();
    foreach (part[d]) part[d] = {};
    open_dest = -1;
  endfunction

  function void window_start();
    win_on = 1;
    win_bytes = 0;
    win_cycles = 0;
    win_start = tb_cycle;
  endfunction

  function void window_stop();
    win_on = 0;
  endfunction

  // Payload bytes per cycle over the window
  function real window_rate();
    return (win_cycles == 0) ? 0.0 : real'(win_bytes) / real'(win_cycles);
  endfunction
endclass
