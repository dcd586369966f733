// Conversion of abandoned demand MSHRs to prefetch MSHRs.
module dmi_miss_convert #(
    parameter MSHR_COUNT = 16
) (
    input wire clk,
    input wire rst,

    input  wire                  abandon_valid,
    input  wire [MSHR_COUNT-1:0] abandon_mask,
    input  wire [MSHR_COUNT-1:0] busy,
    input  wire [MSHR_COUNT-1:0] demand_reg,
    output reg                   abandon_reg,
    output wire [MSHR_COUNT-1:0] convert
);

  // ABANDON REGISTER
  // The abandon comes late from a redirect, so it is registered and the
  // MSHRs convert one cycle later. A prefetch waits in the conversion cycle,
  // because the count it is checked against changes then.
  reg [MSHR_COUNT-1:0] abandon_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      abandon_reg <= 1'b0;
      abandon_mask_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      abandon_reg <= abandon_valid;
      abandon_mask_reg <= abandon_mask;
    end
  end

  // ABANDONED DEMAND BECOMES PREFETCH
  // Every abandoned MSHR converts, also past the cap, so that it counts
  // against the cap and the engine leaves the demand reserve alone until the
  // class drains below it.
  assign convert = {MSHR_COUNT{abandon_reg}} & abandon_mask_reg & busy & demand_reg;

endmodule
