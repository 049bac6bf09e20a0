// CRC-32 correction term of a decoder status from eight shared table look-ups per cycle.
module kd_crc_fix
  import kd_pkg::*;
  import kd_gf_pkg::*;
  import kd_fec_pkg::*;
  import kd_crc_fix_table_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 2  // statuses waiting for their second pass
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    // verilator lint_off UNUSEDSIGNAL
    input kd_dec_status_t i_status,  // only slot, mode and corrections are used
    // verilator lint_on UNUSEDSIGNAL
    output logic o_valid,
    output logic [CRC_W-1:0] o_delta,  // CRC passes iff crc_calc ^ crc_rcvd ^ delta == 0
    output logic [RX_SLOT_W-1:0] o_slot,
    output logic o_next_valid,  // a term leaves in the next cycle
    output logic [RX_SLOT_W-1:0] o_next_slot,
    output logic o_idle  // no status held and no term still to come
);

  localparam int unsigned LOOKUPS = 8;
  localparam int unsigned GROUPS = MAX_ERRS / LOOKUPS;
  localparam int unsigned BIT_STEPS = 8;
  localparam int unsigned WIDE_W = CRC_W + BIT_STEPS - 1;  // product before reduction
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  typedef struct packed {
    logic [7:0] distance;
    logic [7:0] value;  // zero for an entry outside the CRC span
  } operand_t;

  typedef struct packed {
    logic [RX_SLOT_W-1:0]    slot;
    logic [CRC_W-1:0]        flip;     // errors in the stored CRC word
    logic [GROUPS-1:0]       need;     // groups with an entry in the span
    operand_t [MAX_ERRS-1:0] operand;
  } job_t;

  // Group g holds entries 4g to 4g+3 of each codeword. The decoder fills a codeword's entries from
  // 0, so a status with at most four errors per codeword needs group 0 only.
  function automatic int unsigned entry_of(int unsigned group, int unsigned lane);
    return (lane / 4) * (MAX_ERRS / 2) + 4 * group + (lane % 4);
  endfunction

  // Reduction of the bits that a shift by up to seven pushes out below bit 0
  function automatic logic [CRC_W-1:0] fold_term(int unsigned depth);
    return crc_zero_bits(CRC_POLY_REFL, depth - 1);
  endfunction

  // STATUS IN
  // The span length is a multiple of four, so the CRC word is found from the
  // upper six position bits and the byte within it from the lower two.
  logic [8:0] span;
  logic [CRC_W-1:0] crc_flip;
  logic [MAX_ERRS-1:0] is_data;
  logic [3:0][MAX_ERRS-1:0] crc_hit;
  logic [CRC_W-1:0][MAX_ERRS-1:0] flip_products;
  job_t in_job;
  logic in_single;  // one pass at most

  assign span = crc_span_bytes(i_status.fec);

  always_comb begin
    in_job = '0;
    in_job.slot = i_status.slot;
    for (int i = 0; i < MAX_ERRS; i++) begin
      is_data[i] = i_status.errs[i].valid && (9'(i_status.errs[i].pos) < span);
      in_job.operand[i].distance = 8'(span - 9'd1 - 9'(i_status.errs[i].pos));
      in_job.operand[i].value = is_data[i] ? i_status.errs[i].value : 8'h00;
      for (int q = 0; q < 4; q++) begin
        crc_hit[q][i] = i_status.errs[i].valid && (i_status.errs[i].pos[7:2] == span[7:2]) &&
            (i_status.errs[i].pos[1:0] == 2'(q));
      end
      for (int k = 0; k < CRC_W; k++) begin
        flip_products[k][i] = crc_hit[k/8][i] && i_status.errs[i].value[k%8];
      end
    end
    for (int k = 0; k < CRC_W; k++) crc_flip[k] = ^flip_products[k];
    in_job.flip = crc_flip;
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < LOOKUPS; l++) begin
        if (is_data[entry_of(g, l)]) in_job.need[g] = 1'b1;
      end
    end
  end

  assign in_single = (in_job.need & (in_job.need - 1'b1)) == '0;

  // WAITING STATUSES
  // A status that needs two passes waits here and takes the look-ups in free
  // cycles. A single-pass status always goes first, so that a status with at
  // most two errors per codeword keeps its two-cycle term.
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic queue_empty;
  job_t head_job;
  logic [GROUPS-1:0] head_done_r;  // groups of the head already looked up
  logic [GROUPS-1:0] head_left;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  logic serve_input;
  logic serve_head;
  logic serve_first;
  logic serve_last;
  logic [GROUPS-1:0] serve_mask;
  logic [GROUP_W-1:0] serve_group;
  logic [GROUPS-1:0] serve_left;
  // verilator lint_off UNUSEDSIGNAL
  job_t serve_job;  // its group mask is read before the select, as serve_left
  // verilator lint_on UNUSEDSIGNAL
  operand_t [LOOKUPS-1:0] serve_operand;

  assign head_left   = head_job.need & ~head_done_r;
  assign serve_input = i_valid && (in_single || queue_empty);
  assign serve_head  = !queue_empty && !(i_valid && in_single);
  assign queue_push  = i_valid && !in_single;
  assign serve_job   = serve_input ? in_job : head_job;

  // Lowest group still to do
  assign serve_left  = serve_input ? in_job.need : head_left;

  always_comb begin
    serve_group = '0;
    serve_mask  = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (serve_left[g]) begin
        serve_group = GROUP_W'(g);
        serve_mask  = GROUPS'(1) << g;
      end
    end
    serve_first = serve_input || (head_done_r == '0);
    serve_last  = (serve_left & ~serve_mask) == '0;
    for (int l = 0; l < LOOKUPS; l++) begin
      serve_operand[l] = serve_job.operand[entry_of(0, l)];
      for (int g = 1; g < GROUPS; g++) begin
        if (serve_group == GROUP_W'(g)) serve_operand[l] = serve_job.operand[entry_of(g, l)];
      end
    end
  end

  assign queue_pop = serve_head && serve_last;

  kd_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (queue_push),
      .i_data (in_job),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (head_job),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_done_r <= '0;
    end else if (queue_pop) begin
      head_done_r <= '0;
    end else if (serve_head) begin
      head_done_r <= head_done_r | serve_mask;
    end else if (serve_input && queue_push) begin
      head_done_r <= serve_mask;
    end
  end

  // STAGE 1: LOOK UP
  logic stage1_valid_r;
  logic stage1_single_r;
  logic stage1_first_r;
  logic stage1_last_r;
  logic [RX_SLOT_W-1:0] stage1_slot_r;
  logic [CRC_W-1:0] stage1_flip_r;
  logic [LOOKUPS-1:0][CRC_W-1:0] term_r;
  logic [LOOKUPS-1:0][7:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= serve_input || serve_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (serve_input || serve_head) begin
      stage1_single_r <= serve_input && in_single;
      stage1_first_r  <= serve_first;
      stage1_last_r   <= serve_last;
      stage1_slot_r   <= serve_job.slot;
      stage1_flip_r   <= serve_job.flip;
      for (int l = 0; l < LOOKUPS; l++) begin
        term_r[l]  <= CRC_FIX_TERM[serve_operand[l].distance];
        value_r[l] <= serve_operand[l].value;
      end
    end
  end

  // STAGE 2: MULTIPLY, ACCUMULATE AND REDUCE
  // Bit 7 - j of an error value adds the bit 7 term after j zero-bit steps. The
  // shifts are summed unreduced, and the bits that fall below bit 0 are folded
  // back once, after the last pass.
  logic [WIDE_W-1:0] wide;
  logic [WIDE_W-1:0] acc_r;
  logic [WIDE_W-1:0] total;
  logic [ CRC_W-1:0] delta;

  always_comb begin
    wide = '0;
    for (int l = 0; l < LOOKUPS; l++) begin
      for (int j = 0; j < BIT_STEPS; j++) begin
        if (value_r[l][BIT_STEPS-1-j]) wide = wide ^ ({term_r[l], (BIT_STEPS - 1)'(0)} >> j);
      end
    end
    total = (stage1_first_r ? '0 : acc_r) ^ wide;
    delta = stage1_flip_r ^ total[WIDE_W-1-:CRC_W];
    for (int m = 1; m < BIT_STEPS; m++) begin
      if (total[BIT_STEPS-1-m]) delta = delta ^ fold_term(m);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r && !stage1_single_r) acc_r <= total;
  end

  logic out_valid_r;
  logic [RX_SLOT_W-1:0] out_slot_r;
  logic [CRC_W-1:0] out_delta_r;
  logic term_due;

  assign term_due = stage1_valid_r && (stage1_single_r || stage1_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= term_due;
    end
  end

  always_ff @(posedge i_clk) begin
    if (term_due) begin
      out_slot_r  <= stage1_slot_r;
      out_delta_r <= delta;
    end
  end

  assign o_valid = out_valid_r;
  assign o_delta = out_delta_r;
  assign o_slot = out_slot_r;
  assign o_next_valid = term_due;
  assign o_next_slot = stage1_slot_r;
  assign o_idle = queue_empty && !stage1_valid_r && !out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fec_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_status.fec inside {FEC_OFF, FEC_P8, FEC_P16});
  a_single_in_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && in_single |=> ##1 o_valid && (o_slot == $past(
      i_status.slot, 2
  )));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);
  a_serve_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(serve_input && serve_head));
  a_head_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_empty |-> head_left != '0);
  // The early slot is the slot of the term in the next cycle, and every term is announced
  a_next_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_next_valid |=> o_valid && (o_slot == $past(
      o_next_slot
  )));
  a_term_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(o_next_valid));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= QUEUE_DEPTH);
`endif

endmodule
