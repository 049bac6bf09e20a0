// Types shared by the transmit link layer modules.
package kd_ltx_pkg;

  import kd_pkg::*;

  localparam int unsigned MSGQ_DEPTH = 8;
  localparam int unsigned MSG_PTR_W = $clog2(MSGQ_DEPTH) + 1;
  localparam int unsigned MAX_SEG_WORDS = 61;

  // Message descriptor seen by the planner
  typedef struct packed {
    logic       exists;
    logic       done;    // message end is queued
    logic [7:0] words;   // words queued so far, mod 256
    logic [1:0] bytes;   // bytes in the last word minus one
  } kd_msg_desc_t;

  // One segment placed in a beat
  typedef struct packed {
    logic        valid;
    logic        is_null;
    logic [2:0]  cls;
    logic [3:0]  pos;      // header word within the beat
    logic [4:0]  words;    // data words after the header within this beat
    logic [4:0]  base;     // window words of this class used earlier in the beat
    kd_seg_hdr_t hdr;
  } kd_plan_seg_t;

  // Bulk layout of one beat
  typedef struct packed {
    logic         valid;
    logic [1:0]   beat;
    logic [3:0]   first;       // first bulk word within the beat
    logic [4:0]   cont_words;  // words of a segment begun in an earlier beat
    logic [2:0]   cont_cls;
    kd_plan_seg_t seg1;
    kd_plan_seg_t seg2;
  } kd_plan_beat_t;

  // Flit kinds chosen at the slot decision
  typedef enum logic [2:0] {
    FK_NONE    = 3'd0,
    FK_NEW     = 3'd1,  // payload or idle, packed now
    FK_LL_ONLY = 3'd2,  // idle flit inserted for a waiting LL message
    FK_CONTROL = 3'd3,
    FK_REPLAY  = 3'd4
  } kd_flit_kind_e;

endpackage
