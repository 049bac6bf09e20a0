// Receive input registers, per-lane deskew delay lines and training-word lock.
module kd_deskew
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic          [PHY_LANES-1:0][LANE_W-1:0] i_phy_rx_data,
    output logic          [PHY_LANES-1:0][LANE_W-1:0] o_desk_data,
    input  logic                                      i_train_clear,   // restart lock and deskew
    input  logic                                      i_deskew_start,
    output logic                                      o_deskew_done,
    output kd_lane_mask_t                             o_lock,
    output kd_lane_mask_t                             o_lane_good,
    output logic                                      o_reversed
);

  localparam int unsigned LOCK_RUN = 8;  // consecutive training words to lock
  localparam int unsigned RUN_W = $clog2(LOCK_RUN + 1);
  localparam int unsigned VERIFY_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = MAX_SKEW + 3;
  localparam int unsigned TIMER_W = 5;
  localparam int unsigned POP_W = $clog2(PHY_LANES + 1);

  // INPUT REGISTERS
  logic [PHY_LANES-1:0][LANE_W-1:0] in_r;

  always_ff @(posedge i_clk) begin
    in_r <= i_phy_rx_data;
  end

  // DELAY LINES
  logic [PHY_LANES-1:0][MAX_SKEW-1:0][LANE_W-1:0] delay_r;
  logic [PHY_LANES-1:0][SKEW_W-1:0] skew_r;
  logic [PHY_LANES-1:0][LANE_W-1:0] desk_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PHY_LANES; p++) begin
      delay_r[p][0] <= in_r[p];
      for (int k = 1; k < MAX_SKEW; k++) delay_r[p][k] <= delay_r[p][k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PHY_LANES; p++) begin
      if (skew_r[p] == '0) desk_r[p] <= in_r[p];
      else desk_r[p] <= delay_r[p][skew_r[p]-1];
    end
  end

  assign o_desk_data = desk_r;

  // LOCK MONITORS
  kd_train_word_t [PHY_LANES-1:0] in_word;
  logic [PHY_LANES-1:0][RUN_W-1:0] run_r;
  logic [PHY_LANES-1:0][PHY_LANE_W-1:0] id_r;
  logic [PHY_LANES-1:0][7:0] count_r;
  kd_lane_mask_t lock_r;

  always_comb begin
    for (int p = 0; p < PHY_LANES; p++) in_word[p] = kd_train_word_t'(in_r[p]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_train_clear) begin
      run_r  <= '0;
      lock_r <= '0;
    end else begin
      for (int p = 0; p < PHY_LANES; p++) begin
        if (!lock_r[p]) begin
          if (!tw_is(in_r[p], TW_TRAIN)) begin
            run_r[p] <= '0;
          end else if (run_r[p] != '0 && in_word[p].lane == id_r[p]
                       && in_word[p].count == count_r[p]) begin
            run_r[p] <= run_r[p] + 1'b1;
            if (32'(run_r[p]) == LOCK_RUN - 1) lock_r[p] <= 1'b1;
          end else begin
            run_r[p] <= RUN_W'(1);
          end
        end
      end
    end
  end

  // Count of the next word; once locked it runs free, so later errors do not move it
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PHY_LANES; p++) begin
      if (!lock_r[p] && tw_is(in_r[p], TW_TRAIN)) begin
        count_r[p] <= in_word[p].count + 8'd1;
        id_r[p]    <= in_word[p].lane;
      end else begin
        count_r[p] <= count_r[p] + 8'd1;
      end
    end
  end

  assign o_lock = lock_r;

  // SKEW SEARCH
  // Every locked lane in turn is tried as the latest lane; the base that
  // brings the most lanes within MAX_SKEW wins, so one outlier lane cannot
  // push the others out of range.
  typedef enum logic [2:0] {
    DS_IDLE,
    DS_REF,
    DS_WALK,
    DS_SKEW,
    DS_SETTLE,
    DS_VERIFY,
    DS_DECIDE
  } kd_ds_state_e;

  kd_ds_state_e state_r;
  logic [PHY_LANE_W-1:0] ref_r;
  logic [PHY_LANE_W-1:0] walk_r;
  logic [PHY_LANES-1:0][7:0] diff_r;
  logic [7:0] base_r;
  logic base_valid_r;
  logic [PHY_LANE_W-1:0] base_lane_r;
  logic [7:0] best_base_r;
  logic [PHY_LANE_W-1:0] best_lane_r;
  logic [POP_W-1:0] best_count_r;
  logic [POP_W-1:0] base_count;
  logic [TIMER_W-1:0] timer_r;
  kd_lane_mask_t in_range;
  kd_lane_mask_t best_range_r;
  kd_lane_mask_t verify_ok_r;
  logic [PHY_LANE_W-1:0] first_lock;

  always_comb begin
    first_lock = '0;
    for (int p = PHY_LANES - 1; p >= 0; p--) begin
      if (lock_r[p]) first_lock = PHY_LANE_W'(p);
    end
  end

  logic [7:0] walk_diff;
  logic walk_lock;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PHY_LANES; p++) diff_r[p] <= count_r[p] - count_r[ref_r];
  end

  always_comb begin
    walk_diff = '0;
    walk_lock = 1'b0;
    for (int p = 0; p < PHY_LANES; p++) begin
      if (walk_r == PHY_LANE_W'(p)) begin
        walk_diff = diff_r[p];
        walk_lock = lock_r[p];
      end
    end
  end

  always_comb begin
    base_count = '0;
    for (int p = 0; p < PHY_LANES; p++) begin
      in_range[p] = lock_r[p] && ((diff_r[p] - base_r) <= 8'(MAX_SKEW));
      base_count  = base_count + POP_W'(in_range[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_train_clear) begin
      state_r      <= DS_IDLE;
      ref_r        <= '0;
      walk_r       <= '0;
      base_valid_r <= 1'b0;
      best_count_r <= '0;
      timer_r      <= '0;
    end else begin
      unique case (state_r)
        DS_IDLE: begin
          if (i_deskew_start) begin
            ref_r        <= first_lock;
            walk_r       <= '0;
            best_count_r <= '0;
            best_base_r  <= '0;
            best_lane_r  <= '0;
            best_range_r <= '0;
            base_valid_r <= 1'b0;
            state_r      <= DS_REF;
          end
        end
        DS_REF: begin
          // diff_r follows ref_r one cycle later
          state_r <= DS_WALK;
        end
        DS_WALK: begin
          base_r       <= walk_diff;
          base_lane_r  <= walk_r;
          base_valid_r <= walk_lock;
          if (base_valid_r && base_count > best_count_r) begin
            best_count_r <= base_count;
            best_base_r  <= base_r;
            best_lane_r  <= base_lane_r;
            best_range_r <= in_range;
          end
          if (32'(walk_r) == PHY_LANES) state_r <= DS_SKEW;
          else walk_r <= walk_r + 1'b1;
        end
        DS_SKEW: begin
          timer_r <= '0;
          state_r <= DS_SETTLE;
        end
        DS_SETTLE: begin
          timer_r <= timer_r + 1'b1;
          if (32'(timer_r) == SETTLE_CYCLES - 1) begin
            timer_r <= '0;
            state_r <= DS_VERIFY;
          end
        end
        DS_VERIFY: begin
          timer_r <= timer_r + 1'b1;
          if (32'(timer_r) == VERIFY_CYCLES - 1) state_r <= DS_DECIDE;
        end
        DS_DECIDE: state_r <= DS_IDLE;
        default:   state_r <= DS_IDLE;
      endcase
    end
  end

  // Skew per lane from the best base
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_train_clear) begin
      skew_r <= '0;
    end else if (state_r == DS_SKEW) begin
      for (int p = 0; p < PHY_LANES; p++) begin
        if (best_range_r[p]) skew_r[p] <= SKEW_W'(diff_r[p] - best_base_r);
        else skew_r[p] <= '0;
      end
    end
  end

  // ALIGNMENT CHECK
  kd_train_word_t [PHY_LANES-1:0] desk_word;

  always_comb begin
    for (int p = 0; p < PHY_LANES; p++) desk_word[p] = kd_train_word_t'(desk_r[p]);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DS_SETTLE) begin
      verify_ok_r <= best_range_r;
    end else if (state_r == DS_VERIFY) begin
      for (int p = 0; p < PHY_LANES; p++) begin
        if (!tw_is(desk_r[p], TW_TRAIN) || desk_word[p].count != desk_word[best_lane_r].count) begin
          verify_ok_r[p] <= 1'b0;
        end
      end
    end
  end

  // ORIENTATION AND RESULT
  kd_lane_mask_t id_normal;
  kd_lane_mask_t id_reversed;
  logic [POP_W-1:0] normal_count;
  logic [POP_W-1:0] reversed_count;
  logic reversed_r;
  kd_lane_mask_t good_r;
  logic done_r;

  always_comb begin
    normal_count   = '0;
    reversed_count = '0;
    for (int p = 0; p < PHY_LANES; p++) begin
      id_normal[p]   = verify_ok_r[p] && (32'(id_r[p]) == p);
      id_reversed[p] = verify_ok_r[p] && (32'(id_r[p]) == PHY_LANES - 1 - p);
      normal_count   = normal_count + POP_W'(id_normal[p]);
      reversed_count = reversed_count + POP_W'(id_reversed[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_train_clear) begin
      reversed_r <= 1'b0;
      good_r     <= '0;
      done_r     <= 1'b0;
    end else begin
      done_r <= (state_r == DS_DECIDE);
      if (state_r == DS_DECIDE) begin
        reversed_r <= (reversed_count > normal_count);
        good_r     <= (reversed_count > normal_count) ? id_reversed : id_normal;
      end
    end
  end

  assign o_deskew_done = done_r;
  assign o_lane_good   = good_r;
  assign o_reversed    = reversed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_skew_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skew_r[0] <= SKEW_W'(MAX_SKEW) && skew_r[PHY_LANES-1] <= SKEW_W'(MAX_SKEW));
  a_good_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lane_good & ~lock_r) == '0);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deskew_start |-> state_r == DS_IDLE);
`endif

endmodule
