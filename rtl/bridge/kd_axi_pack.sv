// Packs word records into 64-byte message lines, each message starting on a new line.
module kd_axi_pack
  import kd_pkg::*;
  import kd_axi_pkg::*;
#(
    parameter int unsigned REC_WORDS = 9,
    parameter bit          SINGLE    = 1'b0  // every message is one record
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_rec_valid,
    output logic                        o_rec_ready,
    output logic     [             5:0] o_room,
    input  logic     [REC_WORDS*32-1:0] i_rec_data,
    input  logic     [             3:0] i_rec_words,
    input  logic                        i_rec_eom,
    output logic                        o_line_valid,
    input  logic                        i_line_ready,
    output kd_line_t                    o_line
);

  localparam int unsigned BUF_LINES = 2;
  localparam int unsigned BUF_WORDS = BUF_LINES * LINE_WORDS;
  localparam int unsigned FILL_W = $clog2(BUF_WORDS + 1);

  logic take;
  logic accept;

  assign take   = o_line_valid && i_line_ready;
  // A record is offered only when it fits
  assign accept = i_rec_valid;

  if (SINGLE) begin : g_single
    // ONE RECORD PER LINE
    logic lines_full;
    logic lines_empty;
    logic [REC_WORDS*32-1:0] line_rec;

    // verilator lint_off PINCONNECTEMPTY
    // Occupancy is not needed; full and empty suffice.
    kd_fifo #(
        .WIDTH(REC_WORDS * 32),
        .DEPTH(2)
    ) u_lines (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_push (accept),
        .i_data (i_rec_data),
        .o_full (lines_full),
        .i_pop  (take),
        .o_data (line_rec),
        .o_empty(lines_empty),
        .o_count()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign o_rec_ready  = !lines_full;
    assign o_room       = lines_full ? '0 : 6'(REC_WORDS);
    assign o_line_valid = !lines_empty;

    always_comb begin
      o_line.data  = LINE_W'(line_rec);
      o_line.som   = 1'b1;
      o_line.eom   = 1'b1;
      o_line.bytes = 6'(4 * REC_WORDS - 1);
    end

`ifndef SYNTHESIS
    a_single_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rec_valid |-> i_rec_eom && (32'(i_rec_words) == REC_WORDS));
`endif

  end else begin : g_stream
    // Two lines of words; line 0 leaves first
    logic [BUF_WORDS-1:0][31:0] words_r;
    logic [BUF_WORDS-1:0][31:0] words_nxt;
    logic [FILL_W-1:0] fill_r;
    logic [FILL_W-1:0] fill_nxt;
    logic [BUF_LINES-1:0] som_r;
    logic [BUF_LINES-1:0] som_nxt;
    logic [BUF_LINES-1:0] eom_r;
    logic [BUF_LINES-1:0] eom_nxt;
    logic [BUF_LINES-1:0][5:0] bytes_r;
    logic [BUF_LINES-1:0][5:0] bytes_nxt;
    logic start_r;  // the next record opens a message
    logic start_nxt;

    kd_line_words_t rec_line;
    kd_line_words_t rec_rotated;
    logic [FILL_W-1:0] base;
    logic [FILL_W-1:0] rec_end;
    logic [4:0] last_word;

    assign o_line_valid = (fill_r >= FILL_W'(LINE_WORDS));
    assign o_rec_ready = (fill_r <= FILL_W'(BUF_WORDS - REC_WORDS));
    assign o_room = 6'(BUF_WORDS) - 6'(fill_r);

    // OUTPUT LINE
    always_comb begin
      o_line.data  = words_r[LINE_WORDS-1:0];
      o_line.som   = som_r[0];
      o_line.eom   = eom_r[0];
      o_line.bytes = eom_r[0] ? bytes_r[0] : 6'd63;
    end

    // RECORD ALIGNMENT
    // The record is rotated to its word offset within a line, so each buffer word chooses only
    // between its old value and one rotated word. A take moves the fill by a whole line, so the
    // offset comes straight from fill_r.
    always_comb begin
      rec_line = '0;
      rec_line[REC_WORDS-1:0] = i_rec_data;
      rec_rotated = rotate_words(rec_line, fill_r[3:0]);
    end

    // SHIFT OUT, THEN APPEND
    always_comb begin
      words_nxt = words_r;
      fill_nxt  = fill_r;
      som_nxt   = som_r;
      eom_nxt   = eom_r;
      bytes_nxt = bytes_r;
      start_nxt = start_r;
      last_word = '0;

      if (take) begin
        words_nxt[LINE_WORDS-1:0] = words_r[BUF_WORDS-1:LINE_WORDS];
        words_nxt[BUF_WORDS-1:LINE_WORDS] = '0;
        fill_nxt = fill_r - FILL_W'(LINE_WORDS);
        som_nxt = {1'b0, som_r[1]};
        eom_nxt = {1'b0, eom_r[1]};
        bytes_nxt = {6'd0, bytes_r[1]};
      end

      base    = fill_nxt;
      rec_end = base + FILL_W'(i_rec_words);

      if (accept) begin
        for (int w = 0; w < BUF_WORDS; w++) begin
          if ((FILL_W'(w) >= base) && (FILL_W'(w) < rec_end)) begin
            words_nxt[w] = rec_rotated[w%LINE_WORDS];
          end
        end
        if (start_r) som_nxt[base[4]] = 1'b1;
        start_nxt = i_rec_eom;
        fill_nxt  = rec_end;
        if (i_rec_eom) begin
          // Pad to the line boundary so that the next message starts a new line.
          last_word = 5'(rec_end - 1'b1);
          eom_nxt[last_word[4]] = 1'b1;
          bytes_nxt[last_word[4]] = {last_word[3:0], 2'b11};
          fill_nxt = (rec_end + FILL_W'(LINE_WORDS - 1)) & ~FILL_W'(LINE_WORDS - 1);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        fill_r  <= '0;
        som_r   <= '0;
        eom_r   <= '0;
        bytes_r <= '0;
        start_r <= 1'b1;
      end else begin
        fill_r  <= fill_nxt;
        som_r   <= som_nxt;
        eom_r   <= eom_nxt;
        bytes_r <= bytes_nxt;
        start_r <= start_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      words_r <= words_nxt;
    end

`ifndef SYNTHESIS
    a_fill_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= BUF_WORDS);
`endif

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid |-> (i_rec_words != 0) && (32'(i_rec_words) <= REC_WORDS));
  a_rec_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> 6'(i_rec_words) <= o_room);
  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   o_line_valid && !i_line_ready |=> o_line_valid && $stable(
      o_line
  ));
`endif

endmodule
