// Flit builder, packer, decoder model and receive reference model for the receive link tests.
package kd_link_rx_tb_pkg;
  import kd_pkg::*;

  // SEGMENT AND FLIT KINDS
  localparam int SEG_NULL = 0;
  localparam int SEG_CTRL = 1;
  localparam int SEG_BULK = 2;

  // Decoder outcome per flit
  localparam int ERR_CLEAN = 0;  // no error
  localparam int ERR_CORR = 1;  // errors, all corrected
  localparam int ERR_UNCORR = 2;  // decoder gives up
  localparam int ERR_MISS = 3;  // error the decoder does not see: CRC fails
  localparam int ERR_MISCORR = 4;  // decoder applies a wrong value: CRC fails

  localparam int CLASS_LINES[NUM_CLASSES] = '{128, 32, 128, 32, 128, 128, 128, 128};

  // Transmitter's LL message counter, and an identity for every message built
  int ll_num_next = 0;
  int msg_id_next = 0;

  function automatic int fec_parity_words(int fec);
    return (fec == 2) ? 8 : (fec == 1) ? 4 : 0;
  endfunction

  function automatic int bulk_end(int fec);
    return 62 - fec_parity_words(fec);
  endfunction

  function automatic int crc_span(int fec);
    return 252 - 4 * fec_parity_words(fec);
  endfunction

  // zlib CRC-32, bit by bit
  function automatic logic [31:0] crc32(byte unsigned bytes[FLIT_BYTES], int n);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      c ^= 32'(bytes[i]);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  class seg_c;
    int kind;
    int cls;
    bit som;
    bit eom;
    int length;  // bulk and control: bytes; null: words
    int last_bytes;  // bytes used in the last word minus one
    logic [31:0] words[$];

    function int span();
      return (kind == SEG_NULL) ? length : (length + 3) / 4;
    endfunction
  endclass

  function automatic seg_c null_seg(int words);
    seg_c s = new();
    s.kind   = SEG_NULL;
    s.length = words;
    for (int i = 0; i < words; i++) s.words.push_back($urandom);
    return s;
  endfunction

  function automatic seg_c ctrl_seg(kd_mode_t mode, int index, int slots);
    seg_c s = new();
    kd_ctrl_word_t w;
    s.kind = SEG_CTRL;
    s.length = 4;
    w = '0;
    w.mode = mode;
    w.index = 2'(index);
    w.slots_left = 8'(slots);
    s.words.push_back(32'(w));
    return s;
  endfunction

  function automatic seg_c bulk_seg(int cls, bit som, bit eom, int words, int last_bytes);
    seg_c s = new();
    s.kind = SEG_BULK;
    s.cls = cls;
    s.som = som;
    s.eom = eom;
    s.last_bytes = eom ? last_bytes : 3;
    s.length = 4 * (words - 1) + s.last_bytes + 1;
    for (int i = 0; i < words; i++) s.words.push_back($urandom);
    return s;
  endfunction

  class flit_c;
    // content
    int fec;
    int ftype;
    bit ll;
    int seq;
    int ack;
    bit nak;
    int credit_class;
    int credit_count;
    int ll_tag;
    int ll_len;
    int ll_num;
    int msg_id;  // copies of one message read twice share it
    int want_repeat;  // -1 free, else the repeat outcome a directed case expects
    byte unsigned ll_data[LL_BYTES];
    seg_c segs[$];
    byte unsigned bytes[FLIT_BYTES];
    bit x8;

    // decoder behaviour
    int err_mode;
    int err_pos[$];
    byte unsigned err_val[$];
    int fix_pos[$];
    byte unsigned fix_val[$];
    bit cut;  // aborted after two raw beats
    bit stale;  // sent on the previous link and still undecided at link-up
    bit early;  // raw beat 0 taken while i_link_down was high
    bit split;  // a later raw beat taken after i_link_down fell
    int status_delay;  // cycles from the last raw beat to the status
    int beat_delay;  // extra cycles from the status to beat 0, beyond the decoder's own wait
    int beat_wait;  // cycles from the status to beat 0

    // filled in on the way through the testbench
    int slot;
    int flit_num;
    bit emitted;
    int emit_index;
    int emit_tag;
    int status_cycle;
    int uid;
    bit delivers;  // set by the model: the flit is delivered
    bit opens_episode;  // set by the model: the flit opens an error episode

    function new();
      fec = 0;
      ftype = FT_IDLE;
      ll = 0;
      seq = 0;
      ack = $urandom_range(0, 127);
      nak = $urandom_range(0, 7) == 0;
      credit_class = $urandom_range(0, 7);
      credit_count = $urandom_range(0, 255);
      err_mode = ERR_CLEAN;
      cut = 0;
      early = 0;
      split = 0;
      status_delay = 2;
      beat_delay = 0;
      x8 = 0;
      want_repeat = -1;
    endfunction

    function void set_ll(int tag, int len);
      ll = 1;
      ll_tag = tag;
      ll_len = len;
      ll_num = ll_num_next;
      ll_num_next = (ll_num_next + 1) % 65536;
      msg_id = msg_id_next++;
      foreach (ll_data[k]) ll_data[k] = 8'($urandom);
    endfunction

    function int bulk_start();
      return ll ? 16 : 1;
    endfunction

    // Words still free for segments
    function int free_words();
      int pos = bulk_start();
      foreach (segs[i]) pos += 1 + segs[i].span();
      return bulk_end(fec) + 1 - pos;
    endfunction

    function void pad_to_end();
      int left = free_words();
      if (left > 0) segs.push_back(null_seg(left - 1));
    endfunction

    function void build();
      kd_hdr_t h;
      int pos;
      logic [31:0] crc;
      foreach (bytes[k]) bytes[k] = 0;
      h = '0;
      h.ftype = kd_flit_type_e'(ftype);
      h.ll = ll;
      h.seq = kd_seq_t'(seq);
      h.ack = ACK_W'(ack);
      h.nak = nak;
      h.credit_class = 3'(credit_class);
      h.credit_count = 8'(credit_count);
      put_word(0, 32'(h));
      if (ll) begin
        kd_ll_desc_t d;
        d = '0;
        d.tag = 8'(ll_tag);
        d.length = 6'(ll_len);
        d.number = LL_NUM_W'(ll_num);
        put_word(1, 32'(d));
        for (int k = 0; k < LL_BYTES; k++) bytes[8+k] = ll_data[k];
      end
      pos = bulk_start();
      foreach (segs[i]) begin
        kd_seg_hdr_t sh;
        sh = '0;
        case (segs[i].kind)
          SEG_NULL: sh.kind = 4'(SK_NULL);
          SEG_CTRL: sh.kind = 4'(SK_CONTROL);
          default:  sh.kind = 4'(8 + segs[i].cls);
        endcase
        sh.som = segs[i].som;
        sh.eom = segs[i].eom;
        sh.length = 8'(segs[i].length);
        put_word(pos, 32'(sh));
        pos++;
        foreach (segs[i].words[k]) begin
          logic [31:0] w;
          w = segs[i].words[k];
          // Unused bytes of a message's last word are sent as zero
          if (segs[i].kind == SEG_BULK && segs[i].eom && k == segs[i].words.size() - 1)
            for (int b = segs[i].last_bytes + 1; b < 4; b++) w[8*b+:8] = 8'h00;
          put_word(pos, w);
          segs[i].words[k] = w;
          pos++;
        end
      end
      if (pos != bulk_end(fec) + 1)
        $fatal(1, "flit segments end at word %0d, bulk end %0d", pos, bulk_end(fec));
      crc = crc32(bytes, crc_span(fec));
      put_word(63 - fec_parity_words(fec), crc);
    endfunction

    function void put_word(int w, logic [31:0] v);
      for (int b = 0; b < 4; b++) bytes[4*w+b] = v[8*b+:8];
    endfunction

    function byte unsigned raw_byte(int k);
      byte unsigned v = bytes[k];
      foreach (err_pos[e]) if (err_pos[e] == k) v ^= err_val[e];
      return v;
    endfunction

    function byte unsigned dec_byte(int k);
      byte unsigned v = raw_byte(k);
      if (err_mode == ERR_CLEAN || err_mode == ERR_CORR) return bytes[k];
      foreach (fix_pos[e]) if (fix_pos[e] == k) v ^= fix_val[e];
      return v;
    endfunction

    function kd_beat_t raw_beat(int i);
      kd_beat_t b;
      for (int k = 0; k < BEAT_BYTES; k++) b[8*k+:8] = raw_byte(BEAT_BYTES * i + k);
      return b;
    endfunction

    function kd_beat_t dec_beat(int i);
      kd_beat_t b;
      for (int k = 0; k < BEAT_BYTES; k++) b[8*k+:8] = dec_byte(BEAT_BYTES * i + k);
      return b;
    endfunction

    function bit good();
      return err_mode == ERR_CLEAN || err_mode == ERR_CORR;
    endfunction

    // More than four corrections in a codeword take a second pass of the CRC term
    function bit two_pass();
      int per_cw[2];
      if (err_mode != ERR_CORR && err_mode != ERR_MISCORR) return 0;
      per_cw = '{0, 0};
      foreach (fix_pos[e]) per_cw[fix_pos[e]%2]++;
      return per_cw[0] > 4 || per_cw[1] > 4;
    endfunction

    // Fast path: FEC on and at most two corrections in each codeword
    function bit fast();
      int per_cw[2];
      if (fec == 0 || err_mode == ERR_UNCORR) return 0;
      per_cw = '{0, 0};
      foreach (fix_pos[e]) per_cw[fix_pos[e]%2]++;
      return per_cw[0] <= 2 && per_cw[1] <= 2;
    endfunction

    // The decoder reads the flit kind from beat 0 as it leaves, corrected or, when uncorrectable, raw
    function bit leaves_short();
      kd_hdr_t h;
      h = kd_hdr_t'({dec_byte(3), dec_byte(2), dec_byte(1), dec_byte(0)});
      return h.ftype == FT_IDLE && !h.ll;
    endfunction

    function bit beat0_fixed();
      foreach (fix_pos[e]) if (fix_pos[e] < BEAT_BYTES) return 1;
      return 0;
    endfunction

    // What the LL tap sees on raw beat 0
    function void tap();
      kd_hdr_t h;
      kd_ll_desc_t d;
      h = kd_hdr_t'({raw_byte(3), raw_byte(2), raw_byte(1), raw_byte(0)});
      d = kd_ll_desc_t'({raw_byte(7), raw_byte(6), raw_byte(5), raw_byte(4)});
      emitted = h.ll && (h.ftype != FT_CONTROL);
      emit_tag = int'(d.tag);
    endfunction

    function kd_dec_status_t status();
      kd_dec_status_t s;
      s = '0;
      s.slot = RX_SLOT_W'(slot);
      s.fec = kd_fec_e'(fec);
      s.uncorrectable = (err_mode == ERR_UNCORR);
      s.corrected = (err_mode == ERR_CORR || err_mode == ERR_MISCORR) && fix_pos.size() > 0;
      s.beat0_touched = s.corrected && beat0_fixed();
      s.err_count = s.corrected ? 5'(fix_pos.size()) : 5'd0;
      // Like the decoder, codeword A (even bytes) fills entries 0 to 7 and B entries 8 to 15
      if (s.corrected) begin
        int used[2];
        used = '{0, 0};
        foreach (fix_pos[e]) begin
          int k;
          k = (MAX_ERRS / 2) * (fix_pos[e] % 2) + used[fix_pos[e]%2];
          used[fix_pos[e]%2]++;
          if (used[fix_pos[e]%2] > MAX_ERRS / 2) $fatal(1, "more than eight errors in a codeword");
          s.errs[k].valid = 1'b1;
          s.errs[k].pos   = 8'(fix_pos[e]);
          s.errs[k].value = fix_val[e];
        end
      end
      s.ll.emitted = emitted;
      s.ll.tag = 8'(emit_tag);
      s.ll.index = LL_IDX_W'(emit_index);
      s.flit_num = 8'(flit_num);
      return s;
    endfunction

    // Error injection
    function void add_error(int pos, byte unsigned val);
      err_pos.push_back(pos);
      err_val.push_back(val);
    endfunction

    // Corrected errors at the given positions, random values
    function void corrupt(int mode, int positions[$]);
      err_mode = mode;
      foreach (positions[i]) begin
        byte unsigned v = 8'($urandom_range(1, 255));
        add_error(positions[i], v);
        if (mode == ERR_CORR) begin
          fix_pos.push_back(positions[i]);
          fix_val.push_back(v);
        end else if (mode == ERR_MISCORR) begin
          // Right place, wrong value: a one-byte residue the CRC always sees
          fix_pos.push_back(positions[i]);
          fix_val.push_back(v ^ 8'($urandom_range(1, 255)));
        end
      end
      if (mode == ERR_MISCORR) begin
        foreach (fix_val[i]) if (fix_val[i] == err_val[i]) fix_val[i] ^= 8'h01;
      end
    endfunction

    function void corrupt_random(int mode, int count);
      int positions[$];
      for (int i = 0; i < count; i++) begin
        int p;
        do
        p = (mode == ERR_MISS || mode == ERR_MISCORR) ? $urandom_range(0, crc_span(fec) + 3) :
            $urandom_range(0, FLIT_BYTES - 1);
        while (p inside {positions});
        positions.push_back(p);
      end
      corrupt(mode, positions);
    endfunction
  endclass

  // MESSAGE SOURCES AND PACKER
  class msg_c;
    logic [31:0] words[$];
    int last_bytes;
  endclass

  class packer_c;
    msg_c queue[NUM_CLASSES][$];
    int offset[NUM_CLASSES];  // words of the head message already placed
    longint placed_lines[NUM_CLASSES];
    int short_pct;  // share of messages of 1 to 3 words
    int max_words;
    bit class_on[NUM_CLASSES];
    int null_pct;
    bit no_new;  // finish the messages in progress, start none

    function new();
      no_new = 0;
      short_pct = 40;
      max_words = 80;
      null_pct = 5;
      foreach (class_on[c]) begin
        class_on[c] = 1;
        offset[c] = 0;
        placed_lines[c] = 0;
      end
    endfunction

    function void refill(int c);
      msg_c m;
      int   n;
      if (queue[c].size() > 0 || no_new) return;
      m = new();
      n = ($urandom_range(0, 99) < short_pct) ? $urandom_range(1, 3) : $urandom_range(4, max_words);
      for (int i = 0; i < n; i++) m.words.push_back($urandom);
      m.last_bytes = $urandom_range(0, 3);
      queue[c].push_back(m);
      offset[c] = 0;
    endfunction

    function bit busy();
      foreach (queue[c]) if (queue[c].size() > 0) return 1;
      return 0;
    endfunction

    // Largest segment of class c at word pos under the line and credit limits
    function int max_segment(int c, int room, int lines_used, longint credit);
      int n;
      int lines;
      int left;
      refill(c);
      if (queue[c].size() == 0) return 0;
      left = queue[c][0].words.size() - offset[c];
      lines = lines_used;
      n = 0;
      while (n < left && n < room && n < 61) begin
        if ((offset[c] + n) % 16 == 0) begin
          if (lines + 1 > MAX_LINES_PER_FLIT || credit <= 0) break;
          lines++;
          credit--;
        end
        n++;
      end
      return n;
    endfunction

    // Fill the bulk area of f; returns the number of bulk segments placed
    function int pack(flit_c f, longint consumed[NUM_CLASSES]);
      int pos;
      int endw;
      int hdrs[FLIT_BEATS];
      bit used[FLIT_BEATS][NUM_CLASSES];
      int lines[NUM_CLASSES];
      int placed;
      pos  = f.bulk_start();
      endw = bulk_end(f.fec);
      foreach (hdrs[b]) hdrs[b] = 0;
      foreach (used[b, c]) used[b][c] = 0;
      foreach (lines[c]) lines[c] = 0;
      placed = 0;
      while (pos <= endw) begin
        int beat = pos / 16;
        int min_w;
        int cands[$];
        int room = endw - pos;
        hdrs[beat]++;
        // A second header in a beat must reach into the next beat or the end
        min_w = (hdrs[beat] >= 2) ? ((16 * (beat + 1) - pos - 1 < room) ? 16 * (beat + 1) - pos - 1 : room) : 1;
        if (min_w < 1) min_w = 1;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint credit;
          if (!class_on[c] || used[beat][c]) continue;
          credit = CLASS_LINES[c] - (placed_lines[c] - consumed[c]);
          if (max_segment(c, room, lines[c], credit) >= min_w) cands.push_back(c);
        end
        if (cands.size() == 0 || $urandom_range(0, 99) < null_pct) begin
          int lo = (hdrs[beat] >= 2) ? min_w : 0;
          int hi = (lo + 8 < room) ? lo + 8 : room;
          // Null segment: to the end when nothing fits, else a short pad
          int w = (cands.size() == 0) ? room : $urandom_range(lo, hi);
          f.segs.push_back(null_seg(w));
          pos += 1 + w;
          if (pos <= endw && pos / 16 == beat && hdrs[beat] >= 2)
            $fatal(1, "packer broke the header limit");
        end else begin
          int c = cands[$urandom_range(0, cands.size()-1)];
          longint credit = CLASS_LINES[c] - (placed_lines[c] - consumed[c]);
          int wmax = max_segment(c, room, lines[c], credit);
          int w = ($urandom_range(0, 2) != 0) ? wmax : $urandom_range(min_w, wmax);
          msg_c m = queue[c][0];
          seg_c s = new();
          s.kind = SEG_BULK;
          s.cls = c;
          s.som = (offset[c] == 0);
          s.eom = (offset[c] + w == m.words.size());
          s.last_bytes = s.eom ? m.last_bytes : 3;
          s.length = 4 * (w - 1) + s.last_bytes + 1;
          for (int k = 0; k < w; k++) begin
            if ((offset[c] + k) % 16 == 0) begin
              lines[c]++;
              placed_lines[c]++;
            end
            s.words.push_back(m.words[offset[c]+k]);
          end
          offset[c] += w;
          if (s.eom) begin
            void'(queue[c].pop_front());
            offset[c] = 0;
          end
          used[beat][c] = 1;
          f.segs.push_back(s);
          placed++;
          pos += 1 + w;
          if (pos <= endw && hdrs[pos/16] >= 2 && pos / 16 == beat)
            $fatal(1, "packer broke the header limit");
        end
      end
      return placed;
    endfunction
  endclass

  // RECEIVE REFERENCE MODEL
  // Whether a message is a repeat depends on the order in which flits are joined, so the reason of
  // a copy is settled at the join of its flit, which the testbench takes from the DUT.
  typedef struct {
    int index;
    int tag;
    kd_llv_reason_e reason;
    bit settled;
  } exp_vd_t;

  typedef struct {
    bit hidden;
    int index;
    int tag;
    int len;
    int uid;
    logic [LL_W-1:0] data;
  } exp_fc_t;

  typedef struct {
    int ack;
    bit nak;
    int credit_class;
    int credit_count;
  } exp_peer_t;

  typedef struct {
    kd_mode_t mode;
    int flit_num;
  } exp_sw_t;

  class model_c;
    int expected_seq;
    bit ack_valid;
    bit episode;
    int naks;
    bit opens[$];  // per complete flit, in flit order: the flit opens an error episode
    flit_c decided[$];  // the same flits, for monitors that follow the decisions
    kd_line_t lines[NUM_CLASSES][$];
    logic [31:0] line_words[NUM_CLASSES][$];
    bit line_som[NUM_CLASSES];
    exp_vd_t vds[$];
    exp_fc_t fcs[$];
    exp_peer_t peers[$];
    exp_sw_t sws[$];
    int crc_fails;
    int uncorrs;
    int corr_symbols;
    int poisons;
    int delivered;
    int dropped;
    int repeats;
    int ll_delivered;
    flit_c by_slot[16];  // flits waiting for their join
    int next_uid;
    // Delivered numbers since link-up or since the window last restarted, highest first
    bit win_valid;
    int win_high;
    int win_held[$];
    int deliveries[int];  // by message identity
    string errors[$];  // rule violations the testbench reports

    function new();
      reset();
    endfunction

    function void reset();
      expected_seq = 0;
      ack_valid = 0;
      episode = 0;
      foreach (line_som[c]) begin
        line_som[c] = 0;
        lines[c].delete();
        line_words[c].delete();
      end
      vds.delete();
      fcs.delete();
      peers.delete();
      sws.delete();
      foreach (by_slot[k]) by_slot[k] = null;
      opens.delete();
      decided.delete();
      clear_window();
    endfunction

    function void init();
      expected_seq = 0;
      ack_valid = 0;
      episode = 0;
      clear_window();
    endfunction

    function void clear_window();
      win_valid = 0;
      win_high = 0;
      win_held.delete();
    endfunction

    // Distance of n below the highest delivered number, modulo 2^16
    function int behind(int n);
      return (win_high - n) & 16'hffff;
    endfunction

    function bit is_repeat(int n);
      if (!win_valid || behind(n) >= LL_WINDOW) return 0;
      foreach (win_held[k]) if (win_held[k] == n) return 1;
      return 0;
    endfunction

    // A new number inside the window is added. Any other becomes the highest; numbers that fall
    // out of the window are dropped, and a jump of 32 or more leaves only the new number.
    function void mark(int n);
      int ahead = (n - win_high) & 16'hffff;
      if (win_valid && behind(n) < LL_WINDOW) begin
        win_held.push_back(n);
      end else if (win_valid && ahead < LL_WINDOW) begin
        win_high = n;
        win_held.push_back(n);
        for (int k = win_held.size() - 1; k >= 0; k--)
        if (behind(win_held[k]) >= LL_WINDOW) win_held.delete(k);
      end else begin
        win_valid = 1;
        win_high = n;
        win_held.delete();
        win_held.push_back(n);
      end
    endfunction

    // The join of the flit in a decoder slot: the verdict of its copy, and whether its message is
    // delivered. A repeat is aborted and its final copy dropped.
    function void joined(int slot);
      flit_c f = by_slot[slot];
      bit has_ll;
      bit rep;
      bit fc_found;
      int fc_at;
      if (f == null) begin
        errors.push_back($sformatf("join of slot %0d holds no flit", slot));
        return;
      end
      by_slot[slot] = null;
      has_ll = f.good() && f.ll && (f.ftype != FT_CONTROL);
      // A flit of the previous link is refused like a repeat and leaves the window alone
      if (f.stale) begin
        if (f.emitted) begin
          bit found = 0;
          foreach (vds[k]) begin
            if (!found && !vds[k].settled && vds[k].index == f.emit_index % 16) begin
              found = 1;
              vds[k].settled = 1;
              vds[k].reason = f.good() ? LLV_ABORTED : LLV_BAD;
              poisons++;
            end
          end
          if (!found) errors.push_back($sformatf("join of slot %0d: no copy owed", slot));
        end
        return;
      end
      rep = has_ll && is_repeat(f.ll_num);
      if (f.want_repeat >= 0 && has_ll && rep != f.want_repeat)
        errors.push_back($sformatf(
            "model: message %0d (number %0d) repeat %0d, the case expects %0d",
            f.msg_id, f.ll_num, rep, f.want_repeat));
      fc_found = 0;
      fc_at = 0;
      foreach (fcs[k]) if (!fc_found && fcs[k].uid == f.uid) begin
        fc_found = 1;
        fc_at = k;
      end
      if (rep) begin
        repeats++;
        if (fc_found) fcs.delete(fc_at);
        if (!deliveries.exists(f.msg_id))
          errors.push_back($sformatf("fresh message %0d (number %0d) taken for a repeat", f.msg_id, f.ll_num));
      end else if (has_ll) begin
        mark(f.ll_num);
        ll_delivered++;
        if (deliveries.exists(f.msg_id)) begin
          deliveries[f.msg_id]++;
          errors.push_back($sformatf("message %0d (number %0d) delivered twice", f.msg_id, f.ll_num));
        end else deliveries[f.msg_id] = 1;
        if (fc_found && fcs[fc_at].hidden) poisons++;
      end
      if (f.emitted) begin
        bit found = 0;
        foreach (vds[k]) begin
          if (!found && !vds[k].settled && vds[k].index == f.emit_index % 16) begin
            found = 1;
            vds[k].settled = 1;
            if (!f.good()) vds[k].reason = LLV_BAD;
            else if (rep) vds[k].reason = LLV_ABORTED;
            else if (f.beat0_fixed()) vds[k].reason = LLV_CORRECTED;
            else vds[k].reason = LLV_COMMIT;
            if (vds[k].reason != LLV_COMMIT) poisons++;
          end
        end
        if (!found) errors.push_back($sformatf("join of slot %0d: no copy owed", slot));
      end
    endfunction

    function void deliver(flit_c f);
      foreach (f.segs[i]) begin
        seg_c s = f.segs[i];
        if (s.kind != SEG_BULK) continue;
        if (s.som) begin
          if (line_words[s.cls].size() != 0) $fatal(1, "model: message starts on an open line");
          line_som[s.cls] = 1;
        end
        foreach (s.words[k]) begin
          bit last = s.eom && (k == s.words.size() - 1);
          line_words[s.cls].push_back(s.words[k]);
          if (line_words[s.cls].size() == 16 || last) begin
            kd_line_t l;
            int n = line_words[s.cls].size();
            l = '0;
            foreach (line_words[s.cls][w]) l.data[32*w+:32] = line_words[s.cls][w];
            l.som   = line_som[s.cls];
            l.eom   = last;
            l.bytes = last ? 6'(4 * (n - 1) + s.last_bytes) : 6'd63;
            lines[s.cls].push_back(l);
            line_words[s.cls].delete();
            line_som[s.cls] = 0;
          end
        end
      end
    endfunction

    // One complete flit, in the order the decoder hands it on
    function void flit(flit_c f);
      bit good = f.good();
      bit nak_cause = !good;
      if (f.err_mode == ERR_UNCORR) uncorrs++;
      if (f.err_mode == ERR_MISS || f.err_mode == ERR_MISCORR) crc_fails++;
      if ((f.err_mode == ERR_CORR || f.err_mode == ERR_MISCORR) && f.fix_pos.size() > 0)
        corr_symbols += f.fix_pos.size();

      // LL verdict and final copy, settled at the join
      f.uid = next_uid++;
      decided.push_back(f);
      if (by_slot[f.slot%16] != null) errors.push_back($sformatf("slot %0d taken before its join", f.slot));
      by_slot[f.slot%16] = f;
      if (f.emitted) begin
        exp_vd_t v;
        v.index = f.emit_index % 16;
        v.tag = f.emit_tag;
        v.reason = LLV_COMMIT;
        v.settled = 0;
        vds.push_back(v);
      end
      // A flit of the previous link is decided in its turn but opens no error episode
      if (f.stale) begin
        opens.push_back(1'b0);
        return;
      end
      if (good && f.beat0_fixed() && f.ll && (f.ftype != FT_CONTROL)) begin
        exp_fc_t c;
        c.hidden = !f.emitted;
        c.index = f.emit_index % 16;
        c.tag = f.ll_tag;
        c.len = f.ll_len;
        c.uid = f.uid;
        for (int k = 0; k < LL_BYTES; k++) c.data[8*k+:8] = f.ll_data[k];
        fcs.push_back(c);
      end

      if (good) begin
        exp_peer_t p;
        p.ack = f.ack;
        p.nak = f.nak;
        p.credit_class = f.credit_class;
        p.credit_count = f.credit_count;
        peers.push_back(p);
        if (f.ftype == FT_PAYLOAD) begin
          int diff = (f.seq - expected_seq) & 1023;
          if (diff == 0 && !f.early) begin
            deliver(f);
            f.delivers = 1;
            expected_seq = (expected_seq + 1) % 1024;
            ack_valid = 1;
            episode = 0;
            delivered++;
          end else begin
            dropped++;
            if (diff < 512) nak_cause = 1;
          end
        end else if (f.ftype == FT_CONTROL) begin
          foreach (f.segs[i]) begin
            if (f.segs[i].kind == SEG_CTRL) begin
              kd_ctrl_word_t w;
              exp_sw_t s;
              w = kd_ctrl_word_t'(f.segs[i].words[0]);
              s.mode = w.mode;
              s.flit_num = (f.flit_num + int'(w.slots_left)) % 256;
              sws.push_back(s);
            end
          end
        end
      end else begin
        dropped++;
      end
      // A flit that came while the link was down is not a gap and causes no NAK
      if (f.early) nak_cause = 0;
      f.opens_episode = nak_cause && !episode;
      opens.push_back(nak_cause && !episode);
      if (nak_cause && !episode) begin
        episode = 1;
        naks++;
      end
    endfunction
  endclass

endpackage
