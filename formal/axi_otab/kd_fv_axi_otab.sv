// Proof harness for kd_axi_otab: nothing lost or duplicated per ID, responses in issue order per ID.
module kd_fv_axi_otab #(
    parameter  bit          NEED_WDONE = 1'b0,
    parameter  int unsigned ENTRIES    = 4,
    parameter  int unsigned ID_W       = 1,
    parameter  int unsigned LEN_W      = 2,
    localparam int unsigned TAB_W      = $clog2(ENTRIES),
    localparam int unsigned CNT_W      = $clog2(ENTRIES + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_alloc,
    input  logic [ ID_W-1:0] i_alloc_id,
    input  logic [LEN_W-1:0] i_alloc_len,
    input  logic             i_wdone,
    input  logic [TAB_W-1:0] i_wdone_entry,
    input  logic             i_beat,
    input  logic             i_beat_by_entry,
    input  logic [ ID_W-1:0] i_beat_id,
    input  logic [TAB_W-1:0] i_beat_entry,
    input  logic             i_beat_last,
    input  logic             i_pick_skip,
    input  logic [TAB_W-1:0] i_pick_skip_entry,
    input  logic [TAB_W-1:0] i_query_entry,
    input  logic [ ID_W-1:0] i_check_id,
    output logic [TAB_W-1:0] o_alloc_entry,
    output logic             o_full,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count,
    output logic             o_pick_valid,
    output logic [TAB_W-1:0] o_pick_entry,
    output logic [ ID_W-1:0] o_query_id,
    output logic             o_query_last,
    output logic             o_check_busy
);

  localparam int unsigned IDS = 1 << ID_W;

  kd_axi_otab #(
      .NEED_WDONE(NEED_WDONE),
      .ENTRIES   (ENTRIES),
      .ID_W      (ID_W),
      .LEN_W     (LEN_W)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc          (i_alloc),
      .i_alloc_id       (i_alloc_id),
      .i_alloc_len      (i_alloc_len),
      .o_alloc_entry    (o_alloc_entry),
      .o_full           (o_full),
      .o_empty          (o_empty),
      .o_count          (o_count),
      .i_wdone          (i_wdone),
      .i_wdone_entry    (i_wdone_entry),
      .i_beat           (i_beat),
      .i_beat_by_entry  (i_beat_by_entry),
      .i_beat_id        (i_beat_id),
      .i_beat_entry     (i_beat_entry),
      .i_beat_last      (i_beat_last),
      .i_pick_skip      (i_pick_skip),
      .i_pick_skip_entry(i_pick_skip_entry),
      .o_pick_valid     (o_pick_valid),
      .o_pick_entry     (o_pick_entry),
      .i_query_entry    (i_query_entry),
      .o_query_id       (o_query_id),
      .o_query_last     (o_query_last),
      .i_check_id       (i_check_id),
      .o_check_busy     (o_check_busy)
  );

  // MODEL
  // Every entry the table hands out is shadowed with its ID, length, beats and W state, and an age
  // matrix orders the live entries. The oldest live entry of an ID is the one a response of that ID
  // must go to.
  logic [ENTRIES-1:0] m_valid_r;
  logic [ENTRIES-1:0] m_wdone_r;
  logic [ENTRIES-1:0][ID_W-1:0] m_id_r;
  logic [ENTRIES-1:0][LEN_W-1:0] m_len_r;
  logic [ENTRIES-1:0][LEN_W-1:0] m_beats_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] m_older_r;  // [e][f]: e was taken before f

  logic [ENTRIES-1:0] m_head;  // oldest live entry of its ID
  logic [ENTRIES-1:0] m_w_next;  // oldest live entry still waiting for its last W beat
  logic [ENTRIES-1:0] m_answerable;
  logic [ENTRIES-1:0] m_pickable;  // answerable once the skip entry has left
  logic [IDS-1:0] m_busy;
  logic [TAB_W-1:0] m_charged;  // entry the beat belongs to
  logic m_charged_found;
  logic m_pop;
  logic [CNT_W-1:0] m_count;

  always_comb begin
    m_busy  = '0;
    m_count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      m_head[e]   = m_valid_r[e];
      m_w_next[e] = m_valid_r[e] && !m_wdone_r[e];
      for (int f = 0; f < ENTRIES; f++) begin
        if (m_valid_r[f] && m_older_r[f][e] && (m_id_r[f] == m_id_r[e])) m_head[e] = 1'b0;
        if (m_valid_r[f] && !m_wdone_r[f] && m_older_r[f][e]) m_w_next[e] = 1'b0;
        if (m_valid_r[f] && m_older_r[f][e] && (m_id_r[f] == m_id_r[e])
            && !(i_pick_skip && (i_pick_skip_entry == TAB_W'(f)))) begin
          m_pickable[e] = 1'b0;
        end
      end
      m_answerable[e] = m_head[e] && (!NEED_WDONE || m_wdone_r[e]);
      m_pickable[e] = m_valid_r[e] && (!NEED_WDONE || m_wdone_r[e])
                      && !(i_pick_skip && (i_pick_skip_entry == TAB_W'(e)));
      if (m_valid_r[e]) m_busy[m_id_r[e]] = 1'b1;
      m_count = m_count + CNT_W'(m_valid_r[e]);
    end
  end

  always_comb begin
    m_charged = i_beat_entry;
    m_charged_found = i_beat_by_entry;
    if (!i_beat_by_entry) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (m_head[e] && (m_id_r[e] == i_beat_id)) begin
          m_charged = TAB_W'(e);
          m_charged_found = 1'b1;
        end
      end
    end
  end

  assign m_pop = i_beat && i_beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= '0;
      m_wdone_r <= '0;
      m_older_r <= '0;
    end else begin
      if (i_wdone) m_wdone_r[i_wdone_entry] <= 1'b1;
      if (i_beat) m_beats_r[m_charged] <= m_beats_r[m_charged] + 1'b1;
      if (m_pop) m_valid_r[m_charged] <= 1'b0;
      if (i_alloc) begin
        m_valid_r[o_alloc_entry] <= 1'b1;
        m_wdone_r[o_alloc_entry] <= 1'b0;
        m_id_r[o_alloc_entry]    <= i_alloc_id;
        m_len_r[o_alloc_entry]   <= i_alloc_len;
        m_beats_r[o_alloc_entry] <= '0;
        for (int f = 0; f < ENTRIES; f++) begin
          m_older_r[f][o_alloc_entry] <= m_valid_r[f] && !(m_pop && (m_charged == TAB_W'(f)));
          m_older_r[o_alloc_entry][f] <= 1'b0;
        end
      end
    end
  end

  // Environment rules as expressions
  logic env_alloc_ok;
  logic env_wdone_ok;
  logic env_beat_ok;
  logic env_last_ok;
  logic env_skip_ok;

  // Allocate only with room, write entries with length 0 (one B each); the last W beats come in
  // allocation order, after their allocation
  assign env_alloc_ok = !i_alloc || (!o_full && (!NEED_WDONE || (i_alloc_len == '0)));
  assign env_wdone_ok = !i_wdone || m_w_next[i_wdone_entry];
  // A response goes to an answerable entry: by ID from the link, by entry from the generator
  assign env_beat_ok  = !i_beat || (m_charged_found && m_answerable[m_charged]);
  assign env_last_ok  = !i_beat || (i_beat_last == (m_beats_r[m_charged] == m_len_r[m_charged]));
  // The generator skips only the entry it is answering
  assign env_skip_ok  = !i_pick_skip || m_answerable[i_pick_skip_entry];

  // Properties as expressions
  logic prop_alloc_free;
  logic prop_order;
  logic prop_state;
  logic prop_count;
  logic prop_busy;
  logic prop_pick;
  logic prop_pick_progress;
  logic prop_query;

  // no entry handed out twice
  assign prop_alloc_free = !i_alloc || !m_valid_r[o_alloc_entry];
  // a response by ID goes to the oldest live entry of that ID
  assign prop_order = !i_beat || (dut.beat_entry == m_charged);
  // nothing lost: the live set, and each live entry's ID and W state, match the model
  always_comb begin
    prop_state = (dut.valid_r == m_valid_r);
    for (int e = 0; e < ENTRIES; e++) begin
      if (m_valid_r[e] && (dut.id_r[e] != m_id_r[e])) prop_state = 1'b0;
      if (m_valid_r[e] && NEED_WDONE && (dut.wdone_r[e] != m_wdone_r[e])) prop_state = 1'b0;
    end
  end
  assign prop_count = (o_count == m_count) && (o_empty == (m_count == '0))
                      && (o_full == (m_count == CNT_W'(ENTRIES)));
  assign prop_busy = (o_check_busy == m_busy[i_check_id]);
  // the generator is offered exactly the heads answerable once the skip entry has left
  assign prop_pick = !o_pick_valid || m_pickable[o_pick_entry];
  assign prop_pick_progress = (m_pickable == '0) || o_pick_valid;
  assign prop_query = !m_valid_r[i_query_entry] || ((o_query_id == m_id_r[i_query_entry])
                      && (o_query_last == (m_beats_r[i_query_entry] == m_len_r[i_query_entry])));

`ifdef FORMAL
  // FORMAL FORM (one expression per property)
  // Reset in the first cycle; the flag exists only in the proof.
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;

  u_first_reset :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);
  u_alloc :
  assume property (@(posedge i_clk) !i_rst_n || env_alloc_ok);
  u_wdone :
  assume property (@(posedge i_clk) !i_rst_n || env_wdone_ok);
  u_beat :
  assume property (@(posedge i_clk) !i_rst_n || env_beat_ok);
  u_last :
  assume property (@(posedge i_clk) !i_rst_n || env_last_ok);
  u_skip :
  assume property (@(posedge i_clk) !i_rst_n || env_skip_ok);

  a_alloc_free :
  assert property (@(posedge i_clk) !i_rst_n || prop_alloc_free);
  a_order :
  assert property (@(posedge i_clk) !i_rst_n || prop_order);
  a_state :
  assert property (@(posedge i_clk) !i_rst_n || prop_state);
  a_count :
  assert property (@(posedge i_clk) !i_rst_n || prop_count);
  a_busy :
  assert property (@(posedge i_clk) !i_rst_n || prop_busy);
  a_pick :
  assert property (@(posedge i_clk) !i_rst_n || prop_pick);
  a_pick_progress :
  assert property (@(posedge i_clk) !i_rst_n || prop_pick_progress);
  a_query :
  assert property (@(posedge i_clk) !i_rst_n || prop_query);

  // Both IDs hold two entries, and an ID's only entry leaves as a new one of that ID arrives
  c_full_two_ids :
  cover property (@(posedge i_clk) i_rst_n && o_full && m_busy[0] && m_busy[IDS-1]
                  && (m_head != m_valid_r));
  c_pop_and_alloc_same_id :
  cover property (@(posedge i_clk) i_rst_n && i_alloc && m_pop && !i_beat_by_entry
                  && (i_beat_id == i_alloc_id) && m_head[m_charged] && (m_count == CNT_W'(1)));
  c_pop_by_id_when_full :
  cover property (@(posedge i_clk) i_rst_n && m_pop && !i_beat_by_entry && o_full);
  c_skip_to_successor :
  cover property (@(posedge i_clk) i_rst_n && i_pick_skip && o_pick_valid
                  && (m_id_r[o_pick_entry] == m_id_r[i_pick_skip_entry]));
`else
  // CONCURRENT FORM (simulation)
  u_alloc :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc |-> !o_full && (!NEED_WDONE || (i_alloc_len == '0)));
  u_wdone :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_wdone |-> m_w_next[i_wdone_entry]);
  u_beat :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat |-> m_charged_found && m_answerable[m_charged]);
  u_last :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat |-> i_beat_last == (m_beats_r[m_charged] == m_len_r[m_charged]));
  u_skip :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pick_skip |-> m_answerable[i_pick_skip_entry]);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !m_valid_r[o_alloc_entry]);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> dut.beat_entry == m_charged);
  a_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_state);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_count);
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check_busy == m_busy[i_check_id]);
  a_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pick_valid |-> m_pickable[o_pick_entry]);
  a_pick_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (m_pickable != '0) |-> o_pick_valid);
  a_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   m_valid_r[i_query_entry] |-> o_query_id == m_id_r[i_query_entry]
                   && o_query_last == (m_beats_r[i_query_entry] == m_len_r[i_query_entry]));
`endif

endmodule
