// Corrected symbols per physical receive lane, and loss of flit alignment.
module kd_lane_err
  import kd_pkg::*;
  import kd_lane_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_clear,              // not aligned
    // flit starts and map
    input  logic                                        i_flit_start,
    input  logic       [FLIT_HIST_W-1:0]                i_flit_start_num,
    input  kd_width_e                                   i_flit_start_width,
    input  logic                                        i_map_epoch,
    input  kd_rx_sel_t                                  i_rx_sel,
    // decoder status
    input  logic                                        i_dec_valid,
    input  logic                                        i_dec_uncorrectable,
    input  kd_err_t    [   MAX_ERRS-1:0]                i_dec_errs,
    input  logic       [FLIT_HIST_W-1:0]                i_dec_flit_num,
    input  logic                                        i_crc_fail,
    // results
    output logic       [  PHY_LANES-1:0][SYM_CNT_W-1:0] o_lane_syms,
    output logic                                        o_align_lost
);

  localparam int unsigned HIST = 1 << FLIT_HIST_W;
  localparam int unsigned LOSS_W = $clog2(LOSS_FLITS + 1);

  // FLIT HISTORY
  logic [HIST-1:0] hist_x8_r;
  logic [HIST-1:0] hist_epoch_r;
  kd_rx_sel_t [1:0] bank_r;

  always_ff @(posedge i_clk) begin
    if (i_flit_start) begin
      hist_x8_r[i_flit_start_num]    <= (i_flit_start_width == WIDTH_X8);
      hist_epoch_r[i_flit_start_num] <= i_map_epoch;
    end
    bank_r[i_map_epoch] <= i_rx_sel;
  end

  // STAGE 1: LOOK UP THE FLIT
  logic s1_valid_r;
  logic s1_x8_r;
  logic s1_epoch_r;
  kd_err_t [MAX_ERRS-1:0] s1_errs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_dec_valid && !i_dec_uncorrectable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid) begin
      s1_x8_r    <= hist_x8_r[i_dec_flit_num];
      s1_epoch_r <= hist_epoch_r[i_dec_flit_num];
      s1_errs_r  <= i_dec_errs;
    end
  end

  // STAGE 2: SYMBOLS PER LOGICAL LANE
  logic s2_valid_r;
  logic s2_epoch_r;
  logic [DATA_LANES-1:0][SYM_CNT_W-1:0] log_count;
  logic [DATA_LANES-1:0][SYM_CNT_W-1:0] s2_count_r;

  // Byte b of a beat rides logical lane b/4 at x16 and (b/4) mod 8 at x8
  always_comb begin
    log_count = '0;
    for (int e = 0; e < MAX_ERRS; e++) begin
      for (int l = 0; l < DATA_LANES; l++) begin
        if (s1_errs_r[e].valid) begin
          if (s1_x8_r ? ({1'b0, s1_errs_r[e].pos[4:2]} == LOG_LANE_W'(l))
                      : (s1_errs_r[e].pos[5:2] == LOG_LANE_W'(l))) begin
            log_count[l] = log_count[l] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_count_r <= log_count;
      s2_epoch_r <= s1_epoch_r;
    end
  end

  // STAGE 3: THROUGH THE MAP OF THAT FLIT
  logic [PHY_LANES-1:0][SYM_CNT_W-1:0] phy_count;
  kd_rx_sel_t flit_sel;

  assign flit_sel = bank_r[s2_epoch_r];

  always_comb begin
    phy_count = '0;
    for (int p = 0; p < PHY_LANES; p++) begin
      for (int l = 0; l < DATA_LANES; l++) begin
        if (flit_sel[l] == PHY_LANE_W'(p)) phy_count[p] = phy_count[p] | s2_count_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lane_syms <= '0;
    end else begin
      o_lane_syms <= s2_valid_r ? phy_count : '0;
    end
  end

  // FLIT VERDICT
  // A failed CRC comes CRC_DELAY to CRC_DELAY_MAX cycles after the status, so every verdict
  // waits CRC_DELAY_MAX and a failure goes to the oldest clean flit not yet failed.
  logic [CRC_DELAY_MAX-1:0] wait_clean_r;
  logic [CRC_DELAY_MAX-1:0] wait_uncorr_r;
  logic verdict_valid;
  logic verdict_uncorr;
  logic verdict_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_clean_r  <= '0;
      wait_uncorr_r <= '0;
    end else begin
      wait_clean_r  <= {wait_clean_r[CRC_DELAY_MAX-2:0], 1'b0};
      wait_uncorr_r <= {wait_uncorr_r[CRC_DELAY_MAX-2:0], 1'b0};
      if (i_dec_valid) begin
        if (!i_dec_uncorrectable) begin
          wait_clean_r[0] <= 1'b1;
        end else begin
          wait_uncorr_r[0] <= 1'b1;
        end
      end
    end
  end

  // CRC FAILURES
  // A two-pass term can report after a later single-pass one, so a failure may be charged to the
  // wrong one of two close flits. Only the order within the run changes, never the count.
  logic [CRC_DELAY_MAX-1:0] wait_fail_r;
  logic [CRC_DELAY_MAX-1:0] fail_open;
  logic [CRC_DELAY_MAX-1:0] fail_take;

  always_comb begin
    fail_open = wait_clean_r & ~wait_fail_r;
    fail_open[CRC_DELAY-2:0] = '0;
    fail_take = '0;
    for (int k = 0; k < CRC_DELAY_MAX; k++) begin
      if (fail_open[k]) fail_take = CRC_DELAY_MAX'(1) << k;
    end
    if (!i_crc_fail) fail_take = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_fail_r <= '0;
    end else begin
      wait_fail_r <= {wait_fail_r[CRC_DELAY_MAX-2:0] | fail_take[CRC_DELAY_MAX-2:0], 1'b0};
    end
  end

  assign verdict_valid = wait_clean_r[CRC_DELAY_MAX-1] || wait_uncorr_r[CRC_DELAY_MAX-1];
  assign verdict_uncorr = wait_uncorr_r[CRC_DELAY_MAX-1];
  assign verdict_fail = verdict_uncorr || wait_fail_r[CRC_DELAY_MAX-1] || fail_take[CRC_DELAY_MAX-1];

  // ALIGNMENT LOSS
  // A misaligned flit is nearly always uncorrectable with FEC on, so a short run of those ends the
  // alignment. With FEC off only the CRC can tell, and a long error burst looks the same, so the
  // run of failed flits is made long enough for the replay timeout to recover such a burst first.
  localparam int unsigned FAIL_W = $clog2(LOSS_FAIL_FLITS + 1);

  logic [LOSS_W-1:0] uncorr_run_r;
  logic [FAIL_W-1:0] fail_run_r;
  logic uncorr_lost;
  logic fail_lost;

  assign uncorr_lost = verdict_valid && verdict_uncorr && (32'(uncorr_run_r) == LOSS_FLITS - 1);
  assign fail_lost   = verdict_valid && verdict_fail && (32'(fail_run_r) == LOSS_FAIL_FLITS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      uncorr_run_r <= '0;
      fail_run_r   <= '0;
      o_align_lost <= 1'b0;
    end else begin
      o_align_lost <= uncorr_lost || fail_lost;
      if (uncorr_lost || fail_lost) begin
        uncorr_run_r <= '0;
        fail_run_r   <= '0;
      end else if (verdict_valid) begin
        uncorr_run_r <= verdict_uncorr ? uncorr_run_r + 1'b1 : '0;
        fail_run_r   <= verdict_fail ? fail_run_r + 1'b1 : '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // a CRC result belongs to a flit that the decoder could correct
  a_crc_after_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_crc_fail |-> fail_open != '0);
  a_runs_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      32'(uncorr_run_r) <= 32'(fail_run_r) && 32'(uncorr_run_r) < LOSS_FLITS);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(o_lane_syms[0]) <= MAX_ERRS && 32'(o_lane_syms[PHY_LANES-1]) <= MAX_ERRS);
`endif

endmodule
