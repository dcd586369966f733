// Simulation model of the fakeregfile_64x64 macro, one read and one write port.
module fakeregfile_64x64 (
    output wire [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    input  wire [63:0] wdata_in,
    input  wire [ 5:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        wclk
);

  dmi_gl_regfile #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_array (
      .rclk (rclk),
      .ren  (ren_in),
      .raddr(raddr_in),
      .rdata(rdata_out),
      .wclk (wclk),
      .wen  (wen_in),
      .waddr(waddr_in),
      .wdata(wdata_in),
      .wmask(wmask_in)
  );

endmodule
