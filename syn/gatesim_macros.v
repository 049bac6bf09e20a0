// Behavioural models of the ASAP7 fake macros for gate-level simulation.
module kd_gatesim_regfile #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6
) (
    input                   rclk,
    input                   wclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule

module kd_gatesim_ram #(
    parameter DEPTH = 64,
    parameter WIDTH = 256,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end
endmodule

// MACRO NAMES
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  kd_gatesim_regfile #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  kd_gatesim_regfile #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);
  kd_gatesim_regfile #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  kd_gatesim_ram #(
      .DEPTH (256),
      .WIDTH (256),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  kd_gatesim_ram #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule
