// Turns 64-byte message lines back into a window of words for the record parser.
module kd_axi_unpack
  import kd_pkg::*;
  import kd_axi_pkg::*;
#(
    parameter int unsigned REC_WORDS = 9,
    parameter int unsigned SHORT_WORDS = REC_WORDS,  // the other record size the parser takes
    parameter bit SINGLE = 1'b0,  // every message is one record
    localparam int unsigned CNT_W = 6
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_line_valid,
    output logic                        o_line_ready,
    input  kd_line_t                    i_line,
    output logic     [REC_WORDS*32-1:0] o_window,
    output logic     [       CNT_W-1:0] o_count,
    input  logic     [             3:0] i_take
);

  localparam int unsigned BUF_WORDS = 2 * LINE_WORDS;

  logic line_accept;

  assign line_accept = i_line_valid && o_line_ready;

  if (SINGLE) begin : g_single
    // ONE RECORD PER LINE
    logic records_full;
    logic records_empty;

    // verilator lint_off PINCONNECTEMPTY
    // Occupancy is not needed; full and empty suffice.
    kd_fifo #(
        .WIDTH(REC_WORDS * 32),
        .DEPTH(2)
    ) u_records (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_push (line_accept),
        .i_data (i_line.data[REC_WORDS*32-1:0]),
        .o_full (records_full),
        .i_pop  (i_take != '0),
        .o_data (o_window),
        .o_empty(records_empty),
        .o_count()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign o_line_ready = !records_full;
    assign o_count = records_empty ? '0 : CNT_W'(REC_WORDS);

`ifndef SYNTHESIS
    a_single_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_line_valid |-> i_line.som && i_line.eom
                     && (i_line.bytes == 6'(4 * REC_WORDS - 1)));
    a_take_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (i_take == '0) || (32'(i_take) == REC_WORDS));
`endif

  end else begin : g_stream
    logic [BUF_WORDS-1:0][31:0] words_r;
    logic [BUF_WORDS-1:0][31:0] words_nxt;
    logic [BUF_WORDS-1:0][31:0] shifted;
    kd_line_words_t line_rotated;
    logic [CNT_W-1:0] count_r;
    logic [CNT_W-1:0] count_nxt;
    logic [CNT_W-1:0] base;
    logic [CNT_W-1:0] line_end;
    logic [CNT_W-1:0] line_words;
    logic sync_r;  // after a flush, lines are dropped until a message start
    logic sync_nxt;
    logic line_store;

    assign o_line_ready = (count_r <= CNT_W'(LINE_WORDS));
    assign line_store = line_accept && (!sync_r || i_line.som);
    assign line_words = i_line.eom ? CNT_W'(i_line.bytes[5:2]) + 1'b1 : CNT_W'(LINE_WORDS);
    assign o_window = words_r[REC_WORDS-1:0];
    assign o_count = count_r;

    // SHIFT OUT THE TAKEN RECORD
    // A take is 0 or one of the two record sizes, so each word chooses among three.
    always_comb begin
      if (32'(i_take) == REC_WORDS) shifted = words_r >> (32 * REC_WORDS);
      else if (32'(i_take) == SHORT_WORDS) shifted = words_r >> (32 * SHORT_WORDS);
      else shifted = words_r;
    end

    // APPEND THE LINE
    // The line is rotated to the word offset of its first word, so each buffer word chooses only
    // between the shifted word and one rotated line word.
    always_comb begin
      base = count_r - CNT_W'(i_take);
      line_end = base + line_words;
      line_rotated = rotate_words(i_line.data, base[3:0]);
      words_nxt = shifted;
      for (int w = 0; w < BUF_WORDS; w++) begin
        if (line_store && (CNT_W'(w) >= base) && (CNT_W'(w) < line_end)) begin
          words_nxt[w] = line_rotated[w%LINE_WORDS];
        end
      end
      count_nxt = line_store ? line_end : base;
      sync_nxt  = sync_r && !line_store;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        count_r <= '0;
        sync_r  <= 1'b1;
      end else begin
        count_r <= count_nxt;
        sync_r  <= sync_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      words_r <= words_nxt;
    end

`ifndef SYNTHESIS
    a_take_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ((i_take == '0) || (32'(i_take) == REC_WORDS) || (32'(i_take) == SHORT_WORDS))
                     && (CNT_W'(i_take) <= count_r));
`endif

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_whole_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_line_valid |-> (i_line.bytes[1:0] == 2'b11));
  a_partial_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_line_valid && !i_line.eom |-> (i_line.bytes == 6'd63));
  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_line_valid && !o_line_ready |=> i_line_valid && $stable(
      i_line
  ));
`endif

endmodule
