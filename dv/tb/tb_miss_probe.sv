// Class of every MSHR, read from the miss unit's status ports for the top-level models.
module tb_miss_probe #(
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12
) (
    input wire                  clk,
    input wire                  rst,
    input wire [MSHR_COUNT-1:0] mshr_live,
    input wire [MSHR_COUNT-1:0] mshr_prefetch
);
  import tb_pkg::*;

  // Sampled at the falling edge, so that the models see the state of the cycle ending at
  // the next rising edge whatever order the simulator runs them in.
  always @(negedge clk) begin
    int count;
    int live;
    count = 0;
    live = 0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      mshr_prefetch_live[i] = !rst && mshr_live[i] && mshr_prefetch[i];
      if (mshr_prefetch_live[i]) count++;
      if (!rst && mshr_live[i]) live++;
    end
    mshr_live_count = live;
    prefetch_mshrs = count;
    prefetch_cap = PF_MSHR_CAP;
    if (count >= PF_MSHR_CAP) prefetch_cap_cycles++;
  end

endmodule

`ifndef TB_SELFTEST
bind dmi_miss tb_miss_probe #(
    .MSHR_COUNT (MSHR_COUNT),
    .PF_MSHR_CAP(PF_MSHR_CAP)
) u_tb_miss_probe (
    .clk          (clk),
    .rst          (rst),
    .mshr_live    (mshr_live),
    .mshr_prefetch(mshr_prefetch)
);
`endif
