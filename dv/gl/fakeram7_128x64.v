// Simulation model of the fakeram7_128x64 macro, 128 rows of 64 bits.
module fakeram7_128x64 (
    output wire [63:0] rd_out,
    input  wire [ 6:0] addr_in,
    input  wire        we_in,
    input  wire [63:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  dmi_gl_sram #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
