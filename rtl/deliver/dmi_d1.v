// D1 stage: packet register, boundaries, RVC expansion and fault cut.
`include "dmi_defs.vh"

module dmi_d1 #(
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    // FETCH PACKET
    input  wire                         ic_pkt_valid,
    output wire                         dl_pkt_ready,
    input  wire [          FTQ_IDX_W:0] ic_pkt_ptr,
    input  wire [        `DMI_VA_W-1:0] ic_pkt_start,
    input  wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input  wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input  wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input  wire                         ic_pkt_whole,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // D2 HANDSHAKE
    input wire d2_ready,  // D2 takes the D1 block unless it is dropped, from registers
    input wire d2_correct,  // D2 corrects an older block, so D1 is wrong path
    input wire d2_hold,  // a correction waits for the FTQ

    // STRADDLE SOURCE
    input wire                 straddle_valid,
    input wire [  FTQ_IDX_W:0] straddle_ptr,
    input wire [`DMI_VA_W-1:0] straddle_end,
    input wire [         15:0] straddle_parcel,

    // TO D2
    output wire                        d1_keep,           // block survives the flushes
    output wire [         FTQ_IDX_W:0] d1_ptr,
    output wire [       `DMI_VA_W-1:0] d1_start,
    output wire                        d1_succ,
    output wire [                15:0] d1_tail_parcel,
    output wire [  17*`DMI_INST_W-1:0] d1_rec_inst,
    output wire [                16:0] d1_rec_rvc,
    output wire [           17*16-1:0] d1_rec_raw,
    output wire [   17*`DMI_CFI_W-1:0] d1_rec_cfi,
    output wire [    17*`DMI_VA_W-1:0] d1_rec_target,
    output wire [    17*`DMI_VA_W-1:0] d1_rec_pc,
    output wire [17*`DMI_HW_IDX_W-1:0] d1_rec_end,
    output wire                        d1_fault_valid,
    output wire [    `DMI_FAULT_W-1:0] d1_fault_code,
    output wire [   `DMI_HW_IDX_W-1:0] d1_fault_offset,
    output wire [                16:0] d1_items_n,
    output wire [                16:0] d1_items_p,
    output wire [                16:0] d1_fault_slot_n,
    output wire [                16:0] d1_fault_slot_p,
    output wire [            16*5-1:0] d1_item_slot_n,
    output wire [            16*5-1:0] d1_item_slot_p,
    output wire [16*`DMI_HW_IDX_W-1:0] d1_item_end_n,
    output wire [16*`DMI_HW_IDX_W-1:0] d1_item_end_p,
    output wire [                 4:0] d1_item_count_n,
    output wire [                 4:0] d1_item_count_p,
    output wire                        d1_fault_upper_n,
    output wire                        d1_fault_upper_p,
    output wire                        d1_tail32_n,
    output wire                        d1_tail32_p,
    output wire                        d1_short           // block stops at its first line's end
);

  localparam PARCELS = `DMI_BLOCK_HW;
  localparam SLOTS = PARCELS + 1;  // slot 0 is the straddler, slot s+1 starts at parcel s
  localparam SLOT_W = 5;
  localparam HW_W = `DMI_HW_IDX_W;

  // POINTER AGE
  function automatic younger;
    input [FTQ_IDX_W:0] a;
    input [FTQ_IDX_W:0] b;
    reg [FTQ_IDX_W:0] diff;
    begin
      diff = a - b;
      younger = (diff != 0) && (!diff[FTQ_IDX_W] || (diff[FTQ_IDX_W-1:0] == 0));
    end
  endfunction

  // SKID ENTRY
  // The packet ready leaves registers only. A packet that arrives while D1
  // cannot move waits here, and the L1I sees the stall in the next cycle.
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [FTQ_IDX_W:0] skid_ptr_reg;
  reg [`DMI_VA_W-1:0] skid_start_reg;
  reg [`DMI_BLOCK_DATA_W-1:0] skid_data_reg;
  reg [`DMI_FAULT_W-1:0] skid_fault_lo_reg;
  reg [`DMI_FAULT_W-1:0] skid_fault_hi_reg;
  reg skid_whole_reg;

  // PACKET REGISTER
  reg valid_reg;
  reg valid_next;
  reg [FTQ_IDX_W:0] ptr_reg;
  reg [`DMI_VA_W-1:0] start_reg;
  reg [`DMI_VA_W-1:0] straddle_pc_reg;
  reg [`DMI_BLOCK_DATA_W-1:0] data_reg;
  reg [`DMI_FAULT_W-1:0] fault_lo_reg;
  reg [`DMI_FAULT_W-1:0] fault_hi_reg;
  reg whole_reg;

  wire pkt_ready = !d2_hold && !skid_valid_reg;
  wire pkt_fire = ic_pkt_valid && pkt_ready;
  wire pkt_flushed = ftq_partial_flush && younger(ic_pkt_ptr, ftq_partial_flush_ptr);
  wire skid_flushed = ftq_partial_flush && younger(skid_ptr_reg, ftq_partial_flush_ptr);
  wire held_flushed = ftq_partial_flush && younger(ptr_reg, ftq_partial_flush_ptr);
  wire clear = ftq_flush_all || d2_correct;
  wire move = !valid_reg || d2_ready;  // D1 empties at the end of the cycle

  assign dl_pkt_ready = pkt_ready;
  // D2 leaves its own correction out of the load, so the keep has no D2 term.
  assign d1_keep = valid_reg && !held_flushed && !ftq_flush_all;

  // D1 takes the skid entry first, so packets keep their order.
  always @* begin
    if (clear) valid_next = 1'b0;
    else if (move && skid_valid_reg) valid_next = !skid_flushed;
    else if (move) valid_next = pkt_fire && !pkt_flushed;
    else valid_next = !held_flushed;
  end

  always @* begin
    if (clear) skid_valid_next = 1'b0;
    else if (skid_valid_reg) skid_valid_next = !move && !skid_flushed;
    else skid_valid_next = pkt_fire && !move && !pkt_flushed;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  // Payloads load on register terms alone, so the packet valid, which waits
  // on the L1I's flushes, reaches only the valid bits.
  always @(posedge clk) begin
    if (!skid_valid_reg) begin
      skid_ptr_reg <= ic_pkt_ptr;
      skid_start_reg <= ic_pkt_start;
      skid_data_reg <= ic_pkt_data;
      skid_fault_lo_reg <= ic_pkt_fault_lo;
      skid_fault_hi_reg <= ic_pkt_fault_hi;
      skid_whole_reg <= ic_pkt_whole;
    end
  end

  wire [  FTQ_IDX_W:0] in_ptr = skid_valid_reg ? skid_ptr_reg : ic_pkt_ptr;
  wire [`DMI_VA_W-1:0] in_start = skid_valid_reg ? skid_start_reg : ic_pkt_start;

  always @(posedge clk) begin
    if (move) begin
      ptr_reg <= in_ptr;
      start_reg <= in_start;
      straddle_pc_reg <= in_start - 64'd2;
      data_reg <= skid_valid_reg ? skid_data_reg : ic_pkt_data;
      fault_lo_reg <= skid_valid_reg ? skid_fault_lo_reg : ic_pkt_fault_lo;
      fault_hi_reg <= skid_valid_reg ? skid_fault_hi_reg : ic_pkt_fault_hi;
      whole_reg <= skid_valid_reg ? skid_whole_reg : ic_pkt_whole;
    end
  end

  assign d1_ptr = ptr_reg;
  assign d1_start = start_reg;
  assign d1_succ = straddle_valid && (straddle_ptr + 1'b1 == ptr_reg) &&
      (straddle_end == start_reg);

  // PREDECODE EVERY PARCEL
  wire [PARCELS-1:0] parcel_rvc;

  genvar s;
  generate
    for (s = 0; s < PARCELS; s = s + 1) begin : g_parcel
      wire [31:0] window;
      wire [`DMI_VA_W-1:0] pc = start_reg + 2 * s;

      if (s == PARCELS - 1) begin : g_last
        assign window = {16'd0, data_reg[16*s+:16]};
      end else begin : g_inner
        assign window = data_reg[16*s+:32];
      end

      dmi_predecode u_predecode (
          .window     (window),
          .base       (start_reg),
          .base_offset(6'd2 * s),
          .rvc        (parcel_rvc[s]),
          .inst       (d1_rec_inst[`DMI_INST_W*(s+1)+:`DMI_INST_W]),
          .cfi        (d1_rec_cfi[`DMI_CFI_W*(s+1)+:`DMI_CFI_W]),
          .target     (d1_rec_target[`DMI_VA_W*(s+1)+:`DMI_VA_W])
      );

      assign d1_rec_rvc[s+1] = parcel_rvc[s];
      assign d1_rec_raw[16*(s+1)+:16] = parcel_rvc[s] ? data_reg[16*s+:16] : 16'd0;
      assign d1_rec_pc[`DMI_VA_W*(s+1)+:`DMI_VA_W] = pc;
      assign d1_rec_end[HW_W*(s+1)+:HW_W] = s + {3'd0, !parcel_rvc[s]};
    end
  endgenerate

  // STRADDLER
  // Always a full-length instruction, so its length bit is not used.
  wire unused_straddle_rvc;

  dmi_predecode u_straddle (
      .window     ({data_reg[15:0], straddle_parcel}),
      .base       (start_reg),
      .base_offset(-6'sd2),
      .rvc        (unused_straddle_rvc),
      .inst       (d1_rec_inst[0+:`DMI_INST_W]),
      .cfi        (d1_rec_cfi[0+:`DMI_CFI_W]),
      .target     (d1_rec_target[0+:`DMI_VA_W])
  );

  assign d1_rec_rvc[0] = 1'b0;
  assign d1_rec_raw[0+:16] = 16'd0;
  assign d1_rec_pc[0+:`DMI_VA_W] = straddle_pc_reg;
  assign d1_rec_end[0+:HW_W] = {HW_W{1'b0}};

  // BOUNDARY CHAINS
  // Path n starts at parcel 0. Path p has the straddler end in parcel 0.
  reg [PARCELS-1:0] start_n;
  reg [PARCELS-1:0] start_p;
  integer k;

  always @* begin
    start_n[0] = 1'b1;
    start_p[0] = 1'b0;
    for (k = 1; k < PARCELS; k = k + 1) begin
      start_n[k] = !start_n[k-1] || parcel_rvc[k-1];
      start_p[k] = !start_p[k-1] || parcel_rvc[k-1];
    end
  end

  wire tail_long = !parcel_rvc[PARCELS-1];

  wire [SLOTS-1:0] slots_n = {start_n & {!tail_long, {(PARCELS - 1) {1'b1}}}, 1'b0};
  wire [SLOTS-1:0] slots_p = {start_p & {!tail_long, {(PARCELS - 1) {1'b1}}}, 1'b1};

  // FAULT POSITION
  wire crossing = start_reg[5] && (start_reg[4:1] != 4'd0);
  wire [HW_W-1:0] line_split = 4'd0 - start_reg[4:1];  // first parcel of the next line
  wire fault_lo = (fault_lo_reg != `DMI_FAULT_NONE);
  wire fault_hi = !fault_lo && crossing && (fault_hi_reg != `DMI_FAULT_NONE);
  wire [HW_W-1:0] split_before = line_split - 1'b1;
  wire long_n_at_split = start_n[split_before] && !parcel_rvc[split_before];
  wire long_p_at_split = start_p[split_before] && !parcel_rvc[split_before];
  wire [SLOT_W-1:0] split_slot = {1'b0, line_split};

  assign d1_fault_valid  = fault_lo || fault_hi;
  assign d1_fault_code   = fault_lo ? fault_lo_reg : fault_hi_reg;
  assign d1_fault_offset = fault_lo ? {HW_W{1'b0}} : line_split;

  reg [SLOTS-1:0] fault_slot_n;
  reg [SLOTS-1:0] fault_slot_p;

  always @* begin
    fault_slot_n = {SLOTS{1'b0}};
    fault_slot_p = {SLOTS{1'b0}};
    if (fault_lo) begin
      fault_slot_n[1] = 1'b1;
      fault_slot_p[0] = 1'b1;
    end else if (fault_hi) begin
      fault_slot_n[split_slot+{4'd0, !long_n_at_split}] = 1'b1;
      fault_slot_p[split_slot+{4'd0, !long_p_at_split}] = 1'b1;
    end
  end

  assign d1_fault_slot_n  = fault_slot_n;
  assign d1_fault_slot_p  = fault_slot_p;
  assign d1_fault_upper_n = fault_lo ? 1'b0 : long_n_at_split;
  assign d1_fault_upper_p = fault_lo ? 1'b1 : long_p_at_split;

  // SHORT PACKET
  // A packet that left the L1I without its second line ends the block at the
  // first line's end. Its bytes past that point are undefined, so they are cut
  // like a faulting line's, and a 32-bit instruction that starts in the first
  // line's last halfword becomes the tail.
  wire short = !whole_reg && crossing && !d1_fault_valid;

  assign d1_short = short;
  assign d1_tail_parcel = short ? data_reg[16*split_before+:16] : data_reg[16*(PARCELS-1)+:16];
  assign d1_tail32_n = short ? long_n_at_split : start_n[PARCELS-1] && tail_long;
  assign d1_tail32_p = short ? long_p_at_split : start_p[PARCELS-1] && tail_long;

  // ITEMS BEFORE THE CUT
  wire [4:0] cut = (d1_fault_valid || short) ? {1'b0, d1_fault_offset} : 5'd16;
  wire [SLOTS-1:0] before_cut;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_cut
      assign before_cut[s] = ({1'b0, d1_rec_end[HW_W*s+:HW_W]} < cut);
    end
  endgenerate

  wire [SLOTS-1:0] items_n = (slots_n & before_cut) | fault_slot_n;
  wire [SLOTS-1:0] items_p = (slots_p & before_cut) | fault_slot_p;

  assign d1_items_n = items_n;
  assign d1_items_p = items_p;

  // ITEM LISTS
  dmi_item_list u_list_n (
      .items       (items_n),
      .fault_slot  (fault_slot_n),
      .slot_end    (d1_rec_end),
      .fault_offset(d1_fault_offset),
      .item_slot   (d1_item_slot_n),
      .item_end    (d1_item_end_n),
      .item_count  (d1_item_count_n)
  );

  dmi_item_list u_list_p (
      .items       (items_p),
      .fault_slot  (fault_slot_p),
      .slot_end    (d1_rec_end),
      .fault_offset(d1_fault_offset),
      .item_slot   (d1_item_slot_p),
      .item_end    (d1_item_end_p),
      .item_count  (d1_item_count_p)
  );

endmodule
