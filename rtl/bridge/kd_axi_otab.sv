// Outstanding transaction table with one ordered list per AXI ID.
module kd_axi_otab
  import kd_axi_pkg::*;
#(
    parameter bit NEED_WDONE = 1'b0,  // write table: answer only after the last W beat
    parameter int unsigned ENTRIES = AXI_MAX_OUTSTANDING,
    parameter int unsigned ID_W = AXI_ID_W,
    parameter int unsigned LEN_W = AXI_LEN_W,
    localparam int unsigned TAB_W = $clog2(ENTRIES),
    localparam int unsigned CNT_W = $clog2(ENTRIES + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // allocate at the address handshake
    input  logic             i_alloc,
    input  logic [ ID_W-1:0] i_alloc_id,
    input  logic [LEN_W-1:0] i_alloc_len,
    output logic [TAB_W-1:0] o_alloc_entry,
    output logic             o_full,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count,
    // last W beat of an entry accepted
    input  logic             i_wdone,
    input  logic [TAB_W-1:0] i_wdone_entry,
    // one response beat, by ID from the link or by entry from the error generator
    input  logic             i_beat,
    input  logic             i_beat_by_entry,
    input  logic [ ID_W-1:0] i_beat_id,
    input  logic [TAB_W-1:0] i_beat_entry,
    input  logic             i_beat_last,
    // oldest entry of some ID that may be answered now, with the skip entry taken as gone
    input  logic             i_pick_skip,
    input  logic [TAB_W-1:0] i_pick_skip_entry,
    output logic             o_pick_valid,
    output logic [TAB_W-1:0] o_pick_entry,
    // state of one entry for the error generator
    input  logic [TAB_W-1:0] i_query_entry,
    output logic [ ID_W-1:0] o_query_id,
    output logic             o_query_last,
    // ID of the next response has an outstanding entry
    input  logic [ ID_W-1:0] i_check_id,
    output logic             o_check_busy
);

  localparam int unsigned IDS = 1 << ID_W;

  // PER ENTRY
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] is_head_r;
  logic [ENTRIES-1:0] wdone_r;
  logic [ENTRIES-1:0][TAB_W-1:0] next_r;
  logic [ENTRIES-1:0][ID_W-1:0] id_r;
  logic [ENTRIES-1:0][LEN_W-1:0] len_r;
  logic [ENTRIES-1:0][LEN_W-1:0] beats_r;

  // PER ID
  logic [IDS-1:0] busy_r;
  logic [IDS-1:0][TAB_W-1:0] head_r;
  logic [IDS-1:0][TAB_W-1:0] tail_r;

  logic [CNT_W-1:0] count_r;

  logic [TAB_W-1:0] free_entry;
  logic free_found;
  logic [TAB_W-1:0] beat_entry;
  logic [ID_W-1:0] pop_id;
  logic pop;
  logic pop_only_entry;
  logic alloc_empty_list;
  logic [ENTRIES-1:0] pick_mask;
  logic skip_tail;
  logic [ENTRIES-1:0] skip_mask;
  logic [ENTRIES-1:0] skip_next_mask;

  // FREE ENTRY
  always_comb begin
    free_entry = '0;
    free_found = 1'b0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_entry = TAB_W'(e);
        free_found = 1'b1;
      end
    end
  end

  assign o_alloc_entry = free_entry;
  assign o_full = !free_found;
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // ANSWERABLE ENTRY
  // The generator names the entry it is answering. The pick leaves that entry out and counts its
  // successor in the ID list as a head, so the next entry can follow its last beat without a gap.
  assign skip_tail = (tail_r[id_r[i_pick_skip_entry]] == i_pick_skip_entry);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      skip_mask[e] = i_pick_skip && (i_pick_skip_entry == TAB_W'(e));
      skip_next_mask[e] = i_pick_skip && !skip_tail && (next_r[i_pick_skip_entry] == TAB_W'(e));
    end
  end

  always_comb begin
    pick_mask = valid_r & ~skip_mask & (is_head_r | skip_next_mask) & (NEED_WDONE ? wdone_r : '1);
    o_pick_entry = '0;
    o_pick_valid = |pick_mask;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (pick_mask[e]) o_pick_entry = TAB_W'(e);
    end
  end

  assign o_query_id = id_r[i_query_entry];
  assign o_query_last = (beats_r[i_query_entry] == len_r[i_query_entry]);
  assign o_check_busy = busy_r[i_check_id];

  // RESPONSE BEAT
  assign beat_entry = i_beat_by_entry ? i_beat_entry : head_r[i_beat_id];
  assign pop = i_beat && i_beat_last;
  // The ID comes straight from the response unless the generator names the entry.
  assign pop_id = i_beat_by_entry ? id_r[i_beat_entry] : i_beat_id;
  assign pop_only_entry = (tail_r[pop_id] == beat_entry);
  assign alloc_empty_list = !busy_r[i_alloc_id] || (pop && (pop_id == i_alloc_id) && pop_only_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      is_head_r <= '0;
      wdone_r   <= '0;
      busy_r    <= '0;
      count_r   <= '0;
    end else begin
      count_r <= count_r + CNT_W'(i_alloc) - CNT_W'(pop);

      if (i_wdone) wdone_r[i_wdone_entry] <= 1'b1;

      // Pop before allocate: an allocation in the same cycle may reuse the ID's list.
      if (pop) begin
        valid_r[beat_entry]   <= 1'b0;
        is_head_r[beat_entry] <= 1'b0;
        if (pop_only_entry) begin
          busy_r[pop_id] <= 1'b0;
        end else begin
          is_head_r[next_r[beat_entry]] <= 1'b1;
        end
      end

      if (i_alloc) begin
        valid_r[free_entry] <= 1'b1;
        wdone_r[free_entry] <= 1'b0;
        busy_r[i_alloc_id] <= 1'b1;
        is_head_r[free_entry] <= alloc_empty_list;
      end
    end
  end

  // Payload of entries and lists; meaningful only where valid or busy
  always_ff @(posedge i_clk) begin
    if (i_beat) beats_r[beat_entry] <= beats_r[beat_entry] + 1'b1;
    if (pop && !pop_only_entry) head_r[pop_id] <= next_r[beat_entry];
    if (i_alloc) begin
      id_r[free_entry]    <= i_alloc_id;
      len_r[free_entry]   <= i_alloc_len;
      beats_r[free_entry] <= '0;
      tail_r[i_alloc_id]  <= free_entry;
      if (alloc_empty_list) begin
        head_r[i_alloc_id] <= free_entry;
      end else begin
        next_r[tail_r[i_alloc_id]] <= free_entry;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_alloc_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> free_found);
  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= ENTRIES);
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == 32'($countones(
      valid_r
  )));
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat |-> valid_r[beat_entry] && is_head_r[beat_entry]);
  a_beat_by_id_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat && !i_beat_by_entry |-> busy_r[i_beat_id]);
  a_skip_answerable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pick_skip |-> valid_r[i_pick_skip_entry] && is_head_r[i_pick_skip_entry]);
  a_last_on_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat |-> (i_beat_last == (beats_r[beat_entry] == len_r[beat_entry])));
`endif

endmodule
