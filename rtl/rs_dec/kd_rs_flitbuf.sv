// Receive flit buffer: beats in as they arrive, corrected beats out in flit order once solved.
module kd_rs_flitbuf
  import kd_pkg::*;
  import kd_rs_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Raw beats
    input  logic                          i_wr_valid,
    input  logic     [     RX_SLOT_W-1:0] i_wr_slot,
    input  logic     [    BEAT_IDX_W-1:0] i_wr_idx,
    input  kd_beat_t                      i_wr_beat,
    // Status of a flit, the cycle before it leaves the decoder, and flits free to leave
    input  logic                          i_solved_valid,
    input  logic     [     RX_SLOT_W-1:0] i_solved_slot,
    input  kd_err_t  [      MAX_ERRS-1:0] i_solved_errs,
    input  logic                          i_solved_short,  // header only, beat 0 ends the flit
    input  logic     [(1<<RX_SLOT_W)-1:0] i_release,
    // Corrected beats
    output logic                          o_beat_valid,
    output kd_beat_t                      o_beat,
    output logic     [    BEAT_IDX_W-1:0] o_beat_idx,
    output logic     [     RX_SLOT_W-1:0] o_beat_slot,
    output logic                          o_beat_last,
    output logic                          o_flit_done,     // last beat of the head flit read
    output logic     [     RX_SLOT_W-1:0] o_head_slot,
    output logic                          o_reading        // beats read and not yet out
);

  localparam int unsigned SLOTS = 1 << RX_SLOT_W;
  localparam int unsigned BEAT_ADDR_W = RX_SLOT_W + BEAT_IDX_W;
  localparam int unsigned ERRS_W = MAX_ERRS * $bits(kd_err_t);

  // READ SEQUENCE
  logic [SLOTS-1:0] solved_r;
  logic [SLOTS-1:0] short_r;
  logic [RX_SLOT_W-1:0] head_r;
  logic [BEAT_IDX_W-1:0] beat_r;
  logic issue;
  logic issue_last;

  assign issue = (beat_r != '0) || solved_r[head_r];

  // No RAM access while in reset, when the sequence state is not yet defined
  logic beat_wr_en;
  logic beat_rd_en;
  logic errs_wr_en;
  logic errs_rd_en;

  assign beat_wr_en = i_wr_valid && i_rst_n;
  assign beat_rd_en = issue && i_rst_n;
  assign errs_wr_en = i_solved_valid && i_rst_n;
  assign errs_rd_en = issue && (beat_r == '0) && i_rst_n;
  assign issue_last = issue &&
      ((beat_r == BEAT_IDX_W'(FLIT_BEATS - 1)) || ((beat_r == '0) && short_r[head_r]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solved_r <= '0;
      short_r  <= '0;
      head_r   <= '0;
      beat_r   <= '0;
    end else begin
      if (issue_last) beat_r <= '0;
      else if (issue) beat_r <= beat_r + 1'b1;
      if (issue_last) head_r <= head_r + 1'b1;
      if (i_solved_valid) short_r[i_solved_slot] <= i_solved_short;
      for (int s = 0; s < SLOTS; s++) begin
        if (i_release[s]) solved_r[s] <= 1'b1;
        else if (issue_last && (head_r == RX_SLOT_W'(s))) solved_r[s] <= 1'b0;
      end
    end
  end

  // RAMS
  kd_beat_t rd_beat;
  logic [ERRS_W-1:0] rd_errs_bits;

  kd_ram_1r1w #(
      .DEPTH(SLOTS * FLIT_BEATS),
      .WIDTH(BEAT_W),
      .WRITE_ON_FALL(1'b1)
  ) u_beat_ram (
      .i_clk    (i_clk),
      .i_wr_en  (beat_wr_en),
      .i_wr_addr({i_wr_slot, i_wr_idx}),
      .i_wr_data(i_wr_beat),
      .i_rd_en  (beat_rd_en),
      .i_rd_addr(BEAT_ADDR_W'({head_r, beat_r})),
      .o_rd_data(rd_beat)
  );

  // Error list of each flit, read with its first beat and held for the other three
  kd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ERRS_W)
  ) u_errs_ram (
      .i_clk    (i_clk),
      .i_wr_en  (errs_wr_en),
      .i_wr_addr(i_solved_slot),
      .i_wr_data(ERRS_W'(i_solved_errs)),
      .i_rd_en  (errs_rd_en),
      .i_rd_addr(head_r),
      .o_rd_data(rd_errs_bits)
  );

  // CORRECTION
  logic rd_valid_r;
  logic rd_last_r;
  logic [BEAT_IDX_W-1:0] rd_idx_r;
  logic [RX_SLOT_W-1:0] rd_slot_r;
  kd_err_t [MAX_ERRS-1:0] rd_errs;
  kd_beat_t fix;

  assign rd_errs = rd_errs_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_idx_r  <= beat_r;
      rd_last_r <= issue_last;
      rd_slot_r <= head_r;
    end
  end

  // Entries 0 to 7 hold even bytes and 8 to 15 odd bytes
  always_comb begin
    fix = '0;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      for (int e = 0; e < RS_T_MAX; e++) begin
        kd_err_t err;
        err = rd_errs[(b%2)*RS_T_MAX+e];
        if (err.valid && (err.pos == {rd_idx_r, 6'(b)})) fix[8*b+:8] = fix[8*b+:8] ^ err.value;
      end
    end
  end

  logic out_valid_r;
  kd_beat_t out_beat_r;
  logic [BEAT_IDX_W-1:0] out_idx_r;
  logic out_last_r;
  logic [RX_SLOT_W-1:0] out_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      out_beat_r <= rd_beat ^ fix;
      out_idx_r  <= rd_idx_r;
      out_last_r <= rd_last_r;
      out_slot_r <= rd_slot_r;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat = out_beat_r;
  assign o_beat_idx = out_idx_r;
  assign o_beat_slot = out_slot_r;
  assign o_beat_last = out_last_r;
  assign o_flit_done = issue_last;
  assign o_head_slot = head_r;
  assign o_reading = rd_valid_r || out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_solved_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & solved_r) == '0);
  a_no_write_to_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && (beat_r != '0) |-> i_wr_slot != head_r);
  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r && !rd_last_r |=> rd_valid_r);
  a_last_beat_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && rd_last_r |-> (rd_idx_r == BEAT_IDX_W'(FLIT_BEATS - 1)) || (rd_idx_r == '0));
  a_third_beat_ends_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && (rd_idx_r == BEAT_IDX_W'(FLIT_BEATS - 1)) |-> rd_last_r);
`endif

endmodule
