// LL port: holding register against a slot model, raw-beat tap, verdicts from a receive model.
module tb_bridge_ll;
  import kd_pkg::*;

  localparam int unsigned WATCHDOG = 300000;

  // ===================== DUT =====================
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_link_down = 1'b1;
  logic i_abort = 1'b0;
  logic i_rx_en = 1'b0;
  logic i_rx_drained = 1'b1;
  logic ll_valid, ll_ready;
  logic [LL_W-1:0] ll_data;
  logic [LL_TAG_W-1:0] ll_tag;
  logic [LL_LEN_W-1:0] ll_len;
  logic tx_valid;
  logic [LL_W-1:0] tx_data;
  logic [LL_TAG_W-1:0] tx_tag;
  logic [LL_LEN_W-1:0] tx_len;
  logic tx_take, tx_block;
  logic raw_valid;
  kd_beat_t raw_beat;
  logic [BEAT_IDX_W-1:0] raw_idx;
  kd_ll_meta_t ll_meta;
  kd_ll_meta_t ll_meta2;
  kd_width_e raw_width = WIDTH_X16;
  logic tap_ahead;
  logic vd_valid;
  logic [LL_IDX_W-1:0] vd_index;
  logic [LL_TAG_W-1:0] vd_tag;
  kd_llv_reason_e vd_reason;
  logic vd2_valid;  // second lane, as for the window copy of a flit joined with its beat 0 copy
  logic [LL_IDX_W-1:0] vd2_index;
  logic [LL_TAG_W-1:0] vd2_tag;
  kd_llv_reason_e vd2_reason;
  logic fc_valid, fc_ready, fc_hidden;
  logic [LL_IDX_W-1:0] fc_index;
  logic [LL_TAG_W-1:0] fc_tag;
  logic [LL_LEN_W-1:0] fc_len;
  logic [LL_W-1:0] fc_data;
  logic llo_valid, llo_last, llo_final;
  logic [LL_OUT_W-1:0] llo_data;
  logic [LL_TAG_W-1:0] llo_tag;
  logic [LL_LEN_W-1:0] llo_len;
  logic [LL_IDX_W-1:0] llo_index;
  logic llv_valid, llv_commit;
  logic [LL_IDX_W-1:0] llv_index;
  logic [LL_TAG_W-1:0] llv_tag;
  logic [1:0] llv_reason;
  logic llv2_valid, llv2_commit;
  logic [LL_IDX_W-1:0] llv2_index;
  logic [LL_TAG_W-1:0] llv2_tag;
  logic [1:0] llv2_reason;
  logic evt_flush;

  kd_ll_port dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_down (i_link_down),
      .i_abort     (i_abort),
      .i_rx_en     (i_rx_en),
      .i_rx_drained(i_rx_drained),
      .i_ll_valid  (ll_valid),
      .o_ll_ready  (ll_ready),
      .i_ll_data   (ll_data),
      .i_ll_tag    (ll_tag),
      .i_ll_len    (ll_len),
      .o_tx_valid  (tx_valid),
      .o_tx_data   (tx_data),
      .o_tx_tag    (tx_tag),
      .o_tx_len    (tx_len),
      .i_tx_take   (tx_take),
      .i_tx_block  (tx_block),
      .i_raw_valid (raw_valid),
      .i_raw_beat  (raw_beat),
      .i_raw_idx   (raw_idx),
      .i_raw_width (raw_width),
      .i_tap_ahead (tap_ahead),
      .o_ll_meta2  (ll_meta2),
      .o_ll_meta   (ll_meta),
      .i_vd_valid  (vd_valid),
      .i_vd_index  (vd_index),
      .i_vd_tag    (vd_tag),
      .i_vd_reason (vd_reason),
      .i_vd2_valid (vd2_valid),
      .i_vd2_index (vd2_index),
      .i_vd2_tag   (vd2_tag),
      .i_vd2_reason(vd2_reason),
      .i_fc_valid  (fc_valid),
      .o_fc_ready  (fc_ready),
      .i_fc_hidden (fc_hidden),
      .i_fc_index  (fc_index),
      .i_fc_tag    (fc_tag),
      .i_fc_len    (fc_len),
      .i_fc_data   (fc_data),
      .o_llo_valid (llo_valid),
      .o_llo_data  (llo_data),
      .o_llo_last  (llo_last),
      .o_llo_final (llo_final),
      .o_llo_tag   (llo_tag),
      .o_llo_len   (llo_len),
      .o_llo_index (llo_index),
      .o_llv_valid (llv_valid),
      .o_llv_index (llv_index),
      .o_llv_tag   (llv_tag),
      .o_llv_commit(llv_commit),
      .o_llv_reason(llv_reason),
      .o_llv2_valid (llv2_valid),
      .o_llv2_index (llv2_index),
      .o_llv2_tag   (llv2_tag),
      .o_llv2_commit(llv2_commit),
      .o_llv2_reason(llv2_reason),
      .o_evt_flush (evt_flush)
  );

  always #1 i_clk = ~i_clk;

  // ===================== STATE =====================
  typedef struct {
    logic [LL_W-1:0]     data;
    logic [LL_TAG_W-1:0] tag;
    logic [LL_LEN_W-1:0] len;
  } msg_t;

  typedef struct {
    msg_t        msg;
    int unsigned due;  // cycle in which the first beat must appear
    bit          win;  // window copy from raw beat 2
    bit          x8;
  } copy_t;

  typedef struct {
    logic [LL_IDX_W-1:0] index;
    logic [LL_TAG_W-1:0] tag;
    kd_llv_reason_e      reason;
    int unsigned         due;
    bit                  hidden;
    msg_t                final_msg;
  } verdict_t;

  int unsigned errors = 0;
  int seed = 1;
  int unsigned cycle = 0;
  bit rst_seen = 0;
  int unsigned reset_edges = 0;

  // transmit side
  msg_t held[$];  // accepted, not yet taken or flushed
  int unsigned next_len = 1;
  int unsigned accepted = 0, taken = 0, flushed = 0, slots = 0;
  bit ll_shown = 0;
  msg_t ll_msg;
  int unsigned slot_phase = 0;
  bit block_slot = 0;
  int unsigned user_pct = 80;

  // receive side
  int unsigned beat_gap = 1;  // 1 at x16, 2 at x8
  int unsigned flit_beat = 0;
  int unsigned gap_count = 0;
  bit rx_running = 0;
  int unsigned tap_len = 1;
  copy_t spec_expect[$];  // taps awaiting their output copy
  msg_t final_expect[$];  // final copies handed over, awaiting output
  logic [LL_IDX_W-1:0] final_index_expect[$];
  msg_t flit_msg;
  bit flit_ll;  // current flit carries a copy
  bit flit_cut_pending = 0;
  bit cur_copy_seen = 0;
  bit cut_before_copy = 0;  // flit cut after raw beat 0, its copy still to leave the port
  logic [LL_IDX_W-1:0] cur_copy_index;
  logic [LL_TAG_W-1:0] cur_copy_tag;
  bit pending[16];
  logic [LL_TAG_W-1:0] pending_tag[16];
  int unsigned pending_since[16];
  bit issued[16];
  kd_llv_reason_e issued_reason[16];
  bit expect_aborted[16];
  verdict_t vd_sched[$];
  verdict_t fc_q[$];  // final copies to hand over, in order
  verdict_t hidden_wait[$];  // hidden copies waiting for their verdict
  bit fc_shown = 0;
  bit fc_shown_hidden;
  int unsigned copies = 0, finals = 0, hiddens = 0, verdicts = 0, aborted = 0, swept = 0;
  int unsigned bad_desc = 0;
  int unsigned cut_late = 0;  // copies that left after the abort of their flit
  int unsigned commits = 0;
  int unsigned two_lane_cycles = 0;  // verdicts on both lanes in one cycle
  int unsigned max_first_delay = 0;
  bit llo_second = 0;
  bit llo_cur_final;
  msg_t llo_cur;
  bit drop_verdicts = 0;  // the receive model loses its verdicts at link-down
  bit flit_beat_active = 0;  // a flit is between beat 0 and its last beat
  bit req_down = 0;  // take the link down at the next drive edge
  bit req_drop = 0;
  int unsigned drain_late = 0;  // extra cycles before the receive model reports drained
  int unsigned drain_wait = 0;
  bit stale[16];  // pending when the link went down
  int unsigned late_passed = 0;  // receiver verdicts passed on while the link was down
  int unsigned quick_ups = 0;
  int unsigned up_accepts = 0;  // messages accepted in the first cycle of link-up
  bit link_down_seen = 1;

  // widths and the LL window
  bit win_on = 0;  // raw beat 2 can carry a window at x8
  bit aborts_on = 1;
  bit fc_stress = 0;  // most verdicts ask for a final copy
  int unsigned switch_every = 0;  // flits between width switches, 0 for none
  kd_width_e flit_width = WIDTH_X16;
  kd_flit_type_e flit_type;
  bit flit_win;  // current flit carries a window copy
  bit win_copy_seen = 0;
  logic [LL_IDX_W-1:0] win_copy_index;
  logic [LL_TAG_W-1:0] win_copy_tag;
  int unsigned win_copies = 0;
  int unsigned x8_copies = 0;
  int unsigned switches_to_x8 = 0;
  int unsigned switches_to_x16 = 0;
  int unsigned search_left = 0;  // cycles the lanes look for flit 0 before its first beat
  bit searching = 0;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(0, 99) < pct);
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic msg_t random_msg(int unsigned len);
    msg_t m;
    m.data = '0;
    for (int k = 0; k < LL_BYTES; k++) if (k < len) m.data[8*k+:8] = 8'($urandom);
    m.tag = 8'($urandom);
    m.len = 6'(len);
    return m;
  endfunction

  function automatic kd_llv_reason_e random_reason();
    if (fc_stress) return chance(60) ? LLV_CORRECTED : LLV_COMMIT;
    case ($urandom_range(
        0, 9
    ))
      0, 1: return LLV_CORRECTED;
      2: return LLV_BAD;
      default: return LLV_COMMIT;
    endcase
  endfunction

  // Verdict of an emitted copy, due 4 to 38 cycles on, with a final copy whose tag differs by a mask
  function automatic void schedule_verdict(logic [LL_IDX_W-1:0] index, logic [LL_TAG_W-1:0] tag,
                                           logic [LL_TAG_W-1:0] final_mask);
    verdict_t v;
    v.index = index;
    v.tag = tag;
    v.reason = random_reason();
    v.due = cycle + $urandom_range(4, 38);
    v.hidden = 0;
    v.final_msg = random_msg($urandom_range(1, 56));
    v.final_msg.tag = tag ^ final_mask;
    vd_sched.push_back(v);
  endfunction

  function automatic void clear_all();
    held.delete();
    spec_expect.delete();
    final_expect.delete();
    final_index_expect.delete();
    vd_sched.delete();
    fc_q.delete();
    hidden_wait.delete();
    for (int i = 0; i < 16; i++) begin
      pending[i] = 0;
      issued[i] = 0;
      expect_aborted[i] = 0;
      stale[i] = 0;
    end
    flit_beat = 0;
    cur_copy_seen = 0;
    win_copy_seen = 0;
    llo_second = 0;
    cut_before_copy = 0;
    ll_shown = 0;
    fc_shown = 0;
  endfunction

  function automatic int unsigned pending_count();
    int unsigned n = 0;
    for (int i = 0; i < 16; i++) n += pending[i];
    return n;
  endfunction

  // ===================== OBSERVE =====================
  always @(posedge i_clk) begin
    cycle++;
    if (reset_edges > 0 && (!i_rst_n || !rst_seen)) begin
      if (ll_ready || fc_ready) fail("ready high in reset or the first cycle after");
      if (llo_valid || llv_valid) fail("valid high in reset or the first cycle after");
    end
    // valids towards the link layer are low from the second edge in reset
    if (reset_edges > 0 && !rst_seen && (tx_valid)) fail("link valid high after an edge in reset");
    rst_seen = i_rst_n;
    if (!i_rst_n) reset_edges++;
    if (i_rst_n) begin
      // holding register
      if (ll_ready && (tx_valid || tx_block || i_link_down))
        fail("LL ready while full, blocked or down");
      if (ll_valid && ll_ready) begin
        held.push_back(ll_msg);
        accepted++;
        if (link_down_seen) up_accepts++;
        ll_shown = 0;
      end
      // a message offered in the first cycle of link-up is taken
      if (link_down_seen && !i_link_down && ll_valid && !tx_valid && !tx_block && !ll_ready)
        fail("LL input not ready in the first cycle of link-up");
      if (tx_take) begin
        if (held.size() == 0) fail("take with nothing held");
        else begin
          if (tx_data != held[0].data || tx_tag != held[0].tag || tx_len != held[0].len)
            fail("taken message differs from the accepted one");
          void'(held.pop_front());
          taken++;
        end
      end
      if (evt_flush) begin
        if (held.size() == 0) fail("flush with nothing held");
        else void'(held.pop_front());
        flushed++;
      end

      // output beats
      if (llo_valid) begin
        if (!llo_second) begin
          if (llo_last) fail("copy starts with its last beat");
          llo_cur_final = llo_final;
          if (!llo_final) begin
            if (spec_expect.size() == 0) begin
              fail("speculative copy without a tap");
            end else begin
              automatic copy_t e = spec_expect.pop_front();
              llo_cur = e.msg;
              // a final copy never delays a speculative one, which the x8 latency budget could not take
              if (cycle > e.due) fail("first beat later than the cycle after its tap");
              if (e.x8) x8_copies++;
              if (cycle + 1 - e.due > max_first_delay) max_first_delay = cycle + 1 - e.due;
              if (pending[llo_index]) fail("copy index still pending");
              pending[llo_index] = 1;
              pending_tag[llo_index] = llo_tag;
              pending_since[llo_index] = cycle;
              stale[llo_index] = i_link_down;
              issued[llo_index] = 0;
              expect_aborted[llo_index] = 0;
              if (e.win) begin
                win_copy_seen  = 1;
                win_copy_index = llo_index;
                win_copy_tag   = llo_tag;
                win_copies++;
              end else if (cut_before_copy) begin
                expect_aborted[llo_index] = 1;
                cut_before_copy = 0;
                cut_late++;
              end else begin
                cur_copy_seen  = 1;
                cur_copy_index = llo_index;
                cur_copy_tag   = llo_tag;
              end
              copies++;
            end
          end else begin
            if (final_expect.size() == 0) fail("final copy not handed over");
            else begin
              llo_cur = final_expect.pop_front();
              if (llo_index != final_index_expect.pop_front()) fail("final copy index");
              finals++;
            end
          end
          if (llo_tag != llo_cur.tag || llo_len != llo_cur.len) fail("copy tag or length");
          if (llo_data != llo_cur.data[LL_OUT_W-1:0]) fail("copy bytes 0 to 31");
          llo_second = 1;
        end else begin
          if (!llo_last) fail("second beat without last");
          if (llo_final != llo_cur_final) fail("final flag changed within a copy");
          if (llo_data != {64'd0, llo_cur.data[LL_W-1:LL_OUT_W]}) fail("copy bytes 32 to 55");
          if (llo_tag != llo_cur.tag) fail("tag changed within a copy");
          llo_second = 0;
        end
      end else if (llo_second) begin
        fail("copy beats not consecutive");
        llo_second = 0;
      end

      // verdicts leave in the cycle the receiver issues them, and none is dropped
      if (vd_valid) begin
        issued[vd_index] = 1;
        issued_reason[vd_index] = vd_reason;
        if (!(llv_valid && llv_index == vd_index && llv_tag == vd_tag
              && llv_reason == 2'(vd_reason)))
          fail($sformatf("receiver verdict for index %0d not passed on", vd_index));
        if (i_link_down) late_passed++;
      end
      // the second lane passes the receiver's verdict in its own cycle too
      if (vd2_valid) begin
        issued[vd2_index] = 1;
        issued_reason[vd2_index] = vd2_reason;
        if (!(llv2_valid && llv2_index == vd2_index && llv2_tag == vd2_tag
              && llv2_reason == 2'(vd2_reason)))
          fail($sformatf("second-lane verdict for index %0d not passed on", vd2_index));
        if (llv_valid) two_lane_cycles++;
        if (llv_valid && llv_index == llv2_index) fail("both verdict lanes name one index");
      end
      if (llv2_valid) begin
        verdicts++;
        if (!vd2_valid) fail("second-lane verdict not issued by the receiver");
        if (llv2_commit != (llv2_reason == 2'(LLV_COMMIT))) fail("second-lane commit flag");
        if (!pending[llv2_index]) begin
          fail($sformatf("second-lane verdict for index %0d with no copy pending", llv2_index));
        end else begin
          if (llv2_tag != pending_tag[llv2_index]) fail("second-lane verdict tag differs from the copy");
          if (llv2_reason == 2'(LLV_COMMIT)) commits++;
          pending[llv2_index] = 0;
          stale[llv2_index]   = 0;
        end
      end
      if (llv_valid) begin
        verdicts++;
        if (llv_commit != (llv_reason == 2'(LLV_COMMIT))) fail("commit flag");
        if (pending[llv_index]) begin
          if (llv_tag != pending_tag[llv_index]) fail("verdict tag differs from the copy");
          if (issued[llv_index]) begin
            if (llv_reason != 2'(issued_reason[llv_index])) fail("verdict reason changed");
          end else begin
            if (llv_reason != 2'(LLV_ABORTED))
              fail("verdict not issued by the receiver and not aborted");
            if (expect_aborted[llv_index]) aborted++;
            else begin
              swept++;
              if (!i_rx_drained) fail("sweep before the receiver drained");
              if (!stale[llv_index]) fail("sweep of a copy emitted after the last link-down");
            end
          end
          if (llv_reason == 2'(LLV_COMMIT)) commits++;
          pending[llv_index] = 0;
          stale[llv_index]   = 0;
        end else if (hidden_wait.size() != 0 && llv_reason == 2'(LLV_CORRECTED)
                     && llv_tag == hidden_wait[0].tag) begin
          automatic verdict_t h = hidden_wait.pop_front();
          final_index_expect.push_back(llv_index);
          final_expect.push_back(h.final_msg);
          hiddens++;
        end else begin
          fail($sformatf("verdict for index %0d with no copy pending", llv_index));
        end
      end

      // final copies handed over
      if (fc_valid && fc_ready) begin
        automatic verdict_t f = fc_q.pop_front();
        if (f.hidden) begin
          if (final_expect.size() == 0 || final_index_expect.size() == 0)
            fail("hidden final copy before its verdict");
        end else begin
          final_expect.push_back(f.final_msg);
          final_index_expect.push_back(f.index);
        end
        fc_shown = 0;
      end

      // meta at the last raw beat, as the decoder samples it
      if (raw_valid && raw_idx == 2'd3 && !i_abort) begin
        if (ll_meta.emitted != flit_ll) fail("meta emitted flag");
        if (flit_ll) begin
          if (!cur_copy_seen) fail("meta without an output copy");
          else if (ll_meta.index != cur_copy_index || ll_meta.tag != cur_copy_tag) fail("meta key");
          else if (!drop_verdicts) schedule_verdict(ll_meta.index, ll_meta.tag, 8'h5A);
        end
        cur_copy_seen = 0;
        if (win_on) begin
          if (ll_meta2.emitted != flit_win) fail("window meta emitted flag");
          if (flit_win) begin
            if (!win_copy_seen) fail("window meta without an output copy");
            else if (ll_meta2.index != win_copy_index || ll_meta2.tag != win_copy_tag)
              fail("window meta key");
            else schedule_verdict(ll_meta2.index, ll_meta2.tag, 8'hA5);
          end
          win_copy_seen = 0;
        end
      end
      if (i_abort && flit_ll && flit_beat_active) begin
        // copy cut before its last beat
        // An abort in the cycle after raw beat 0 comes before the copy leaves, and the copy that
        // follows still gets the aborted verdict of a cut flit.
        if (cur_copy_seen) expect_aborted[cur_copy_index] = 1;
        else cut_before_copy = 1;
        cur_copy_seen = 0;
      end
      if (i_link_down) for (int i = 0; i < 16; i++) if (pending[i]) stale[i] = 1;
    end
    link_down_seen = i_link_down;
  end

  // ===================== DRIVE =====================
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      ll_valid <= 0;
      tx_take <= 0;
      tx_block <= 0;
      raw_valid <= 0;
      raw_idx <= '0;
      tap_ahead <= 0;
      search_left = 0;
      searching = 0;
      vd_valid <= 0;
      vd2_valid <= 0;
      fc_valid <= 0;
      i_abort <= 0;
      i_rx_drained <= 1;
      drain_wait = 0;
      ll_shown = 0;
      fc_shown = 0;
      flit_beat = 0;
      gap_count = 0;
      slot_phase = 0;
      flit_beat_active = 0;
    end else begin
      // user input: every length in turn
      if (!ll_shown && chance(user_pct)) begin
        ll_shown = 1;
        ll_msg   = random_msg(next_len);
        next_len = (next_len == 56) ? 1 : next_len + 1;
      end
      ll_valid <= ll_shown;
      ll_data  <= ll_msg.data;
      ll_tag   <= ll_msg.tag;
      ll_len   <= ll_msg.len;

      // transmit slots: beat 0 every four cycles takes the held message
      slot_phase = (slot_phase + 1) % 4;
      if (slot_phase == 3) block_slot = chance(10);
      tx_block <= block_slot && (slot_phase == 3 || slot_phase == 0);
      tx_take  <= (slot_phase == 0) && tx_valid && !block_slot && !i_link_down;
      if (slot_phase == 0) slots++;

      // raw beats from the lane layer
      i_abort   <= 0;
      raw_valid <= 0;
      // The lanes look for flit 0 for two cycles before its first beat, as the lane layer does for
      // longer, and name every later beat that can carry a copy a cycle ahead
      if (!(rx_running && i_rx_en) || req_down) begin
        searching = 0;
        search_left = 2;
      end else if (search_left != 0) begin
        searching = 1;
        search_left--;
      end else begin
        searching = 0;
      end
      if (req_down) begin
        // link-down cuts the flit in progress
        req_down = 0;
        i_abort <= 1;
        i_link_down <= 1;
        i_rx_en <= 0;
        rx_running = 0;
        flit_beat = 0;
        gap_count = 0;
        drop_verdicts = req_drop;
        if (req_drop) vd_sched.delete();
      end else if (searching) begin
        // no beat while flit 0 is looked for
      end else if (rx_running && i_rx_en) begin
        gap_count++;
        if (gap_count >= beat_gap) begin
          gap_count = 0;
          if (flit_beat == 0) begin
            automatic kd_hdr_t hdr = '0;
            automatic kd_ll_desc_t desc = '0;
            automatic logic [511:0] b;
            case ($urandom_range(
                0, 9
            ))
              0, 1, 2: hdr.ftype = FT_IDLE;
              3: hdr.ftype = FT_CONTROL;
              4: hdr.ftype = FT_SPLIT;
              default: hdr.ftype = FT_PAYLOAD;
            endcase
            hdr.ll = chance(70);
            hdr.seq = 10'($urandom);
            flit_msg = random_msg(tap_len);
            tap_len = (tap_len == 56) ? 1 : tap_len + 1;
            desc.tag = flit_msg.tag;
            desc.length = flit_msg.len;
            desc.number = LL_NUM_W'($urandom);  // any number qualifies
            // a descriptor that no transmitter sends makes no copy
            case ($urandom_range(
                0, 19
            ))
              0: desc.length = '0;
              1: desc.length = LL_LEN_W'($urandom_range(57, 63));
              2: desc.rsvd = 2'($urandom_range(1, 3));
              default: ;
            endcase
            if (desc.length == '0 || desc.length > LL_LEN_W'(LL_BYTES) || desc.rsvd != '0)
              bad_desc++;
            b = {
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom
            };
            b[31:0] = hdr;
            b[63:32] = desc;
            b[64+:LL_W] = flit_msg.data;
            raw_beat <= b;
            flit_ll = hdr.ll && (hdr.ftype != FT_CONTROL) &&
                desc.rsvd == '0 && desc.length != '0 && desc.length <= LL_LEN_W'(LL_BYTES);
            flit_type = hdr.ftype;
            flit_win = 0;
            if (flit_ll) begin
              automatic copy_t e;
              e.msg = flit_msg;
              e.due = cycle + 2;  // observed at the edge that ends the first output cycle
              e.win = 0;
              e.x8 = (flit_width == WIDTH_X8);
              spec_expect.push_back(e);
            end
          end else if (win_on && flit_beat == WIN_BEAT && flit_width == WIDTH_X8 && chance(80)) begin
            // a window: the header of beat 2 and a descriptor in the layout of beat 0
            automatic kd_ll_desc_t desc = '0;
            automatic logic [511:0] b;
            automatic msg_t wm = random_msg($urandom_range(1, 56));
            desc.tag = wm.tag;
            desc.length = wm.len;
            desc.number = LL_NUM_W'($urandom);
            if (chance(5)) desc.length = '0;
            b = '0;
            for (int k = 0; k < 16; k++) b[32*k+:32] = $urandom;
            b[31:0] = LL_WIN_HDR;
            b[63:32] = desc;
            b[64+:LL_W] = wm.data;
            raw_beat <= b;
            // a payload flit of type 1 has no window, whatever its beat 2 holds
            flit_win = (flit_type != FT_PAYLOAD) && (desc.length != '0);
            if (flit_win) begin
              automatic copy_t e;
              e.msg = wm;
              e.due = cycle + 2;
              e.win = 1;
              e.x8 = 1;
              spec_expect.push_back(e);
            end
          end else begin
            raw_beat <= {
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom,
              $urandom
            };
          end
          raw_valid <= 1;
          raw_idx   <= 2'(flit_beat);
          raw_width <= flit_width;
          flit_beat_active = (flit_beat != 3);
          flit_beat = (flit_beat + 1) % 4;
          // Width switch at a flit boundary: an x8 flit follows the last x16 beat after one free
          // cycle, and an x16 flit follows the last x8 beat in the next cycle
          if (flit_beat == 0 && switch_every != 0 && $urandom_range(1, switch_every) == 1) begin
            if (flit_width == WIDTH_X16) begin
              flit_width = WIDTH_X8;
              beat_gap = 2;
              switches_to_x8++;
            end else begin
              flit_width = WIDTH_X16;
              beat_gap = 1;
              switches_to_x16++;
            end
          end
        end else if (aborts_on && flit_beat != 0 && chance(2)) begin
          // retrain cut between beats
          i_abort <= 1;
          flit_beat = 0;
          gap_count = 0;
        end
      end

      tap_ahead <= searching ||
          (rx_running && i_rx_en && !req_down && search_left == 0 && gap_count + 1 >= beat_gap &&
           (flit_beat == 0 || (flit_beat == WIN_BEAT && flit_width == WIDTH_X8)));

      // receive model: verdicts out of order, one per cycle on the first lane, and sometimes a second
      // one on the second lane in the same cycle, as a flit with two copies gives them
      vd_valid <= 0;
      vd2_valid <= 0;
      if (!drop_verdicts) begin
        for (int k = 0; k < vd_sched.size(); k++) begin
          if (vd_sched[k].due <= cycle) begin
            automatic verdict_t v = vd_sched[k];
            vd_sched.delete(k);
            vd_valid <= 1;
            vd_index <= v.index;
            vd_tag <= v.tag;
            vd_reason <= v.reason;
            if (v.reason == LLV_CORRECTED && chance(80)) fc_q.push_back(v);
            break;
          end
        end
        if (chance(50)) begin
          for (int k = 0; k < vd_sched.size(); k++) begin
            if (vd_sched[k].due <= cycle) begin
              automatic verdict_t v = vd_sched[k];
              vd_sched.delete(k);
              vd2_valid <= 1;
              vd2_index <= v.index;
              vd2_tag <= v.tag;
              vd2_reason <= v.reason;
              if (v.reason == LLV_CORRECTED && chance(80)) fc_q.push_back(v);
              break;
            end
          end
        end
        // a message that only the corrected header shows
        if (chance(1) && fc_q.size() < 4) begin
          automatic verdict_t h;
          h.hidden = 1;
          h.final_msg = random_msg($urandom_range(1, 56));
          h.tag = h.final_msg.tag;
          h.index = '0;
          h.reason = LLV_CORRECTED;
          h.due = cycle;
          fc_q.push_back(h);
          hidden_wait.push_back(h);
        end
      end
      if (!fc_shown && fc_q.size() != 0) fc_shown = 1;
      fc_valid <= fc_shown;

      // drained: no flit in the model, nothing scheduled, then a late delay
      if ((rx_running && i_rx_en) || flit_beat != 0 || vd_sched.size() != 0 || fc_q.size() != 0)
      begin
        drain_wait = drain_late;
        i_rx_drained <= 0;
      end else if (drain_wait != 0) begin
        drain_wait--;
        i_rx_drained <= 0;
      end else begin
        i_rx_drained <= 1;
      end
      if (fc_shown) begin
        fc_hidden <= fc_q[0].hidden;
        fc_index <= fc_q[0].index;
        fc_tag <= fc_q[0].final_msg.tag;
        fc_len <= fc_q[0].final_msg.len;
        fc_data <= fc_q[0].final_msg.data;
      end
    end
  end

  // ===================== SEQUENCE =====================
  task automatic do_reset(int unsigned cycles);
    i_rst_n <= 0;
    repeat (cycles) @(posedge i_clk);
    clear_all();
    i_link_down <= 1;
    i_rx_en <= 0;
    rx_running = 0;
    i_rst_n <= 1;
  endtask

  task automatic wait_verdicts(int unsigned limit);
    int unsigned waited = 0;
    while ((pending_count() != 0 || fc_q.size() != 0 || final_expect.size() != 0 ||
            hidden_wait.size() != 0) && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%0d copies without a verdict", pending_count()));
  endtask

  task automatic run_link(int unsigned cycles);
    @(negedge i_clk);
    i_link_down <= 0;
    i_rx_en <= 1;
    rx_running = 1;
    repeat (cycles) @(posedge i_clk);
  endtask

  task automatic stop_rx();
    // let the current flit finish
    while (flit_beat != 0) @(negedge i_clk);
    rx_running = 0;
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    do_reset(4);
    repeat (20) @(posedge i_clk);
    if (accepted != 0) fail("LL accepted while the link was down");

    // Back-to-back messages and copies at x16
    run_link(6000);
    $display("RESULT ll x16: accepted %0d in %0d slots, taken %0d", accepted, slots, taken);
    stop_rx();
    wait_verdicts(2000);

    // x8 beat spacing
    beat_gap   = 2;
    rx_running = 1;
    repeat (4000) @(posedge i_clk);
    stop_rx();
    wait_verdicts(2000);
    beat_gap = 1;

    // Link-down with copies pending. In even episodes the receive model loses its verdicts and the
    // port sweeps once drained, in odd ones the verdicts keep arriving through the link-down.
    // Drained may come late, and every fourth episode brings the link up before it.
    for (int episode = 0; episode < 12; episode++) begin
      automatic bit quick = (episode % 4 == 3);
      automatic int unsigned waited = 0;
      rx_running = 1;
      repeat ($urandom_range(50, 400)) @(posedge i_clk);
      req_drop   = (episode % 2 == 0);
      drain_late = (episode % 3 == 1) ? $urandom_range(100, 400) : $urandom_range(0, 3);
      req_down   = 1;
      while (req_down) @(posedge i_clk);
      if (quick) begin
        // up again while the receiver still holds old verdicts or stale copies wait
        repeat ($urandom_range(2, 12)) @(posedge i_clk);
        drop_verdicts = 0;
        quick_ups++;
        run_link($urandom_range(100, 300));
        stop_rx();
        wait_verdicts(2000);
      end else begin
        while (!i_rx_drained && waited < 2000) begin
          @(posedge i_clk);
          waited++;
        end
        repeat (40) @(posedge i_clk);
        if (pending_count() != 0) fail("copies still pending after the receiver drained");
        drop_verdicts = 0;
        wait_verdicts(500);
        run_link($urandom_range(10, 100));
      end
    end
    drain_late = 0;
    stop_rx();
    wait_verdicts(2000);

    // Width switches every few flits with the LL window at x8, most verdicts asking for a final copy,
    // so final copies wait at every switch
    win_on = 1;
    aborts_on = 0;
    fc_stress = 1;
    switch_every = 3;
    rx_running = 1;
    repeat (8000) @(posedge i_clk);
    stop_rx();
    switch_every = 0;
    flit_width = WIDTH_X16;
    beat_gap = 1;
    wait_verdicts(2000);
    win_on = 0;
    aborts_on = 1;
    fc_stress = 0;
    $display("RESULT ll width switches: %0d to x8, %0d to x16, %0d window copies, %0d x8 copies",
             switches_to_x8, switches_to_x16, win_copies, x8_copies);
    if (switches_to_x8 == 0 || switches_to_x16 == 0 || win_copies == 0)
      fail("the width switches or the window were not exercised");

    // Reset in mid-traffic
    rx_running = 1;
    repeat ($urandom_range(100, 300)) @(posedge i_clk);
    @(negedge i_clk);
    do_reset(3);
    repeat (10) @(posedge i_clk);
    run_link(3000);
    stop_rx();
    wait_verdicts(2000);

    $display(
        "RESULT ll copies %0d finals %0d hidden %0d verdicts %0d commits %0d aborted %0d swept %0d",
        copies, finals, hiddens, verdicts, commits, aborted, swept);
    $display(
        "RESULT ll accepted %0d taken %0d flushed %0d, worst first beat %0d cycles after raw beat 0",
        accepted, taken, flushed, max_first_delay);
    $display(
        "RESULT ll receiver verdicts during link-down %0d, quick link-ups %0d, accepts at link-up %0d",
        late_passed, quick_ups, up_accepts);
    $display("RESULT ll beats 0 with a descriptor that makes no copy %0d", bad_desc);
    $display("RESULT ll copies that left after the abort of their flit %0d", cut_late);
    $display("RESULT ll cycles with verdicts on both lanes %0d", two_lane_cycles);
    if (two_lane_cycles == 0) fail("no cycle with verdicts on both lanes");
    if (swept == 0 || aborted == 0 || hiddens == 0 || flushed == 0 || late_passed == 0)
      fail("a verdict path was not exercised");
    if (bad_desc == 0) fail("no beat 0 with a malformed descriptor");
    if (up_accepts == 0) fail("no message offered in the first cycle of link-up");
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
