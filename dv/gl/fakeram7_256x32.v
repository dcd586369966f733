// Simulation model of the fakeram7_256x32 macro, 256 rows of 32 bits.
module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  dmi_gl_sram #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
