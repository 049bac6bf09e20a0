// CRC-32 correction term of a decoder status, two cycles from status to term.
module kd_crc_fix
  import kd_pkg::*;
  import kd_fec_pkg::*;
  import kd_crc_fix_table_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    // verilator lint_off UNUSEDSIGNAL
    input kd_dec_status_t i_status,  // only slot, mode and corrections are used
    // verilator lint_on UNUSEDSIGNAL
    output logic o_valid,
    output logic [CRC_W-1:0] o_delta,  // CRC passes iff crc_calc ^ crc_rcvd ^ delta == 0
    output logic [RX_SLOT_W-1:0] o_slot
);

  localparam int unsigned BIT_STEPS = 8;

  // Zero-bit steps that turn the bit 7 term into the bit 7 - j term
  localparam crc_skip_mask_t STEP_MASK_1 = crc_step_mask(1);
  localparam crc_skip_mask_t STEP_MASK_2 = crc_step_mask(2);
  localparam crc_skip_mask_t STEP_MASK_3 = crc_step_mask(3);
  localparam crc_skip_mask_t STEP_MASK_4 = crc_step_mask(4);
  localparam crc_skip_mask_t STEP_MASK_5 = crc_step_mask(5);
  localparam crc_skip_mask_t STEP_MASK_6 = crc_step_mask(6);
  localparam crc_skip_mask_t STEP_MASK_7 = crc_step_mask(7);

  logic [8:0] span;
  logic [CRC_W-1:0] crc_flip;
  logic [MAX_ERRS-1:0] is_data;
  logic [MAX_ERRS-1:0][7:0] distance;
  logic [3:0][MAX_ERRS-1:0] crc_hit;
  logic [CRC_W-1:0][MAX_ERRS-1:0] flip_products;

  logic stage1_valid_r;
  logic [RX_SLOT_W-1:0] stage1_slot_r;
  logic [MAX_ERRS-1:0][CRC_W-1:0] term_r;
  logic [MAX_ERRS-1:0][7:0] value_r;
  logic [CRC_W-1:0] crc_flip_r;

  logic [MAX_ERRS-1:0][BIT_STEPS-1:0][CRC_W-1:0] columns;
  logic [CRC_W-1:0][MAX_ERRS*BIT_STEPS-1:0] products;
  logic [CRC_W-1:0] delta;

  logic out_valid_r;
  logic [RX_SLOT_W-1:0] out_slot_r;
  logic [CRC_W-1:0] out_delta_r;

  // STAGE 1: CLASSIFY AND LOOK UP
  // The span length is a multiple of four, so the CRC word is found from the
  // upper six position bits and the byte within it from the lower two.
  assign span = crc_span_bytes(i_status.fec);

  always_comb begin
    for (int i = 0; i < MAX_ERRS; i++) begin
      is_data[i]  = i_status.errs[i].valid && (9'(i_status.errs[i].pos) < span);
      distance[i] = 8'(span - 9'd1 - 9'(i_status.errs[i].pos));
      for (int q = 0; q < 4; q++) begin
        crc_hit[q][i] = i_status.errs[i].valid && (i_status.errs[i].pos[7:2] == span[7:2]) &&
            (i_status.errs[i].pos[1:0] == 2'(q));
      end
      for (int k = 0; k < CRC_W; k++) begin
        flip_products[k][i] = crc_hit[k/8][i] && i_status.errs[i].value[k%8];
      end
    end
    for (int k = 0; k < CRC_W; k++) crc_flip[k] = ^flip_products[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      stage1_slot_r <= i_status.slot;
      crc_flip_r <= crc_flip;
      for (int i = 0; i < MAX_ERRS; i++) begin
        term_r[i]  <= CRC_FIX_TERM[distance[i]];
        value_r[i] <= is_data[i] ? i_status.errs[i].value : 8'h00;
      end
    end
  end

  // STAGE 2: EXPAND AND SUM
  for (genvar i = 0; i < MAX_ERRS; i++) begin : g_err
    for (genvar k = 0; k < CRC_W; k++) begin : g_bit
      assign columns[i][7][k] = term_r[i][k];
      assign columns[i][6][k] = ^(term_r[i] & STEP_MASK_1[k]);
      assign columns[i][5][k] = ^(term_r[i] & STEP_MASK_2[k]);
      assign columns[i][4][k] = ^(term_r[i] & STEP_MASK_3[k]);
      assign columns[i][3][k] = ^(term_r[i] & STEP_MASK_4[k]);
      assign columns[i][2][k] = ^(term_r[i] & STEP_MASK_5[k]);
      assign columns[i][1][k] = ^(term_r[i] & STEP_MASK_6[k]);
      assign columns[i][0][k] = ^(term_r[i] & STEP_MASK_7[k]);
    end
  end

  for (genvar i = 0; i < MAX_ERRS; i++) begin : g_term
    for (genvar s = 0; s < BIT_STEPS; s++) begin : g_step
      for (genvar k = 0; k < CRC_W; k++) begin : g_bit
        assign products[k][i*BIT_STEPS+s] = columns[i][s][k] && value_r[i][s];
      end
    end
  end

  for (genvar k = 0; k < CRC_W; k++) begin : g_delta
    assign delta[k] = crc_flip_r[k] ^ (^products[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      out_slot_r  <= stage1_slot_r;
      out_delta_r <= delta;
    end
  end

  assign o_valid = out_valid_r;
  assign o_delta = out_delta_r;
  assign o_slot  = out_slot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fec_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_status.fec inside {FEC_OFF, FEC_P8, FEC_P16});
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> ##1 o_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> ##1 !o_valid);
  a_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> ##1 o_slot == $past(
      i_status.slot, 2
  ));
`endif

endmodule
