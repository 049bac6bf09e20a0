// Class offers from the queue descriptors, the line budget and the credit that has arrived.
module kd_pack_offer
  import kd_pkg::*;
  import kd_ltx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input kd_msg_desc_t [NUM_CLASSES-1:0]                  i_desc0,
    input kd_msg_desc_t [NUM_CLASSES-1:0]                  i_desc1,
    input logic         [NUM_CLASSES-1:0][MSG_WORDS_W-1:0] i_pos,
    input logic         [NUM_CLASSES-1:0]                  i_mid,
    input logic         [NUM_CLASSES-1:0][            2:0] i_lines,
    input logic         [NUM_CLASSES-1:0][   CREDIT_W-1:0] i_credit,  // receive lines that may still start
    input logic         [NUM_CLASSES-1:0][   CREDIT_W-1:0] i_freed,   // peer's freed lines counted in i_credit
    input logic         [NUM_CLASSES-1:0]                  i_fresh,   // for use in the next flit

    output kd_class_offer_t [NUM_CLASSES-1:0] o_offer
);

  localparam int unsigned NC = NUM_CLASSES;

  // Bound of a message from its queued words and credit
  function automatic kd_bound_t bound_offer(input logic [MSG_WORDS_W-1:0] queued, input logic done,
                                            input logic [7:0] credit_words);
    kd_bound_t result;
    logic [7:0] words;
    logic [MSG_WORDS_W-1:0] more;
    words = (queued > MSG_WORDS_W'(8'hFF)) ? 8'hFF : 8'(queued);
    if (done && queued != '0 && queued <= MSG_WORDS_W'(credit_words)) begin
      result.words = words;
      result.eom   = 1'b1;
    end else begin
      result.words = (words < credit_words) ? words : credit_words;
      result.eom   = 1'b0;
    end
    more = queued - MSG_WORDS_W'(result.words);
    result.more = (more > MSG_WORDS_W'(8'hFF)) ? 8'hFF : 8'(more);

    // A 256-word message is capped at 255 words and still has its end among the counted ones
    result.ends = done && queued != '0 && more <= MSG_WORDS_W'(8'hFF);
    return result;
  endfunction

  // Words that a number of lines allows from a word offset, without limit from 15 lines on
  function automatic logic [7:0] credit_words(input logic [CREDIT_W-1:0] credit, input logic [3:0] offset);
    if (credit >= CREDIT_W'(15)) return 8'hFF;
    return 8'({credit[3:0], 4'd0}) + ((offset != 4'd0) ? 8'(5'd16 - 5'(offset)) : 8'd0);
  endfunction

  // QUEUE AND LINE STATE
  kd_offer_base_t [NC-1:0] base;
  kd_offer_base_t [NC-1:0] base_r;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      logic [6:0] stop;
      base[c].queued = i_desc0[c].exists ? i_desc0[c].words - i_pos[c] : '0;
      base[c].done = i_desc0[c].done;
      base[c].som = !i_mid[c];
      base[c].bytes = i_desc0[c].bytes;
      base[c].offset = i_pos[c][3:0];
      base[c].budget = i_fresh[c] ? 3'd4 : 3'd4 - i_lines[c];
      base[c].fresh = i_fresh[c];
      base[c].spare = i_credit[c] - i_freed[c];

      // Lines of the rest of the message, used only when it ends in this flit and so is all in the
      // offer. The next message gets the credit left after the lines it starts.
      stop = 7'(base[c].offset) + 7'(base[c].queued[5:0]);
      base[c].end_lines = 3'((stop + 7'd15) >> 4);
      base[c].start_lines = base[c].end_lines - 3'(base[c].offset != 4'd0);
      base[c].next_queued = i_desc1[c].exists ? i_desc1[c].words : '0;
      base[c].next_done = i_desc1[c].done;
      base[c].next_bytes = i_desc1[c].bytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_r <= '0;
    else base_r <= base;
  end

  // OFFERS
  // The credit is taken from the freed count of this cycle, so credit that arrived after the queue
  // state was registered counts too. This is safe because the planner takes an offer only for a
  // class that it has not placed since, and between its placements the credit of a class only grows.
  kd_class_offer_t [NC-1:0] offer;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      logic [CREDIT_W-1:0] credit;
      logic [CREDIT_W-1:0] next_credit;
      kd_offer_t [4:0] next_by_budget;

      // current message
      credit = base_r[c].spare + i_freed[c];
      offer[c].bound = bound_offer(base_r[c].queued, base_r[c].done, credit_words(credit, base_r[c].offset));
      offer[c].cur = line_offer(offer[c].bound, base_r[c].offset, base_r[c].budget);
      offer[c].fresh = base_r[c].fresh ? offer[c].cur : fresh_offer(offer[c].bound);
      offer[c].som = base_r[c].som;
      offer[c].queued = (base_r[c].queued != '0);
      offer[c].bytes = base_r[c].bytes;

      // message after it
      next_credit = (credit >= CREDIT_W'(base_r[c].start_lines)) ? credit - CREDIT_W'(base_r[c].start_lines) : '0;
      offer[c].next_bound = bound_offer(base_r[c].next_queued, base_r[c].next_done, credit_words(next_credit, 4'd0));
      for (int k = 0; k <= 4; k++) next_by_budget[k] = line_offer(offer[c].next_bound, 4'd0, 3'(k));
      offer[c].next_cur = (base_r[c].end_lines <= base_r[c].budget) ?
          next_by_budget[base_r[c].budget-base_r[c].end_lines] : '0;
      offer[c].next_fresh = offer[c].next_cur;
      offer[c].next_bytes = base_r[c].next_bytes;
      offer[c].mark = i_freed[c];
      if (!offer[c].cur.eom) begin
        offer[c].next_cur   = '0;
        offer[c].next_fresh = '0;
        offer[c].next_bound = '0;
      end
    end
  end

  assign o_offer = offer;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NC; c++) begin : g_assert
    a_cur_in_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 8'(offer[c].cur.words) <= offer[c].bound.words);
    // an offer that ends the message holds all of it, at most 63 words
    a_end_is_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer[c].cur.eom |-> MSG_WORDS_W'(offer[c].cur.words) == base_r[c].queued);
    // the end is known only when the bound and the words past it are the whole message
    a_ends_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer[c].bound.ends |-> MSG_WORDS_W'(offer[c].bound.words) + MSG_WORDS_W'(offer[c].bound.more)
        == base_r[c].queued);
    a_next_after_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) offer[c].next_cur.words != '0 |-> offer[c].cur.eom);
  end
`endif

endmodule
