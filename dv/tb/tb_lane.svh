typedef class kd_ll_sb;
typedef class kd_ll_msg;

// Kinds of random LL faults
typedef enum int {
  LF_BYTE,      // a message byte in beat 0
  LF_TAG,       // the beat 0 tag
  LF_LLBIT,     // the LL bit of a flit with a message, which hides it
  LF_DESC,      // reserved descriptor bits of beat 0, which hide the message
  LF_SPURIOUS,  // the LL bit of a payload flit without a message
  LF_WIN_BYTE,  // a message byte of the window
  LF_WIN_TAG,   // the window tag
  LF_WIN_HDR,   // the length of the window header, which hides the message
  LF_WIN_DESC,  // reserved descriptor bits of the window, which hide the message
  LF_KINDS
} kd_ll_fault_e;

// One flit as it left the transmitter and as it reached the receiver
class kd_flit_rec;
  int dir;
  int unsigned num;
  longint unsigned start;
  int width;
  int fec;
  bit mode_sure;
  int ncyc;
  bit [17:0][31:0] clean_cyc[8];
  bit [17:0][31:0] raw_cyc[8];
  kd_flit clean;
  kd_flit raw;
  bit cut;
  bit replay;
  bit first_whole;  // payload whose content has not yet crossed whole
  int seq;
  bit targeted;
  // errors as the receiver sees them
  int err_pos[$];
  int cw_err[2];
  int max_cw_err;
  int sym_errors;
  bit correctable;
  bit beat0_touched;
  bit win_touched;  // a correction in byte 0 or in beat 2, which an LL window must not have
  int rx_lane_err[18];
  longint unsigned rx_last;
  bit misread;  // read by the receiver across or after a slip, with the old flit boundary
  int new_seq;  // sequence number taken as new at the flit start, or -1
  int chan_dly;  // channel delay of this read, skew and slips included
  bit split;  // read across a whole-slot slip, the later words from the flit before
  kd_flit_rec first_read;  // for a flit read a second time whole, its first read
  kd_ll_msg msg;  // LL message placed in this flit, set by the LL scoreboard
  kd_ll_msg msg2;  // the same for the window of an x8 flit
  bit num_restart;  // first LL flit since a bring-up, whose message number must be 0
  longint unsigned restart_at;  // PARAM of that bring-up

  function new();
    clean = new();
    raw   = new();
  endfunction

  // A second read of the same flit, as the receiver sees it
  function kd_flit_rec reread_copy();
    kd_flit_rec r;
    r = new();
    r.dir = dir;
    r.num = num;
    r.start = start;
    r.width = width;
    r.fec = fec;
    r.mode_sure = mode_sure;
    r.ncyc = ncyc;
    r.clean_cyc = clean_cyc;
    r.raw_cyc = raw_cyc;
    r.clean = clean.copy();
    r.raw = raw.copy();
    r.cut = cut;
    r.replay = replay;
    r.seq = seq;
    r.targeted = targeted;
    r.rx_last = rx_last;
    r.new_seq = -1;
    r.chan_dly = chan_dly;
    r.first_read = (first_read != null) ? first_read : this;
    r.msg = msg;
    r.msg2 = msg2;
    return r;
  endfunction

  function string str();
    return $sformatf(
        "flit %0d (tx @%0d, %s, %s, errors %0d/%0d%s)",
        num,
        start,
        mode_str(
            fec, width
        ),
        clean.hdr_str(),
        cw_err[0],
        cw_err[1],
        correctable ? "" : ", uncorrectable"
    );
  endfunction
endclass

// CORRUPTION AIMED AT CHOSEN FLITS
typedef enum int {
  TG_ANY,
  TG_PAYLOAD,
  TG_PAYLOAD_NEW,
  TG_PAYLOAD_LL,
  TG_PAYLOAD_NO_LL,
  TG_SEQ,
  TG_CREDIT_CLASS,
  TG_LL,
  TG_IDLE,
  TG_CONTROL,
  TG_NAK,
  TG_NO_NAK,
  TG_IDLE_LL
} kd_sel_e;

typedef enum int {
  TA_FAIL,    // the flit fails: one byte with FEC off, t+1 symbols in codeword A otherwise
  TA_HEADER,  // ack and credit bytes of the header, made uncorrectable
  TA_WHOLE,   // every byte
  TA_BEAT0,   // one correctable symbol in the LL bytes
  TA_LLBIT,   // the LL-present bit
  TA_DESC     // the LL tag
} kd_act_e;

class kd_target;
  kd_sel_e sel;
  int arg;
  kd_act_e act;
  int count;
  int skip;
  int hits;

  function new(kd_sel_e sel, int arg, kd_act_e act, int count = 1, int skip = 0);
    this.sel   = sel;
    this.arg   = arg;
    this.act   = act;
    this.count = count;
    this.skip  = skip;
  endfunction

  function bit match(bit [31:0] hdr, bit is_new);
    int ftype;
    ftype = int'(hdr[1:0]);
    case (sel)
      TG_ANY: return 1;
      TG_PAYLOAD: return is_payload_type(ftype);
      TG_PAYLOAD_NEW: return is_payload_type(ftype) && is_new;
      TG_PAYLOAD_LL: return is_payload_type(ftype) && hdr[2];
      TG_PAYLOAD_NO_LL: return is_payload_type(ftype) && !hdr[2];
      TG_SEQ: return is_payload_type(ftype) && is_new && int'(hdr[12:3]) == arg;
      TG_CREDIT_CLASS: return int'(hdr[23:21]) == arg;
      TG_LL: return hdr[2];
      TG_IDLE: return ftype == FT_IDLE;
      TG_CONTROL: return ftype == FT_CONTROL;
      TG_NAK: return hdr[20];
      TG_NO_NAK: return !hdr[20];
      TG_IDLE_LL: return ftype == FT_IDLE && hdr[2];
      default: return 0;
    endcase
  endfunction
endclass

typedef struct {
  int lane;
  int j;
  byte unsigned val;
} kd_hit_t;

// Mode switch announced by control flits
typedef struct {
  int unsigned at_flit;
  longint unsigned at_cycle;
  int fec;
  int width;
} kd_switch_t;

// Header as it reaches the transmitter that its ack field names
typedef struct {
  int ack7;
  bit nak;
  longint unsigned arrive;
} kd_hdr_event;

typedef struct {
  int named;  // flit named by the NAK
  int from;  // flit after which the replay must start, moved on by later acks
  longint unsigned arrive;
} kd_nak_wait;

// Labels of payload gaps
localparam int GAP_NONE = 0;
localparam int GAP_SWITCH = 1;
localparam int GAP_RECOVERY = 2;

// sideband message type of the parameter exchange, sent only in a bring-up
localparam bit [7:0] SB_PARAM = 8'h11;
localparam int SB_MSG_BYTES = 8;

// LANE MODEL
// One direction: channel delay, skew, reversal, faults, and the flit-level view of what was sent.
class kd_lane_model;
  int dir;
  string name;
  virtual kd_tb_if tx_vif;
  virtual kd_tb_if rx_vif;
  kd_rng rng;
  kd_ll_sb ll_sb;
  kd_lane_model peer;  // the opposite direction, whose headers carry our acks and NAKs

  // CHANNEL
  int phy_dly;
  int skew[18];
  bit reversed;
  int sb_dly;
  int slip;  // extra cycles on every lane, a lost flit alignment when raised under traffic
  int slip_base;  // slip with which the receiver found its flit boundary
  int slip_seen;
  longint unsigned slip_at;  // first receive cycle read with the current slip
  kd_flit_rec inflight[$];  // flits sent and not yet wholly read

  // WHOLE-SLOT SLIP
  // From transmit cycle slot_from on, every lane is read one flit slot later, so the receiver keeps
  // its flit boundary and reads the words of one slot twice. The slip takes each lane at the same
  // transmit cycle, so the receiver sees it at one point of the deskewed stream.
  int slot_dly;  // cycles of the slot slips already taken by every lane
  int slot_step;  // slot slip on its way through the lanes, 0 when none
  longint unsigned slot_from;
  bit slot_armed;
  kd_sel_e slot_sel;
  int slot_offset;  // 0: between the chosen flit and the next, else cycles into the chosen flit
  bit slot_cur_match;  // the flit being sent matches, for a slip after it
  kd_flit_rec last_rec;
  int unsigned n_slot_slips;
  int unsigned n_read_twice;  // flits read a second time whole
  int unsigned n_split;  // flits read across a slot slip
  int unsigned n_read_twice_ll;
  int unsigned n_read_twice_idle_ll;
  bit ll_num_restart;
  longint unsigned ll_restart_at;

  // FAULTS
  bit err_en;
  int sym_permille;
  int sym_min;
  int sym_max;
  bit sym_cap_t;
  int low_permille;  // flits with random symbols that get one of them in bytes 0 to 63
  int unsigned n_low_flits;
  int burst_permille;
  int uncorr_ppm;
  int stuck_lane;
  bit [31:0] stuck_value;
  int sb_corrupt_ppm;
  int sb_lose_type;  // type byte of the next sideband messages to corrupt, -1 for none
  int sb_lose_count;
  int unsigned n_sb_lost;
  bit sb_prev_valid;
  int ignore_lane;  // lane the receiver no longer uses
  bit lanes_off;  // every receive lane reads zero, so that training cannot lock
  bit verbose;
  longint unsigned trace_from;
  longint unsigned trace_to;
  kd_target targets[$];

  // LL FAULTS AT RANDOM
  // One symbol aimed at an LL position of a flit drawn at random: ll_fault_permille of the flits with
  // a message in beat 0, spurious_permille of the payload flits without one (the LL bit is set), and
  // win_fault_permille of the x8 flits whose window holds a message, picked when word 32 passes.
  int ll_fault_permille;
  int spurious_permille;
  int win_fault_permille;
  int unsigned n_ll_faults[LF_KINDS];
  int plan_cw[2];  // symbols planned in each codeword of the current flit
  bit [31:0] cur_desc;  // word 1 of the current flit as sent

  // CORRECTIONS IN THE LL BYTES OF EVERY FLIT
  // ll_span_permille of the flits get 1 to t symbols in each codeword, drawn from beat 0 and, in a flit
  // sent at x8, from beat 2 as well. Codeword A takes its first symbol from beat 0 and codeword B from
  // beat 2 at x8, so both LL positions owe a final copy. The bytes that decide whether a raw beat
  // qualifies for a copy are left alone, so that every message keeps its speculative copy.
  int ll_span_permille;
  int unsigned n_span_flits;

  // PINNED SYMBOLS
  // One symbol at each of pin_bytes in every flit, and in every ll_flip_every-th flit the LL bit
  // flipped and, at x8, the window header length changed. A flip that sets the LL bit also writes a
  // valid length, so that the spurious copy is certain.
  int pin_bytes[$];
  int ll_flip_every;
  int unsigned ll_flip_count;
  int unsigned n_ll_flips;
  int unsigned n_ll_sets;

  // SLOW FLITS AHEAD OF FAST ONES
  // A flit with 3 to t errors in both codewords, drawn at sym_permille, is followed by 2 to 6 flits
  // with 1 or 2 errors in each codeword
  bit slow_fast;
  int fast_left;
  int unsigned n_slow_flits;
  int unsigned n_fast_flits;

  // MODE TRACKING
  int pred_fec;
  int pred_width;
  bit mode_sure;
  int switch_at;
  int switch_fec;
  int switch_width;
  int ctrl_seen;
  kd_switch_t switches[$];

  // TRANSMIT SEQUENCE
  int expect_new;
  int last_payload_seq;
  bit replaying;
  bit after_gap;
  bit param_sent;  // a bring-up since the last payload flit, so sequence numbers start again
  int sb_byte;  // byte of the sideband message being sent
  int cut_seq;  // new payload flit cut by an abort, whose content arrives with its resend

  // CURRENT FLIT
  kd_flit_rec cur;
  bit in_flit;
  int cyc;
  kd_hit_t plan[8][$];
  longint unsigned last_fs;
  int last_len;
  bit have_last;
  int unsigned flit_count;
  int line_fill[8];
  bit in_msg[8];
  int msg_bytes[8];

  // DELAY LINE
  bit [17:0][31:0] dl[1024];
  bit sbv[1024];
  bit [7:0] sbd[1024];

  // STATISTICS
  int unsigned n_flits;
  int unsigned n_payload;
  int unsigned n_idle;
  int unsigned n_control;
  int unsigned n_ll;
  int unsigned n_ll_idle;
  int unsigned n_bulk_w1;
  int unsigned n_replay_flits;
  int unsigned n_replays;
  int unsigned n_fail;  // flits the receiver must drop
  int unsigned n_uncorr;  // more than t errors in a codeword, t > 0
  int unsigned n_corrected_flits;
  int unsigned n_cut;
  longint unsigned sym_corrected;
  longint unsigned lane_corrected[18];
  int unsigned n_targets_hit;
  int unsigned n_sb_corrupt;
  bit gap_track;
  longint unsigned last_payload_t;
  int max_payload_gap;
  longint unsigned max_gap_at;
  int gap_kind;  // GAP_* label given to a payload gap by the phase in which it starts
  int gap_kind_at_last;
  int kind_gap[3];
  longint unsigned kind_gap_at[3];
  int unsigned n_pad3;
  int unsigned n_naks;
  int replay_first[$];  // first sequence number of every replay
  int replay_len[$];  // flits resent by it
  int unsigned n_gaps;
  int last_nak_ack;
  longint unsigned last_nak_t;
  int last_ack;
  int unsigned n_replay_ll;
  int unsigned n_replay_w1;
  int unsigned n_inserted_ll;
  bit prev_idle_ll;
  int unsigned n_win;  // flits with a message in the x8 window
  int unsigned n_ctrl_after_ll;  // control flits right behind an idle flit with LL
  longint unsigned ctrl_at[$];  // start of every control flit

  // NAK CHECK
  // Headers from the peer as they reach our transmitter, then the NAKs that still await a replay
  kd_hdr_event hdr_q[$];
  kd_nak_wait nak_q[$];
  int nak_bound;
  int unsigned n_nak_checked;
  int unsigned n_nak_acked;

  function new(int dir, virtual kd_tb_if tx_vif, virtual kd_tb_if rx_vif, bit [63:0] seed);
    this.dir = dir;
    this.name = (dir == 0) ? "lane A>B" : "lane B>A";
    this.tx_vif = tx_vif;
    this.rx_vif = rx_vif;
    rng = new(seed);
    phy_dly = 8;
    sb_dly = 8;
    sb_lose_type = -1;
    stuck_lane = -1;
    ignore_lane = -1;
    sym_cap_t = 1;
    switch_at = -1;
    nak_bound = 128;
    expect_new = -1;
    cut_seq = -1;
    last_payload_seq = -1;
    after_gap = 1;
    for (int i = 0; i < 1024; i++) begin
      dl[i]  = '0;
      sbv[i] = 0;
      sbd[i] = 0;
    end
  endfunction

  // Skew 0..max per lane, with at least one lane at each end of the range
  function void set_skew(int max_skew);
    int lo;
    int hi;
    for (int i = 0; i < 18; i++) skew[i] = rng.range(0, max_skew);
    lo = rng.below(18);
    hi = (lo + 1 + rng.below(17)) % 18;
    skew[lo] = 0;
    skew[hi] = max_skew;
  endfunction

  function int max_skew();
    int m;
    m = 0;
    foreach (skew[i]) if (skew[i] > m) m = skew[i];
    return m;
  endfunction

  // Channel delay seen by a whole beat: the slowest lane
  function int chan_delay();
    return phy_dly + slip + max_skew() + slot_dly + slot_step;
  endfunction

  // The next flit whose raw header matches sel is read twice: with offset 0 the slip falls right
  // after it, otherwise offset cycles into it
  function void arm_slot_slip(kd_sel_e sel, int offset);
    slot_armed = 1;
    slot_sel = sel;
    slot_offset = offset;
    slot_cur_match = 0;
  endfunction

  function bit slot_busy();
    return slot_armed || slot_step != 0;
  endfunction

  function void add_target(kd_target tg);
    targets.push_back(tg);
  endfunction

  // NAK CHECK
  // A valid NAK restarts the replay from the flit after its ack. An ack arriving before that replay
  // moves its start, and one that covers the newest flit leaves nothing to replay. The transmitter
  // acts on a header only after its decoder and CRC, so it may start the replay before it has seen
  // the acks that followed the NAK. Any start from the flit after the NAK's ack up to the flit after
  // the latest ack answers the NAK.
  function int newest_sent();
    return (expect_new < 0) ? 1023 : (expect_new + 1023) % 1024;
  endfunction

  function int expand_ack(int ack7);
    int newest;
    newest = newest_sent();
    return (newest - ((newest - ack7) % 128 + 128) % 128 + 1024) % 1024;
  endfunction

  function void check_naks();
    kd_hdr_event h;
    kd_nak_wait w;
    int a;
    int newest;
    if (!tx_vif.link_up) begin
      hdr_q = {};
      nak_q = {};
      return;
    end
    newest = newest_sent();
    while (hdr_q.size() > 0 && hdr_q[0].arrive <= tb_cycle) begin
      h = hdr_q.pop_front();
      a = expand_ack(h.ack7);
      for (int k = 0; k < nak_q.size(); k++) begin
        if (((a - nak_q[k].from) % 1024 + 1024) % 1024 >= 512) continue;
        if (a == newest) begin
          nak_q.delete(k);
          n_nak_acked++;
          k--;
        end else nak_q[k].from = a;
      end
      if (h.nak && a != newest) nak_q.push_back('{a, a, h.arrive});
    end
    for (int k = 0; k < nak_q.size(); k++) begin
      if (tb_cycle > nak_q[k].arrive + longint'(nak_bound)) begin
        tb_error($sformatf(
                 "%s: NAK naming %0d reached the transmitter at cycle %0d and no replay from %0d followed within %0d cycles",
                 name,
                 nak_q[k].named,
                 nak_q[k].arrive,
                 (nak_q[k].from + 1) % 1024,
                 nak_bound
                 ));
        nak_q.delete(k);
        k--;
      end
    end
  endfunction

  function void nak_answer(int s, bit new_run);
    int newest;
    newest = newest_sent();
    for (int k = 0; k < nak_q.size(); k++) begin
      if (s == (nak_q[k].from + 1) % 1024 ||
          (new_run && ((s - nak_q[k].named - 1) % 1024 + 1024) % 1024 <=
           ((nak_q[k].from - nak_q[k].named) % 1024 + 1024) % 1024) ||
          (new_run && ((s - nak_q[k].from) % 1024 + 1024) % 1024 <=
           ((newest - nak_q[k].from) % 1024 + 1024) % 1024)) begin
        nak_q.delete(k);
        n_nak_checked++;
        k--;
      end
    end
  endfunction

  // OBSERVE (middle of the cycle)
  function void observe();
    bit [17:0][31:0] d;
    bit fs;
    longint unsigned now;
    now = tb_cycle;
    d   = tx_vif.phy_tx_data;
    fs  = tx_vif.tx_flit_start;

    if (in_flit && (fs || cyc >= 8 || (cur.mode_sure && cyc >= (cur.width ? 8 : 4)))) finish_flit();

    if (fs) begin
      if (have_last && now - last_fs < longint'(last_len))
        tb_error($sformatf(
                 "%s: flit start %0d cycles after the previous one (flit takes %0d)",
                 name,
                 now - last_fs,
                 last_len
                 ));
      if (have_last && now - last_fs > longint'(last_len)) begin
        n_gaps++;
        mode_sure = 0;
        after_gap = 1;
        switch_at = -1;
      end
      // the receiver finds the flit boundary again in training, with the slip of that time
      if (!have_last || now - last_fs > longint'(last_len)) slip_base = slip;
      start_flit(now, d);
    end

    if (in_flit && cyc == 4 && err_en && cur.mode_sure && cur.width == 1 && win_fault_permille > 0)
      plan_win_fault(d);
    if (in_flit) begin
      cur.clean_cyc[cyc] = d;
      foreach (plan[cyc][k]) d[plan[cyc][k].lane][8*plan[cyc][k].j+:8] ^= plan[cyc][k].val;
    end
    if (stuck_lane >= 0) d[stuck_lane] = stuck_value;
    if (in_flit) begin
      cur.raw_cyc[cyc] = d;
      if (ignore_lane >= 0) cur.raw_cyc[cyc][ignore_lane] = cur.clean_cyc[cyc][ignore_lane];
      cyc++;
    end
    dl[now%1024]  = d;

    // sideband
    sbv[now%1024] = tx_vif.sb_tx_valid;
    sbd[now%1024] = tx_vif.sb_tx_data;
    if (tx_vif.sb_tx_valid && sb_corrupt_ppm > 0 && rng.chance(sb_corrupt_ppm, 1000000)) begin
      int bit_pos;
      bit_pos = rng.below(8);
      sbd[now%1024][bit_pos] ^= 1'b1;
      n_sb_corrupt++;
    end
    // aimed loss: the type byte is flipped, so the message fails its CRC
    if (tx_vif.sb_tx_valid && !sb_prev_valid && sb_lose_count > 0 &&
        int'(tx_vif.sb_tx_data) == sb_lose_type) begin
      sbd[now%1024][0] ^= 1'b1;
      sb_lose_count--;
      n_sb_lost++;
      tb_note($sformatf("%s: sideband message of type %02h lost", name, sb_lose_type));
    end
    if (tx_vif.sb_tx_valid && sb_byte == 0 && tx_vif.sb_tx_data == SB_PARAM) begin
      param_sent = 1;
      ll_num_restart = 1;
      ll_restart_at  = now;
    end
    sb_byte = tx_vif.sb_tx_valid ? (sb_byte + 1) % SB_MSG_BYTES : 0;
    sb_prev_valid = tx_vif.sb_tx_valid;
  endfunction

  // DRIVE (start of the cycle)
  function void drive();
    bit [17:0][31:0] r;
    longint unsigned now;
    int src;
    int dly;
    now = tb_cycle;
    if (slip != slip_seen) begin
      slip_seen = slip;
      slip_at   = now;
      foreach (inflight[i]) if (inflight[i].rx_last >= now) reread(inflight[i]);
    end
    while (inflight.size() > 0 && inflight[0].rx_last < now) void'(inflight.pop_front());
    // every lane has taken the slot slip once the slowest one reads slot_from
    if (slot_step != 0 &&
        now > slot_from + longint'(phy_dly + slip + max_skew() + slot_dly + slot_step)) begin
      slot_dly += slot_step;
      slot_step = 0;
    end
    for (int j = 0; j < 18; j++) begin
      src = reversed ? 17 - j : j;
      dly = phy_dly + slip + skew[src] + slot_dly;
      if (slot_step != 0 && now >= slot_from + longint'(dly)) dly += slot_step;
      r[j] = (now >= longint'(dly) && !lanes_off) ? dl[(now-dly)%1024][src] : 32'h0;
    end
    rx_vif.phy_rx_data = r;
    if (now >= longint'(sb_dly)) begin
      rx_vif.sb_rx_valid = sbv[(now-sb_dly)%1024];
      rx_vif.sb_rx_data  = sbd[(now-sb_dly)%1024];
    end else begin
      rx_vif.sb_rx_valid = 0;
      rx_vif.sb_rx_data  = 0;
    end
  endfunction

  // FLIT START
  function void start_flit(longint unsigned now, bit [17:0][31:0] d);
    bit [31:0] hdr;
    bit is_new;
    bit new_run;
    bit prev_match;
    int s;
    flit_count++;
    if (switch_at >= 0 && flit_count == switch_at) begin
      pred_fec   = switch_fec;
      pred_width = switch_width;
      switch_at  = -1;
      switches.push_back('{flit_count, now, switch_fec, switch_width});
      tb_note($sformatf(
              "%s: flit %0d is the first in mode %s",
              name,
              flit_count,
              mode_str(
                  switch_fec, switch_width
              )
              ));
    end
    cur = new();
    cur.dir = dir;
    cur.num = flit_count;
    cur.start = now;
    cur.width = pred_width;
    cur.fec = pred_fec;
    cur.mode_sure = mode_sure;
    cur.new_seq = -1;
    in_flit = 1;
    cyc = 0;
    have_last = 1;
    last_fs = now;
    last_len = mode_sure ? (pred_width ? 8 : 4) : 4;
    for (int c = 0; c < 8; c++) plan[c] = {};
    plan_cw = '{0, 0};

    // sequence tracking on the raw header
    hdr = d[0];
    is_new = 0;
    if (is_payload_type(int'(hdr[1:0]))) begin
      s = int'(hdr[12:3]);
      // A retrain keeps the sequence numbers, and its replay can start at 0 after a wrap. Only a
      // bring-up, which a retrain skips, starts them again.
      if (expect_new < 0 || (after_gap && s == 0 && param_sent)) begin
        is_new  = 1;
        cut_seq = -1;
        foreach (in_msg[c]) in_msg[c] = 0;
      end else is_new = (s == expect_new);
      if (is_new) begin
        expect_new  = (s + 1) % 1024;
        replaying   = 0;
        cur.new_seq = s;
      end else begin
        new_run = !replaying || s != (last_payload_seq + 1) % 1024;
        if (new_run) begin
          n_replays++;
          replay_first.push_back(s);
          replay_len.push_back(0);
        end
        nak_answer(s, new_run);
        replay_len[replay_len.size()-1]++;
        replaying = 1;
        n_replay_flits++;
      end
      cur.replay = !is_new;
      cur.seq = s;
      cur.first_whole = is_new || s == cut_seq;
      if (s == cut_seq) cut_seq = -1;
      last_payload_seq = s;
      after_gap = 0;
      param_sent = 0;
      if (gap_track && last_payload_t != 0 && int'(now - last_payload_t) > max_payload_gap) begin
        max_payload_gap = int'(now - last_payload_t);
        max_gap_at = now;
      end
      if (gap_kind_at_last != GAP_NONE && last_payload_t != 0 &&
          int'(now - last_payload_t) > kind_gap[gap_kind_at_last]) begin
        kind_gap[gap_kind_at_last] = int'(now - last_payload_t);
        kind_gap_at[gap_kind_at_last] = now;
      end
      gap_kind_at_last = gap_kind;
      last_payload_t   = now;
    end

    // whole-slot slip, between the last flit and this one or inside this one
    prev_match = slot_cur_match;
    slot_cur_match = slot_armed && slot_match(hdr);
    if (slot_armed && mode_sure && slot_step == 0 && switch_at < 0 && last_rec != null &&
        !last_rec.cut && last_rec.width == pred_width &&
        now == last_rec.start + longint'(pred_width ? 8 : 4)) begin
      if (slot_offset == 0 && prev_match) begin
        start_slot_slip(now);
        read_twice(last_rec);
      end else if (slot_offset > 0 && slot_cur_match) begin
        start_slot_slip(now + longint'(slot_offset));
      end
    end

    cur_desc = d[1];
    if (err_en && mode_sure) plan_errors(hdr, is_new);
  endfunction

  function bit slot_match(bit [31:0] hdr);
    kd_target t;
    t = new(slot_sel, 0, TA_FAIL);
    return t.match(hdr, 1);
  endfunction

  function void start_slot_slip(longint unsigned from);
    slot_armed = 0;
    slot_cur_match = 0;
    slot_step = pred_width ? 8 : 4;
    slot_from = from;
    n_slot_slips++;
    tb_note($sformatf(
            "%s: lanes read one slot late from transmit cycle %0d (flit %0d %s)",
            name,
            from,
            flit_count,
            (from == cur.start) ? "starts there" : $sformatf("cycle %0d", from - cur.start)
            ));
  endfunction

  // The flit before the slip point is read a second time whole, one slot later
  function void read_twice(kd_flit_rec first);
    kd_flit_rec r;
    r = first.reread_copy();
    r.rx_last += longint'(slot_step);
    r.chan_dly += slot_step;
    second_read(r);
  endfunction

  function void second_read(kd_flit_rec r);
    analyze(r);
    n_read_twice++;
    if (r.clean.ll()) begin
      n_read_twice_ll++;
      if (r.clean.ftype() == FT_IDLE) n_read_twice_idle_ll++;
    end
    if (r.correctable && peer != null && tx_vif.link_up && rx_vif.link_up)
      peer.hdr_q.push_back('{r.clean.ack(), r.clean.nak(), r.rx_last});
    inflight.push_back(r);
    if (ll_sb != null) ll_sb.on_flit(r);
  endfunction

  function void add_hit(int p, byte unsigned val);
    int c;
    int lane;
    kd_hit_t h;
    if (val == 0) return;
    flit_byte_place(p, cur.width, c, lane);
    h.lane = lane;
    h.j = p % 4;
    h.val = val;
    plan[c].push_back(h);
  endfunction

  // n distinct symbols of codeword cw, avoiding the symbols already used
  function void add_symbols(int cw, int n, ref bit used[256]);
    int s;
    int p;
    int guard;
    for (int k = 0; k < n; k++) begin
      guard = 0;
      do begin
        s = rng.below(128);
        p = 2 * s + cw;
        guard++;
      end while (used[p] && guard < 1000);
      used[p] = 1;
      plan_cw[cw]++;
      add_hit(p, rng.nonzero_byte());
    end
  endfunction

  // One aimed symbol at flit byte p
  function void aim_symbol(int p, byte unsigned val, ref bit used[256]);
    used[p] = 1;
    plan_cw[p%2]++;
    add_hit(p, val);
  endfunction

  // A random LL fault in beat 0, or a spurious LL bit in a payload flit without a message. Word 1 of
  // such a flit rarely passes as a descriptor, so the length byte is changed to a valid length too,
  // which makes the receiver's copy certain.
  function void plan_ll_fault(bit [31:0] hdr, ref bit used[256]);
    kd_ll_fault_e kind;
    byte unsigned length;
    if (hdr[2] && hdr[1:0] != 2'(FT_CONTROL) && ll_fault_permille > 0 &&
        rng.chance(ll_fault_permille, 1000)) begin
      kind = kd_ll_fault_e'(rng.below(4));
      case (kind)
        LF_BYTE: aim_symbol(8 + rng.below(56), rng.nonzero_byte(), used);
        LF_TAG: aim_symbol(4, rng.nonzero_byte(), used);
        LF_LLBIT: aim_symbol(0, 8'h04, used);
        default: aim_symbol(5, 8'h40 << rng.below(2), used);
      endcase
      n_ll_faults[kind]++;
    end else if (!hdr[2] && is_payload_type(int'(hdr[1:0])) && spurious_permille > 0 &&
                 rng.chance(spurious_permille, 1000)) begin
      aim_symbol(0, 8'h04, used);
      length = byte'(rng.range(1, 56));
      if (cur_desc[15:8] != length) aim_symbol(5, cur_desc[15:8] ^ length, used);
      n_ll_faults[LF_SPURIOUS]++;
    end
  endfunction

  // A random fault in the window, once its header word is at the pins. It is left out where the
  // codeword of its byte has no symbol to spare.
  function void plan_win_fault(bit [17:0][31:0] d);
    bit [31:0] hdr;
    kd_ll_fault_e kind;
    int p;
    bit unused[256];
    hdr = cur.clean_cyc[0][0];
    if (!(int'(hdr[1:0]) == FT_IDLE || int'(hdr[1:0]) == FT_CONTROL || int'(hdr[1:0]) == FT_SPLIT))
      return;
    if (d[0] != {16'h0, 8'(15), 4'h0, 4'(SK_LL_WIN)}) return;
    if (!rng.chance(win_fault_permille, 1000)) return;
    kind = kd_ll_fault_e'(int'(LF_WIN_BYTE) + int'(rng.below(4)));
    case (kind)
      LF_WIN_BYTE: p = 136 + rng.below(56);
      LF_WIN_TAG: p = 132;
      LF_WIN_HDR: p = 129;
      default: p = 133;
    endcase
    if (plan_cw[p%2] >= fec_t(cur.fec)) return;
    case (kind)
      LF_WIN_DESC: aim_symbol(p, 8'h40 << rng.below(2), unused);
      default: aim_symbol(p, rng.nonzero_byte(), unused);
    endcase
    n_ll_faults[kind]++;
  endfunction

  // Header type and LL bit, descriptor length, window header and window length
  function bit qualify_byte(int p);
    return p == 0 || p == 5 || (p >= 128 && p <= 131) || p == 133;
  endfunction

  // One symbol of codeword cw in the 64 bytes from lo, avoiding the symbols already used and, with
  // spare_qualify, the bytes that decide whether a raw beat qualifies for a copy
  function void add_symbol_in(int cw, int lo, bit spare_qualify, ref bit used[256]);
    int p;
    int guard;
    guard = 0;
    do begin
      p = lo + 2 * int'(rng.below(32)) + cw;
      guard++;
    end while ((used[p] || (spare_qualify && qualify_byte(p))) && guard < 1000);
    aim_symbol(p, rng.nonzero_byte(), used);
  endfunction

  function void plan_ll_span(int tt, ref bit used[256]);
    int n;
    int lo;
    bit wide;
    wide = cur.width == 1;
    for (int cw = 0; cw < 2; cw++) begin
      n = rng.range(1, tt) - plan_cw[cw];
      for (int k = 0; k < n; k++) begin
        if (k == 0) lo = (wide && cw == 1) ? 128 : 0;
        else lo = (wide && rng.chance(1, 2)) ? 128 : 0;
        add_symbol_in(cw, lo, 1, used);
      end
    end
    n_span_flits++;
  endfunction

  function void plan_pinned(bit [31:0] hdr, ref bit used[256]);
    byte unsigned length;
    foreach (pin_bytes[i])
      if ((pin_bytes[i] < 128 || cur.width == 1) && !used[pin_bytes[i]])
        aim_symbol(pin_bytes[i], rng.nonzero_byte(), used);
    if (ll_flip_every == 0) return;
    ll_flip_count++;
    if (ll_flip_count % ll_flip_every != 0) return;
    aim_symbol(0, 8'h04, used);
    if (!hdr[2]) begin
      length = byte'(rng.range(1, 56));
      if (cur_desc[15:8] != length) aim_symbol(5, cur_desc[15:8] ^ length, used);
      n_ll_sets++;
    end
    if (cur.width == 1) aim_symbol(129, rng.nonzero_byte(), used);
    n_ll_flips++;
  endfunction

  // A slow flit drawn at sym_permille, then a run of fast ones; aimed symbols count against t
  function void plan_slow_fast(int tt, ref bit used[256]);
    int n;
    if (fast_left > 0) begin
      fast_left--;
      n_fast_flits++;
      for (int cw = 0; cw < 2; cw++) begin
        n = rng.range(1, 2) - plan_cw[cw];
        if (n > 0) add_symbols(cw, n, used);
      end
    end else if (sym_permille > 0 && rng.chance(sym_permille, 1000)) begin
      fast_left = rng.range(2, 6);
      n_slow_flits++;
      for (int cw = 0; cw < 2; cw++) begin
        n = rng.range(3, tt) - plan_cw[cw];
        if (n > 0) add_symbols(cw, n, used);
      end
    end
  endfunction

  function void plan_errors(bit [31:0] hdr, bit is_new);
    bit used[256];
    int tt;
    int n;
    int low_cw;
    int lane;
    int c0;
    int nc;
    int lanes;
    int cycles;
    int p;
    tt = fec_t(cur.fec);
    lanes = cur.width ? 8 : 16;
    cycles = cur.width ? 8 : 4;
    foreach (used[i]) used[i] = 0;

    // aimed corruption, one target at a time in queue order
    while (targets.size() > 0 && targets[0].count == 0) void'(targets.pop_front());
    if (targets.size() > 0 && targets[0].match(hdr, is_new)) begin
      if (targets[0].skip > 0) targets[0].skip--;
      else begin
        targets[0].count--;
        targets[0].hits++;
        n_targets_hit++;
        cur.targeted = 1;
        case (targets[0].act)
          TA_FAIL: begin
            if (tt == 0) begin
              p = 64 + rng.below(188);
              used[p] = 1;
              add_hit(p, rng.nonzero_byte());
            end else add_symbols(0, tt + 1, used);
          end
          TA_HEADER: begin
            used[2] = 1;
            used[3] = 1;
            add_hit(2, rng.nonzero_byte());
            add_hit(3, rng.nonzero_byte());
            if (tt > 0) begin
              add_symbols(0, tt, used);
              add_symbols(1, tt, used);
            end
          end
          TA_WHOLE: begin
            for (int q = 0; q < FLIT_BYTES; q++) begin
              used[q] = 1;
              add_hit(q, rng.nonzero_byte());
            end
          end
          TA_BEAT0: begin
            p = 8 + rng.below(56);
            used[p] = 1;
            add_hit(p, rng.nonzero_byte());
          end
          TA_LLBIT: begin
            used[0] = 1;
            add_hit(0, 8'h04);
          end
          TA_DESC: begin
            used[4] = 1;
            add_hit(4, rng.nonzero_byte());
          end
          default: ;
        endcase
        if (verbose)
          tb_note(
              $sformatf(
              "%s: aimed %s at flit %0d (header %08h)", name, targets[0].act.name(), cur.num, hdr));
      end
    end

    if (ll_fault_permille > 0 || spurious_permille > 0) plan_ll_fault(hdr, used);
    if (tt > 0 && (pin_bytes.size() > 0 || ll_flip_every > 0)) plan_pinned(hdr, used);
    if (tt > 0 && ll_span_permille > 0 && rng.chance(ll_span_permille, 1000)) plan_ll_span(tt, used);

    // random symbol errors
    if (slow_fast) begin
      if (tt > 2) plan_slow_fast(tt, used);
    end else if (sym_permille > 0 && rng.chance(sym_permille, 1000)) begin
      low_cw = -1;
      if (low_permille > 0 && rng.chance(low_permille, 1000)) low_cw = int'(rng.below(2));
      for (int cw = 0; cw < 2; cw++) begin
        n = rng.range(sym_min, sym_max);
        if (sym_cap_t && tt > 0 && n > tt) n = tt;
        if (cw == low_cw && n > 0) begin
          add_symbol_in(cw, 0, 0, used);
          n_low_flits++;
          n--;
        end
        add_symbols(cw, n, used);
      end
    end

    // burst on one lane over one or two cycles
    if (burst_permille > 0 && rng.chance(burst_permille, 1000)) begin
      lane = rng.below(lanes);
      nc   = rng.range(1, 2);
      c0   = rng.below(cycles - nc + 1);
      for (int c = c0; c < c0 + nc; c++) begin
        for (int j = 0; j < 4; j++) begin
          kd_hit_t h;
          h.lane = lane;
          h.j = j;
          h.val = rng.nonzero_byte();
          plan[c].push_back(h);
        end
      end
    end

    // uncorrectable flit: a few symbols past t, or every byte
    if (uncorr_ppm > 0 && rng.chance(uncorr_ppm, 1000000)) begin
      if (rng.chance(1, 2)) begin
        for (int q = 0; q < FLIT_BYTES; q++) begin
          used[q] = 1;
          add_hit(q, rng.nonzero_byte());
        end
      end else if (tt == 0) begin
        p = 64 + rng.below(188);
        add_hit(p, rng.nonzero_byte());
      end else begin
        add_symbols(0, tt + 1 + rng.below(4), used);
        add_symbols(1, tt + 1 + rng.below(4), used);
      end
    end
  endfunction

  // FLIT END
  function bit try_mode(kd_flit_rec r, int width, int fec);
    if (r.ncyc < (width ? 8 : 4)) return 0;
    flit_assemble(r.clean, r.clean_cyc, width);
    r.clean.fec = fec;
    return r.clean.crc_ok() && r.clean.rs_ok();
  endfunction

  function void finish_flit();
    kd_flit_rec r;
    bit found;
    int want_fec;
    int want_width;
    r = cur;
    in_flit = 0;
    r.ncyc = cyc;
    want_fec = r.fec;
    want_width = r.width;
    found = 0;
    if (r.mode_sure) found = try_mode(r, r.width, r.fec);
    if (!found) begin
      for (int w = 0; w < 2 && !found; w++) begin
        for (int f = 0; f < 3 && !found; f++) begin
          if (try_mode(r, w, f)) begin
            found   = 1;
            r.width = w;
            r.fec   = f;
          end
        end
      end
      if (found && r.mode_sure)
        tb_error($sformatf(
                 "%s: flit %0d sent in %s, expected %s",
                 name,
                 r.num,
                 mode_str(
                     r.fec, r.width
                 ),
                 mode_str(
                     want_fec, want_width
                 )
                 ));
    end
    r.num_restart = ll_num_restart && (r.clean.ll() || (r.width == 1 && r.clean.win()));
    if (r.num_restart) begin
      ll_num_restart = 0;
      r.restart_at   = ll_restart_at;
    end
    if (!found) begin
      r.cut = 1;
      n_cut++;
      if (r.first_whole) cut_seq = r.seq;
      if (tx_vif.link_up && r.ncyc >= 8)
        tb_error($sformatf(
                 "%s: flit %0d (tx @%0d) passes CRC and parity in no mode", name, r.num, r.start));
      else tb_note($sformatf("%s: flit %0d cut after %0d cycles", name, r.num, r.ncyc));
      // The sequence number of a cut flit is sent again, so its next copy counts as new
      if (r.new_seq >= 0 && expect_new == (r.new_seq + 1) % 1024) expect_new = r.new_seq;
      // a cut flit may still have left an LL copy at the receiver
      flit_assemble(r.clean, r.clean_cyc, r.width);
      void'(slip_shift(r));
      flit_assemble(r.raw, r.raw_cyc, r.width);
      r.rx_last = r.start + longint'(r.ncyc) - 1 + longint'(chan_delay());
      r.chan_dly = chan_delay();
      mode_sure = 0;
      last_rec = r;
      if (ll_sb != null) ll_sb.on_flit(r);
      return;
    end

    void'(slip_shift(r));
    flit_assemble(r.raw, r.raw_cyc, r.width);
    r.raw.fec  = r.fec;
    r.rx_last  = r.start + longint'(r.width ? 7 : 3) + longint'(chan_delay());
    r.chan_dly = chan_delay();
    last_len   = r.width ? 8 : 4;
    pred_fec   = r.fec;
    pred_width = r.width;
    mode_sure  = 1;

    // A slot slip inside this flit: the receiver reads its first cycles, then the rest of the
    // flit before it, and one slot later this flit whole
    if (slot_step != 0 && r.start < slot_from && r.start + longint'(r.ncyc) > slot_from) begin
      kd_flit_rec whole;
      whole = r.reread_copy();
      for (int c = int'(slot_from - r.start); c < r.ncyc; c++) r.raw_cyc[c] = last_rec.raw_cyc[c];
      flit_assemble(r.raw, r.raw_cyc, r.width);
      r.split = 1;
      r.rx_last -= longint'(slot_step);
      r.chan_dly -= slot_step;
      n_split++;
      analyze(r);
      check_content(r);
      inflight.push_back(r);
      if (ll_sb != null) ll_sb.on_flit(r);
      second_read(whole);
      last_rec = whole;
      return;
    end

    analyze(r);
    check_content(r);
    inflight.push_back(r);
    last_rec = r;
    if (ll_sb != null) ll_sb.on_flit(r);
  endfunction

  // SLIP
  // Words that the receiver reads after a slip, with the flit boundary it found before, come from
  // one transmit cycle earlier per cycle of slip.
  function bit slip_shift(kd_flit_rec r);
    longint unsigned x;
    int shift;
    bit moved;
    moved = 0;
    shift = slip - slip_base;
    if (shift <= 0) return 0;
    for (int c = 0; c < r.ncyc; c++) begin
      for (int src = 0; src < 18; src++) begin
        x = r.start + longint'(c + phy_dly + slip_base + skew[src]);
        if (x >= slip_at) begin
          r.raw_cyc[c][src] = dl[(r.start+longint'(c)-longint'(shift))%1024][src];
          moved = 1;
        end
      end
    end
    if (moved) r.misread = 1;
    return moved;
  endfunction

  // A flit already sent when the slip began is read again as the receiver sees it
  function void reread(kd_flit_rec r);
    if (r.cut || !slip_shift(r)) return;
    tally(r, -1);
    flit_assemble(r.raw, r.raw_cyc, r.width);
    r.raw.fec = r.fec;
    find_errors(r);
    tally(r, 1);
  endfunction

  function void analyze(kd_flit_rec r);
    find_errors(r);
    tally(r, 1);
  endfunction

  function void find_errors(kd_flit_rec r);
    int tt;
    tt = fec_t(r.fec);
    r.err_pos = {};
    r.cw_err = '{0, 0};
    r.beat0_touched = 0;
    r.win_touched = 0;
    for (int p = 0; p < FLIT_BYTES; p++) begin
      if (r.clean.b[p] != r.raw.b[p]) begin
        r.err_pos.push_back(p);
        r.cw_err[p%2]++;
        if (p < 64) r.beat0_touched = 1;
        if (p == 0 || (p >= 128 && p < 192)) r.win_touched = 1;
      end
    end
    r.sym_errors  = r.err_pos.size();
    r.max_cw_err  = (r.cw_err[0] > r.cw_err[1]) ? r.cw_err[0] : r.cw_err[1];
    r.correctable = (tt == 0) ? (r.sym_errors == 0) : (r.max_cw_err <= tt);
  endfunction

  // Statistics of one flit, added with step 1 and taken back with -1
  function void tally(kd_flit_rec r, int step);
    int c;
    int lane;
    int rx;
    n_flits += step;
    if (!r.correctable) begin
      n_fail += step;
      if (fec_t(r.fec) > 0) n_uncorr += step;
    end else if (r.sym_errors > 0) begin
      n_corrected_flits += step;
      sym_corrected += longint'(step * r.sym_errors);
      foreach (r.err_pos[k]) begin
        flit_byte_place(r.err_pos[k], r.width, c, lane);
        rx = reversed ? 17 - lane : lane;
        lane_corrected[rx] += longint'(step);
        r.rx_lane_err[rx] += step;
      end
    end
  endfunction

  // Flit format rules seen at the transmit pins
  function void check_content(kd_flit_rec r);
    kd_flit f;
    kd_seg_t segs[$];
    string err;
    int ftype;
    int nbulk;
    int beat_hdrs[4];
    int beat_class[4][8];
    int lines[8];
    int rem;
    int space;
    bit [31:0] cw;
    f = r.clean;
    ftype = f.ftype();
    if (is_payload_type(ftype)) n_payload++;
    else if (ftype == FT_IDLE) n_idle++;
    else if (ftype == FT_CONTROL) n_control++;
    else tb_error($sformatf("%s: flit %0d has type 3", name, r.num));
    if (f.ll()) begin
      n_ll++;
      if (!is_payload_type(ftype)) n_ll_idle++;
    end else if (is_payload_type(ftype)) n_bulk_w1++;
    if (r.width == 1 && f.win()) n_win++;
    if (ftype == FT_CONTROL) begin
      ctrl_at.push_back(r.start);
      if (prev_idle_ll) n_ctrl_after_ll++;
    end
    last_ack = f.ack();
    if (r.correctable && peer != null && tx_vif.link_up && rx_vif.link_up)
      peer.hdr_q.push_back('{f.ack(), f.nak(), r.rx_last});
    if (f.nak()) begin
      n_naks++;
      last_nak_ack = f.ack();
      last_nak_t   = r.start;
    end
    if (is_payload_type(ftype) && r.replay) begin
      if (f.ll()) n_replay_ll++;
      else begin
        n_replay_w1++;
        if (prev_idle_ll) n_inserted_ll++;
      end
    end
    prev_idle_ll = (ftype == FT_IDLE) && f.ll();
    if (!is_payload_type(ftype) && f.seq() != 0)
      tb_error($sformatf("%s: %s carries sequence %0d", name, r.str(), f.seq()));

    if (!f.parse(segs, err)) begin
      tb_error($sformatf("%s: %s: %s", name, r.str(), err));
      return;
    end
    if (tb_cycle >= trace_from && tb_cycle <= trace_to) begin
      string t;
      t = "";
      foreach (segs[i])
      if (segs[i].kind != SK_NULL)
        t = {
          t,
          $sformatf(
              " w%0d:k%0d%s%s/%0d",
              segs[i].word,
              segs[i].kind,
              segs[i].som ? "S" : "",
              segs[i].eom ? "E" : "",
              segs[i].len
          )
        };
      tb_note($sformatf("%s: %s%s%s", name, r.str(), r.replay ? " resent" : "", t));
    end
    // the x8 format keeps a segment header at word 32, and only there may a window sit
    begin
      bit at_split;
      at_split = 0;
      foreach (segs[i]) begin
        if (segs[i].word == 32) at_split = 1;
        if (segs[i].kind == SK_LL_WIN && (segs[i].word != 32 || segs[i].len != 15 || r.width != 1))
          tb_error($sformatf("%s: %s: LL window at word %0d", name, r.str(), segs[i].word));
      end
      if ((ftype == FT_SPLIT || (r.width == 1 && f.win_fmt())) && !at_split)
        tb_error($sformatf("%s: %s: no segment header at word 32", name, r.str()));
    end
    nbulk = 0;
    foreach (beat_hdrs[i]) beat_hdrs[i] = 0;
    foreach (beat_class[i, j]) beat_class[i][j] = 0;
    foreach (segs[i]) begin
      beat_hdrs[segs[i].word/16]++;
      if (segs[i].kind >= 8) begin
        nbulk++;
        // one fragment of the class in every beat its data words touch
        for (int bt = (segs[i].word + 1) / 16; bt <= (segs[i].word + segs[i].dwords) / 16; bt++)
        beat_class[bt][segs[i].kind-8]++;
      end
    end
    // a null segment that pads to the bulk end (replay, or packing for a smaller mode) may be a third
    if (segs.size() > 0 && segs[segs.size()-1].kind == SK_NULL &&
        beat_hdrs[segs[segs.size()-1].word/16] == 3) begin
      beat_hdrs[segs[segs.size()-1].word/16]--;
      n_pad3++;
    end
    for (int bt = 0; bt < 4; bt++) begin
      if (beat_hdrs[bt] > 2)
        tb_error($sformatf(
                 "%s: %s: %0d segment headers in beat %0d", name, r.str(), beat_hdrs[bt], bt));
      for (int c = 0; c < 8; c++)
      if (beat_class[bt][c] > 2)
        tb_error($sformatf(
                 "%s: %s: %0d fragments of class %0d in beat %0d",
                 name,
                 r.str(),
                 beat_class[bt][c],
                 c,
                 bt
                 ));
    end
    if (is_payload_type(ftype) && nbulk == 0)
      tb_error($sformatf("%s: %s: payload flit without a bulk segment", name, r.str()));
    if (!is_payload_type(ftype) && nbulk != 0)
      tb_error($sformatf(
               "%s: %s: %0d bulk segments in a flit that is not payload", name, r.str(), nbulk));

    // control flit: countdown and target mode
    if (ftype == FT_CONTROL) begin
      cw = f.word(2);
      if (f.ll() || segs.size() < 1 || segs[0].word != 1 || segs[0].kind != SK_CONTROL ||
          segs[0].len != 4)
        tb_error($sformatf("%s: %s: control segment not at word 1 with length 4", name, r.str()));
      if (cw[31:16] != 0 || cw[5:3] != 0 || cw[1:0] == 2'd3)
        tb_error($sformatf("%s: %s: control word %08h", name, r.str(), cw));
      if (int'(cw[15:8]) != 24 - int'(cw[7:6]))
        tb_error($sformatf(
                 "%s: %s: control flit %0d names %0d slots, expected %0d",
                 name,
                 r.str(),
                 cw[7:6],
                 cw[15:8],
                 24 - int'(cw[7:6])
                 ));
      if (switch_at >= 0 && (switch_at != int'(r.num) + int'(cw[15:8]) ||
                             switch_fec != int'(cw[1:0]) || switch_width != int'(cw[2])))
        tb_error($sformatf("%s: %s: control flits disagree on the switch", name, r.str()));
      switch_at = int'(r.num) + int'(cw[15:8]);
      switch_fec = int'(cw[1:0]);
      switch_width = int'(cw[2]);
      ctrl_seen++;
    end

    // receive-buffer lines written per class by one new payload flit
    if (is_payload_type(ftype) && r.first_whole) begin
      foreach (lines[c]) lines[c] = 0;
      foreach (segs[i]) begin
        if (segs[i].kind < 8) continue;
        begin
          int c;
          c = segs[i].kind - 8;
          if (segs[i].som && in_msg[c])
            tb_error($sformatf(
                     "%s: %s: class %0d starts a message at word %0d before the last one ended (%0d bytes since its start)",
                     name,
                     r.str(),
                     c,
                     segs[i].word,
                     msg_bytes[c]
                     ));
          if (!segs[i].som && !in_msg[c])
            tb_error($sformatf(
                     "%s: %s: class %0d continues a message at word %0d that never started",
                     name,
                     r.str(),
                     c,
                     segs[i].word
                     ));
          in_msg[c] = !segs[i].eom;
          msg_bytes[c] = segs[i].som ? segs[i].len : msg_bytes[c] + segs[i].len;
          if (segs[i].som) line_fill[c] = 0;
          rem = segs[i].len;
          while (rem > 0) begin
            space = 64 - line_fill[c];
            if (rem >= space) begin
              lines[c]++;
              rem -= space;
              line_fill[c] = 0;
            end else begin
              line_fill[c] += rem;
              rem = 0;
            end
          end
          if (segs[i].eom && line_fill[c] > 0) begin
            lines[c]++;
            line_fill[c] = 0;
          end
          if (segs[i].eom) line_fill[c] = 0;
        end
      end
      foreach (lines[c])
      if (lines[c] > 4)
        tb_error($sformatf("%s: %s: class %0d writes %0d receive lines", name, r.str(), c, lines[c]
                 ));
    end
  endfunction

  function void report();
    $display(
        "%s: %0d flits (%0d payload, %0d idle, %0d control, %0d cut), LL in %0d (%0d without bulk), bulk in words 1-15 of %0d",
        name, n_flits, n_payload, n_idle, n_control, n_cut, n_ll, n_ll_idle, n_bulk_w1);
    $display(
        "%s: %0d NAKs sent, resent flits %0d with LL and %0d with bulk in words 1-15, %0d LL flits inserted before a resent flit",
        name, n_naks, n_replay_ll, n_replay_w1, n_inserted_ll);
    $display(
        "%s: %0d replays seen (%0d flits resent), %0d flits to drop (%0d uncorrectable), %0d corrected flits, %0d corrected symbols, %0d aimed, %0d sideband bytes corrupted, %0d beats with a third header (pad)",
        name, n_replays, n_replay_flits, n_fail, n_uncorr, n_corrected_flits, sym_corrected,
        n_targets_hit, n_sb_corrupt, n_pad3);
    $display("%s: %0d NAKs answered by a replay, %0d made void by a later ack", name,
             n_nak_checked, n_nak_acked);
    if (n_slot_slips > 0)
      $display(
          "%s: %0d slot slips, %0d flits read twice whole (%0d with LL, %0d of them idle), %0d flits read across a slot slip",
          name, n_slot_slips, n_read_twice, n_read_twice_ll, n_read_twice_idle_ll, n_split);
  endfunction
endclass
