// XOR-tree masks of the beat-parallel CRC-32 and RS encoder, computed at elaboration.
package kd_fec_pkg;

  import kd_pkg::*;
  import kd_gf_pkg::*;

  // WIDTHS
  localparam int unsigned RS_LANE = BEAT_BYTES / 2;  // 32 symbols per codeword per beat
  localparam int unsigned RS_PAR_MAX = 16;  // parity symbols at FEC_P16
  localparam int unsigned RS_GROUP = 8;  // parity stages per enable group
  localparam int unsigned RS_DATA_W = RS_LANE * 8;  // 256
  localparam int unsigned RS_STATE_W = RS_PAR_MAX * 8;  // 128
  localparam int unsigned RS_IN_W = RS_DATA_W + RS_STATE_W;  // 384
  localparam int unsigned RS_CRC_IN_W = 16;  // two CRC symbols per codeword

  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_BEAT_IN_W = BEAT_W + CRC_W;  // 544
  localparam int unsigned CRC_TAIL_BYTES = BEAT_BYTES - 4;  // CRC span in the last beat at FEC_OFF
  localparam int unsigned CRC_TAIL_W = CRC_TAIL_BYTES * 8;  // 480

  typedef gf_t [RS_PAR_MAX:0] rs_gen_t;  // index = degree
  typedef gf_t [RS_PAR_MAX-1:0] rs_rem_t;  // index = degree
  typedef rs_rem_t [RS_LANE+RS_PAR_MAX-1:0] rs_pow_t;  // x^n mod g for n = 0 .. 47

  typedef logic [RS_STATE_W-1:0][RS_IN_W-1:0] rs_upd_mask_t;
  typedef logic [RS_STATE_W-1:0][RS_CRC_IN_W-1:0] rs_crc_mask_t;
  typedef logic [CRC_W-1:0][CRC_BEAT_IN_W-1:0] crc_beat_mask_t;
  typedef logic [CRC_W-1:0][CRC_TAIL_W-1:0] crc_tail_mask_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_skip_mask_t;

  // RS GENERATOR AND POWERS OF X
  // g(x) = (x + alpha^1) ... (x + alpha^nsym)
  function automatic rs_gen_t rs_generator(int unsigned nsym);
    rs_gen_t g;
    gf_t root;
    g = '0;
    g[0] = 8'h01;
    for (int unsigned i = 1; i <= nsym; i++) begin
      root = gf_alpha_pow(i);
      for (int d = RS_PAR_MAX; d > 0; d--) g[d] = g[d-1] ^ gf_mul(g[d], root);
      g[0] = gf_mul(g[0], root);
    end
    return g;
  endfunction

  function automatic rs_pow_t rs_powers(int unsigned nsym);
    rs_gen_t g;
    rs_rem_t r;
    rs_pow_t p;
    gf_t top;
    g = rs_generator(nsym);
    r = '0;
    r[0] = 8'h01;
    for (int unsigned n = 0; n < RS_LANE + RS_PAR_MAX; n++) begin
      p[n] = r;
      top  = r[nsym-1];
      for (int d = RS_PAR_MAX - 1; d > 0; d--) begin
        r[d] = (d < int'(nsym)) ? (r[d-1] ^ gf_mul(top, g[d])) : 8'h00;
      end
      r[0] = gf_mul(top, g[0]);
    end
    return p;
  endfunction

  // RS UPDATE MASKS
  // One beat moves the state s to (s * x^32 + D) mod g. Input bit layout:
  // data symbol j (j = 0 first, degree 31 - j) at [8j +: 8], state degree u
  // at [256 + 8u +: 8]. Output bit 8i + k is bit k of state degree i.
  // Columns are built first and rows assigned whole, which keeps elaboration
  // of the wide masks fast.
  function automatic rs_upd_mask_t rs_update_mask(int unsigned nsym);
    rs_pow_t p;
    rs_upd_mask_t m;
    logic [RS_STATE_W-1:0] cols[RS_IN_W];
    logic [RS_STATE_W-1:0] col;
    logic [RS_IN_W-1:0] row;
    gf_t coef;
    p = rs_powers(nsym);
    for (int unsigned c = 0; c < RS_IN_W; c++) begin
      col = '0;
      for (int unsigned i = 0; i < nsym; i++) begin
        if (c < RS_DATA_W) coef = p[RS_LANE-1-c/8][i];
        else if ((c - RS_DATA_W) / 8 < nsym) coef = p[RS_LANE+(c-RS_DATA_W)/8][i];
        else coef = 8'h00;
        col[8*i+:8] = gf_mul(gf_t'(1 << (c % 8)), coef);
      end
      cols[c] = col;
    end
    for (int unsigned r = 0; r < RS_STATE_W; r++) begin
      for (int unsigned c = 0; c < RS_IN_W; c++) row[c] = cols[c][r];
      m[r] = row;
    end
    return m;
  endfunction

  // CRC symbols of the last beat: symbol 0 has degree nsym + 1, symbol 1 degree nsym
  function automatic rs_crc_mask_t rs_crc_mask(int unsigned nsym);
    rs_pow_t p;
    rs_crc_mask_t m;
    logic [RS_STATE_W-1:0] cols[RS_CRC_IN_W];
    logic [RS_STATE_W-1:0] col;
    logic [RS_CRC_IN_W-1:0] row;
    p = rs_powers(nsym);
    for (int unsigned c = 0; c < RS_CRC_IN_W; c++) begin
      col = '0;
      for (int unsigned i = 0; i < nsym; i++) begin
        col[8*i+:8] = gf_mul(gf_t'(1 << (c % 8)), p[nsym+1-c/8][i]);
      end
      cols[c] = col;
    end
    for (int unsigned r = 0; r < RS_STATE_W; r++) begin
      for (int unsigned c = 0; c < RS_CRC_IN_W; c++) row[c] = cols[c][r];
      m[r] = row;
    end
    return m;
  endfunction

  // CRC MASKS
  // Raw CRC after the given number of zero bits
  function automatic logic [CRC_W-1:0] crc_zero_bits(logic [CRC_W-1:0] crc, int unsigned bits);
    logic [CRC_W-1:0] c;
    c = crc;
    for (int unsigned i = 0; i < bits; i++) c = c[0] ? ((c >> 1) ^ CRC_POLY_REFL) : (c >> 1);
    return c;
  endfunction

  // Raw CRC after a full beat: input bits {state, beat}
  function automatic crc_beat_mask_t crc_beat_mask();
    crc_beat_mask_t m;
    logic [CRC_W-1:0] cols[CRC_BEAT_IN_W];
    logic [CRC_BEAT_IN_W-1:0] row;
    logic [CRC_W-1:0] col;
    for (int unsigned b = 0; b < 8; b++) begin
      col = crc32_byte('0, 8'(1 << b));
      for (int j = BEAT_BYTES - 1; j >= 0; j--) begin
        cols[8*j+b] = col;
        col = crc32_byte(col, 8'h00);
      end
    end
    for (int unsigned i = 0; i < CRC_W; i++) begin
      cols[BEAT_W+i] = crc_zero_bits(CRC_W'(1) << i, BEAT_W);
    end
    for (int unsigned r = 0; r < CRC_W; r++) begin
      for (int unsigned c = 0; c < CRC_BEAT_IN_W; c++) row[c] = cols[c][r];
      m[r] = row;
    end
    return m;
  endfunction

  // Data part of the last beat, its span right-aligned to byte 59
  function automatic crc_tail_mask_t crc_tail_mask();
    crc_tail_mask_t m;
    logic [CRC_W-1:0] cols[CRC_TAIL_W];
    logic [CRC_TAIL_W-1:0] row;
    logic [CRC_W-1:0] col;
    for (int unsigned b = 0; b < 8; b++) begin
      col = crc32_byte('0, 8'(1 << b));
      for (int j = CRC_TAIL_BYTES - 1; j >= 0; j--) begin
        cols[8*j+b] = col;
        col = crc32_byte(col, 8'h00);
      end
    end
    for (int unsigned r = 0; r < CRC_W; r++) begin
      for (int unsigned c = 0; c < CRC_TAIL_W; c++) row[c] = cols[c][r];
      m[r] = row;
    end
    return m;
  endfunction

  // State carried over the given number of zero bits
  function automatic crc_skip_mask_t crc_step_mask(int unsigned bits);
    crc_skip_mask_t m;
    logic [CRC_W-1:0] cols[CRC_W];
    logic [CRC_W-1:0] row;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      cols[i] = crc_zero_bits(CRC_W'(1) << i, bits);
    end
    for (int unsigned r = 0; r < CRC_W; r++) begin
      for (int unsigned c = 0; c < CRC_W; c++) row[c] = cols[c][r];
      m[r] = row;
    end
    return m;
  endfunction

  // State carried over a span of the given length
  function automatic crc_skip_mask_t crc_skip_mask(int unsigned span_bytes);
    return crc_step_mask(8 * span_bytes);
  endfunction

endpackage
