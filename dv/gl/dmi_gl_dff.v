// Flop of the ASAP7 library for Verilator, which cannot run the library's own UDP model.
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
