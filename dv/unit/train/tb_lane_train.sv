// Two lane layers with their training controllers, back to back through a lane model.
module tb_lane_train;

  import kd_pkg::*;
  import kd_lane_pkg::*;

  localparam int unsigned MAX_DLY = 40;  // lane delay, set by +PHY_DLY (default 8)
  localparam int unsigned SB_DLY = 12;
  localparam int unsigned MAX_SLIP = 3;  // cycles added to every lane of a direction
  localparam int unsigned PIPE = MAX_DLY + MAX_SKEW + MAX_SLIP + 1;
  localparam int unsigned WATCHDOG = 400_000;
  localparam logic [7:0] CTRL_MARK = 8'hC7;
  localparam int unsigned SB_QUIET = 2048;  // kd_train default
  // peer reset to link-down: the silence limit after the last message has crossed
  localparam int unsigned PEER_LIMIT = SB_QUIET + SB_DLY + 8;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // TEST CONTROL
  string test_name;
  int seed;
  int phy_dly;
  int errors = 0;
  logic [1:0] rst_n;
  logic [1:0] link_en;
  logic [1:0] retrain_cmd;
  kd_mode_t [1:0] mode_req;
  logic [1:0] mode_req_wr;
  logic [1:0][15:0] repair_thresh;
  logic [1:0] reverse;  // direction d arrives reversed
  logic [1:0][PHY_LANES-1:0] stuck;
  logic [1:0][PHY_LANES-1:0][2:0] skew;
  int slip[2];  // extra delay of all lanes of direction d, which moves the flit boundary
  logic [1:0] status_model;  // statuses and CRC results of every received flit
  logic ignore_data;  // received flits are not compared while set

  // SIDE SIGNALS
  logic [1:0][PHY_LANES-1:0][LANE_W-1:0] phy_tx;
  logic [1:0][PHY_LANES-1:0][LANE_W-1:0] phy_rx;
  logic [1:0] sb_tx_valid;
  logic [1:0][7:0] sb_tx_data;
  logic [1:0] sb_rx_valid;
  logic [1:0][7:0] sb_rx_data;
  logic [1:0] tx_en, rx_en, init, abort, link_down, link_up, sw_busy;
  kd_mode_t [1:0] mode, sw_mode, rx_mode;
  logic [1:0] sw_req, sw_done;
  kd_link_state_e [1:0] link_state;
  logic [1:0] rx_valid;
  kd_beat_t [1:0] rx_beat;
  logic [1:0][BEAT_IDX_W-1:0] rx_idx;
  logic [1:0][7:0] rx_flit_num;
  logic [1:0] rx_sw_valid;
  kd_mode_t [1:0] rx_sw_mode;
  logic [1:0][7:0] rx_sw_flit_num;
  logic [1:0] dec_valid;
  logic [1:0] dec_uncorr;
  logic [1:0] sb_cut;  // direction d sideband lost
  int sb_error_rate;  // one byte in this many gets a bit flipped, 0 for none
  logic [1:0][7:0] sb_flip;
  int sb_flips = 0;
  kd_err_t [1:0][MAX_ERRS-1:0] dec_errs;
  logic [1:0][7:0] dec_flit_num;
  kd_fec_e [1:0] rx_fec;
  logic [1:0][1:0] spare_valid;
  logic [1:0] evt_sw_done, evt_repair, evt_link_up, evt_link_down, evt_retrain;
  int flits_checked[2];
  logic [1:0] tx_flit_start;
  longint cycle = 0;
  longint pin_time[2][int];  // flit number to the cycle its first word is at the transmit pins
  int worst_latency = -1;  // receive pins to raw beat 0, x16
  int worst_latency_x8 = -1;  // first half at the receive pins to raw beat 0, x8
  int max_skew[2];
  kd_mode_t [1:0] tx_mode;
  int sw_done_count[2];
  int drain_count[2];  // link-downs and failed bring-ups
  int expect_drains[2];
  int down_event_count[2];
  logic [1:0] own_wait;  // own SWITCH request waits for its acknowledge
  longint param_at[2];
  int busy_rise_count[2];
  int repair_count[2];

  // LANE MODEL
  // Direction d carries side d's transmitter to side 1-d's receiver.
  logic [1:0][PHY_LANES-1:0][PIPE-1:0][LANE_W-1:0] pipe;

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < PHY_LANES; p++) pipe[d][p] <= {pipe[d][p][PIPE-2:0], phy_tx[d][p]};
    end
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < PHY_LANES; p++) begin
        automatic int q = reverse[d] ? PHY_LANES - 1 - p : p;
        phy_rx[1-d][q] = stuck[d][p] ? 32'hDEAD_BEEF : pipe[d][p][phy_dly-1+skew[d][p]+slip[d]];
      end
    end
  end

  logic [1:0][SB_DLY-1:0] sb_valid_pipe;
  logic [1:0][SB_DLY-1:0][7:0] sb_data_pipe;

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      sb_valid_pipe[d] <= {sb_valid_pipe[d][SB_DLY-2:0], sb_tx_valid[d]};
      sb_data_pipe[d]  <= {sb_data_pipe[d][SB_DLY-2:0], sb_tx_data[d]};
    end
  end

  // Random bit flips, and the first byte of every fifth message of a direction.
  // The draws come from a generator stepped every cycle, so they do not repeat
  // with the retry period of the messages.
  int sb_msgs[2];
  logic [1:0] sb_hit;
  logic [1:0][31:0] sb_rand;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      sb_hit[d] = sb_error_rate != 0 && sb_valid_pipe[d][SB_DLY-2] && !sb_valid_pipe[d][SB_DLY-1]
          && (sb_msgs[d] % 5 == 2);
    end
  end

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      automatic logic [31:0] x = sb_rand[d];
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      sb_rand[d] <= x;
      sb_flip[d] <= '0;
      if (sb_valid_pipe[d][SB_DLY-2] && !sb_valid_pipe[d][SB_DLY-1]) sb_msgs[d]++;
      if (sb_hit[d] || (sb_error_rate != 0 && sb_valid_pipe[d][SB_DLY-2]
                        && (x % 32'(sb_error_rate)) == 0)) begin
        sb_flip[d] <= 8'(1 << x[10:8]);
        sb_flips++;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      sb_rx_valid[1-d] = sb_valid_pipe[d][SB_DLY-1] && !sb_cut[d];
      sb_rx_data[1-d]  = sb_data_pipe[d][SB_DLY-1] ^ sb_flip[d];
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // FLIT CONTENT
  bit end_lookalike;  // beat 0 of every flit holds a data word that reads as an end word

  function automatic logic [31:0] flit_word(int side, int num, int beat, int word);
    if (beat == 0 && word == 0) return 32'(num);
    if (beat == 0 && word == 1) return 32'h0;  // switch marker slot
    if (end_lookalike && beat == 0 && word == ((num % 2 == 0) ? 5 : 12))
      return tw_make(TW_END, PHY_LANE_W'(num), 8'(num));
    return (32'(num) * 32'h9E37_79B1) ^ 32'(beat << 24) ^ 32'(word << 16) ^ 32'(side << 30)
        ^ 32'h0000_5A5A;
  endfunction

  for (genvar s = 0; s < 2; s++) begin : g_side
    kd_tx_map_t tx_map;
    kd_txc_e txc;
    logic train_clear, deskew_start, deskew_done, reversed_meas, align_en, aligned, align_lost;
    kd_lane_mask_t lock, lane_good, lane_bad;
    kd_mode_t rx_mode_init;
    kd_rx_sel_t rx_sel_set, rx_sel;
    logic rx_sel_load, rx_sel_flit, sel_applied, mirror_match;
    logic [PHY_LANE_W-1:0] mirror_a, mirror_b;
    logic [PHY_LANES-1:0][SYM_CNT_W-1:0] lane_syms;
    logic reversed;
    logic [1:0][LOG_LANE_W-1:0] spare_lane;
    logic src_valid;
    kd_beat_t src_beat;
    logic [BEAT_IDX_W-1:0] src_idx;
    kd_width_e src_width;

    // BEAT SOURCE AND SWITCH COUNTDOWN (stands for the link layer)
    kd_mode_t src_mode;
    int src_num;
    logic [BEAT_IDX_W-1:0] idx;
    logic half;
    logic running;
    logic sw_pending;
    kd_mode_t sw_target;
    int sw_wait;
    int sw_ctrl;  // control flits left to send
    int sw_slots;  // slots until the switch

    always @(posedge clk) begin
      sw_done[s] <= 1'b0;
      if (!rst_n[s]) begin
        running    <= 1'b0;
        src_num    <= 0;
        idx        <= '0;
        half       <= 1'b0;
        sw_pending <= 1'b0;
        sw_ctrl    <= 0;
        sw_slots   <= 0;
        src_mode   <= '0;
      end else begin
        if (sw_req[s]) begin
          sw_pending <= 1'b1;
          sw_target  <= sw_mode[s];
          sw_wait    <= 2;
        end
        if (!tx_en[s]) begin
          running  <= 1'b0;
          idx      <= '0;
          half     <= 1'b0;
          sw_ctrl  <= 0;
          sw_slots <= 0;
          if (!running) src_mode <= mode[s];
        end else if (!running) begin
          src_mode <= mode[s];
          running  <= 1'b1;
        end else begin
          if (src_mode.width == WIDTH_X16 || half) begin
            idx <= idx + 1'b1;
            if (idx == 2'd3) begin
              src_num <= src_num + 1;
              // countdown per flit slot
              if (sw_slots > 0) begin
                if (sw_slots == 1) begin
                  src_mode   <= sw_target;
                  sw_done[s] <= 1'b1;
                  sw_pending <= 1'b0;
                end
                sw_slots <= sw_slots - 1;
                if (sw_ctrl > 0) sw_ctrl <= sw_ctrl - 1;
              end else if (sw_pending && !sw_req[s]) begin
                if (sw_wait > 0) sw_wait <= sw_wait - 1;
                else begin
                  sw_ctrl  <= CTRL_FLITS;
                  sw_slots <= SWITCH_SLOTS;
                end
              end
            end
          end
          half <= (src_mode.width == WIDTH_X8) ? !half : 1'b0;
        end
      end
    end

    assign tx_mode[s] = src_mode;

    // The first word of a flit is at the pins two cycles after the beat
    logic [1:0] start_pipe;
    logic [1:0] en_pipe;
    always @(posedge clk) begin
      start_pipe <= {start_pipe[0], src_valid && src_idx == '0};
      if (src_valid && src_idx == '0) pin_time[s][src_num] = cycle + 2;
      en_pipe <= {en_pipe[0], tx_en[s]};
      // a flit cut by the end of transmission never reaches the pins
      if (rst_n[s] && en_pipe == 2'b11 && tx_en[s] && tx_flit_start[s] !== start_pipe[1]) begin
        $display("%0t side %0d: flit start trace %b, %b expected", $time, s, tx_flit_start[s],
                 start_pipe[1]);
        errors++;
      end
    end

    always_comb begin
      src_valid = tx_en[s] && running && (src_mode.width == WIDTH_X16 || !half);
      src_idx   = idx;
      src_width = src_mode.width;
      for (int w = 0; w < BEAT_WORDS; w++) src_beat[32*w+:32] = flit_word(s, src_num, int'(idx), w);
      if (idx == 0 && sw_ctrl > 0) begin
        src_beat[32+:32] = {CTRL_MARK, 5'd0, sw_target, 8'(sw_slots), 8'h00};
      end
    end

    // RECEIVE CHECK AND SWITCH DETECT (stands for the decoder and link receiver)
    int exp_num;
    logic synced;
    logic [7:0] last_flit_num;
    logic [PIPE+8:0] peer_on;  // peer transmitter enabled, delayed by the channel

    // Beats that left the peer after its transmitter stopped are not flits
    always @(posedge clk) peer_on <= {peer_on[PIPE+7:0], tx_en[1-s]};

    always @(posedge clk) begin
      rx_sw_valid[s] <= 1'b0;
      if (!rst_n[s] || !aligned || !peer_on[phy_dly+2]) begin
        synced <= 1'b0;
      end else if (rx_valid[s] && (synced || rx_idx[s] == 0)) begin
        automatic int num;
        if (rx_idx[s] == 0) begin
          num = int'(rx_beat[s][31:0]);
          if (synced && num != exp_num && !ignore_data) begin
            $display("%0t side %0d: flit %0d received, %0d expected", $time, s, num, exp_num);
            errors++;
          end
          exp_num <= num;
          synced  <= 1'b1;
          if (pin_time[1-s].exists(num)) begin
            automatic
            int
            latency = int'(cycle - (pin_time[1-s][num] + phy_dly + max_skew[1-s] + slip[1-s]));
            if (rx_mode[s].width == WIDTH_X16 && latency > worst_latency) worst_latency = latency;
            if (rx_mode[s].width == WIDTH_X8 && latency > worst_latency_x8)
              worst_latency_x8 = latency;
          end
          last_flit_num <= rx_flit_num[s];
          // a misaligned flit fails its CRC, so the slip tests take no switch from one
          if (rx_beat[s][63:56] == CTRL_MARK && !ignore_data) begin
            rx_sw_valid[s]    <= 1'b1;
            rx_sw_mode[s]     <= kd_mode_t'(rx_beat[s][50:48]);
            rx_sw_flit_num[s] <= rx_flit_num[s] + rx_beat[s][47:40];
          end
        end else begin
          num = exp_num;
        end
        for (int w = 0; w < BEAT_WORDS; w++) begin
          if (!(rx_idx[s] == 0 && w < 2) && !ignore_data && rx_beat[s][32*w+:32] != flit_word(
                  1 - s, num, int'(rx_idx[s]), w
              )) begin
            if (errors < 20) begin
              $display("%0t side %0d: flit %0d beat %0d word %0d is %h", $time, s, num, rx_idx[s],
                       w, rx_beat[s][32*w+:32]);
            end
            errors++;
          end
        end
        if (rx_idx[s] == 2'd3) begin
          exp_num <= num + 1;
          flits_checked[s]++;
        end
      end
    end

    // DECODER AND CRC STAND-IN
    // One status per received flit after its last beat. A flit that differs from
    // what the peer sent is uncorrectable with FEC on, and with FEC off its CRC
    // fails CRC_DELAY cycles after the status.
    logic model_valid;
    logic model_uncorr;
    logic model_crc_bad;
    logic [7:0] model_num;
    logic flit_bad;
    int model_flit;
    logic [CRC_DELAY-1:0] crc_pipe;
    logic st_valid;
    logic st_uncorr;
    kd_err_t [MAX_ERRS-1:0] st_errs;
    logic [7:0] st_num;

    always @(posedge clk) begin
      automatic logic bad;
      model_valid <= 1'b0;
      crc_pipe    <= {crc_pipe[CRC_DELAY-2:0], model_valid && model_crc_bad && !dec_valid[s]};
      if (!rst_n[s] || !aligned) begin
        flit_bad <= 1'b0;
        crc_pipe <= '0;
      end else if (rx_valid[s]) begin
        bad = (rx_idx[s] == 0) ? 1'b0 : flit_bad;
        if (rx_idx[s] == 0) model_flit = int'(rx_beat[s][31:0]);
        for (int w = 0; w < BEAT_WORDS; w++) begin
          if (!(rx_idx[s] == 0 && w < 2) && rx_beat[s][32*w+:32] != flit_word(
                  1 - s, model_flit, int'(rx_idx[s]), w
              )) begin
            bad = 1'b1;
          end
        end
        flit_bad <= bad;
        if (rx_idx[s] == 2'd3 && status_model[s]) begin
          model_valid   <= 1'b1;
          model_uncorr  <= bad && rx_fec[s] != FEC_OFF;
          model_crc_bad <= bad && rx_fec[s] == FEC_OFF;
          model_num     <= rx_flit_num[s];
        end
      end
    end

    // an injected status takes the place of the stand-in
    assign st_valid  = dec_valid[s] || model_valid;
    assign st_uncorr = dec_valid[s] ? dec_uncorr[s] : model_uncorr;
    assign st_errs   = dec_valid[s] ? dec_errs[s] : '0;
    assign st_num    = dec_valid[s] ? dec_flit_num[s] : model_num;

    kd_lane u_lane (
        .i_clk              (clk),
        .i_rst_n            (rst_n[s]),
        .i_tx_valid         (src_valid),
        .i_tx_beat          (src_beat),
        .i_tx_idx           (src_idx),
        .i_tx_width         (src_width),
        .o_phy_tx_data      (phy_tx[s]),
        .o_tx_flit_start    (tx_flit_start[s]),
        .i_phy_rx_data      (phy_rx[s]),
        .o_rx_valid         (rx_valid[s]),
        .o_rx_beat          (rx_beat[s]),
        .o_rx_idx           (rx_idx[s]),
        .o_rx_fec           (rx_fec[s]),
        .o_rx_width         (),
        .o_rx_tap_ahead     (),
        .o_rx_flit_num      (rx_flit_num[s]),
        .i_rx_sw_valid      (rx_sw_valid[s]),
        .i_rx_sw_mode       (rx_sw_mode[s]),
        .i_rx_sw_flit_num   (rx_sw_flit_num[s]),
        .i_dec_valid        (st_valid),
        .i_dec_uncorrectable(st_uncorr),
        .i_dec_errs         (st_errs),
        .i_dec_flit_num     (st_num[FLIT_HIST_W-1:0]),
        .i_crc_fail         (crc_pipe[CRC_DELAY-1]),
        .o_lane_syms        (lane_syms),
        .i_txc              (txc),
        .i_tx_map           (tx_map),
        .i_train_clear      (train_clear),
        .i_deskew_start     (deskew_start),
        .o_deskew_done      (deskew_done),
        .o_lock             (lock),
        .o_lane_good        (lane_good),
        .o_reversed         (reversed_meas),
        .i_align_en         (align_en),
        .i_rx_mode_init     (rx_mode_init),
        .i_rx_sel           (rx_sel_set),
        .i_rx_sel_load      (rx_sel_load),
        .i_rx_sel_flit      (rx_sel_flit),
        .o_sel_applied      (sel_applied),
        .o_rx_sel           (rx_sel),
        .i_mirror_a         (mirror_a),
        .i_mirror_b         (mirror_b),
        .o_mirror_match     (mirror_match),
        .o_aligned          (aligned),
        .o_align_lost       (align_lost),
        .o_rx_mode          (rx_mode[s])
    );

    kd_train u_train (
        .i_clk           (clk),
        .i_rst_n         (rst_n[s]),
        .i_leader        (1'(s == 0)),
        .o_sb_tx_valid   (sb_tx_valid[s]),
        .o_sb_tx_data    (sb_tx_data[s]),
        .i_sb_rx_valid   (sb_rx_valid[s]),
        .i_sb_rx_data    (sb_rx_data[s]),
        .i_link_en       (link_en[s]),
        .i_retrain_cmd   (retrain_cmd[s]),
        .i_mode_req      (mode_req[s]),
        .i_mode_req_wr   (mode_req_wr[s]),
        .i_repair_thresh (repair_thresh[s]),
        .i_drain_busy    (1'b0),
        .o_tx_en         (tx_en[s]),
        .o_rx_en         (rx_en[s]),
        .o_init          (init[s]),
        .o_abort         (abort[s]),
        .o_link_down     (link_down[s]),
        .o_mode          (mode[s]),
        .o_sw_req        (sw_req[s]),
        .o_sw_mode       (sw_mode[s]),
        .i_sw_done       (sw_done[s]),
        .i_retrain_req   (1'b0),
        .o_txc           (txc),
        .o_tx_map        (tx_map),
        .o_train_clear   (train_clear),
        .o_deskew_start  (deskew_start),
        .i_deskew_done   (deskew_done),
        .i_lock          (lock),
        .i_lane_good     (lane_good),
        .i_reversed      (reversed_meas),
        .o_align_en      (align_en),
        .o_rx_mode_init  (rx_mode_init),
        .o_rx_sel        (rx_sel_set),
        .o_rx_sel_load   (rx_sel_load),
        .o_rx_sel_flit   (rx_sel_flit),
        .i_sel_applied   (sel_applied),
        .i_rx_sel        (rx_sel),
        .o_mirror_a      (mirror_a),
        .o_mirror_b      (mirror_b),
        .i_mirror_match  (mirror_match),
        .i_aligned       (aligned),
        .i_align_lost    (align_lost),
        .i_rx_mode       (rx_mode[s]),
        .i_lane_syms     (lane_syms),
        .o_link_state    (link_state[s]),
        .o_link_up       (link_up[s]),
        .o_sw_busy       (sw_busy[s]),
        .o_mode_agreed_wr(),
        .o_mode_agreed   (),
        .o_lane_bad      (lane_bad),
        .o_reversed      (reversed),
        .o_spare_valid   (spare_valid[s]),
        .o_spare_lane    (spare_lane),
        .o_evt_link_up   (evt_link_up[s]),
        .o_evt_link_down (evt_link_down[s]),
        .o_evt_retrain   (evt_retrain[s]),
        .o_evt_sw_done   (evt_sw_done[s]),
        .o_evt_repair    (evt_repair[s])
    );

    kd_link_state_e last_state;

    always @(posedge clk) begin
      last_state <= link_state[s];
      if (rst_n[s] && link_state[s] == LS_DRAIN && last_state != LS_DRAIN) drain_count[s]++;
      if (rst_n[s] && evt_sw_done[s]) sw_done_count[s]++;
      if (rst_n[s] && evt_repair[s]) repair_count[s]++;
      if (rst_n[s] && evt_link_down[s]) down_event_count[s]++;
      if (rst_n[s] && link_state[s] == LS_PARAM && last_state != LS_PARAM) param_at[s] = cycle;
    end

    // LINK-DOWN EVENT
    // Every entry into the drain state from the align, up, switch, repair or retrain state raises
    // the link-down event in its first cycle, and no other entry does.
    always @(posedge clk) begin
      if (rst_n[s] && link_state[s] == LS_DRAIN && last_state != LS_DRAIN
          && evt_link_down[s] !== 1'(last_state inside {LS_ALIGN, LS_UP, LS_SWITCH, LS_REPAIR,
                                                       LS_RETRAIN})) begin
        $display("%0t side %0d: link-down event %b on leaving state %0d", $time, s,
                 evt_link_down[s], last_state);
        errors++;
      end
      if (rst_n[s] && evt_link_down[s] && !(link_state[s] == LS_DRAIN && last_state != LS_DRAIN))
      begin
        $display("%0t side %0d: link-down event outside the first drain cycle", $time, s);
        errors++;
      end
    end

    // SWITCH BUSY
    // Set in the cycle after a MODE_REQ write that needs a switch in states 3 to 7, and never set
    // while the link is down or training for a bring-up.
    kd_mode_t agreed;
    logic x16_ok;
    logic live;
    logic busy_q;

    assign agreed = u_train.u_switch.agreed_r;
    assign own_wait[s] = u_train.u_switch.wait_r;
    assign x16_ok = u_train.x16_ok;
    assign live = link_state[s] inside {LS_ALIGN, LS_UP, LS_SWITCH, LS_REPAIR, LS_RETRAIN};

    always @(posedge clk) begin
      if (rst_n[s] && !live && sw_busy[s] !== 1'b0) begin
        $display("%0t side %0d: switch busy in state %0d", $time, s, link_state[s]);
        errors++;
      end
      if (rst_n[s] && live && mode_req_wr[s] && mode_req[s] != agreed
          && (x16_ok || mode_req[s].width == WIDTH_X8) && sw_busy[s] !== 1'b1) begin
        $display("%0t side %0d: switch busy %b in the cycle after a MODE_REQ write", $time, s,
                 sw_busy[s]);
        errors++;
      end
      if (rst_n[s] && sw_busy[s] && !busy_q) busy_rise_count[s]++;
      busy_q <= sw_busy[s];
    end
  end

  // BRING-UP TIME
  // From the later entry into the param state to both links up; the bound of link.rst
  longint measured_from = 0;
  int bringups = 0;
  int worst_bringup = 0;
  bit bringup_checked;  // bring-ups are held to the bound
  logic both_up_q;

  function automatic int bringup_bound();
    int lane = 0;
    for (int d = 0; d < 2; d++) if (phy_dly + max_skew[d] > lane) lane = phy_dly + max_skew[d];
    return 1115 + 3 * SB_DLY + 2 * lane;
  endfunction

  always @(posedge clk) begin
    both_up_q <= link_up == 2'b11;
    if (link_up == 2'b11 && !both_up_q && param_at[0] > 0 && param_at[1] > 0) begin
      automatic longint later = (param_at[0] > param_at[1]) ? param_at[0] : param_at[1];
      if (later > measured_from) begin
        bringups++;
        if (int'(cycle - later) > worst_bringup) worst_bringup = int'(cycle - later);
        $display("%0t bring-up took %0d cycles from the later param entry (bound %0d)", $time,
                 cycle - later, bringup_bound());
        if (bringup_checked && int'(cycle - later) > bringup_bound()) begin
          $display("bring-up over the bound");
          errors++;
        end
        // only the first bring-up of a test is free of events
        if (test_name != "lane_train_bringup_bound") bringup_checked = 1'b0;
        measured_from = later;
      end
    end
  end

  // SIDEBAND REQUEST COUNTS AND THE REPAIR AIM
  // The aim raises side 1's repair threshold so that its lane count reaches it in exactly the cycle
  // in which side 1 takes the RETRAIN indication of side 0.
  int repair_requests[2];
  int switch_requests[2];
  bit aim_repair;
  int aim_left = 0;
  int aim_hit = 0;
  int writes_in_wait = 0;  // MODE_REQ writes of side 1 while its SWITCH request waits
  int sb_req_len[2];
  logic [1:0][7:0] sb_req_type;

  always @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      if (!rst_n[t] || !sb_tx_valid[t]) begin
        sb_req_len[t] = 0;
      end else begin
        if (sb_req_len[t] == 0) sb_req_type[t] = sb_tx_data[t];
        sb_req_len[t]++;
        if (sb_req_len[t] == 8) begin
          if (sb_req_type[t] == 8'h55) repair_requests[t]++;
          if (sb_req_type[t] == 8'h44) switch_requests[t]++;
          if (t == 0 && sb_req_type[t] == 8'h33 && aim_repair) aim_left <= SB_DLY;
        end
      end
    end
    if (aim_left > 0) begin
      if (aim_left == 1) repair_thresh[1] <= 16'd8;
      aim_left <= aim_left - 1;
    end
    if (g_side[1].u_train.ind_retrain && g_side[1].u_train.rp_want) aim_hit++;
    if (mode_req_wr[1] && g_side[1].u_train.u_switch.wait_r) writes_in_wait++;
  end

  // HELPERS
  task automatic wait_up(int limit);
    int n;
    n = 0;
    while (link_up != 2'b11 && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (link_up != 2'b11) begin
      $display("TEST FAILED: link not up after %0d cycles (states %0d %0d)", limit, link_state[0],
               link_state[1]);
      $fatal(1);
    end
    $display("%0t link up, %0d cycles", $time, n);
  endtask

  task automatic run_flits(int count);
    int start0, start1, n;
    start0 = flits_checked[0];
    start1 = flits_checked[1];
    n = 0;
    while ((flits_checked[0] - start0 < count || flits_checked[1] - start1 < count) && n < 40 * count) begin
      @(posedge clk);
      n++;
    end
    if (flits_checked[0] - start0 < count || flits_checked[1] - start1 < count) begin
      $display("TEST FAILED: flits stalled (%0d, %0d checked)", flits_checked[0] - start0,
               flits_checked[1] - start1);
      $fatal(1);
    end
  endtask

  task automatic check_mode(kd_mode_t expect_mode);
    for (int s = 0; s < 2; s++) begin
      if (rx_mode[s] != expect_mode || tx_mode[s] != expect_mode) begin
        $display("side %0d: rx mode %0h tx mode %0h, %0h expected", s, rx_mode[s], tx_mode[s],
                 expect_mode);
        errors++;
      end
    end
  endtask

  task automatic inject_errors(int side, int lane, int count);
    // corrected symbols on one logical lane, reported as decoder statuses
    for (int k = 0; k < count; k++) begin
      @(posedge clk);
      dec_valid[side]    <= 1'b1;
      dec_flit_num[side] <= rx_flit_num[side];
      dec_errs[side]     <= '0;
      dec_errs[side][0]  <= '{valid: 1'b1, pos: 8'(4 * lane + 1), value: 8'h10};
      dec_errs[side][1]  <= '{valid: 1'b1, pos: 8'(64 + 4 * lane), value: 8'h01};
      @(posedge clk);
      dec_valid[side] <= 1'b0;
      repeat (6) @(posedge clk);
    end
  endtask

  task automatic write_mode(int side, kd_mode_t value);
    @(posedge clk);
    mode_req[side]    <= value;
    mode_req_wr[side] <= 1'b1;
    @(posedge clk);
    mode_req_wr[side] <= 1'b0;
  endtask

  task automatic inject_uncorrectable(int side, int count);
    for (int k = 0; k < count; k++) begin
      @(posedge clk);
      dec_valid[side]  <= 1'b1;
      dec_uncorr[side] <= 1'b1;
      dec_errs[side]   <= '0;
      @(posedge clk);
      dec_valid[side]  <= 1'b0;
      dec_uncorr[side] <= 1'b0;
      repeat (3) @(posedge clk);
    end
  endtask

  // Move the flit boundary of direction d by one cycle and time the retrain of the receiver
  task automatic slip_and_retrain(int d);
    longint start;
    int flits;
    int limit;
    // FEC off sees only CRC failures, which end the alignment after a longer run
    flits = (rx_mode[1-d].fec == FEC_OFF) ? LOSS_FAIL_FLITS : LOSS_FLITS;
    limit = flits * ((rx_mode[1-d].width == WIDTH_X8) ? 8 : 4) + 16;
    ignore_data = 1'b1;
    @(posedge clk);
    slip[d] = 1;
    start   = cycle;
    while (!evt_retrain[1-d] && cycle - start < limit + 2000) @(posedge clk);
    if (!evt_retrain[1-d]) begin
      $display("side %0d: no retrain after the flit boundary moved", 1 - d);
      errors++;
    end else begin
      $display("RESULT align_lost_retrain=%0d cycles (boundary moved to retrain, limit %0d)",
               cycle - start, limit);
      if (cycle - start > limit) errors++;
    end
    wait_up(20000);
    repeat (20) @(posedge clk);
    ignore_data = 1'b0;
    run_flits(100);
  endtask

  // Hold side 1 in reset until well past the silence limit and time side 0's link-down
  task automatic reset_peer(string what, bit mid_message = 1'b0);
    longint start;
    // land the reset on the third byte of a message
    if (mid_message) begin
      while (!sb_tx_valid[1]) @(posedge clk);
      repeat (2) @(posedge clk);
    end
    rst_n[1] <= 1'b0;
    @(posedge clk);
    start = cycle;
    while (link_state[0] != LS_DRAIN && cycle - start < 20000) @(posedge clk);
    if (link_state[0] != LS_DRAIN) begin
      $display("side 0 still in state %0d after its peer was reset in %s", link_state[0], what);
      errors++;
    end else begin
      $display("RESULT peer_reset_%s=%0d cycles (peer reset to link-down, limit %0d)", what,
               cycle - start, PEER_LIMIT);
      if (cycle - start > PEER_LIMIT) errors++;
    end
    while (cycle - start < 3 * SB_QUIET) @(posedge clk);
    rst_n[1] <= 1'b1;
    wait_up(40000);
    run_flits(100);
  endtask

  task automatic wait_state(int side, kd_link_state_e state, int limit);
    int n;
    n = 0;
    while (link_state[side] != state && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (link_state[side] != state) begin
      $display("TEST FAILED: side %0d not in state %0d after %0d cycles", side, state, limit);
      $fatal(1);
    end
  endtask

  // until the side's own SWITCH request is out and waits for its acknowledge
  task automatic wait_request(int side);
    int n;
    n = 0;
    while (!own_wait[side] && n < 2000) begin
      @(posedge clk);
      n++;
    end
    if (!own_wait[side]) begin
      $display("TEST FAILED: side %0d sent no SWITCH request", side);
      $fatal(1);
    end
  endtask

  task automatic wait_not_busy(int limit);
    int n;
    n = 0;
    while (sw_busy != 2'b00 && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (sw_busy != 2'b00) begin
      $display("switch still busy after %0d cycles: %b", limit, sw_busy);
      errors++;
    end
  endtask

  task automatic wait_cycles_until_busy(int side, int limit);
    int n;
    n = 0;
    while (!sw_busy[side] && n < limit) begin
      @(posedge clk);
      n++;
    end
  endtask

  // SIDEBAND MESSAGE CHECK
  // Every message leaving a side must carry a good CRC-8, and payload bits that a
  // message type does not define must be zero.
  int sb_checked[2] = '{0, 0};
  int sb_quiet_checked[2] = '{0, 0};  // DOWN, READY, ALIVE and acks without payload
  int sb_len[2] = '{0, 0};
  logic [1:0][7:0][7:0] sb_msg;

  function automatic logic [7:0] sb_crc8(logic [7:0][7:0] msg);
    logic [7:0] crc = 8'h00;
    for (int b = 0; b < 7; b++) begin
      crc = crc ^ msg[b];
      for (int i = 0; i < 8; i++) crc = crc[7] ? {crc[6:0], 1'b0} ^ 8'h07 : {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  // payload bits a message may use, by type byte
  function automatic logic [39:0] sb_defined(logic [7:0] kind);
    case (kind)
      8'h11:   return 40'h00_0000_ffff;
      8'h91:   return 40'h00_0000_0001;
      8'h22:   return 40'h00_0003_ffff;
      8'h33:   return 40'h00_0000_007f;
      8'hb3:   return 40'h00_0000_00ff;
      8'h44:   return 40'h00_0000_0007;
      8'hc4:   return 40'h00_0000_0003;
      8'h55:   return 40'h00_0000_000f;
      8'hd5:   return 40'h00_0000_0007;
      default: return 40'h0;  // MAP, DOWN and READY acks, DOWN, READY, ALIVE
    endcase
  endfunction

  function automatic bit sb_no_payload(logic [7:0] kind);
    return kind inside {8'h66, 8'he6, 8'h77, 8'hf7, 8'h08, 8'ha2};
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n[s] || !sb_tx_valid[s]) begin
        sb_len[s] = 0;
      end else begin
        sb_msg[s][sb_len[s]] = sb_tx_data[s];
        sb_len[s]++;
        if (sb_len[s] == 8) begin
          automatic
          logic [39:0]
          payload = {
            sb_msg[s][6], sb_msg[s][5], sb_msg[s][4], sb_msg[s][3], sb_msg[s][2]
          };
          automatic logic [39:0] extra = payload & ~sb_defined(sb_msg[s][0]);
          sb_len[s] = 0;
          sb_checked[s]++;
          if (sb_no_payload(sb_msg[s][0])) sb_quiet_checked[s]++;
          if (sb_crc8(sb_msg[s]) != sb_msg[s][7]) begin
            $display("%0t side %0d: sideband type %0h CRC %0h, %0h expected", $time, s,
                     sb_msg[s][0], sb_msg[s][7], sb_crc8(sb_msg[s]));
            errors++;
          end
          if (extra != '0) begin
            $display("%0t side %0d: sideband type %0h payload %0h sets undefined bits %0h", $time,
                     s, sb_msg[s][0], payload, extra);
            errors++;
          end
        end
      end
    end
  end

  // SIDEBAND AT RESET
  // The valid is low in every cycle of a reset and in the first cycle after it
  logic [1:0] rst_n_q;
  logic [1:0] sb_valid_last;
  int sb_reset_cut = 0;  // resets that landed in the middle of a message

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (cycle > 1 && rst_n_q[s] && !rst_n[s] && sb_valid_last[s]) sb_reset_cut++;
      if (cycle > 1 && (!rst_n[s] || !rst_n_q[s]) && sb_tx_valid[s] !== 1'b0) begin
        $display("%0t side %0d: sideband valid %b in reset or the first cycle after", $time, s,
                 sb_tx_valid[s]);
        errors++;
      end
      rst_n_q[s] <= rst_n[s];
      sb_valid_last[s] <= sb_tx_valid[s];
    end
  end

  // TEST SEQUENCES
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lane_train_bringup";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("PHY_DLY=%d", phy_dly)) phy_dly = 8;
    // the repair tests need lane data slower than the sideband, so the spare check matters
    if (test_name == "lane_train_repair" || test_name == "lane_train_repair_x8") phy_dly = 32;
    if (phy_dly < 1 || phy_dly > MAX_DLY) begin
      $display("TEST FAILED: PHY_DLY %0d outside 1 to %0d", phy_dly, MAX_DLY);
      $fatal(1);
    end
    void'($urandom(seed));
    rst_n           = '0;
    link_en         = '0;
    retrain_cmd     = '0;
    mode_req        = '0;
    mode_req_wr     = '0;
    repair_thresh   = '0;
    reverse         = '0;
    stuck           = '0;
    dec_valid       = '0;
    dec_uncorr      = '0;
    sb_cut          = '0;
    sb_error_rate   = 0;
    sb_rand         = {32'h1234_5678 ^ 32'(seed * 7919), 32'h8765_4321 ^ 32'(seed * 104729)};
    dec_errs        = '0;
    dec_flit_num    = '0;
    slip            = '{0, 0};
    status_model    = 2'b11;
    ignore_data     = 1'b0;
    end_lookalike   = (test_name == "lane_train_end_lookalike");
    bringup_checked = (test_name != "lane_train_sb_errors");
    aim_repair      = 1'b0;
    for (int d = 0; d < 2; d++)
    for (int p = 0; p < PHY_LANES; p++) skew[d][p] = 3'($urandom_range(0, MAX_SKEW));

    case (test_name)
      "lane_train_bringup": begin
        reverse[1]  = 1'b1;
        stuck[0][5] = 1'b1;
      end
      // the injected statuses below would be cut short by clean ones
      "lane_train_align_lost": status_model = 2'b00;
      // one lane that never locks in each direction, so both lock steps wait their full time
      "lane_train_bringup_bound": begin
        stuck[0][7]  = 1'b1;
        stuck[1][12] = 1'b1;
      end
      "lane_train_x8": begin
        stuck[1][2]  = 1'b1;
        stuck[1][9]  = 1'b1;
        stuck[1][16] = 1'b1;
        reverse[0]   = 1'b1;
      end
      default: ;
    endcase

    for (int d = 0; d < 2; d++) begin
      max_skew[d] = 0;
      for (int p = 0; p < PHY_LANES; p++) begin
        if (!stuck[d][p] && skew[d][p] > max_skew[d]) max_skew[d] = skew[d][p];
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 2'b11;
    @(posedge clk);
    // the bound test enables side 1 later, aimed at side 0's first PARAM
    link_en <= (test_name == "lane_train_bringup_bound") ? 2'b01 : 2'b11;

    case (test_name)
      "lane_train_bringup": begin
        wait_up(20000);
        run_flits(200);
        if (g_side[0].reversed !== 1'b1 || g_side[1].reversed !== 1'b0) begin
          $display("reversal not found");
          errors++;
        end
        if (g_side[1].lane_bad[5] !== 1'b1 || spare_valid[1] == 2'b00) begin
          $display("stuck lane 5 not replaced: bad %h spares %b", g_side[1].lane_bad,
                   spare_valid[1]);
          errors++;
        end
        check_mode('{width: WIDTH_X16, fec: FEC_OFF});
        // link-down from side 0, then up again
        link_en[0] <= 1'b0;
        repeat (2000) @(posedge clk);
        if (link_up != 2'b00 || link_down != 2'b11) begin
          $display("link-down did not reach both sides: up %b down %b", link_up, link_down);
          errors++;
        end
        link_en[0] <= 1'b1;
        wait_up(40000);
        run_flits(200);
        // peer restart: side 1 is reset while up
        rst_n[1] <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n[1] <= 1'b1;
        repeat (2) @(posedge clk);
        link_en[1] <= 1'b1;
        repeat (50) @(posedge clk);
        wait_up(40000);
        run_flits(100);
      end
      "lane_train_x8": begin
        wait_up(20000);
        run_flits(200);
        check_mode('{width: WIDTH_X8, fec: FEC_OFF});
      end
      "lane_train_switch": begin
        mode_req[0] <= '{width: WIDTH_X16, fec: FEC_P8};
        mode_req[1] <= '{width: WIDTH_X8, fec: FEC_OFF};
        wait_up(20000);
        run_flits(50);
        check_mode('{width: WIDTH_X16, fec: FEC_P8});
        // side 1 asks for x8
        @(posedge clk);
        mode_req_wr[1] <= 1'b1;
        @(posedge clk);
        mode_req_wr[1] <= 1'b0;
        run_flits(150);
        check_mode('{width: WIDTH_X8, fec: FEC_OFF});
        // both ask at once: the leader (side 0) wins
        mode_req[0] <= '{width: WIDTH_X16, fec: FEC_P16};
        mode_req[1] <= '{width: WIDTH_X8, fec: FEC_P8};
        @(posedge clk);
        mode_req_wr <= 2'b11;
        @(posedge clk);
        mode_req_wr <= 2'b00;
        run_flits(150);
        check_mode('{width: WIDTH_X16, fec: FEC_P16});
        if (sw_done_count[0] != 2 || sw_done_count[1] != 2) begin
          $display("switch done events %0d %0d, 2 expected", sw_done_count[0], sw_done_count[1]);
          errors++;
        end
      end
      "lane_train_retrain": begin
        wait_up(20000);
        run_flits(100);
        retrain_cmd[0] <= 1'b1;
        @(posedge clk);
        retrain_cmd[0] <= 1'b0;
        repeat (5) @(posedge clk);
        if (link_state[0] != LS_RETRAIN) begin
          $display("side 0 not retraining: state %0d", link_state[0]);
          errors++;
        end
        wait_up(20000);
        run_flits(100);
      end
      // flit 0 after the bring-up and after each retrain carries an end word in lane 5 or 12
      "lane_train_end_lookalike": begin
        wait_up(20000);
        run_flits(100);
        for (int r = 0; r < 4; r++) begin
          retrain_cmd[r%2] <= 1'b1;
          @(posedge clk);
          retrain_cmd[r%2] <= 1'b0;
          repeat (10) @(posedge clk);
          wait_up(20000);
          run_flits(100 + r);
        end
      end
      "lane_train_repair": begin
        repair_thresh[1] <= 16'd8;
        wait_up(20000);
        run_flits(50);
        fork
          inject_errors(1, 3, 6);
          run_flits(60);
        join
        repeat (3000) @(posedge clk);
        run_flits(100);
        if (repair_count[1] != 1 || spare_valid[1] == 2'b00) begin
          $display("repair events %0d, spares %b", repair_count[1], spare_valid[1]);
          errors++;
        end
      end
      "lane_train_switch_retrain": begin
        mode_req[0] <= '{width: WIDTH_X16, fec: FEC_P8};
        wait_up(20000);
        run_flits(50);
        // to less slot space: retrain mid-switch comes up in the old mode and runs the switch again
        write_mode(0, '{width: WIDTH_X16, fec: FEC_P16});
        wait_cycles_until_busy(0, 2000);
        repeat (40) @(posedge clk);
        retrain_cmd[0] <= 1'b1;
        @(posedge clk);
        retrain_cmd[0] <= 1'b0;
        repeat (5) @(posedge clk);
        wait_up(20000);
        if (mode[0] !=
            '{width: WIDTH_X16, fec: FEC_P8}
            || mode[1] !=
            '{width: WIDTH_X16, fec: FEC_P8}
            ) begin
          $display("came up in %0h %0h, the old mode expected", mode[0], mode[1]);
          errors++;
        end
        run_flits(150);
        check_mode('{width: WIDTH_X16, fec: FEC_P16});
        // to more slot space: retrain mid-switch comes up in the new mode
        write_mode(1, '{width: WIDTH_X8, fec: FEC_OFF});
        wait_cycles_until_busy(1, 2000);
        repeat (40) @(posedge clk);
        retrain_cmd[1] <= 1'b1;
        @(posedge clk);
        retrain_cmd[1] <= 1'b0;
        repeat (5) @(posedge clk);
        wait_up(20000);
        if (mode[0] !=
            '{width: WIDTH_X8, fec: FEC_OFF}
            || mode[1] !=
            '{width: WIDTH_X8, fec: FEC_OFF}
            ) begin
          $display("came up in %0h %0h, the new mode expected", mode[0], mode[1]);
          errors++;
        end
        run_flits(100);
        check_mode('{width: WIDTH_X8, fec: FEC_OFF});
        if (sw_busy != 2'b00 || sw_done_count[0] != 2 || sw_done_count[1] != 2) begin
          $display("busy %b, switch done events %0d %0d, 2 expected", sw_busy, sw_done_count[0],
                   sw_done_count[1]);
          errors++;
        end
      end
      "lane_train_repair_x8": begin
        stuck[0][5] = 1'b1;
        repair_thresh[1] <= 16'd8;
        wait_up(20000);
        run_flits(50);
        // the second spare goes to logical lane 3
        fork
          inject_errors(1, 3, 6);
          run_flits(60);
        join
        repeat (3000) @(posedge clk);
        if (repair_count[1] != 1 || spare_valid[1] != 2'b11) begin
          $display("repair events %0d, spares %b", repair_count[1], spare_valid[1]);
          errors++;
        end
        // no spare left for lane 7: retrain at x8
        inject_errors(1, 7, 6);
        repeat (200) @(posedge clk);
        wait_up(30000);
        run_flits(150);
        check_mode('{width: WIDTH_X8, fec: FEC_OFF});
      end
      "lane_train_sb_timeout": begin
        wait_up(20000);
        run_flits(50);
        // side 1 to side 0 sideband lost: side 0 times out on its switch request
        sb_cut[1] = 1'b1;
        write_mode(0, '{width: WIDTH_X16, fec: FEC_P8});
        while (link_up != 2'b00) @(posedge clk);
        $display("%0t link down after sideband loss", $time);
        repeat (3000) @(posedge clk);
        if (link_up != 2'b00) begin
          $display("link up without a sideband");
          errors++;
        end
        sb_cut[1] = 1'b0;
        wait_up(40000);
        run_flits(100);
      end
      "lane_train_sb_errors": begin
        // corrupted sideband bytes: messages are dropped by their CRC and sent again
        sb_error_rate = 200;
        stuck[1][11]  = 1'b1;
        wait_up(60000);
        run_flits(100);
        write_mode(1, '{width: WIDTH_X8, fec: FEC_P16});
        run_flits(1500);
        check_mode('{width: WIDTH_X8, fec: FEC_P16});
        retrain_cmd[0] <= 1'b1;
        @(posedge clk);
        retrain_cmd[0] <= 1'b0;
        repeat (5) @(posedge clk);
        wait_up(60000);
        run_flits(100);
        $display("%0d sideband bytes corrupted", sb_flips);
        if (sb_flips == 0) errors++;
      end
      "lane_train_align_lost": begin
        wait_up(20000);
        run_flits(50);
        inject_uncorrectable(1, 8);
        repeat (20) @(posedge clk);
        if (evt_retrain == 2'b00 && link_state[1] != LS_RETRAIN) begin
          $display("no retrain after lost alignment: state %0d", link_state[1]);
          errors++;
        end
        wait_up(20000);
        run_flits(100);
      end
      "lane_train_align_lost_off": begin
        wait_up(20000);
        run_flits(50);
        slip_and_retrain(0);
        check_mode('{width: WIDTH_X16, fec: FEC_OFF});
      end
      "lane_train_align_lost_p16": begin
        mode_req[0] <= '{width: WIDTH_X16, fec: FEC_P16};
        wait_up(20000);
        run_flits(50);
        slip_and_retrain(1);
        check_mode('{width: WIDTH_X16, fec: FEC_P16});
      end
      "lane_train_peer_reset": begin
        repair_thresh[0] <= 16'd8;
        wait_up(20000);
        run_flits(50);
        reset_peer("up", 1'b1);
        write_mode(0, '{width: WIDTH_X16, fec: FEC_P8});
        wait_state(0, LS_SWITCH, 2000);
        reset_peer("switch");
        fork
          inject_errors(0, 3, 6);
        join_none
        wait_state(0, LS_REPAIR, 2000);
        reset_peer("repair");
        wait fork;
        retrain_cmd[0] <= 1'b1;
        @(posedge clk);
        retrain_cmd[0] <= 1'b0;
        wait_state(0, LS_RETRAIN, 100);
        // past the RETRAIN exchange, so only the silence can end the retrain
        while (g_side[0].u_train.sb_req_busy) @(posedge clk);
        reset_peer("retrain");
      end
      "lane_train_bringup_bound": begin
        // Side 0's PARAM reaches side 1 while side 1 is still disabled, so side 1 waits one resend
        // period for the next one
        while (!(g_side[1].u_train.sb_ind_valid && g_side[1].u_train.sb_ind_type == SB_PARAM))
        @(posedge clk);
        link_en[1] <= 1'b1;
        wait_up(20000);
        run_flits(100);
        if (bringups != 1) begin
          $display("%0d bring-ups measured", bringups);
          errors++;
        end
      end
      "lane_train_repair_retrain": begin
        wait_up(20000);
        run_flits(50);
        // lane 3 of side 1 counts 12 symbols while repair is off
        inject_errors(1, 3, 6);
        repeat (20) @(posedge clk);
        aim_repair = 1'b1;
        retrain_cmd[0] <= 1'b1;
        @(posedge clk);
        retrain_cmd[0] <= 1'b0;
        wait_state(1, LS_RETRAIN, 200);
        aim_repair = 1'b0;
        wait_up(20000);
        run_flits(100);
        if (aim_hit != 1) begin
          $display("the threshold met the RETRAIN indication %0d times, once expected", aim_hit);
          errors++;
        end
        if (repair_requests[1] != 0 || repair_count[1] != 0 || spare_valid[1] != 2'b00
            || g_side[1].lane_bad != '0) begin
          $display("repair after the retrain: %0d requests, %0d events, spares %b, bad lanes %h",
                   repair_requests[1], repair_count[1], spare_valid[1], g_side[1].lane_bad);
          errors++;
        end
        check_mode('{width: WIDTH_X16, fec: FEC_OFF});
      end
      "lane_train_mode_req_wait": begin
        int rises;
        wait_up(20000);
        run_flits(50);
        // the mode asked for, written again while the request waits: one request, one switch
        write_mode(1, '{width: WIDTH_X16, fec: FEC_P8});
        wait_request(1);
        write_mode(1, '{width: WIDTH_X16, fec: FEC_P8});
        wait_not_busy(4000);
        run_flits(50);
        check_mode('{width: WIDTH_X16, fec: FEC_P8});
        if (switch_requests[1] != 1 || sw_done_count[0] != 1 || sw_done_count[1] != 1) begin
          $display("same mode: %0d SWITCH requests, switch done events %0d %0d, one each expected",
                   switch_requests[1], sw_done_count[0], sw_done_count[1]);
          errors++;
        end
        // another mode written while the request waits: the mode asked for first, then the other
        rises = busy_rise_count[1];
        write_mode(1, '{width: WIDTH_X16, fec: FEC_P16});
        wait_request(1);
        write_mode(1, '{width: WIDTH_X8, fec: FEC_OFF});
        wait_not_busy(8000);
        run_flits(50);
        check_mode('{width: WIDTH_X8, fec: FEC_OFF});
        if (switch_requests[1] != 3 || sw_done_count[0] != 3 || sw_done_count[1] != 3) begin
          $display("other mode: %0d SWITCH requests, switch done events %0d %0d, 3 each expected",
                   switch_requests[1], sw_done_count[0], sw_done_count[1]);
          errors++;
        end
        if (busy_rise_count[1] - rises != 1) begin
          $display("switch busy rose %0d times over the two switches, once expected",
                   busy_rise_count[1] - rises);
          errors++;
        end
        if (writes_in_wait != 2) begin
          $display("%0d MODE_REQ writes landed while the request waited, 2 expected",
                   writes_in_wait);
          errors++;
        end
      end
      "lane_train_align_down": begin
        // peer restart while side 0 is in the align state of the first bring-up
        wait_state(0, LS_ALIGN, 20000);
        rst_n[1] <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n[1] <= 1'b1;
        wait_state(0, LS_DRAIN, 2000);
        wait_up(40000);
        run_flits(100);
        // LINK_EN cleared in the align state, with a switch asked for there
        link_en[0] <= 1'b0;
        wait_state(0, LS_DRAIN, 100);
        repeat (10) @(posedge clk);
        link_en[0] <= 1'b1;
        wait_state(0, LS_ALIGN, 20000);
        write_mode(0, '{width: WIDTH_X16, fec: FEC_P8});
        if (sw_busy[0] !== 1'b1 || link_state[0] != LS_ALIGN) begin
          $display("switch busy %b in state %0d after a MODE_REQ write in the align state",
                   sw_busy[0], link_state[0]);
          errors++;
        end
        link_en[0] <= 1'b0;
        wait_state(0, LS_DRAIN, 100);
        repeat (10) @(posedge clk);
        link_en[0] <= 1'b1;
        wait_up(40000);
        run_flits(100);
        // the leader's MODE_REQ is the mode of the next bring-up
        check_mode('{width: WIDTH_X16, fec: FEC_P8});
        if (down_event_count[0] != 3) begin
          $display("side 0: %0d link-down events, 3 expected", down_event_count[0]);
          errors++;
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    // every test but those below comes up at the first try and never goes down
    expect_drains = '{0, 0};
    if (test_name == "lane_train_bringup") expect_drains = '{2, 1};
    if (test_name == "lane_train_sb_timeout") expect_drains = '{1, 1};
    if (test_name == "lane_train_peer_reset") expect_drains = '{4, 0};
    // side 1 may still be training when side 0's DOWN arrives, which takes it to the drain as well
    if (test_name == "lane_train_align_down") expect_drains = '{3, (drain_count[1] == 2) ? 2 : 1};
    if (test_name == "lane_train_peer_reset" && sb_reset_cut == 0) begin
      $display("no reset landed in the middle of a sideband message");
      errors++;
    end
    if (drain_count[0] != expect_drains[0] || drain_count[1] != expect_drains[1]) begin
      $display("drains %0d %0d, %0d %0d expected", drain_count[0], drain_count[1],
               expect_drains[0], expect_drains[1]);
      errors++;
    end
    $display("%0d and %0d sideband messages checked, %0d and %0d without payload", sb_checked[0],
             sb_checked[1], sb_quiet_checked[0], sb_quiet_checked[1]);
    if (sb_quiet_checked[0] == 0 || sb_quiet_checked[1] == 0) begin
      $display("no sideband message without payload was seen on a side");
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("%0d and %0d flits checked", flits_checked[0], flits_checked[1]);
    if (worst_latency >= 0) begin
      $display("RESULT lane_latency_x16=%0d cycles (receive pins to raw beat 0, limit 3)",
               worst_latency);
    end
    $display(
        "RESULT bringup_worst=%0d cycles over %0d bring-ups (later param entry to both up, bound %0d)",
        worst_bringup, bringups, bringup_bound());
    if (worst_latency_x8 >= 0) begin
      $display("RESULT lane_latency_x8=%0d cycles (first half at the receive pins to raw beat 0)",
               worst_latency_x8);
    end
    if (worst_latency > 3) begin
      $display("TEST FAILED: lane latency %0d cycles", worst_latency);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // TRACE
  always @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      if ($test$plusargs(
              "TRACE"
          ) && (tx_en[t] != $past(
              tx_en[t]
          ) || link_state[t] != $past(
              link_state[t]
          ) || rx_en[t] != $past(
              rx_en[t]
          ))) begin
        $display("%0t side %0d: state %0d tx_en %b rx_en %b", $time, t, link_state[t], tx_en[t],
                 rx_en[t]);
      end
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("TRACE")) begin
      if (g_side[0].u_train.go_down)
        $display(
            "%0t side 0 go_down ind %b/%0h fail %b done %b",
            $time,
            g_side[0].u_train.sb_ind_valid,
            g_side[0].u_train.sb_ind_type,
            g_side[0].u_train.main_fail,
            g_side[0].u_train.main_done
        );
      if (g_side[1].u_train.go_down)
        $display(
            "%0t side 1 go_down ind %b/%0h fail %b done %b",
            $time,
            g_side[1].u_train.sb_ind_valid,
            g_side[1].u_train.sb_ind_type,
            g_side[1].u_train.main_fail,
            g_side[1].u_train.main_done
        );
      if (g_side[0].u_train.state_r != $past(g_side[0].u_train.state_r))
        $display("%0t side 0 internal state %0d", $time, g_side[0].u_train.state_r);
      if (g_side[1].u_train.state_r != $past(g_side[1].u_train.state_r))
        $display("%0t side 1 internal state %0d", $time, g_side[1].u_train.state_r);
      if (g_side[0].u_train.sb_req_done) $display("%0t side 0 done", $time);
      if (g_side[1].u_train.sb_req_done) $display("%0t side 1 done", $time);
      if (g_side[0].u_train.u_sideband.req_sent) $display("%0t side 0 sent", $time);
      if (g_side[1].u_train.u_sideband.req_sent) $display("%0t side 1 sent", $time);
      if (g_side[0].u_train.u_sideband.ack_pop) $display("%0t side 0 ack sent", $time);
      if (g_side[1].u_train.u_sideband.ack_pop) $display("%0t side 1 ack sent", $time);
      if (g_side[0].u_train.u_sideband.rx_msg_valid_r)
        $display(
            "%0t side 0 rx msg %h seq %0d (want %h %0d)",
            $time,
            g_side[0].u_train.u_sideband.rx_type,
            g_side[0].u_train.u_sideband.rx_seq,
            g_side[0].u_train.u_sideband.req_type_r,
            g_side[0].u_train.u_sideband.req_seq_r
        );
      if (g_side[0].u_train.sb_req_start)
        $display("%0t side 0 request %0h", $time, g_side[0].u_train.sb_req_type);
      if (g_side[1].u_train.sb_req_start)
        $display("%0t side 1 request %0h", $time, g_side[1].u_train.sb_req_type);
      if (g_side[0].u_train.sb_ind_valid)
        $display("%0t side 0 ind %0h", $time, g_side[0].u_train.sb_ind_type);
      if (g_side[1].u_train.sb_ind_valid)
        $display("%0t side 1 ind %0h", $time, g_side[1].u_train.sb_ind_type);
    end
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
