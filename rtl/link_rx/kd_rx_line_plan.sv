// Line plan of the class buffers: line offsets and the word sources of each line a beat closes.
module kd_rx_line_plan
  import kd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // fragments of a beat, and whether its flit is delivered
    input kd_frag_t [FRAGS_PER_BEAT-1:0] i_frag,
    input logic                          i_deliver,

    // line position of each fragment, for its rotation
    output logic [FRAGS_PER_BEAT-1:0][3:0] o_frag_offset,

    // plan of each class buffer, in step with the rotated fragment data
    output kd_line_plan_t [NUM_CLASSES-1:0] o_plan
);

  localparam int unsigned STEPS = 2;  // fragments of one class in one beat

  typedef kd_word_src_e [BEAT_WORDS-1:0] line_src_t;

  // Result of adding one fragment to the open line
  typedef struct packed {
    line_src_t     line;
    logic [3:0]    off;
    logic          som;
    logic          close_full;
    kd_lane_plan_t full;
    logic          close_rest;
    kd_lane_plan_t rest;
  } step_t;

  // verilator lint_off UNUSEDSIGNAL
  // Class and beat position are used by the select
  function automatic step_t assemble(line_src_t cur, logic [3:0] cur_off, logic cur_som,
                                     kd_frag_t frag, kd_word_src_e src);
    // verilator lint_on UNUSEDSIGNAL
    step_t r;
    logic [4:0] lo;
    logic [5:0] hi;
    line_src_t merged;
    line_src_t own;
    logic line_som;
    logic fill;
    logic spill;
    lo = frag.som ? 5'd0 : 5'(cur_off);
    hi = 6'(lo) + 6'(frag.words);
    for (int w = 0; w < BEAT_WORDS; w++) begin
      merged[w] = ((5'(w) >= lo) && (6'(w) < hi)) ? src : cur[w];
      own[w] = src;
    end
    line_som = frag.som || cur_som;
    fill = (hi >= 6'(BEAT_WORDS));
    spill = (hi > 6'(BEAT_WORDS));

    // Line that this fragment fills or ends
    r.close_full = fill || frag.eom;
    r.full.src = merged;
    r.full.som = line_som;
    r.full.eom = frag.eom && !spill;
    r.full.bytes = r.full.eom ? {4'(hi - 6'd1), frag.last_bytes} : 6'd63;

    // Remainder that wraps into the next line and ends there. The rotated beat wraps modulo 16
    // words, so every word of that line comes from the fragment.
    r.close_rest = spill && frag.eom;
    r.rest.src = own;
    r.rest.som = 1'b0;
    r.rest.eom = 1'b1;
    r.rest.bytes = {4'(hi - 6'd17), frag.last_bytes};

    // Open line afterwards
    r.line = spill ? own : merged;
    if (frag.eom) r.off = 4'd0;
    else if (spill) r.off = 4'(hi - 6'd16);
    else r.off = 4'(hi);
    r.som = !fill && !frag.eom && line_som;
    return r;
  endfunction

  // LINE OFFSETS
  // Every message starts a line, so a class needs only the word offset of its open line. Fragments
  // of one class in a beat chain through it. The chain does not wait for the flit decision, which
  // comes late in the cycle, because only the plan and the offsets it keeps depend on it.
  logic [NUM_CLASSES-1:0][3:0] line_off_r;
  logic [NUM_CLASSES-1:0][3:0] line_off_nxt;
  logic [NUM_CLASSES-1:0][3:0] class_off;
  logic [FRAGS_PER_BEAT-1:0][3:0] frag_off;

  always_comb begin
    class_off = line_off_r;
    for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
      frag_off[j] = i_frag[j].som ? 4'd0 : class_off[i_frag[j].cls];
      if (i_frag[j].valid)
        class_off[i_frag[j].cls] = i_frag[j].eom ? 4'd0 : frag_off[j] + i_frag[j].words[3:0];
    end
    line_off_nxt = i_deliver ? class_off : line_off_r;
  end

  assign o_frag_offset = frag_off;

  // CLASS PLANS
  logic [NUM_CLASSES-1:0] open_som_r;
  logic [NUM_CLASSES-1:0] open_som_nxt;
  kd_line_plan_t [NUM_CLASSES-1:0] plan_nxt;
  logic [NUM_CLASSES-1:0][1:0] frag_count;
  logic [NUM_CLASSES-1:0][2:0] done_count;
  logic [NUM_CLASSES-1:0][STEPS-1:0] step_valid;
  logic [NUM_CLASSES-1:0][STEPS-1:0] step_som;
  logic [NUM_CLASSES-1:0][STEPS-1:0][3:0] step_off_in;
  logic [NUM_CLASSES-1:0][STEPS-1:0][3:0] step_slot_off;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      kd_frag_t step_frag[STEPS];
      step_t step[STEPS];
      line_src_t line;
      logic [3:0] off;
      logic som;

      // Fragment select
      plan_nxt[c].first = '0;
      plan_nxt[c].second = '0;
      frag_count[c] = '0;
      for (int s = 0; s < STEPS; s++) begin
        step_frag[s] = '0;
        step_slot_off[c][s] = '0;
      end
      for (int j = 0; j < FRAGS_PER_BEAT; j++) begin
        if (i_deliver && i_frag[j].valid && (i_frag[j].cls == kd_class_e'(c))) begin
          if (frag_count[c] == 2'd0) begin
            plan_nxt[c].first[j] = 1'b1;
            step_frag[0] = i_frag[j];
            step_slot_off[c][0] = frag_off[j];
          end
          if (frag_count[c] == 2'd1) begin
            plan_nxt[c].second[j] = 1'b1;
            step_frag[1] = i_frag[j];
            step_slot_off[c][1] = frag_off[j];
          end
          if (frag_count[c] != 2'd3) frag_count[c] = frag_count[c] + 2'd1;
        end
      end
      step_valid[c] = {plan_nxt[c].second != '0, plan_nxt[c].first != '0};

      // Assembly on word sources
      for (int w = 0; w < BEAT_WORDS; w++) line[w] = SRC_OPEN;
      off = line_off_r[c];
      som = open_som_r[c];
      for (int s = 0; s < STEPS; s++) begin
        step_off_in[c][s] = off;
        step_som[c][s] = step_frag[s].som;
        step[s] = assemble(line, off, som, step_frag[s], (s == 0) ? SRC_FIRST : SRC_SECOND);
        if (step_valid[c][s]) begin
          line = step[s].line;
          off  = step[s].off;
          som  = step[s].som;
        end
      end
      plan_nxt[c].open_src = line;
      open_som_nxt[c] = som;
      plan_nxt[c].held = (line_off_r[c] != '0);

      // Completed lines in order, packed into the lanes
      done_count[c] = '0;
      for (int k = 0; k < LINES_PER_BEAT; k++) plan_nxt[c].lane[k] = step[0].full;
      for (int s = 0; s < STEPS; s++) begin
        if (step_valid[c][s] && step[s].close_full) begin
          for (int k = 0; k < LINES_PER_BEAT; k++)
          if (done_count[c] == 3'(k)) plan_nxt[c].lane[k] = step[s].full;
          done_count[c] = done_count[c] + 3'd1;
        end
        if (step_valid[c][s] && step[s].close_rest) begin
          for (int k = 0; k < LINES_PER_BEAT; k++)
          if (done_count[c] == 3'(k)) plan_nxt[c].lane[k] = step[s].rest;
          done_count[c] = done_count[c] + 3'd1;
        end
      end
      plan_nxt[c].lines =
          (done_count[c] > 3'(LINES_PER_BEAT)) ? 2'(LINES_PER_BEAT) : 2'(done_count[c]);
    end
  end

  // PLAN REGISTER
  // Init clears the plan of the beat in this stage with the offsets, so that no line of a flit taken
  // before init reaches the cleared buffers from here, and the open line of each buffer holds.
  logic [NUM_CLASSES-1:0][1:0] lines_r;
  logic [NUM_CLASSES-1:0][FRAGS_PER_BEAT-1:0] first_r;
  logic [NUM_CLASSES-1:0][FRAGS_PER_BEAT-1:0] second_r;
  logic [NUM_CLASSES-1:0] held_r;
  line_src_t [NUM_CLASSES-1:0] open_src_r;
  kd_lane_plan_t [NUM_CLASSES-1:0][LINES_PER_BEAT-1:0] lane_r;  // data, no reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      line_off_r <= '0;
      open_som_r <= '0;
      lines_r    <= '0;
      first_r    <= '0;
      second_r   <= '0;
      held_r     <= '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int w = 0; w < BEAT_WORDS; w++) open_src_r[c][w] <= SRC_OPEN;
      end
    end else begin
      line_off_r <= line_off_nxt;
      open_som_r <= open_som_nxt;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        lines_r[c]    <= plan_nxt[c].lines;
        first_r[c]    <= plan_nxt[c].first;
        second_r[c]   <= plan_nxt[c].second;
        held_r[c]     <= plan_nxt[c].held;
        open_src_r[c] <= plan_nxt[c].open_src;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) lane_r[c] <= plan_nxt[c].lane;
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_plan[c].lines    = lines_r[c];
      o_plan[c].first    = first_r[c];
      o_plan[c].second   = second_r[c];
      o_plan[c].held     = held_r[c];
      o_plan[c].open_src = open_src_r[c];
      o_plan[c].lane     = lane_r[c];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic frags_ok;
  logic lines_ok;
  logic offsets_ok;
  logic som_ok;
  logic picks_ok;
  logic idle_ok;

  always_comb begin
    frags_ok   = 1'b1;
    lines_ok   = 1'b1;
    offsets_ok = 1'b1;
    som_ok     = 1'b1;
    picks_ok   = 1'b1;
    idle_ok    = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (frag_count[c] == 2'd3) frags_ok = 1'b0;
      if (done_count[c] > 3'(LINES_PER_BEAT)) lines_ok = 1'b0;
      for (int s = 0; s < STEPS; s++) begin
        // The rotation and the plan keep separate copies of the offset chain
        if (step_valid[c][s] &&
            (step_slot_off[c][s] != (step_som[c][s] ? 4'd0 : step_off_in[c][s])))
          offsets_ok = 1'b0;
        if (step_valid[c][s] && step_som[c][s] && (step_off_in[c][s] != '0)) som_ok = 1'b0;
      end
      if (!$onehot0(plan_nxt[c].first) || !$onehot0(plan_nxt[c].second)) picks_ok = 1'b0;
      if ((plan_nxt[c].second != '0) && (plan_nxt[c].second <= plan_nxt[c].first)) picks_ok = 1'b0;
      if (plan_nxt[c].first == '0) begin
        if (plan_nxt[c].lines != '0) idle_ok = 1'b0;
        for (int w = 0; w < BEAT_WORDS; w++)
        if (plan_nxt[c].open_src[w] != SRC_OPEN) idle_ok = 1'b0;
      end
    end
  end

  a_two_frags_per_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frags_ok);
  a_three_lines_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_ok);
  a_offset_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offsets_ok);
  a_som_on_open_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) som_ok);
  a_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) picks_ok);
  a_idle_class_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_ok);
`endif

endmodule
