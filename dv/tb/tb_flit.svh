// FLIT LAYOUT
localparam int FT_IDLE = 0;
localparam int FT_PAYLOAD = 1;
localparam int FT_CONTROL = 2;
localparam int FT_SPLIT = 3;  // payload with a segment boundary at word 32

localparam int SK_NULL = 0;
localparam int SK_CONTROL = 1;
localparam int SK_LL_WIN = 2;

localparam int FLIT_BYTES = 256;

function automatic bit is_payload_type(int ftype);
  return ftype == FT_PAYLOAD || ftype == FT_SPLIT;
endfunction

// HEADER WORD FIELDS
function automatic int hdr_ftype(bit [31:0] h);
  return int'(h[1:0]);
endfunction

function automatic int hdr_seq(bit [31:0] h);
  return int'(h[12:3]);
endfunction

function automatic int hdr_ack(bit [31:0] h);
  return int'(h[19:13]);
endfunction

function automatic bit hdr_nak(bit [31:0] h);
  return h[20];
endfunction

function automatic int fec_t(int fec);
  return (fec == 2) ? 8 : (fec == 1) ? 4 : 0;
endfunction

function automatic string mode_str(int fec, int width);
  return
      $sformatf("%s/%s", (fec == 0) ? "fec-off" : (fec == 1) ? "p8" : "p16", width ? "x8" : "x16");
endfunction

typedef struct {
  int word;
  int kind;
  bit som;
  bit eom;
  int len;
  int dwords;
} kd_seg_t;

class kd_flit;
  byte unsigned b[FLIT_BYTES];
  int fec;

  function int t();
    return fec_t(fec);
  endfunction

  function bit [31:0] word(int w);
    return {b[4*w+3], b[4*w+2], b[4*w+1], b[4*w]};
  endfunction

  function void set_word(int w, bit [31:0] v);
    for (int j = 0; j < 4; j++) b[4*w+j] = v[8*j+:8];
  endfunction

  // HEADER FIELDS
  function int ftype();
    return hdr_ftype(word(0));
  endfunction

  function bit ll();
    bit [31:0] h;
    h = word(0);
    return h[2];
  endfunction

  function int seq();
    return hdr_seq(word(0));
  endfunction

  function int ack();
    return hdr_ack(word(0));
  endfunction

  function bit nak();
    return hdr_nak(word(0));
  endfunction

  function int credit_class();
    bit [31:0] h;
    h = word(0);
    return int'(h[23:21]);
  endfunction

  function int credit_count();
    bit [31:0] h;
    h = word(0);
    return int'(h[31:24]);
  endfunction

  // LL window of an x8 flit: kind 2 header of 15 words at word 32, descriptor at word 33
  function bit win_fmt();
    return ftype() == FT_IDLE || ftype() == FT_CONTROL || ftype() == FT_SPLIT;
  endfunction

  function bit win();
    return win_fmt() && word(32) == {16'h0, 8'(15), 4'h0, 4'(SK_LL_WIN)};
  endfunction

  function int ll_tag();
    return int'(b[4]);
  endfunction

  function int ll_len();
    return int'(b[5] & 8'h3F);
  endfunction

  function int bulk_end();
    return 62 - t();
  endfunction

  // CHECK WORDS
  function bit [31:0] crc_calc();
    bit [31:0] c;
    int n;
    n = 252 - 4 * t();
    c = '1;
    for (int i = 0; i < n; i++) c = kd_crc32::step(c, b[i]);
    return ~c;
  endfunction

  function bit crc_ok();
    return crc_calc() == word(63 - t());
  endfunction

  // All 2t syndromes of both codewords are zero
  function bit rs_ok();
    byte unsigned s;
    byte unsigned a;
    int tt;
    tt = t();
    if (tt == 0) return 1;
    for (int cw = 0; cw < 2; cw++) begin
      for (int j = 1; j <= 2 * tt; j++) begin
        a = kd_gf::alpha_pow(j);
        s = 0;
        for (int i = 0; i < 128; i++) s = kd_gf::mul(s, a) ^ b[2*i+cw];
        if (s != 0) return 0;
      end
    end
    return 1;
  endfunction

  // Fill CRC and parity (testbench self-check only)
  function void seal();
    byte unsigned g[17];
    byte unsigned rem[16];
    byte unsigned fb;
    int tt;
    int np;
    set_word(63 - t(), crc_calc());
    tt = t();
    if (tt == 0) return;
    np = 2 * tt;
    // generator (x + alpha^1) ... (x + alpha^2t), g[d] is the coefficient of x^d
    for (int d = 0; d < 17; d++) g[d] = 0;
    g[0] = 1;
    for (int j = 1; j <= np; j++) begin
      for (int d = j; d >= 1; d--) g[d] = g[d-1] ^ kd_gf::mul(g[d], kd_gf::alpha_pow(j));
      g[0] = kd_gf::mul(g[0], kd_gf::alpha_pow(j));
    end
    for (int cw = 0; cw < 2; cw++) begin
      for (int d = 0; d < 16; d++) rem[d] = 0;
      for (int i = 0; i < 128 - np; i++) begin
        fb = b[2*i+cw] ^ rem[np-1];
        for (int d = np - 1; d >= 1; d--) rem[d] = rem[d-1] ^ kd_gf::mul(fb, g[d]);
        rem[0] = kd_gf::mul(fb, g[0]);
      end
      for (int k = 0; k < np; k++) b[2*(128-np+k)+cw] = rem[np-1-k];
    end
  endfunction

  // SEGMENTS
  // Walks the bulk area; returns 0 with a reason when the segments do not tile it.
  function bit parse(output kd_seg_t segs[$], output string err);
    int w;
    int last;
    bit [31:0] h;
    kd_seg_t s;
    segs = {};
    err = "";
    w = ll() ? 16 : 1;
    last = bulk_end();
    while (w <= last) begin
      h = word(w);
      s.word = w;
      s.kind = int'(h[3:0]);
      s.som = h[4];
      s.eom = h[5];
      s.len = int'(h[15:8]);
      if (h[31:16] != 0 || h[7:6] != 0) begin
        err = $sformatf("segment header word %0d has reserved bits set (%08h)", w, h);
        return 0;
      end
      if (s.kind == SK_NULL || s.kind == SK_LL_WIN) s.dwords = s.len;
      else if (s.kind == SK_CONTROL) s.dwords = (s.len + 3) / 4;
      else if (s.kind >= 8) begin
        if (s.len < 1 || s.len > 244) begin
          err = $sformatf("bulk segment word %0d has length %0d", w, s.len);
          return 0;
        end
        s.dwords = (s.len + 3) / 4;
      end else begin
        err = $sformatf("segment word %0d has kind %0d", w, s.kind);
        return 0;
      end
      if (w + s.dwords > last) begin
        err = $sformatf(
            "segment word %0d (kind %0d, %0d words) runs past bulk end %0d",
            w,
            s.kind,
            s.dwords,
            last
        );
        return 0;
      end
      segs.push_back(s);
      w = w + 1 + s.dwords;
    end
    return 1;
  endfunction

  function string hdr_str();
    return $sformatf(
        "type %0d ll %0d seq %0d ack %0d nak %0d credit %0d:%0d",
        ftype(),
        ll(),
        seq(),
        ack(),
        nak(),
        credit_class(),
        credit_count()
    );
  endfunction

  function kd_flit copy();
    kd_flit f;
    f = new();
    f.b = b;
    f.fec = fec;
    return f;
  endfunction
endclass

// Cycle within the flit and logical lane that carry flit byte p
function automatic void flit_byte_place(int p, int width, output int cyc, output int lane);
  if (width == 0) begin
    cyc  = p / 64;
    lane = (p % 64) / 4;
  end else begin
    cyc  = 2 * (p / 64) + (p % 64) / 32;
    lane = ((p % 64) / 4) % 8;
  end
endfunction

// Builds a flit from the lane words of its cycles.
// Byte b lies in beat b/64; x16 sends a beat per cycle, x8 half a beat on lanes 0 to 7.
function automatic void flit_assemble(kd_flit f, input bit [17:0][31:0] cyc[8], input int width);
  int c;
  int lane;
  for (int p = 0; p < FLIT_BYTES; p++) begin
    flit_byte_place(p, width, c, lane);
    f.b[p] = cyc[c][lane][8*(p%4)+:8];
  end
endfunction
