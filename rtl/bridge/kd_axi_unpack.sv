// Turns 64-byte message lines back into a window of words for the record parser.
module kd_axi_unpack
  import kd_pkg::*;
#(
    parameter int unsigned REC_WORDS = 9,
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

  localparam int unsigned LINE_WORDS = LINE_W / 32;  // 16
  localparam int unsigned BUF_WORDS = 2 * LINE_WORDS;

  logic [BUF_WORDS-1:0][31:0] words_r;
  logic [BUF_WORDS-1:0][31:0] words_nxt;
  logic [BUF_WORDS-1:0][31:0] shifted;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic [CNT_W-1:0] base;
  logic [CNT_W-1:0] line_words;
  logic sync_r;  // after a flush, lines are dropped until a message start
  logic sync_nxt;
  logic [LINE_WORDS-1:0][31:0] line_data;
  logic line_accept;
  logic line_store;

  assign o_line_ready = (count_r <= CNT_W'(LINE_WORDS));
  assign line_accept = i_line_valid && o_line_ready;
  assign line_store = line_accept && (!sync_r || i_line.som);
  assign line_data = i_line.data;
  assign line_words = i_line.eom ? CNT_W'(i_line.bytes[5:2]) + 1'b1 : CNT_W'(LINE_WORDS);
  assign o_window = words_r[REC_WORDS-1:0];
  assign o_count = count_r;

  // SHIFT OUT THE TAKEN RECORD, APPEND THE LINE
  always_comb begin
    shifted = words_r >> (32 * 32'(i_take));
    base = count_r - CNT_W'(i_take);
    words_nxt = shifted;
    for (int w = 0; w < BUF_WORDS; w++) begin
      if (line_store && (w >= 32'(base)) && (w < 32'(base) + LINE_WORDS)) begin
        words_nxt[w] = line_data[w-32'(base)];
      end
    end
    count_nxt = base + (line_store ? line_words : '0);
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_take <= 4'(REC_WORDS)) && (CNT_W'(i_take) <= count_r));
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
