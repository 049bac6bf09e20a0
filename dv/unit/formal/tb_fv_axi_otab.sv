// Random allocations, last W beats and responses into the kd_axi_otab proof harness.
module tb_fv_axi_otab;

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ID_W = 1;
  localparam int unsigned LEN_W = 2;
  localparam int unsigned TAB_W = $clog2(ENTRIES);
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned EPOCHS = 300;
  localparam int unsigned EPOCH_CYCLES = 300;
  localparam int unsigned WATCHDOG = 2 * EPOCHS * (EPOCH_CYCLES + 10) + 100;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic [1:0] alloc;
  logic [1:0][ID_W-1:0] alloc_id;
  logic [1:0][LEN_W-1:0] alloc_len;
  logic [1:0] wdone;
  logic [1:0][TAB_W-1:0] wdone_entry;
  logic [1:0] beat;
  logic [1:0] beat_by_entry;
  logic [1:0][ID_W-1:0] beat_id;
  logic [1:0][TAB_W-1:0] beat_entry;
  logic [1:0] beat_last;
  logic [1:0] pick_skip;
  logic [1:0][TAB_W-1:0] pick_skip_entry;
  logic [1:0][TAB_W-1:0] query_entry;
  logic [1:0][ID_W-1:0] check_id;
  logic [1:0][TAB_W-1:0] alloc_entry;
  logic [1:0] full;
  logic [1:0] empty;
  logic [1:0][CNT_W-1:0] count;
  logic [1:0] pick_valid;
  logic [1:0][TAB_W-1:0] pick_entry;
  logic [1:0][ID_W-1:0] query_id;
  logic [1:0] query_last;
  logic [1:0] check_busy;

  // Read table (index 0) and write table (index 1), driven alike
  for (genvar t = 0; t < 2; t++) begin : g_table
    kd_fv_axi_otab #(
        .NEED_WDONE(t == 1),
        .ENTRIES   (ENTRIES),
        .ID_W      (ID_W),
        .LEN_W     (LEN_W)
    ) harness (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_alloc          (alloc[t]),
        .i_alloc_id       (alloc_id[t]),
        .i_alloc_len      (alloc_len[t]),
        .i_wdone          (wdone[t]),
        .i_wdone_entry    (wdone_entry[t]),
        .i_beat           (beat[t]),
        .i_beat_by_entry  (beat_by_entry[t]),
        .i_beat_id        (beat_id[t]),
        .i_beat_entry     (beat_entry[t]),
        .i_beat_last      (beat_last[t]),
        .i_pick_skip      (pick_skip[t]),
        .i_pick_skip_entry(pick_skip_entry[t]),
        .i_query_entry    (query_entry[t]),
        .i_check_id       (check_id[t]),
        .o_alloc_entry    (alloc_entry[t]),
        .o_full           (full[t]),
        .o_empty          (empty[t]),
        .o_count          (count[t]),
        .o_pick_valid     (pick_valid[t]),
        .o_pick_entry     (pick_entry[t]),
        .o_query_id       (query_id[t]),
        .o_query_last     (query_last[t]),
        .o_check_busy     (check_busy[t])
    );
  end

  always #1 i_clk = ~i_clk;

  int unsigned cycles = 0;
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
  end

  // CORNERS REACHED
  int unsigned full_two_ids[2];
  int unsigned pop_alloc_same_id[2];
  int unsigned pop_by_id_full[2];
  int unsigned by_entry_beats[2];
  int unsigned skip_successor[2];

  for (genvar t = 0; t < 2; t++) begin : g_count
    always @(posedge i_clk) begin
      if (i_rst_n) begin
        if (full[t] && g_table[t].harness.m_busy == '1
            && g_table[t].harness.m_head != g_table[t].harness.m_valid_r)
          full_two_ids[t]++;
        if (alloc[t] && g_table[t].harness.m_pop && !beat_by_entry[t]
            && beat_id[t] == alloc_id[t] && count[t] == CNT_W'(1))
          pop_alloc_same_id[t]++;
        if (g_table[t].harness.m_pop && !beat_by_entry[t] && full[t]) pop_by_id_full[t]++;
        if (beat[t] && beat_by_entry[t]) by_entry_beats[t]++;
        if (pick_skip[t] && pick_valid[t]
            && g_table[t].harness.m_id_r[pick_entry[t]] == g_table[t].harness.m_id_r[pick_skip_entry[t]])
          skip_successor[t]++;
      end
    end
  end

  int seed = 1;

  // One cycle of legal stimulus for table t, read from the model at the falling edge
  task automatic drive(int t, int unsigned busy_pct);
    automatic logic [ENTRIES-1:0] answerable;
    automatic logic [ENTRIES-1:0] w_next;
    automatic logic [ENTRIES-1:0] valid;
    automatic int picks[$];
    if (t == 0) begin
      answerable = g_table[0].harness.m_answerable;
      w_next = g_table[0].harness.m_w_next;
      valid = g_table[0].harness.m_valid_r;
    end else begin
      answerable = g_table[1].harness.m_answerable;
      w_next = g_table[1].harness.m_w_next;
      valid = g_table[1].harness.m_valid_r;
    end

    alloc[t] = !full[t] && ($urandom_range(0, 99) < busy_pct);
    alloc_id[t] = ID_W'($urandom);
    alloc_len[t] = (t == 0 && $urandom_range(0, 3) == 0) ? LEN_W'($urandom) : '0;

    wdone[t] = 1'b0;
    wdone_entry[t] = TAB_W'($urandom);
    for (int e = 0; e < ENTRIES; e++) begin
      if (w_next[e] && $urandom_range(0, 2) != 0) begin
        wdone[t] = 1'b1;
        wdone_entry[t] = TAB_W'(e);
      end
    end

    // a response to one answerable entry, named by ID or by entry
    beat[t] = 1'b0;
    beat_by_entry[t] = 1'b0;
    beat_id[t] = ID_W'($urandom);
    beat_entry[t] = TAB_W'($urandom);
    beat_last[t] = 1'b0;
    for (int e = 0; e < ENTRIES; e++) if (answerable[e]) picks.push_back(e);
    if (picks.size() != 0 && $urandom_range(0, 99) < 60) begin
      automatic int e = picks[$urandom_range(0, picks.size()-1)];
      beat[t] = 1'b1;
      beat_by_entry[t] = ($urandom_range(0, 3) == 0);
      beat_entry[t] = TAB_W'(e);
      if (t == 0) begin
        beat_id[t]   = beat_by_entry[t] ? ID_W'($urandom) : g_table[0].harness.m_id_r[e];
        beat_last[t] = (g_table[0].harness.m_beats_r[e] == g_table[0].harness.m_len_r[e]);
      end else begin
        beat_id[t]   = beat_by_entry[t] ? ID_W'($urandom) : g_table[1].harness.m_id_r[e];
        beat_last[t] = (g_table[1].harness.m_beats_r[e] == g_table[1].harness.m_len_r[e]);
      end
    end

    // the generator skips the entry it answers, or an answerable entry it holds
    pick_skip[t] = 1'b0;
    pick_skip_entry[t] = TAB_W'($urandom);
    if (beat[t] && beat_by_entry[t]) begin
      pick_skip[t] = 1'b1;
      pick_skip_entry[t] = beat_entry[t];
    end else if (picks.size() != 0 && $urandom_range(0, 99) < 30) begin
      pick_skip[t] = 1'b1;
      pick_skip_entry[t] = TAB_W'(picks[$urandom_range(0, picks.size()-1)]);
    end

    query_entry[t] = TAB_W'($urandom);
    check_id[t] = ID_W'($urandom);
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    i_rst_n = 1'b0;
    alloc = '0;
    wdone = '0;
    beat = '0;
    pick_skip = '0;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      automatic int unsigned busy_pct = $urandom_range(20, 90);
      @(negedge i_clk);
      i_rst_n = 1'b0;
      alloc = '0;
      wdone = '0;
      beat = '0;
      pick_skip = '0;
      @(negedge i_clk);
      i_rst_n = 1'b1;
      for (int cycle = 0; cycle < EPOCH_CYCLES; cycle++) begin
        @(negedge i_clk);
        drive(0, busy_pct);
        drive(1, busy_pct);
      end
    end
    @(negedge i_clk);
    for (int t = 0; t < 2; t++) begin
      $display(
          "RESULT formal_axi_otab table %0d full_two_ids=%0d pop_alloc_same_id=%0d pop_by_id_full=%0d by_entry=%0d skip_successor=%0d",
          t, full_two_ids[t], pop_alloc_same_id[t], pop_by_id_full[t], by_entry_beats[t],
          skip_successor[t]);
      if (full_two_ids[t] == 0 || pop_alloc_same_id[t] == 0 || pop_by_id_full[t] == 0 ||
          by_entry_beats[t] == 0 || skip_successor[t] == 0)
        $fatal(1, "TEST FAILED: table %0d missed a corner", t);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
