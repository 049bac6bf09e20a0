// Reed-Solomon decoder types, log and root tables, and log-domain arithmetic.
package kd_rs_pkg;
  import kd_pkg::*;
  import kd_gf_pkg::*;

  // CODE SHAPE
  localparam int unsigned RS_N = 128;  // symbols per codeword
  localparam int unsigned RS_T_MAX = 8;
  localparam int unsigned RS_NSYN = 2 * RS_T_MAX;  // 16 syndromes
  localparam int unsigned RS_LAM_N = RS_T_MAX + 1;  // locator coefficients 0..8
  localparam int unsigned RS_OM_N = RS_T_MAX;  // evaluator coefficients 0..7
  localparam int unsigned RS_CW = 2;  // codewords per flit
  localparam int unsigned RS_SYM_PER_BEAT = BEAT_BYTES / RS_CW;  // 32
  localparam int unsigned RS_HALF = RS_N / 2;  // Chien positions per cycle
  localparam int unsigned RS_POS_W = 7;  // symbol degree 0..127
  localparam int unsigned RS_CNT_W = 4;  // 0..8

  typedef logic [RS_NSYN-1:0][7:0] rs_syn_t;  // [j-1] = S_j
  typedef logic [RS_LAM_N-1:0][7:0] rs_lam_t;
  typedef logic [RS_OM_N-1:0][7:0] rs_om_t;
  typedef logic [RS_POS_W-1:0] rs_pos_t;

  // Tag that travels with a codeword through the solver
  typedef struct packed {
    logic [RX_SLOT_W-1:0] slot;
    logic                 cw;      // 0 even bytes, 1 odd bytes
    logic                 t8;      // 16 parity symbols
    logic                 active;  // nonzero syndromes
  } rs_tag_t;

  // One solved error of a codeword
  typedef struct packed {
    logic    valid;
    rs_pos_t pos;    // degree of the symbol, 127 is the first symbol
    gf_t     value;
  } rs_err_t;

  typedef rs_err_t [RS_T_MAX-1:0] rs_cw_errs_t;

  // Berlekamp-Massey state of one codeword
  localparam int unsigned RS_BM_PE_N = 3 * RS_T_MAX + 1;  // 25 processing elements
  localparam int unsigned RS_BM_K_W = 6;

  typedef struct packed {
    logic [RS_BM_PE_N-1:0][7:0] delta;
    logic [RS_BM_PE_N-1:0][7:0] theta;
    gf_t                        gamma;
    logic [RS_BM_K_W-1:0]       k;      // two's complement, r - 2L
  } rs_bm_state_t;

  // TABLES
  function automatic logic [255:0][7:0] gen_exp_table();
    logic [255:0][7:0] table_v;
    gf_t acc;
    acc = 8'h01;
    for (int e = 0; e < 256; e++) begin
      table_v[e] = acc;
      acc = gf_xtime(acc);
    end
    return table_v;
  endfunction

  function automatic logic [255:0][7:0] gen_log_table();
    logic [255:0][7:0] table_v;
    gf_t acc;
    table_v = '0;
    acc = 8'h01;
    for (int unsigned e = 0; e < 255; e++) begin
      table_v[acc] = e[7:0];
      acc = gf_xtime(acc);
    end
    return table_v;
  endfunction

  localparam logic [255:0][7:0] GF_EXP = gen_exp_table();  // entry 255 is alpha^255 = 1
  localparam logic [255:0][7:0] GF_LOG = gen_log_table();  // entry 0 unused

  // Roots of y^2 + y = c, indexed by log c: log y and log (y + 1) of the smaller root
  // y, and whether a root exists. Three tables keep each ROM within 4,096 bits.
  function automatic logic [255:0][16:0] gen_quad_table();
    logic [255:0][16:0] table_v;
    logic [255:0][7:0] log_v;
    gf_t c;
    gf_t y;
    log_v   = gen_log_table();
    table_v = '0;
    for (int unsigned i = 2; i < 256; i++) begin
      y = i[7:0];
      c = gf_mul(y, y) ^ y;
      if (!table_v[log_v[c]][16]) begin
        table_v[log_v[c]] = {1'b1, log_v[y], log_v[y^8'h01]};
        if (log_v[c] == 8'd0) table_v[255] = table_v[0];
      end
    end
    return table_v;
  endfunction

  function automatic logic [255:0][7:0] quad_field(logic upper);
    logic [255:0][16:0] full;
    logic [255:0][ 7:0] res;
    full = gen_quad_table();
    for (int unsigned i = 0; i < 256; i++) res[i] = upper ? full[i][15:8] : full[i][7:0];
    return res;
  endfunction

  function automatic logic [255:0] quad_root_table();
    logic [255:0][16:0] full;
    logic [255:0] res;
    full = gen_quad_table();
    for (int unsigned i = 0; i < 256; i++) res[i] = full[i][16];
    return res;
  endfunction

  localparam logic [255:0][7:0] GF_QUAD_Y1 = quad_field(1'b1);
  localparam logic [255:0][7:0] GF_QUAD_Y2 = quad_field(1'b0);
  localparam logic [255:0] GF_QUAD_OK = quad_root_table();

  function automatic gf_t gf_log(gf_t a);
    return GF_LOG[a];
  endfunction

  // Index 255 stands for 0 in the ones' complement log arithmetic below
  function automatic gf_t gf_exp(logic [7:0] e);
    return GF_EXP[e];
  endfunction

  function automatic gf_t gf_inv(gf_t a);
    return GF_EXP[~GF_LOG[a]];
  endfunction

  // alpha^e for a constant exponent
  function automatic gf_t gf_apow(int unsigned e);
    return GF_EXP[e%255];
  endfunction

  // Product with the constant alpha^e
  function automatic gf_t gf_mul_apow(gf_t a, int unsigned e);
    return gf_mul(a, GF_EXP[e%255]);
  endfunction

  function automatic gf_t gf_xor32(logic [31:0][7:0] terms);
    gf_t acc;
    acc = '0;
    for (int i = 0; i < 32; i++) acc = acc ^ terms[i];
    return acc;
  endfunction

  // LOG ARITHMETIC MODULO 255
  // Ones' complement: the sum wraps with an end-around carry, ~a is -a, and 255 is a second zero.
  // The end-around carry selects between a + b and a + b + 1, computed side by side
  function automatic logic [7:0] log_add(logic [7:0] a, logic [7:0] b);
    logic [8:0] sum;
    logic [7:0] sum_inc;
    sum = {1'b0, a} + {1'b0, b};
    sum_inc = a + b + 8'd1;
    return sum[8] ? sum_inc : sum[7:0];
  endfunction

  function automatic logic [7:0] log_sub(logic [7:0] a, logic [7:0] b);
    return log_add(a, ~b);
  endfunction

  function automatic logic [7:0] log_dbl(logic [7:0] a);
    return {a[6:0], a[7]};
  endfunction

  function automatic logic [7:0] log_norm(logic [7:0] a);
    return (a == 8'hFF) ? 8'h00 : a;
  endfunction

  // STATUS ASSEMBLY
  // Codeword error e of codeword c lands in status entry 8c + e. Degree p is symbol 127 - p,
  // which is flit byte 2 * (127 - p) + c.
  function automatic logic [7:0] err_byte(rs_pos_t pos, logic cw);
    return {~pos, cw};
  endfunction

  function automatic kd_dec_status_t status_errs(kd_dec_status_t base, rs_cw_errs_t errs_a,
                                                 rs_cw_errs_t errs_b, logic uncorrectable,
                                                 kd_width_e width);
    kd_dec_status_t st;
    rs_cw_errs_t cw_errs;
    logic [7:0] byte_idx;
    logic [3:0] lane;
    logic [4:0] count;
    st = base;
    count = '0;
    st.lane_hits = '0;
    st.beat0_touched = 1'b0;
    for (int c = 0; c < RS_CW; c++) begin
      cw_errs = (c == 0) ? errs_a : errs_b;
      for (int e = 0; e < RS_T_MAX; e++) begin
        byte_idx = err_byte(cw_errs[e].pos, 1'(c));
        st.errs[c*RS_T_MAX+e].valid = cw_errs[e].valid && !uncorrectable;
        st.errs[c*RS_T_MAX+e].pos = byte_idx;
        st.errs[c*RS_T_MAX+e].value = cw_errs[e].value;
        lane = (width == WIDTH_X8) ? {1'b0, byte_idx[4:2]} : byte_idx[5:2];
        if (cw_errs[e].valid && !uncorrectable) begin
          count = count + 5'd1;
          st.lane_hits[lane] = 1'b1;
          if (byte_idx[7:6] == 2'd0) st.beat0_touched = 1'b1;
        end
      end
    end
    st.err_count = count;
    st.uncorrectable = uncorrectable;
    st.corrected = (count != '0);
    return st;
  endfunction

endpackage
