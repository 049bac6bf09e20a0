// GF(2^8) arithmetic over x^8+x^4+x^3+x^2+1 and the zlib CRC-32 step, shared by encoder and decoder.
package kd_gf_pkg;

  localparam logic [8:0] GF_POLY = 9'h11D;
  localparam logic [31:0] CRC_POLY_REFL = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  typedef logic [7:0] gf_t;

  // Multiply by x modulo the field polynomial
  function automatic gf_t gf_xtime(gf_t a);
    return a[7] ? ((a << 1) ^ GF_POLY[7:0]) : (a << 1);
  endfunction

  // General product; unrolls to an AND-XOR network
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t acc;
    gf_t shifted;
    acc = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) acc = acc ^ shifted;
      shifted = gf_xtime(shifted);
    end
    return acc;
  endfunction

  // alpha^e for a constant exponent, alpha = x
  function automatic gf_t gf_alpha_pow(int unsigned e);
    gf_t acc;
    acc = 8'h01;
    for (int unsigned i = 0; i < (e % 255); i++) acc = gf_xtime(acc);
    return acc;
  endfunction

  // Reflected CRC-32 over one byte, without init or final XOR
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ CRC_POLY_REFL) : (c >> 1);
    return c;
  endfunction

endpackage
