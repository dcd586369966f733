// Simulation model of the fakeram_512x8 macro, 512 rows of 8 bits.
module fakeram_512x8 (
    output wire [7:0] rd_out,
    input  wire [8:0] addr_in,
    input  wire       we_in,
    input  wire [7:0] wd_in,
    input  wire       clk,
    input  wire       ce_in
);

  dmi_gl_sram #(
      .DEPTH (512),
      .WIDTH (8),
      .ADDR_W(9)
  ) u_array (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
