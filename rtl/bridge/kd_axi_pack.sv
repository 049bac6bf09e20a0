// Packs word records into 64-byte message lines, each message starting on a new line.
module kd_axi_pack
  import kd_pkg::*;
#(
    parameter int unsigned REC_WORDS = 9
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_rec_valid,
    output logic                        o_rec_ready,
    input  logic     [REC_WORDS*32-1:0] i_rec_data,
    input  logic     [             3:0] i_rec_words,
    input  logic                        i_rec_eom,
    output logic                        o_line_valid,
    input  logic                        i_line_ready,
    output kd_line_t                    o_line
);

  localparam int unsigned LINE_WORDS = LINE_W / 32;  // 16
  localparam int unsigned BUF_LINES = 2;
  localparam int unsigned BUF_WORDS = BUF_LINES * LINE_WORDS;
  localparam int unsigned FILL_W = $clog2(BUF_WORDS + 1);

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

  logic take;
  logic accept;
  logic [REC_WORDS-1:0][31:0] rec_words;
  logic [FILL_W-1:0] base;
  logic [FILL_W-1:0] rec_end;
  logic [4:0] last_word;

  assign rec_words = i_rec_data;
  assign o_line_valid = (fill_r >= FILL_W'(LINE_WORDS));
  assign take = o_line_valid && i_line_ready;
  assign o_rec_ready = (fill_r <= FILL_W'(BUF_WORDS - REC_WORDS));
  assign accept = i_rec_valid && o_rec_ready;

  // OUTPUT LINE
  always_comb begin
    o_line.data  = words_r[LINE_WORDS-1:0];
    o_line.som   = som_r[0];
    o_line.eom   = eom_r[0];
    o_line.bytes = eom_r[0] ? bytes_r[0] : 6'd63;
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
      for (int k = 0; k < REC_WORDS; k++) begin
        if ((k < 32'(i_rec_words)) && ((32'(base) + k) < BUF_WORDS)) begin
          words_nxt[32'(base)+k] = rec_words[k];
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid |-> (i_rec_words != 0) && (32'(i_rec_words) <= REC_WORDS));
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= BUF_WORDS);
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_rec_valid && !o_rec_ready |=> i_rec_valid);
  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   o_line_valid && !i_line_ready |=> o_line_valid && $stable(
      o_line
  ));
`endif

endmodule
