// PC register and micro BTB exit of stage P1.
`include "dmi_defs.vh"

module dmi_bpu_p1 #(
    parameter UBTB_ENTRIES = 64
) (
    input wire clk,
    input wire rst,

    input wire [`DMI_VA_W-1:0] csr_boot_addr,
    input wire                 sweeping,

    // NEXT START
    input wire                 ftq_rec_valid,
    input wire [`DMI_VA_W-1:0] ftq_rec_target,
    input wire                 p3_fire,
    input wire [`DMI_VA_W-1:0] p3_next,
    input wire                 p2_fire,
    input wire [`DMI_VA_W-1:0] p2_next,
    input wire                 p1_fire,

    // BLOCK IN P1
    output wire [    `DMI_VA_W-1:0] p1_start,
    output wire                     p1_taken,
    output wire [`DMI_HW_IDX_W-1:0] p1_offset,
    output wire [   `DMI_CFI_W-1:0] p1_cfi,
    output wire [    `DMI_VA_W-1:0] p1_next,
    output wire [              1:0] p1_count,
    output wire                     p1_last,

    // MICRO BTB UPDATE
    input wire                     ubtb_upd_valid,
    input wire [    `DMI_VA_W-1:0] ubtb_upd_start,
    input wire                     ubtb_upd_taken,
    input wire [`DMI_HW_IDX_W-1:0] ubtb_upd_offset,
    input wire [   `DMI_CFI_W-1:0] ubtb_upd_cfi,
    input wire [    `DMI_VA_W-1:0] ubtb_upd_target,
    input wire [              1:0] ubtb_upd_count,
    input wire                     ubtb_upd_keep
);

  localparam LAST_OFFSET = {`DMI_HW_IDX_W{1'b1}};

  // BOOT CYCLE
  // The boot address may settle only as reset falls, so the first block after
  // reset takes it straight from the port. The micro BTB keeps looking up the
  // register alone, which keeps the select out of its loop, and its result is
  // unused then because the sweep has just started.
  reg                 boot_reg;
  reg [`DMI_VA_W-1:0] p1_start_reg;

  assign p1_start = boot_reg ? csr_boot_addr : p1_start_reg;

  always @(posedge clk) begin
    if (rst) begin
      boot_reg <= 1'b1;
    end else begin
      boot_reg <= 1'b0;
    end
  end

  // P1 MICRO BTB
  wire                     ubtb_hit;
  wire                     ubtb_use;
  wire                     ubtb_taken;
  wire [              1:0] ubtb_count;
  wire [`DMI_HW_IDX_W-1:0] ubtb_offset;
  wire [   `DMI_CFI_W-1:0] ubtb_cfi;
  wire [    `DMI_VA_W-1:0] ubtb_target;

  dmi_ubtb #(
      .ENTRIES(UBTB_ENTRIES),
      .IDX_W  ($clog2(UBTB_ENTRIES))
  ) u_ubtb (
      .clk          (clk),
      .rst          (rst),
      .lookup_start (p1_start_reg),
      .lookup_hit   (ubtb_hit),
      .lookup_use   (ubtb_use),
      .lookup_taken (ubtb_taken),
      .lookup_count (ubtb_count),
      .lookup_offset(ubtb_offset),
      .lookup_cfi   (ubtb_cfi),
      .lookup_target(ubtb_target),
      .upd_valid    (ubtb_upd_valid),
      .upd_start    (ubtb_upd_start),
      .upd_taken    (ubtb_upd_taken),
      .upd_offset   (ubtb_upd_offset),
      .upd_cfi      (ubtb_upd_cfi),
      .upd_target   (ubtb_upd_target),
      .upd_count    (ubtb_upd_count),
      .upd_keep     (ubtb_upd_keep)
  );

  // P1 EXIT
  // A used entry gives its whole exit, including a not-taken one whose next
  // start is stored, so the loop has no adder.
  wire p1_use = !sweeping && ubtb_hit && ubtb_use;
  assign p1_taken = p1_use && ubtb_taken;
  wire [`DMI_VA_W-1:0] p1_fall_through = {p1_start[`DMI_VA_W-1:5] + 1'b1, p1_start[4:0]};
  assign p1_offset = p1_use ? ubtb_offset : LAST_OFFSET;
  assign p1_cfi = p1_use ? ubtb_cfi : `DMI_CFI_NONE;
  assign p1_next = p1_use ? ubtb_target : p1_fall_through;
  assign p1_count = p1_use ? ubtb_count : 2'd0;
  assign p1_last = p1_taken && (ubtb_cfi == `DMI_CFI_BRANCH);

  // PC REGISTER
  always @(posedge clk) begin
    if (rst) begin
      p1_start_reg <= csr_boot_addr;
    end else if (ftq_rec_valid) begin
      p1_start_reg <= ftq_rec_target;
    end else if (p3_fire) begin
      p1_start_reg <= p3_next;
    end else if (p2_fire) begin
      p1_start_reg <= p2_next;
    end else if (p1_fire) begin
      p1_start_reg <= p1_next;
    end else if (boot_reg) begin
      p1_start_reg <= csr_boot_addr;
    end
  end

endmodule
