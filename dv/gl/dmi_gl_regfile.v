// Behavioural core of the 1R1W fakeregfile macros for gate-level simulation.
module dmi_gl_regfile #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata,
    input  wire              wclk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  // READ PORT
  // A read of the row written at the same edge returns the old data.
  always @(posedge rclk) begin
    if (ren === 1'b1) begin
      rdata <= mem[raddr];
    end else if (ren !== 1'b0) begin
      rdata <= {WIDTH{1'bx}};
    end
  end

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen === 1'b1 && ^waddr !== 1'bx) begin
      mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
    end else if (wen !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= {WIDTH{1'bx}};
      end
    end
  end

endmodule
