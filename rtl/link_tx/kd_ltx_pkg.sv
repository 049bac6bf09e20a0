// Types shared by the transmit link layer modules.
package kd_ltx_pkg;

  import kd_pkg::*;

  localparam int unsigned MSGQ_DEPTH = 16;  // lines per class queue
  localparam int unsigned MSG_PTR_W = $clog2(MSGQ_DEPTH) + 1;
  localparam int unsigned MSG_WORDS_W = 9;  // words of one message, mod 512
  localparam int unsigned DEFICIT_W = 12;
  localparam int unsigned HOLD_W = 2;
  localparam int unsigned REFRESH_CYCLES = 2;  // cycles after a placement before a refresh includes it

  // Message descriptor seen by the planner
  typedef struct packed {
    logic                   exists;
    logic                   done;    // message end is queued
    logic [MSG_WORDS_W-1:0] words;   // words queued so far
    logic [1:0]             bytes;   // bytes in the last word minus one
  } kd_msg_desc_t;

  // Data words a new segment of one class may carry
  typedef struct packed {
    logic [5:0] words;
    logic       eom;    // the message ends with the last of them
  } kd_offer_t;

  // Words of a message that its queue and credit allow, across flits
  typedef struct packed {
    logic [7:0] words;
    logic       eom;    // the message ends with the last of them
    logic [7:0] more;   // words queued past them when the credit was counted, up to 255
    logic       ends;   // the message end is among those queued words
  } kd_bound_t;

  // Offers of one class: its current message and the one after it
  typedef struct packed {
    kd_offer_t  cur;         // in the flit being planned
    kd_offer_t  fresh;       // in the next flit
    kd_bound_t  bound;       // queue and credit only, no line budget
    logic       som;         // the next segment starts the message
    logic       queued;      // words are queued past the planned ones, with or without credit
    logic [1:0] bytes;
    kd_offer_t  next_cur;    // next message, valid when cur ends the current one
    kd_offer_t  next_fresh;
    kd_bound_t  next_bound;
    logic [1:0] next_bytes;
    logic [CREDIT_W-1:0] mark;  // peer's freed count that the credit of the bounds includes
  } kd_class_offer_t;

  // Offer inputs of one class, registered before the credit that has arrived since is counted
  typedef struct packed {
    logic [MSG_WORDS_W-1:0] queued;       // words of the message past the planned ones
    logic                   done;
    logic                   som;
    logic [1:0]             bytes;
    logic [3:0]             offset;       // word in the line of the next one
    logic [2:0]             budget;       // lines the flit may still write
    logic                   fresh;        // for use in the next flit
    logic [CREDIT_W-1:0]    spare;        // credit less the freed count, mod 256
    logic [2:0]             end_lines;    // lines the rest of the message writes
    logic [2:0]             start_lines;  // of them, lines it starts
    logic [MSG_WORDS_W-1:0] next_queued;
    logic                   next_done;
    logic [1:0]             next_bytes;
  } kd_offer_base_t;

  // Second segment of a beat whose offer is settled one cycle later
  typedef struct packed {
    logic       valid;
    logic [2:0] cls;
    logic       same;      // the class of the first segment, next message
    logic       crossed;   // a new pass started since
    kd_offer_t  offer;
    kd_bound_t  bound;
    logic [4:0] here;      // data words in its first beat
    logic [5:0] later;     // data words in later beats
    logic       capped;    // runs to the packed end
  } kd_lazy_t;

  // Picks of one beat with the candidates they select from. The bookkeeping applies it one cycle
  // later, and the packer's plan is built from it then.
  typedef struct packed {
    logic                             valid;       // a beat was planned
    logic [1:0]                       beat;
    logic                             first;       // first bulk beat of its pass
    logic                             old;         // its pass has ended: its lines count in no flit being planned
    logic                             bulk;        // the beat carries bulk
    logic [3:0]                       first_word;  // first bulk word in the beat
    logic [3:0]                       head;        // word of the first header
    logic [4:0]                       room;        // words from it to the beat end, 0 when the continuation covers the beat
    logic [4:0]                       cont_words;
    logic [NUM_CLASSES-1:0]           cont_cls;    // one-hot
    logic [NUM_CLASSES-1:0]           one1;
    logic [NUM_CLASSES-1:0]           one2_other;
    logic [NUM_CLASSES-1:0]           one2_same;
    logic [NUM_CLASSES-1:0][5:0]      len1;
    logic [NUM_CLASSES-1:0][4:0]      here1;
    logic [NUM_CLASSES-1:0]           eom1;
    logic [NUM_CLASSES-1:0]           fills1;
    logic [NUM_CLASSES-1:0][4:0]      here2;
    logic [NUM_CLASSES-1:0]           som;
    logic [NUM_CLASSES-1:0][1:0]      bytes;
    logic [5:0]                       later2;
    logic                             turn_pass;
    logic                             turn_idle;   // the holder passed with nothing queued
    logic                             turn_waits;  // the holder keeps the turn and waits for credit
    logic                             turn_resume; // the turn goes back to the fill holder, without a quantum
    logic [2:0]                       turn;
    logic [2:0]                       turn_new;
    logic                             fill_pass;
    logic                             fill_drop;   // the fill holder lost its turn with nothing on offer
    logic [2:0]                       fill_turn;
    logic [2:0]                       fill_new;
  } kd_pick_t;

  // Beat as planned, before the header and take arithmetic
  typedef struct packed {
    logic       valid;
    logic [3:0] first;
    logic [4:0] cont_words;
    logic [2:0] cont_cls;
    logic       s1_valid;
    logic       s1_bulk;
    logic [2:0] s1_cls;
    logic [3:0] s1_pos;
    logic [4:0] s1_words;  // data words in this beat
    logic [5:0] s1_len;    // bulk: data words in all; null: words that follow
    logic       s1_som;
    logic       s1_eom;
    logic [1:0] s1_bytes;
    logic       s2_valid;
    logic       s2_bulk;
    logic [2:0] s2_cls;
    logic [4:0] s2_here;   // data words in this beat
    logic [5:0] s2_later;  // data words in later beats
    logic       s2_som;
  } kd_raw_beat_t;

  // State of one planning variant
  typedef struct packed {
    // beat loop
    logic                                        cont_valid;
    logic [NUM_CLASSES-1:0]                      cont_cls;    // one-hot
    logic [5:0]                                  cont_rem;    // words still to place from this beat on
    logic [4:0]                                  cont_used;   // of them in this beat
    logic [3:0]                                  head;        // word of the first header in this beat
    logic [NUM_CLASSES-1:0][4:0]                 room;        // words from the first header to the beat end
    logic [NUM_CLASSES-1:0][5:0]                 reach;       // data words after the first header, to the packed end
    logic [NUM_CLASSES-1:0]                      rotate;      // classes at or after the fill rotation start
    logic [2:0]                                  turn;
    logic [2:0]                                  fill_turn;   // leads while the holder waits for credit
    logic                                        fill_ran;    // a fill turn was given in this turn
    logic                                        first_open;  // no segment placed in this flit yet
    logic                                        has_bulk;    // the first bulk beat placed a segment
    logic [NUM_CLASSES-1:0]                      blocked;     // offer settles this cycle
    logic [NUM_CLASSES-1:0][HOLD_W-1:0]          hold;        // cycles until a refresh is current
    logic [NUM_CLASSES-1:0]                      touched;     // placed in this pass
    kd_class_offer_t [NUM_CLASSES-1:0]           offer;
    kd_lazy_t                                    lazy;
    // bookkeeping
    kd_pick_t                                    pend;
    logic [NUM_CLASSES-1:0][MSG_WORDS_W-1:0]     pos;         // words of the message planned
    logic [NUM_CLASSES-1:0]                      mid;         // the message has started
    logic [NUM_CLASSES-1:0][MSG_PTR_W-1:0]       msg;
    logic [NUM_CLASSES-1:0][2:0]                 lines;       // receive lines written in this flit
    logic [NUM_CLASSES-1:0][CREDIT_W-1:0]        sent;        // lines started, mod 256
    logic [NUM_CLASSES-1:0][CREDIT_W-1:0]        credit;      // lines that may still start
    logic [NUM_CLASSES-1:0][DEFICIT_W-1:0]       deficit;
    logic [NUM_CLASSES-1:0][6:0]                 charge;      // words placed, taken from the deficit next
    logic                                        charge_turn_pass;
    logic                                        charge_turn_idle;
    logic                                        charge_turn_waits;
    logic                                        charge_turn_resume;
    logic [2:0]                                  charge_turn;
    logic [2:0]                                  charge_turn_new;  // class that gets the quantum
    logic                                        charge_fill_pass;
    logic                                        charge_fill_drop;
    logic [2:0]                                  charge_fill_turn;
    logic [2:0]                                  charge_fill_new;
  } kd_var_t;

  // Planned beat as the packer assembles it
  typedef struct packed {
    logic                          valid;
    logic [3:0]                    first;        // first bulk word
    logic [4:0]                    cont_words;   // words of a segment begun in an earlier beat
    logic [2:0]                    cont_cls;
    logic                          s1_valid;     // a header at s1_pos
    logic                          s1_bulk;
    logic [2:0]                    s1_cls;
    logic [3:0]                    s1_pos;
    logic [4:0]                    s1_words;     // data words in this beat
    logic [4:0]                    s1_base;      // window words of its class used before it
    kd_seg_hdr_t                   s1_hdr;
    logic                          s2_valid;
    logic                          s2_bulk;
    logic [2:0]                    s2_cls;
    logic [3:0]                    s2_pos;
    logic [4:0]                    s2_words;
    logic [4:0]                    s2_base;
    kd_seg_hdr_t                   s2_hdr;
    logic [NUM_CLASSES-1:0][4:0]   take;
  } kd_plan_beat_t;

  // Flit kinds chosen at the slot decision
  typedef enum logic [2:0] {
    FK_NONE    = 3'd0,
    FK_NEW     = 3'd1,  // payload or idle
    FK_LL_ONLY = 3'd2,  // idle flit inserted for a waiting LL message
    FK_CONTROL = 3'd3,
    FK_REPLAY  = 3'd4
  } kd_flit_kind_e;

  // Flit of a slot, from its decision through assembly
  typedef struct packed {
    kd_flit_kind_e         kind;
    logic                  payload;
    logic                  ll;
    kd_seq_t               seq;
    logic [WORD_IDX_W-1:0] pack_end;
    logic [WORD_IDX_W-1:0] bulk_end;
    kd_mode_t              mode;
    logic [1:0]            ctrl_index;
    kd_mode_t              ctrl_mode;
    logic                  rp_ll;
    logic [WORD_IDX_W-1:0] rp_end;
    logic                  split;       // payload planned in two halves at x8
    logic                  half2;       // its second half was planned
    logic                  win;         // the LL window in beat 2 carries a message
    logic                  cut;
  } kd_slot_flit_t;

  // Bound after more lines of credit have arrived. The words queued past it are added up to the
  // words of those lines, and the message end follows when all of them fit.
  function automatic kd_bound_t credit_bound(input kd_bound_t bound, input logic [CREDIT_W-1:0] arrived);
    kd_bound_t result;
    logic [11:0] credit_words;
    logic [7:0] take;
    logic [8:0] sum;
    result = bound;
    credit_words = {arrived, 4'd0};
    take = (12'(bound.more) <= credit_words) ? bound.more : credit_words[7:0];
    sum = 9'(bound.words) + 9'(take);
    if (!bound.eom && !sum[8]) begin
      result.words = sum[7:0];
      result.more  = bound.more - take;
      result.eom   = bound.ends && (take == bound.more) && (take != 8'd0);
    end
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The offers below need only the words and the end of a bound.

  // Largest offer of a flit that starts fresh, from the queue and credit bound. Five lines would be
  // written only when the message ends past 64 words from the line start, so such an end is held back.
  function automatic kd_offer_t fresh_offer(input kd_bound_t bound);
    kd_offer_t result;
    if (bound.words > 8'd63) begin
      result.words = 6'd63;
      result.eom   = 1'b0;
    end else if (bound.eom && bound.words > 8'd49) begin
      result.words = 6'(bound.words - 8'd1);
      result.eom   = 1'b0;
    end else begin
      result.words = 6'(bound.words);
      result.eom   = bound.eom;
    end
    return result;
  endfunction

  // Bound cut to the lines left in the flit; an end that would write a line too many is held back a word
  function automatic kd_offer_t line_offer(input kd_bound_t bound, input logic [3:0] offset,
                                           input logic [2:0] budget);
    kd_offer_t result;
    logic [7:0] line_cap;
    logic [7:0] eom_cap;
    line_cap = 8'({budget, 4'd0}) + 8'd15 - 8'(offset);
    eom_cap  = 8'({budget, 4'd0}) - 8'(offset);
    if (line_cap > 8'd63) line_cap = 8'd63;
    result.eom = 1'b0;
    if (bound.eom && bound.words <= line_cap) begin
      if (!eom_cap[7] && bound.words <= eom_cap) begin
        result.words = 6'(bound.words);
        result.eom   = 1'b1;
      end else begin
        result.words = 6'(bound.words - 8'd1);
      end
    end else begin
      result.words = (bound.words < line_cap) ? 6'(bound.words) : 6'(line_cap);
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
