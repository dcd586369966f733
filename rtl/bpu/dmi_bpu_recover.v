// Return stack, recovery checkpoints and the history state that a redirect restores.
`include "dmi_defs.vh"

module dmi_bpu_recover #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W   = 6,
    parameter RAS_STATE_W = 18,
    parameter HIST_W      = 305,
    parameter HIST_SPLIT  = 22,
    parameter SLOTS_W     = 10
) (
    input wire clk,
    input wire rst,

    // REDIRECT
    input wire                     ftq_rec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      FTQ_IDX_W:0] ftq_rec_ptr,     // wrap bit not needed to index
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`DMI_HW_IDX_W-1:0] ftq_rec_offset,
    input wire [  `DMI_KIND_W-1:0] ftq_rec_kind,
    input wire [    `DMI_VA_W-1:0] ftq_rec_start,

    // BLOCK IN P2
    input wire                  p2_valid,
    input wire                  p2_live,
    input wire                  p3_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   FTQ_IDX_W:0] p2_ptr,          // wrap bit not needed to index
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    HIST_W-1:0] p2_hist,
    input wire [   SLOTS_W-1:0] p2_slots,
    input wire                  p2_taken,
    input wire [`DMI_CFI_W-1:0] p2_cfi,
    input wire [ `DMI_VA_W-1:0] p2_fall_through,

    // RETURN STACK
    output wire [  `DMI_VA_W-1:0] ras_top,
    output wire [RAS_STATE_W-1:0] ras_state,
    input  wire                   ras_cm_valid,
    input  wire                   ras_cm_pop,
    input  wire                   ras_cm_push,
    input  wire [  `DMI_VA_W-1:0] ras_cm_addr,
    input  wire                   ras_cm_free,
    input  wire [            5:0] ras_cm_free_ptr,
    output wire                   ras_drop,

    // RESTORE
    output reg               rec_pending_reg,
    output wire [HIST_W-1:0] rec_state,
    output wire [       1:0] rec_count,
    output wire              rec_last
);

  localparam CKPT_W = RAS_STATE_W + HIST_W + SLOTS_W;
  localparam [`DMI_VA_W-1:0] HALFWORD = 2;

  // RECOVERY REGISTERS
  wire [CKPT_W-1:0] ckpt_rdata;
  reg [`DMI_KIND_W-1:0] rec_kind_reg;
  reg [`DMI_VA_W-1:0] rec_start_reg;
  reg [`DMI_HW_IDX_W-1:0] rec_offset_reg;

  // RESTORED BITS
  // Conditional slots of the checkpoint ahead of the redirecting instruction
  // give zeros, and the instruction's own direction comes last. A block adds
  // at most two bits, so a third drops the oldest zero.
  wire rec_zero0 = ckpt_rdata[RAS_STATE_W+HIST_SPLIT] &&
                   (ckpt_rdata[RAS_STATE_W+HIST_SPLIT+1+:`DMI_HW_IDX_W] < rec_offset_reg);
  wire rec_zero1 = ckpt_rdata[RAS_STATE_W+HIST_SPLIT+5] &&
                   (ckpt_rdata[RAS_STATE_W+HIST_SPLIT+6+:`DMI_HW_IDX_W] < rec_offset_reg);
  wire rec_branch = (rec_kind_reg == `DMI_KIND_BRANCH_T) || (rec_kind_reg == `DMI_KIND_BRANCH_NT);
  wire [1:0] rec_bits = {1'b0, rec_zero0} + {1'b0, rec_zero1} + {1'b0, rec_branch};
  assign rec_count = (rec_zero0 && rec_zero1 && rec_branch) ? 2'd2 : rec_bits;
  assign rec_last = rec_kind_reg == `DMI_KIND_BRANCH_T;
  assign rec_state = {
    ckpt_rdata[CKPT_W-1:RAS_STATE_W+HIST_SPLIT+SLOTS_W], ckpt_rdata[RAS_STATE_W+:HIST_SPLIT]
  };

  // P2 RETURN STACK
  wire p2_pop = p2_taken && ((p2_cfi == `DMI_CFI_RET) || (p2_cfi == `DMI_CFI_RETCALL));
  wire p2_push = p2_taken && ((p2_cfi == `DMI_CFI_CALL) || (p2_cfi == `DMI_CFI_ICALL) ||
                              (p2_cfi == `DMI_CFI_RETCALL));

  // RECOVERY CHECKPOINT
  wire [CKPT_W-1:0] ckpt_wdata = {
    p2_hist[HIST_W-1:HIST_SPLIT], p2_slots, p2_hist[HIST_SPLIT-1:0], ras_state
  };

  dmi_ram_1r1w #(
      .DEPTH (FTQ_ENTRIES),
      .WIDTH (CKPT_W),
      .ADDR_W(FTQ_IDX_W)
  ) u_ckpt (
      .clk    (clk),
      .rd_en  (ftq_rec_valid),
      .rd_addr(ftq_rec_ptr[FTQ_IDX_W-1:0]),
      .rd_data(ckpt_rdata),
      .wr_en  (p2_live),
      .wr_addr(p2_ptr[FTQ_IDX_W-1:0]),
      .wr_data(ckpt_wdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      rec_pending_reg <= 1'b0;
    end else begin
      rec_pending_reg <= ftq_rec_valid;
    end
  end

  always @(posedge clk) begin
    if (ftq_rec_valid) begin
      rec_kind_reg   <= ftq_rec_kind;
      rec_start_reg  <= ftq_rec_start;
      rec_offset_reg <= ftq_rec_offset;
    end
  end

  // The return address is added after the register because the block start
  // arrives late from the FTQ read that the redirect index selects.
  wire [`DMI_VA_W-1:0] rec_return = rec_start_reg +
      {{(`DMI_VA_W - `DMI_HW_IDX_W - 2) {1'b0}}, rec_offset_reg, 1'b0} + HALFWORD;

  wire rec_pop = (rec_kind_reg == `DMI_KIND_RET) || (rec_kind_reg == `DMI_KIND_RETCALL);
  wire rec_push = (rec_kind_reg == `DMI_KIND_CALL) || (rec_kind_reg == `DMI_KIND_ICALL) ||
                  (rec_kind_reg == `DMI_KIND_RETCALL);

  // RETURN STACK
  dmi_ras u_ras (
      .clk          (clk),
      .rst          (rst),
      .top_addr     (ras_top),
      .state        (ras_state),
      .spec_valid   (p2_valid),
      .spec_cancel  (ftq_rec_valid || p3_fire),
      .spec_pop     (p2_pop),
      .spec_push    (p2_push),
      .spec_addr    (p2_fall_through),
      .restore_valid(rec_pending_reg),
      .restore_state(ckpt_rdata[RAS_STATE_W-1:0]),
      .restore_pop  (rec_pop),
      .restore_push (rec_push),
      .restore_addr (rec_return),
      .cm_valid     (ras_cm_valid),
      .cm_pop       (ras_cm_pop),
      .cm_push      (ras_cm_push),
      .cm_addr      (ras_cm_addr),
      .cm_free      (ras_cm_free),
      .cm_free_ptr  (ras_cm_free_ptr),
      .drop         (ras_drop)
  );

endmodule
