// Conversion of abandoned demand MSHRs to prefetch MSHRs within the prefetch cap.
module dmi_miss_convert #(
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter IDX_W = 4
) (
    input wire clk,
    input wire rst,

    input  wire                  abandon_valid,
    input  wire [MSHR_COUNT-1:0] abandon_mask,
    input  wire [MSHR_COUNT-1:0] busy,
    input  wire [MSHR_COUNT-1:0] demand_reg,
    input  wire [       IDX_W:0] pf_count,
    output reg                   abandon_reg,
    output reg  [MSHR_COUNT-1:0] convert
);

  localparam COUNT_W = IDX_W + 1;
  localparam [COUNT_W-1:0] PF_CAP = PF_MSHR_CAP;

  // ABANDON REGISTER
  // The abandon comes late from a redirect, so it is registered and the
  // MSHRs convert one cycle later against the cap of that cycle. A prefetch
  // waits in the conversion cycle to keep the cap.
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

  // ABANDONED DEMAND BECOMES PREFETCH WITHIN THE CAP
  wire [MSHR_COUNT-1:0] convert_want = {MSHR_COUNT{abandon_reg}} & abandon_mask_reg & busy & demand_reg;
  wire [COUNT_W-1:0] convert_room = (pf_count < PF_CAP) ? PF_CAP - pf_count : {COUNT_W{1'b0}};

  // Candidates up to and including each MSHR, as a prefix sum in log2(MSHR_COUNT) steps
  reg [MSHR_COUNT*COUNT_W-1:0] want_prefix;
  reg [MSHR_COUNT*COUNT_W-1:0] want_step;
  integer i;
  integer span;

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      want_prefix[i*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, convert_want[i]};
    end
    for (span = 1; span < MSHR_COUNT; span = span * 2) begin
      want_step = want_prefix;
      for (i = span; i < MSHR_COUNT; i = i + 1) begin
        want_step[i*COUNT_W+:COUNT_W] = want_prefix[i*COUNT_W+:COUNT_W] +
            want_prefix[(i-span)*COUNT_W+:COUNT_W];
      end
      want_prefix = want_step;
    end
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      convert[i] = convert_want[i] && (want_prefix[i*COUNT_W+:COUNT_W] <= convert_room);
    end
  end

endmodule
