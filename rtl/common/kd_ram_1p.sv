// One-port RAM wrapper with a registered read port.
module kd_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic [WIDTH-1:0] o_rd_data
);

`ifdef KD_ASAP7_MACROS
  // MACRO MAPPING
  // Columns of fakeram7 256x256 or 64x256; depth must match one of them.
  localparam int unsigned TILE_W = 256;
  localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;

  logic [COLS*TILE_W-1:0] wr_data_pad;
  logic [COLS*TILE_W-1:0] rd_data;
  logic en_r;
  logic we_r;
  logic [AW-1:0] addr_r;
  logic [WIDTH-1:0] wr_data_r;

  // PORT LAUNCH
  // The port is launched on the falling edge, because a 50 ps hold time on every macro pin would otherwise
  // take a chain of hold buffers per bit, and the macro still takes it on the next rising edge.
  // Reads share the address with writes, so the whole port moves and a read address also gets half a period.
  // en_r and we_r have no reset, since they follow i_en and i_we every cycle and i_en must be low in reset.
  always_ff @(negedge i_clk) begin
    en_r      <= i_en;
    we_r      <= i_we;
    addr_r    <= i_addr;
    wr_data_r <= i_wr_data;
  end

  assign wr_data_pad = {{(COLS * TILE_W - WIDTH) {1'b0}}, wr_data_r};

  for (genvar c = 0; c < COLS; c++) begin : g_col
    if (DEPTH == 256) begin : g_256
      fakeram7_256x256 u_ram (
          .clk   (i_clk),
          .ce_in (en_r),
          .we_in (we_r),
          .addr_in(addr_r),
          .wd_in (wr_data_pad[c*TILE_W+:TILE_W]),
          .rd_out(rd_data[c*TILE_W+:TILE_W])
      );
    end else begin : g_64
      fakeram7_64x256 u_ram (
          .clk   (i_clk),
          .ce_in (en_r),
          .we_in (we_r),
          .addr_in(addr_r),
          .wd_in (wr_data_pad[c*TILE_W+:TILE_W]),
          .rd_out(rd_data[c*TILE_W+:TILE_W])
      );
    end
  end

  assign o_rd_data = rd_data[WIDTH-1:0];

`else
  // SIMULATION AND SMALL ARRAYS
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem[i_addr] <= i_wr_data;
    if (i_en && !i_we) rd_data_r <= mem[i_addr];
  end

  assign o_rd_data = rd_data_r;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
