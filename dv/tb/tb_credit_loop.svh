// CREDIT LOOP AND SLOT SPACE PROBES
// Included in tb_top. Follows the receive lines of stream channel 0 (class 4) from A to B and back
// as credit, sorts the slot space of A's flits and says what cut the planner's offer of the class.
// kd_tests::probe_phase selects the window: 1 one channel, 2 four channels, 3 prints both.
localparam int CL_CLASS = 4;
localparam int CL_LINES = 1 << 17;
localparam int CL_STAGES = 9;
localparam int CL_SLOT_WORDS = 54;  // words 1 to 54 at 16 parity
localparam int CL_LOOP_BUDGET = 150;  // 8 KiB at 54 bytes per cycle

// What held the first segment of class 4 in a pass below the room of the flit
typedef enum int {
  PL_FULL,
  PL_MSG_END,
  PL_QUEUE,
  PL_CREDIT_STALE,
  PL_CREDIT_LAST,
  PL_CREDIT,
  PL_LINES,
  PL_EMPTY,
  PL_KINDS
} cl_limit_e;

typedef enum int {
  SP_DATA,
  SP_OTHER,
  SP_SEG_HDR,
  SP_NULL,
  SP_EMPTY,
  SP_IDLE_CTRL,
  SP_NO_STREAM,
  SP_KINDS
} cl_space_e;

int unsigned cl_cycle;
int cl_phase_r;
longint cl_time[CL_STAGES][CL_LINES];
int cl_count[CL_STAGES];  // lines past each stage
bit cl_in_window[CL_LINES];
int cl_seq_first[1024];  // lines completed by each payload flit at A's pins
int cl_seq_last[1024];
longint cl_status_time[64];
bit cl_status_fresh[64];
int cl_pend_seq[64];
int cl_pend_count;
int cl_nocredit_cycles;
int cl_window_cycles;
longint cl_space[2][SP_KINDS];  // per window
int cl_flits[2][2];  // per window: other and payload flits
int cl_slot_cycles[2];
int cl_hist[2][15];  // per window: payload flits by stream data words, in steps of four
int cl_limit[PL_KINDS];
longint cl_limit_short[PL_KINDS];  // words below the room
int cl_low_credit_cycles;  // planner credit of the class below the four lines of a full flit
longint cl_credit_sum;
int cl_passes;
logic [7:0] cl_freed_prev;  // planner's freed count of the class one cycle earlier

// Sorts one pass by what held the offer of the class below the room of the flit
function automatic void cl_pass(kd_ltx_pkg::kd_class_offer_t offer, logic [5:0] reach,
                                logic [kd_ltx_pkg::MSG_WORDS_W-1:0] pos, kd_ltx_pkg::kd_msg_desc_t desc,
                                logic [7:0] credit, logic [7:0] arrived);
  int words;
  int room;
  int queued;
  int credit_words;
  int older_words;  // without the credit that arrived in the cycle before
  cl_limit_e why;
  words = int'(offer.cur.words);
  room = int'(reach);
  queued = desc.exists ? int'(desc.words) - int'(pos) : 0;
  credit_words = 16 * int'(credit) + ((pos[3:0] != 0) ? 16 - int'(pos[3:0]) : 0);
  older_words = credit_words - 16 * int'(arrived);
  cl_passes++;
  cl_credit_sum += longint'(credit);
  if (words == 0) why = PL_EMPTY;
  else if (words >= room) why = PL_FULL;
  else if (offer.cur.eom) why = PL_MSG_END;
  else if (queued <= words) why = PL_QUEUE;
  else if (int'(offer.bound.words) <= words && older_words > words) why = PL_CREDIT_STALE;
  else if (int'(offer.bound.words) <= words && credit_words > words) why = PL_CREDIT_LAST;
  else if (int'(offer.bound.words) <= words) why = PL_CREDIT;
  else why = PL_LINES;
  cl_limit[why]++;
  // after a message end the next message fills the flit when its offer covers the beat, otherwise
  // the flit is padded, which the histogram of stream words shows
  if (words < room && why != PL_MSG_END) cl_limit_short[why] += longint'(room - words);
endfunction

// One stage reached by the lines up to a new unwrapped count
function automatic void cl_reach(int stage, int count);
  while (cl_count[stage] < count && cl_count[stage] < CL_LINES) begin
    cl_time[stage][cl_count[stage]] = longint'(cl_cycle);
    cl_count[stage]++;
  end
endfunction

// Lines first to last-1 reached a stage at one time
function automatic void cl_set(int stage, int first, int last, longint at);
  for (int n = first; n < last && n < CL_LINES; n++) cl_time[stage][n] = at;
  if (last > cl_count[stage]) cl_count[stage] = last;
endfunction

// Unwraps a count modulo 256 that only moves forward, by less than 128 at a time
function automatic int cl_unwrap(int prev, logic [7:0] now);
  logic [7:0] step;
  step = now - 8'(prev);
  return (step < 8'd128) ? prev + int'(step) : prev;
endfunction

// FLIT CAPTURE
// Flits at the pins of one side, x16 only; the test runs in one mode.
bit [17:0][31:0] cl_cyc[2][8];
int cl_cyc_n[2];
longint cl_start[2];
bit cl_in_flit[2];
int cl_words_a;  // class words seen at A's pins
int cl_credit_b;  // reported count of the class in B's headers
int cl_credit_a;  // count accepted by A's receiver
int cl_credit_plan;
int cl_sent_a;
int cl_freed_b;
bit [17:0][31:0] cl_pins[2];
bit cl_flit_start[2];

assign cl_pins[0] = side_if[0].phy_tx_data;
assign cl_pins[1] = side_if[1].phy_tx_data;
assign cl_flit_start[0] = side_if[0].tx_flit_start;
assign cl_flit_start[1] = side_if[1].tx_flit_start;

function automatic void cl_flit_a(kd_tb_pkg::kd_flit f, longint start);
  kd_tb_pkg::kd_seg_t segs[$];
  string err;
  int ftype;
  int seq;
  int stream_words;
  int first_line;
  longint space[SP_KINDS];
  ftype = f.ftype();
  foreach (space[k]) space[k] = 0;
  if (!f.parse(segs, err)) return;
  seq = f.seq();
  first_line = cl_count[1];
  stream_words = 0;
  foreach (segs[i]) begin
    kd_tb_pkg::kd_seg_t s;
    s = segs[i];
    if (s.kind >= 8) begin
      space[SP_SEG_HDR] += 4;
      space[(s.kind >= 12) ? SP_DATA : SP_OTHER] += s.len;
      space[SP_EMPTY] += 4 * s.dwords - s.len;
      if (s.kind >= 12) stream_words += s.dwords;
      if (s.kind == 8 + CL_CLASS && kd_tb_pkg::is_payload_type(ftype)) begin
        for (int k = 0; k < s.dwords; k++) begin
          cl_words_a++;
          if (cl_words_a % 16 == 0 || (s.eom && k == s.dwords - 1)) begin
            if (s.eom) cl_words_a = 0;
            cl_set(1, cl_count[1], cl_count[1] + 1, start + (s.word + 1 + k) / 16);
          end
        end
      end
    end else begin
      space[SP_NULL] += 4 * (1 + s.dwords);
    end
  end
  if (kd_tb_pkg::is_payload_type(ftype)) begin
    cl_seq_first[seq] = first_line;
    cl_seq_last[seq]  = cl_count[1];
  end
  if (cl_phase_r == 1 || cl_phase_r == 2) begin
    int w;
    w = cl_phase_r - 1;
    cl_flits[w][kd_tb_pkg::is_payload_type(ftype)]++;
    if (!kd_tb_pkg::is_payload_type(ftype)) cl_space[w][SP_IDLE_CTRL] += 4 * CL_SLOT_WORDS;
    else if (stream_words == 0) cl_space[w][SP_NO_STREAM] += 4 * CL_SLOT_WORDS;
    else foreach (space[k]) cl_space[w][k] += space[k];
    if (kd_tb_pkg::is_payload_type(ftype)) cl_hist[w][(stream_words > 56) ? 14 : stream_words / 4]++;
  end
endfunction

// The header left with the first beat, before the flit is complete here
function automatic void cl_flit_b(kd_tb_pkg::kd_flit f, longint start);
  int count;
  if (f.credit_class() != CL_CLASS) return;
  count = cl_unwrap(cl_credit_b, 8'(f.credit_count()));
  if (count > cl_credit_b) cl_set(6, cl_credit_b, count, start);
  cl_credit_b = count;
endfunction

function automatic void cl_clear();
  foreach (cl_count[k]) cl_count[k] = 0;
  cl_words_a = 0;
  cl_credit_b = 0;
  cl_credit_a = 0;
  cl_credit_plan = 0;
  cl_sent_a = 0;
  cl_freed_b = 0;
  cl_pend_count = 0;
  cl_low_credit_cycles = 0;
  cl_credit_sum = 0;
  cl_passes = 0;
  foreach (cl_limit[k]) begin
    cl_limit[k] = 0;
    cl_limit_short[k] = 0;
  end
  foreach (cl_status_fresh[k]) cl_status_fresh[k] = 0;
  foreach (cl_pend_seq[k]) cl_pend_seq[k] = -1;
endfunction

initial cl_clear();

always @(posedge clk) begin
  cl_cycle++;
  cl_phase_r <= kd_tb_pkg::kd_tests::probe_phase;

  if (!side_if[0].link_up && !side_if[1].link_up) cl_clear();

  // placement: lines started by the planner, high-water mark over both variants' restarts
  begin
    cl_sent_a = cl_unwrap(cl_sent_a, g_side[0].u_adapter.u_link_tx.u_packer.u_plan.var_r.sent[CL_CLASS]);
    cl_reach(0, cl_sent_a);
    if (cl_phase_r == 1) begin
      int unsigned used;
      used = 32'(8'(g_side[0].u_adapter.u_link_tx.u_packer.u_plan.var_r.sent[CL_CLASS] -
                    g_side[0].u_adapter.u_link_tx.u_packer.u_plan.freed_r[CL_CLASS]));
      cl_window_cycles++;
      if (used >= 127) cl_nocredit_cycles++;
      if (used > 124) cl_low_credit_cycles++;
    end
  end

  // what cut the first segment of the class in each pass of the planner
  if (cl_phase_r == 1 && g_side[0].u_adapter.u_link_tx.u_packer.u_plan.step &&
      g_side[0].u_adapter.u_link_tx.u_packer.u_plan.first_bulk_r)
    cl_pass(g_side[0].u_adapter.u_link_tx.u_packer.u_plan.var_r.offer[CL_CLASS],
            g_side[0].u_adapter.u_link_tx.u_packer.u_plan.var_r.reach[CL_CLASS],
            g_side[0].u_adapter.u_link_tx.u_packer.u_plan.var_r.pos[CL_CLASS],
            g_side[0].u_adapter.u_link_tx.u_packer.i_desc0[CL_CLASS],
            g_side[0].u_adapter.u_link_tx.u_packer.u_plan.var_r.credit[CL_CLASS],
            g_side[0].u_adapter.u_link_tx.u_packer.u_plan.freed_r[CL_CLASS] - cl_freed_prev);

  cl_freed_prev = g_side[0].u_adapter.u_link_tx.u_packer.u_plan.freed_r[CL_CLASS];

  // beats at the pins of both sides
  for (int s = 0; s < 2; s++) begin
    if (cl_in_flit[s] && (cl_flit_start[s] || cl_cyc_n[s] == 4)) begin
      kd_tb_pkg::kd_flit f;
      f = new();
      kd_tb_pkg::flit_assemble(f, cl_cyc[s], 0);
      f.fec = 2;
      if (s == 0) cl_flit_a(f, cl_start[s]);
      else cl_flit_b(f, cl_start[s]);
      cl_in_flit[s] = 0;
    end
    if (cl_flit_start[s]) begin
      cl_in_flit[s] = 1;
      cl_cyc_n[s] = 0;
      cl_start[s] = longint'(cl_cycle);
      if (s == 0 && (cl_phase_r == 1 || cl_phase_r == 2)) cl_slot_cycles[cl_phase_r-1] += 4;
    end
    if (cl_in_flit[s] && cl_cyc_n[s] < 8) begin
      cl_cyc[s][cl_cyc_n[s]] = cl_pins[s];
      cl_cyc_n[s]++;
    end
  end

  // decoder status at B, matched to the flit through its corrected header
  if (g_side[1].u_adapter.u_rs_dec.o_status_valid) begin
    int slot;
    slot = int'(g_side[1].u_adapter.u_rs_dec.o_status.slot);
    if (cl_pend_seq[slot] >= 0) begin
      cl_set(2, cl_seq_first[cl_pend_seq[slot]], cl_seq_last[cl_pend_seq[slot]], longint'(cl_cycle));
      cl_pend_seq[slot] = -1;
    end else begin
      cl_status_time[slot]  = longint'(cl_cycle);
      cl_status_fresh[slot] = 1;
    end
  end
  if (g_side[1].u_adapter.u_rs_dec.o_beat_valid && g_side[1].u_adapter.u_rs_dec.o_beat_idx == 0) begin
    int slot;
    bit [31:0] hdr;
    slot = int'(g_side[1].u_adapter.u_rs_dec.o_beat_slot);
    hdr  = g_side[1].u_adapter.u_rs_dec.o_beat[31:0];
    if (kd_tb_pkg::is_payload_type(int'(hdr[1:0]))) begin
      if (cl_status_fresh[slot]) begin
        cl_set(2, cl_seq_first[int'(hdr[12:3])], cl_seq_last[int'(hdr[12:3])], cl_status_time[slot]);
      end else begin
        cl_pend_seq[slot] = int'(hdr[12:3]);
      end
    end
    cl_status_fresh[slot] = 0;
  end

  // receive buffer of the class at B
  if (g_side[1].u_adapter.u_link_rx.g_class[CL_CLASS].u_msgbuf.ram_wr_en) cl_reach(3, cl_count[3] + 1);
  if (g_side[1].u_adapter.u_link_rx.g_class[CL_CLASS].u_msgbuf.ram_rd_en) cl_reach(4, cl_count[4] + 1);
  cl_freed_b = cl_unwrap(cl_freed_b, g_side[1].u_adapter.u_link_rx.g_class[CL_CLASS].u_msgbuf.o_freed_count);
  cl_reach(5, cl_freed_b);

  // credit accepted at A and applied by its planner
  if (g_side[0].u_adapter.peer_credit_valid && g_side[0].u_adapter.peer_credit_class == 3'(CL_CLASS)) begin
    cl_credit_a = cl_unwrap(cl_credit_a, g_side[0].u_adapter.peer_credit_count);
    cl_reach(7, cl_credit_a);
  end
  cl_credit_plan = cl_unwrap(cl_credit_plan, g_side[0].u_adapter.u_link_tx.u_packer.u_plan.freed_r[CL_CLASS]);
  cl_reach(8, cl_credit_plan);

  if (cl_phase_r == 1)
    for (int n = (cl_count[0] > 256 ? cl_count[0] - 256 : 0); n < cl_count[0]; n++)
      if (cl_time[0][n] == longint'(cl_cycle)) cl_in_window[n] = 1;

  if (cl_phase_r != 3 && kd_tb_pkg::kd_tests::probe_phase == 3) cl_print();
end

// REPORT
function automatic void cl_print();
  string stage_name[CL_STAGES] = '{
      "credit taken at placement",
      "beat on the pins",
      "decoder status",
      "line written into the receive buffer",
      "line read from the buffer RAM",
      "credit counted for a report",
      "header carrying it leaves",
      "peer header passes its check",
      "credit back at the packer"
  };
  // whole loop, then the derived worst case of each stage
  int budget[CL_STAGES] = '{CL_LOOP_BUDGET, 10, 60, 27, 1, 1, 11, 65, 1};
  int budget_sum;
  string label[SP_KINDS] = '{
      "stream data",
      "other class data",
      "segment headers",
      "null padding",
      "empty bytes of data words",
      "idle and control flits",
      "payload flits without stream data"
  };
  longint worst[CL_STAGES];
  real sum[CL_STAGES];
  int lines;
  lines = 0;
  foreach (worst[k]) begin
    worst[k] = 0;
    sum[k] = 0.0;
  end
  for (int n = 0; n < cl_count[CL_STAGES-1]; n++) begin
    if (!cl_in_window[n]) continue;
    lines++;
    for (int k = 1; k < CL_STAGES; k++) begin
      longint d;
      d = cl_time[k][n] - cl_time[k-1][n];
      if (d > worst[k]) worst[k] = d;
      sum[k] += real'(d);
    end
    begin
      longint d;
      d = cl_time[CL_STAGES-1][n] - cl_time[0][n];
      if (d > worst[0]) worst[0] = d;
      sum[0] += real'(d);
    end
  end
  $display("credit loop of stream channel 0, A to B and back, %0d lines placed in the one-channel window",
           lines);
  $display("  %-40s %8s %8s %8s", "stage (cycles from the previous one)", "worst", "mean", "budget");
  budget_sum = 0;
  for (int k = 1; k < CL_STAGES; k++) begin
    budget_sum += budget[k];
    $display("  %-40s %8d %8.1f %8d", stage_name[k], worst[k], (lines > 0) ? sum[k] / lines : 0.0,
             budget[k]);
  end
  $display("  %-40s %8s %8s %8d", "sum of the stage budgets", "", "", budget_sum);
  $display("  %-40s %8d %8.1f %8d", "whole loop", worst[0], (lines > 0) ? sum[0] / lines : 0.0,
           budget[0]);

  // BUDGET CHECKS
  if (lines == 0)
    kd_tb_pkg::tb_error("credit loop: no line of stream channel 0 placed in the one-channel window");
  for (int k = 1; k < CL_STAGES; k++)
    if (worst[k] > longint'(budget[k]))
      kd_tb_pkg::tb_error($sformatf(
                          "credit loop stage '%s' took %0d cycles, budget %0d", stage_name[k], worst[k], budget[k]
                          ));
  if (worst[0] > longint'(budget[0]))
    kd_tb_pkg::tb_error($sformatf("credit loop took %0d cycles, budget %0d", worst[0], budget[0]));
  $display("  cycles with class 4 out of credit: %0d, with less than the four lines of a full flit: %0d, of %0d",
           cl_nocredit_cycles, cl_low_credit_cycles, cl_window_cycles);
  $display("first segment of class 4 in the %0d planner passes of the one-channel window, mean credit %0.1f lines:",
           cl_passes, (cl_passes > 0) ? real'(cl_credit_sum) / cl_passes : 0.0);
  begin
    string limit_name[PL_KINDS] = '{
        "fills the flit",
        "message ends in the flit",
        "class queue holds no more",
        "credit bound older than the credit",
        "credit arrived in the cycle before",
        "credit exhausted",
        "line budget or segment rules",
        "nothing offered, pass empty"
    };
    for (int k = 0; k < PL_KINDS; k++)
      $display("  %-36s %6d passes %8d words short", limit_name[k], cl_limit[k], cl_limit_short[k]);
  end
  for (int w = 0; w < 2; w++) begin
    longint total;
    string hist;
    total = longint'(cl_slot_cycles[w]) / 4 * CL_SLOT_WORDS * 4;
    $display("slot space of A's flits in the %s window, %0d payload and %0d other flits:",
             (w == 0) ? "one-channel" : "four-channel", cl_flits[w][1], cl_flits[w][0]);
    for (int k = 0; k < SP_KINDS; k++) begin
      $display("  %-36s %10d bytes %6.2f %%", label[k], cl_space[w][k],
               (total > 0) ? 100.0 * real'(cl_space[w][k]) / real'(total) : 0.0);
    end
    hist = "";
    for (int k = 0; k < 15; k++) if (cl_hist[w][k] > 0) hist = {hist, $sformatf(" %0d-%0d:%0d", 4 * k, 4 * k + 3, cl_hist[w][k])};
    $display("  payload flits by stream data words:%s", hist);
  end
endfunction
