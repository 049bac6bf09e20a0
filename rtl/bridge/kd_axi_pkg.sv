// AXI widths and the record layouts of the four AXI classes on the link.
package kd_axi_pkg;

  // Each bridge module uses part of these constants.
  // verilator lint_off UNUSEDPARAM

  // AXI WIDTHS
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_IDS = 1 << AXI_ID_W;

  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // Transactions outstanding in each direction on each port
  localparam int unsigned AXI_MAX_OUTSTANDING = 32;
  localparam int unsigned AXI_TAB_W = $clog2(AXI_MAX_OUTSTANDING);
  localparam int unsigned AXI_CNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);

  // RECORDS
  // A message is a sequence of records of whole 32-bit words, packed without gaps
  // from byte 0 of its first line.
  localparam int unsigned REC_ADDR_WORDS = 4;  // AW or AR descriptor
  localparam int unsigned REC_BEAT_WORDS = 9;  // W or R beat
  localparam int unsigned REC_RESP_WORDS = 1;  // B
  localparam int unsigned REC_WORDS_W = 4;

  // Beat records per message before the message is closed
  localparam int unsigned MSG_MAX_BEATS = 16;

  // A message line as 32-bit words
  localparam int unsigned LINE_WORDS = kd_pkg::LINE_W / 32;
  typedef logic [LINE_WORDS-1:0][31:0] kd_line_words_t;

  typedef struct packed {
    logic [23:0]           rsvd_region;  // [127:104]
    logic [3:0]            region;       // [103:100]
    logic [3:0]            qos;          // [99:96]
    logic                  rsvd_prot;    // [95]
    logic [2:0]            prot;         // [94:92]
    logic [3:0]            cache;        // [91:88]
    logic [1:0]            rsvd_burst;   // [87:86]
    logic [1:0]            burst;        // [85:84]
    logic                  lock;         // [83]
    logic [2:0]            size;         // [82:80]
    logic [1:0]            rsvd_id;      // [79:78]
    logic [AXI_ID_W-1:0]   id;           // [77:72]
    logic [AXI_LEN_W-1:0]  len;          // [71:64]
    logic [AXI_ADDR_W-1:0] addr;         // [63:0]
  } kd_axi_addr_rec_t;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;  // word 8
    logic [AXI_DATA_W-1:0] data;  // words 0 to 7
  } kd_axi_w_rec_t;

  typedef struct packed {
    logic [22:0]         rsvd;  // [31:9]
    logic                last;  // [8]
    logic [1:0]          resp;  // [7:6]
    logic [AXI_ID_W-1:0] id;    // [5:0]
  } kd_axi_r_info_t;

  typedef struct packed {
    kd_axi_r_info_t        info;  // word 8
    logic [AXI_DATA_W-1:0] data;  // words 0 to 7
  } kd_axi_r_rec_t;

  typedef struct packed {
    logic [23:0]         rsvd;  // [31:8]
    logic [1:0]          resp;  // [7:6]
    logic [AXI_ID_W-1:0] id;    // [5:0]
  } kd_axi_b_rec_t;

  // Address channel payload as seen on the AXI ports
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic [3:0]            region;
  } kd_axi_ax_t;

  function automatic kd_axi_addr_rec_t ax_to_rec(kd_axi_ax_t ax);
    kd_axi_addr_rec_t rec;
    rec        = '0;
    rec.addr   = ax.addr;
    rec.len    = ax.len;
    rec.id     = ax.id;
    rec.size   = ax.size;
    rec.lock   = ax.lock;
    rec.burst  = ax.burst;
    rec.cache  = ax.cache;
    rec.prot   = ax.prot;
    rec.qos    = ax.qos;
    rec.region = ax.region;
    return rec;
  endfunction

  // verilator lint_on UNUSEDPARAM

  // Word j of the result is word j - amount of the line, modulo the line
  function automatic kd_line_words_t rotate_words(kd_line_words_t line, logic [3:0] amount);
    kd_line_words_t rotated;
    kd_line_words_t step;
    rotated = line;
    for (int s = 0; s < 4; s++) begin
      for (int j = 0; j < LINE_WORDS; j++) begin
        step[j] = rotated[(j+LINE_WORDS-(1<<s))%LINE_WORDS];
      end
      if (amount[s]) rotated = step;
    end
    return rotated;
  endfunction

  // Reserved descriptor bits are ignored on receipt.
  // verilator lint_off UNUSEDSIGNAL
  function automatic kd_axi_ax_t rec_to_ax(kd_axi_addr_rec_t rec);
    kd_axi_ax_t ax;
    ax.id     = rec.id;
    ax.addr   = rec.addr;
    ax.len    = rec.len;
    ax.size   = rec.size;
    ax.burst  = rec.burst;
    ax.lock   = rec.lock;
    ax.cache  = rec.cache;
    ax.prot   = rec.prot;
    ax.qos    = rec.qos;
    ax.region = rec.region;
    return ax;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
