// Behavioural core of the one-port fakeram macros for gate-level simulation.
module dmi_gl_sram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer row;

  // A write returns no read data, so the read port holds, as in the RAM
  // wrapper's own model. An unknown enable, write enable or address spoils
  // the read data and every row it could have written.
  always @(posedge clk) begin
    if (ce !== 1'b0) begin
      if (ce === 1'b1 && we === 1'b0) begin
        rdata <= mem[addr];
      end else if (ce === 1'b1 && we === 1'b1 && ^addr !== 1'bx) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= {WIDTH{1'bx}};
        if (we !== 1'b0) begin
          for (row = 0; row < DEPTH; row = row + 1) begin
            mem[row] <= {WIDTH{1'bx}};
          end
        end
      end
    end
  end

endmodule
