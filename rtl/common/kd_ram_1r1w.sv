// One-read one-write RAM wrapper whose registered read port holds its data until the next read.
module kd_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit WRITE_ON_FALL = 1'b0,  // launch the macro write address and data on the falling edge
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data
);

`ifdef KD_ASAP7_MACROS
  // MACRO MAPPING
  // Tiles of fakeregfile 128x64, 64x64 or 32x46; narrower last column is padded.
  localparam int unsigned TILE_D = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam int unsigned TILE_W = (TILE_D == 32) ? 46 : 64;
  localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned TAW = $clog2(TILE_D);
  localparam int unsigned RSW = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*TILE_W-1:0] wr_data_pad;
  logic [ROWS-1:0][COLS*TILE_W-1:0] rd_tile;
  logic [RSW-1:0] rd_row_r;
  logic [TAW-1:0] wr_tile_addr;
  logic [TAW-1:0] rd_tile_addr;
  logic [AW-1:0] wr_addr_m;
  logic [WIDTH-1:0] wr_data_m;

  // WRITE LAUNCH
  // The write address and data of a port fed through little logic are launched on the falling edge, because
  // the 50 ps hold time of every macro write pin would otherwise take a chain of hold buffers per bit. The
  // write still lands on the next rising edge, but that logic gets half a period, so a port behind deep logic
  // keeps the rising edge. The write enable always comes straight from the rising edge: it is one net per
  // tile, which hold repair delays cheaply, and it is the latest signal of most users.
  if (WRITE_ON_FALL) begin : g_fall
    logic [AW-1:0] wr_addr_r;
    logic [WIDTH-1:0] wr_data_r;

    always_ff @(negedge i_clk) begin
      wr_addr_r <= i_wr_addr;
      wr_data_r <= i_wr_data;
    end

    assign wr_addr_m = wr_addr_r;
    assign wr_data_m = wr_data_r;
  end else begin : g_rise
    assign wr_addr_m = i_wr_addr;
    assign wr_data_m = i_wr_data;
  end

  // Arrays shallower than a tile use its low rows
  assign wr_tile_addr = TAW'(wr_addr_m);
  assign rd_tile_addr = TAW'(i_rd_addr);

  assign wr_data_pad  = {{(COLS * TILE_W - WIDTH) {1'b0}}, wr_data_m};

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic wr_sel;
    logic rd_sel;
    if (ROWS > 1) begin : g_dec
      assign wr_sel = (wr_addr_m[AW-1:TAW] == RSW'(r));
      assign rd_sel = (i_rd_addr[AW-1:TAW] == RSW'(r));
    end else begin : g_one
      assign wr_sel = 1'b1;
      assign rd_sel = 1'b1;
    end
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (TILE_D == 128) begin : g_128
        fakeregfile_128x64 u_rf (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en & rd_sel),
            .raddr_in (rd_tile_addr),
            .rdata_out(rd_tile[r][c*TILE_W+:TILE_W]),
            .wen_in   (i_wr_en & wr_sel),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[c*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end else if (TILE_D == 64) begin : g_64
        fakeregfile_64x64 u_rf (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en & rd_sel),
            .raddr_in (rd_tile_addr),
            .rdata_out(rd_tile[r][c*TILE_W+:TILE_W]),
            .wen_in   (i_wr_en & wr_sel),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[c*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end else begin : g_32
        fakeregfile_32x46 u_rf (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en & rd_sel),
            .raddr_in (rd_tile_addr),
            .rdata_out(rd_tile[r][c*TILE_W+:TILE_W]),
            .wen_in   (i_wr_en & wr_sel),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[c*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_row_r <= (ROWS > 1) ? RSW'(i_rd_addr >> TAW) : '0;
  end

  assign o_rd_data = rd_tile[rd_row_r][WIDTH-1:0];

`else
  // SIMULATION AND SMALL ARRAYS
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) rd_data_r <= mem[i_rd_addr];
  end

  assign o_rd_data = rd_data_r;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  // A read of the address written in the same cycle is undefined in the macros.
  a_no_rw_collision :
  assert property (@(posedge i_clk) !(i_wr_en && i_rd_en && (i_wr_addr == i_rd_addr)));
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
`endif

endmodule
