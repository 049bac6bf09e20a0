// GLOBAL STATE
longint unsigned tb_cycle;
int unsigned tb_errors;
int unsigned tb_error_limit = 40;

function automatic void tb_error(string msg);
  tb_errors++;
  $display("ERROR @%0d: %s", tb_cycle, msg);
  if (tb_errors >= tb_error_limit) begin
    $display("@%0d: error limit reached", tb_cycle);
    $display("TEST FAILED");
    $fatal(1, "error limit reached");
  end
endfunction

function automatic void tb_note(string msg);
  $display("@%0d: %s", tb_cycle, msg);
endfunction

// RANDOM NUMBERS
// xorshift64* per component, so that one component's draws never shift another's
class kd_rng;
  local bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
    void'(next());
  endfunction

  function bit [63:0] next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // 0 .. n-1
  function int unsigned below(int unsigned n);
    bit [63:0] r;
    if (n == 0) return 0;
    r = next();
    return int'(r[63:32] % n);
  endfunction

  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit chance(int unsigned num, int unsigned den);
    return below(den) < num;
  endfunction

  function bit [31:0] word();
    bit [63:0] r;
    r = next();
    return r[63:32];
  endfunction

  function byte unsigned nonzero_byte();
    return byte'(1 + below(255));
  endfunction
endclass

// CRC-32 (zlib)
class kd_crc32;
  static bit [31:0] table_q[256];
  static bit built;

  static function void build();
    bit [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      table_q[i] = c;
    end
    built = 1;
  endfunction

  static function bit [31:0] step(bit [31:0] c, byte unsigned data);
    return table_q[(c^32'(data))&32'hFF] ^ (c >> 8);
  endfunction

  // Known answer: CRC-32 of "123456789" is 0xCBF43926
  static function bit self_check();
    string s;
    bit [31:0] c;
    if (!built) build();
    s = "123456789";
    c = '1;
    for (int i = 0; i < s.len(); i++) c = step(c, byte'(s[i]));
    return ~c == 32'hCBF4_3926;
  endfunction
endclass

// GF(2^8), field polynomial 0x11D, alpha = 0x02
class kd_gf;
  static byte unsigned exp_q[512];
  static int log_q[256];
  static bit built;

  static function void build();
    int x;
    x = 1;
    for (int i = 0; i < 255; i++) begin
      exp_q[i] = byte'(x);
      log_q[x] = i;
      x = x << 1;
      if ((x & 256) != 0) x = x ^ 'h11D;
    end
    for (int i = 255; i < 512; i++) exp_q[i] = exp_q[i-255];
    log_q[0] = -1;
    built = 1;
  endfunction

  static function byte unsigned mul(byte unsigned a, byte unsigned b);
    if (a == 0 || b == 0) return 0;
    return exp_q[log_q[a]+log_q[b]];
  endfunction

  static function byte unsigned alpha_pow(int e);
    return exp_q[e%255];
  endfunction
endclass

// HISTOGRAM
class kd_hist;
  string name;
  int unsigned counts[int];
  int unsigned n;
  int max_v;
  int min_v;
  longint sum;

  function new(string name);
    this.name = name;
    max_v = -1000000;
    min_v = 1000000;
  endfunction

  function void add(int v);
    if (counts.exists(v)) counts[v]++;
    else counts[v] = 1;
    n++;
    sum += v;
    if (v > max_v) max_v = v;
    if (v < min_v) min_v = v;
  endfunction

  function int worst();
    return (n == 0) ? 0 : max_v;
  endfunction

  function void print();
    int k;
    if (n == 0) begin
      $display("histogram %s: no samples", name);
      return;
    end
    $display("histogram %s: %0d samples, min %0d, mean %0.2f, max %0d", name, n, min_v,
             real'(sum) / real'(n), max_v);
    if (counts.first(k)) begin
      do $display("  %s %4d : %0d", name, k, counts[k]); while (counts.next(k));
    end
  endfunction
endclass

// AXI BURST ADDRESSING (AMBA AXI4, A3.4.1)
function automatic bit [63:0] axi_beat_addr(bit [63:0] start, bit [7:0] len, bit [2:0] size,
                                            bit [1:0] burst, int k);
  bit [63:0] nb;
  bit [63:0] aligned;
  bit [63:0] wrap_bytes;
  bit [63:0] lower;
  bit [63:0] a;
  nb = 64'(1) << size;
  aligned = start & ~(nb - 1);
  case (burst)
    2'd0: return start;
    2'd2: begin
      wrap_bytes = nb * (64'(len) + 1);
      lower = start & ~(wrap_bytes - 1);
      a = aligned + 64'(k) * nb;
      if (a >= lower + wrap_bytes) a = a - wrap_bytes;
      return a;
    end
    default: return (k == 0) ? start : aligned + 64'(k) * nb;
  endcase
endfunction

// Active byte lanes of one beat on the 32-byte bus
function automatic bit [31:0] axi_lane_mask(bit [63:0] addr, bit [2:0] size);
  int nb;
  int lo;
  int hi;
  bit [31:0] m;
  nb = 1 << size;
  lo = int'(addr[4:0]);
  hi = int'((addr & ~(64'(nb) - 1)) & 64'h1F) + nb - 1;
  m  = '0;
  for (int i = lo; i <= hi && i < 32; i++) m[i] = 1'b1;
  return m;
endfunction

// Contents of memory that no write has touched
function automatic byte unsigned mem_hash(bit [63:0] addr);
  bit [63:0] x;
  x = addr * 64'h9E37_79B9_7F4A_7C15;
  x = x ^ (x >> 29);
  x = x * 64'hBF58_476D_1CE4_E5B9;
  return x[39:32];
endfunction

// Cycles before the first flit of a bring-up in which a transfer may go either way
localparam int UP_EDGE = 8;
