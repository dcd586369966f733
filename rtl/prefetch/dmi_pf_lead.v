// Prefetch lead control from late and unused counts over epochs of prefetch completions.
`include "dmi_defs.vh"

module dmi_pf_lead (
    input wire clk,
    input wire rst,

    input wire                   enable,
    input wire [`DMI_LEAD_W-1:0] lead_init,
    input wire [`DMI_LEAD_W-1:0] lead_min,
    input wire [`DMI_LEAD_W-1:0] lead_max,

    input wire done,
    input wire late,
    input wire unused,

    output wire [`DMI_LEAD_W-1:0] lead
);

  localparam LEAD_W = `DMI_LEAD_W;
  localparam EPOCH_W = 8;  // 256 completions
  localparam COUNT_W = 9;
  localparam [COUNT_W-1:0] LATE_LIMIT = 9'd32;  // one eighth of an epoch
  localparam [COUNT_W-1:0] UNUSED_LIMIT = 9'd64;  // one quarter
  localparam [LEAD_W-1:0] STEP = 6'd2;

  reg [LEAD_W-1:0] lead_reg;
  reg [LEAD_W-1:0] lead_next;
  reg [EPOCH_W-1:0] epoch_reg;
  reg [EPOCH_W-1:0] epoch_next;
  reg [COUNT_W-1:0] late_reg;
  reg [COUNT_W-1:0] late_next;
  reg [COUNT_W-1:0] unused_reg;
  reg [COUNT_W-1:0] unused_next;
  reg [3*LEAD_W-1:0] fields_reg;
  reg loaded_reg;  // the register fields are valid from the cycle after reset

  wire [3*LEAD_W-1:0] fields = {lead_max, lead_min, lead_init};
  wire reload = !enable || !loaded_reg || (fields != fields_reg);
  wire epoch_end = done && (&epoch_reg);

  // COUNTS INCLUDING THIS CYCLE
  wire [COUNT_W-1:0] late_sum = (late && !(&late_reg)) ? late_reg + 1'b1 : late_reg;
  wire [COUNT_W-1:0] unused_sum = (unused && !(&unused_reg)) ? unused_reg + 1'b1 : unused_reg;
  wire go_up = late_sum > LATE_LIMIT;
  wire go_down = unused_sum > UNUSED_LIMIT;

  // BOUNDED STEPS
  wire [LEAD_W:0] raised = {1'b0, lead_reg} + {1'b0, STEP};
  wire [LEAD_W-1:0] lead_up = (raised > {1'b0, lead_max}) ? lead_max : raised[LEAD_W-1:0];
  wire [LEAD_W:0] lowered_floor = {1'b0, lead_min} + {1'b0, STEP};
  wire [LEAD_W-1:0] lead_down = ({1'b0, lead_reg} < lowered_floor) ? lead_min : lead_reg - STEP;

  always @(*) begin
    lead_next   = lead_reg;
    epoch_next  = epoch_reg;
    late_next   = late_sum;
    unused_next = unused_sum;

    if (reload) begin
      lead_next   = lead_init;
      epoch_next  = {EPOCH_W{1'b0}};
      late_next   = {COUNT_W{1'b0}};
      unused_next = {COUNT_W{1'b0}};
    end else if (epoch_end) begin
      if (go_up && !go_down) begin
        lead_next = lead_up;
      end else if (go_down && !go_up) begin
        lead_next = lead_down;
      end
      epoch_next  = {EPOCH_W{1'b0}};
      late_next   = {COUNT_W{1'b0}};
      unused_next = {COUNT_W{1'b0}};
    end else if (done) begin
      epoch_next = epoch_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lead_reg   <= {LEAD_W{1'b0}};
      epoch_reg  <= {EPOCH_W{1'b0}};
      late_reg   <= {COUNT_W{1'b0}};
      unused_reg <= {COUNT_W{1'b0}};
      fields_reg <= {3 * LEAD_W{1'b0}};
      loaded_reg <= 1'b0;
    end else begin
      lead_reg   <= lead_next;
      epoch_reg  <= epoch_next;
      late_reg   <= late_next;
      unused_reg <= unused_next;
      fields_reg <= fields;
      loaded_reg <= 1'b1;
    end
  end

  assign lead = lead_reg;

endmodule
