// P2 exit of the main BTB set and its difference from the P1 exit.
`include "dmi_defs.vh"

module dmi_bpu_p2 #(
    parameter BTB_WAYS = 4,
    parameter BTB_ENTRY_W = 128,
    parameter TAG_W = 20,
    parameter UPPER_W = 43,
    parameter SLOTS_W = 10
) (
    // BLOCK IN P2
    input wire [    `DMI_VA_W-1:0] p2_start,
    input wire                     p2_sweep,
    input wire [        TAG_W-1:0] p2_tag,
    input wire                     p2_p1_taken,
    input wire [`DMI_HW_IDX_W-1:0] p2_p1_offset,
    input wire [   `DMI_CFI_W-1:0] p2_p1_cfi,
    input wire [    `DMI_VA_W-1:0] p2_p1_target,
    input wire [              1:0] p2_p1_count,
    input wire [      UPPER_W-1:0] p2_upper_same,
    input wire [      UPPER_W-1:0] p2_upper_plus,
    input wire [      UPPER_W-1:0] p2_upper_minus,
    input wire                     p2_eq_same,
    input wire                     p2_eq_plus,
    input wire                     p2_eq_minus,

    // TABLES AND RETURN STACK
    input wire [BTB_WAYS*BTB_ENTRY_W-1:0] btb_ways,
    input wire [                     1:0] tage_direction,
    input wire [           `DMI_VA_W-1:0] ras_top,

    // HIT
    output wire                   btb_hit,
    output reg  [            1:0] hit_way,
    output reg  [   BTB_WAYS-1:0] way_valid,
    output wire [BTB_ENTRY_W-1:0] hit_entry,

    // EXIT
    output reg                      p2_taken,
    output reg  [`DMI_HW_IDX_W-1:0] p2_offset,
    output reg  [   `DMI_CFI_W-1:0] p2_cfi,
    output reg  [    `DMI_VA_W-1:0] p2_target,
    output reg                      p2_differs,
    output wire [              1:0] p2_count,
    output reg  [      SLOTS_W-1:0] p2_slots,
    output wire [    `DMI_VA_W-1:0] p2_fall_through
);

  // BTB ENTRY FIELDS
  localparam TAG_LSB = 1;
  localparam CUT_BIT = 21;
  localparam SLOT_W = 30;
  localparam SLOT0_LSB = 22;
  localparam SLOT_OFFSET_LSB = 1;
  localparam SLOT_CFI_LSB = 5;
  localparam SLOT_CODE_LSB = 8;
  localparam SLOT_LOW_LSB = 10;
  localparam LOW_W = 20;
  localparam CODE_SAME = 2'd0;
  localparam CODE_PLUS = 2'd1;
  localparam CODE_MINUS = 2'd2;
  localparam CODE_NONE = 2'd3;
  localparam LAST_OFFSET = {`DMI_HW_IDX_W{1'b1}};

  // TAG MATCH
  reg     [BTB_WAYS-1:0] way_match;
  reg     [BTB_WAYS-1:0] way_select;  // lowest matching way, one-hot
  reg     [BTB_WAYS-1:0] lower_match;
  integer                way;

  always @(*) begin
    hit_way = 2'd0;
    for (way = BTB_WAYS - 1; way >= 0; way = way - 1) begin
      way_valid[way] = btb_ways[way*BTB_ENTRY_W];
      way_match[way] = way_valid[way] && (btb_ways[way*BTB_ENTRY_W+TAG_LSB+:TAG_W] == p2_tag);
      if (way_match[way]) begin
        hit_way = way[1:0];
      end
    end
    lower_match = {BTB_WAYS{1'b0}};
    for (way = 0; way < BTB_WAYS; way = way + 1) begin
      way_select[way]  = way_match[way] && !(|lower_match);
      lower_match[way] = way_match[way];
    end
  end

  assign btb_hit   = (|way_match) && !p2_sweep;
  assign hit_entry = btb_ways[hit_way*BTB_ENTRY_W+:BTB_ENTRY_W];

  // RETURN STACK VIEW
  wire ras_eq = ras_top == p2_p1_target;

  // CHECK OF THE P1 NEXT START
  // A partial-tag alias can give P1 another block's stored fall-through, which
  // the exit fields do not show. The block's fall-through for P1's offset is
  // formed from registers only, so the compare runs beside the macro read.
  wire [`DMI_VA_W-7:0] p2_start_upper = p2_start[`DMI_VA_W-1:6];
  wire [`DMI_VA_W-7:0] p2_start_upper_plus = p2_start_upper + 1'b1;
  wire [5:0] p2_p1_end_low = {1'b0, p2_start[5:1]} + {2'b00, p2_p1_offset} + 1'b1;
  wire [`DMI_VA_W-1:0] p2_p1_fall_through = {
    p2_p1_end_low[5] ? p2_start_upper_plus : p2_start_upper, p2_p1_end_low[4:0], p2_start[0]
  };
  wire p1_next_stray = !p2_p1_taken && (p2_p1_target != p2_p1_fall_through);

  // EXIT OF EACH WAY
  // Every way's exit is decoded and compared with the P1 exit straight from
  // the macro data, in parallel with the tag match and the TAGE resolution,
  // once for each direction pair of the two slots. The upper parts of the
  // candidate targets were compared in P1. The override is then a select of
  // precomputed bits by the directions and the matching way, because a
  // compare after the select does not fit the cycle.
  localparam PAIRS = 4;

  wire [BTB_WAYS*PAIRS-1:0] way_taken;
  wire [BTB_WAYS*PAIRS-1:0] way_differs;
  wire [`DMI_HW_IDX_W-1:0] way_offset[0:BTB_WAYS*PAIRS-1];
  wire [`DMI_CFI_W-1:0] way_cfi[0:BTB_WAYS*PAIRS-1];
  wire [`DMI_VA_W-1:0] way_target[0:BTB_WAYS*PAIRS-1];
  wire [1:0] way_count[0:BTB_WAYS*PAIRS-1];
  wire [BTB_WAYS*SLOTS_W-1:0] way_slots;

  genvar exit_way;
  genvar pair;
  generate
    for (exit_way = 0; exit_way < BTB_WAYS; exit_way = exit_way + 1) begin : g_way_exit
      wire    [  BTB_ENTRY_W-1:0] entry = btb_ways[exit_way*BTB_ENTRY_W+:BTB_ENTRY_W];
      wire                        cut = entry[CUT_BIT];
      reg     [       SLOT_W-1:0] slot_field                                          [0:1];
      reg     [              1:0] slot_valid;
      reg     [              1:0] slot_branch;
      reg     [              1:0] slot_fixed;
      reg     [              1:0] slot_return;
      reg     [              1:0] slot_far;
      reg     [              1:0] slot_p1_exit;
      reg     [              5:0] slot_end_low;
      reg     [    `DMI_VA_W-1:0] slot_fall_through                                   [0:1];
      reg     [              1:0] slot_eq;
      reg     [              1:0] slot_differs;
      reg     [`DMI_HW_IDX_W-1:0] slot_offset                                         [0:1];
      reg     [   `DMI_CFI_W-1:0] slot_cfi                                            [0:1];
      reg     [    `DMI_VA_W-1:0] slot_target                                         [0:1];
      reg     [      UPPER_W-1:0] slot_upper;
      reg                         slot_upper_eq;
      reg                         slot_known;
      integer                     slot;

      // SLOTS
      always @(*) begin
        for (slot = 0; slot < 2; slot = slot + 1) begin
          slot_field[slot] = entry[SLOT0_LSB+slot*SLOT_W+:SLOT_W];
          slot_valid[slot] = slot_field[slot][0];
          slot_offset[slot] = slot_field[slot][SLOT_OFFSET_LSB+:`DMI_HW_IDX_W];
          slot_cfi[slot] = slot_field[slot][SLOT_CFI_LSB+:`DMI_CFI_W];
          slot_return[slot] = (slot_cfi[slot] == `DMI_CFI_RET) ||
              (slot_cfi[slot] == `DMI_CFI_RETCALL);
          slot_far[slot] = (slot_field[slot][SLOT_CODE_LSB+:2] == CODE_NONE) &&
              ((slot_cfi[slot] == `DMI_CFI_IJUMP) || (slot_cfi[slot] == `DMI_CFI_ICALL));
          case (slot_field[slot][SLOT_CODE_LSB+:2])
            CODE_PLUS: begin
              slot_upper = p2_upper_plus;
              slot_upper_eq = p2_eq_plus;
            end
            CODE_MINUS: begin
              slot_upper = p2_upper_minus;
              slot_upper_eq = p2_eq_minus;
            end
            CODE_SAME: begin
              slot_upper = p2_upper_same;
              slot_upper_eq = p2_eq_same;
            end
            default: begin
              slot_upper = p2_upper_same;
              slot_upper_eq = 1'b0;
            end
          endcase

          // A far indirect slot keeps P1's next start when P1 predicted the same
          // exit, and otherwise goes to its fall-through until ITTAGE overrides.
          slot_p1_exit[slot] = p2_p1_taken && (slot_offset[slot] == p2_p1_offset) &&
              (slot_cfi[slot] == p2_p1_cfi);
          slot_end_low = {1'b0, p2_start[5:1]} + {2'b00, slot_offset[slot]} + 1'b1;
          slot_fall_through[slot] = {
            slot_end_low[5] ? p2_start_upper_plus : p2_start_upper, slot_end_low[4:0], p2_start[0]
          };
          slot_target[slot] = slot_return[slot] ? ras_top :
              !slot_far[slot] ? {slot_upper, slot_field[slot][SLOT_LOW_LSB+:LOW_W], 1'b0} :
              slot_p1_exit[slot] ? p2_p1_target : slot_fall_through[slot];
          slot_eq[slot] = slot_return[slot] ? ras_eq : slot_far[slot] ||
              (slot_upper_eq &&
               (slot_field[slot][SLOT_LOW_LSB+:LOW_W] == p2_p1_target[LOW_W:1]));
          slot_known = (slot_field[slot][SLOT_CODE_LSB+:2] != CODE_NONE) || slot_return[slot] ||
              slot_far[slot];
          slot_branch[slot] = slot_valid[slot] && (slot_cfi[slot] == `DMI_CFI_BRANCH);
          slot_fixed[slot] = slot_valid[slot] && slot_known &&
              (slot_cfi[slot] != `DMI_CFI_BRANCH) && (slot_cfi[slot] != `DMI_CFI_NONE);
          slot_differs[slot] = !p2_p1_taken || (slot_offset[slot] != p2_p1_offset) ||
              (slot_cfi[slot] != p2_p1_cfi) || !slot_eq[slot];
        end
      end

      // HISTORY BIT COUNTS
      wire [1:0] first_count = {1'b0, slot_branch[0]};
      wire [1:0] both_count = {1'b0, slot_branch[0]} + {1'b0, slot_branch[1]};
      wire first_count_differs = first_count != p2_p1_count;
      wire both_count_differs = both_count != p2_p1_count;
      wire [1:0] slot_taken_branch = slot_branch & {
        slot_field[1][SLOT_CODE_LSB+:2] != CODE_NONE, slot_field[0][SLOT_CODE_LSB+:2] != CODE_NONE
      };

      // DIRECTION PAIRS
      // A not-taken exit leaves the target at zero, because P2 then goes to
      // the fall-through formed after the select.
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        localparam INDEX = exit_way * PAIRS + pair;
        localparam [1:0] DIRECTIONS = pair;
        wire [1:0] taken_slot = slot_fixed | (slot_taken_branch & DIRECTIONS);
        reg taken;
        reg differs;
        reg [`DMI_HW_IDX_W-1:0] offset;
        reg [`DMI_CFI_W-1:0] cfi;
        reg [`DMI_VA_W-1:0] target;
        reg [1:0] count;

        always @(*) begin
          if (taken_slot[0]) begin
            taken = 1'b1;
            offset = slot_offset[0];
            cfi = slot_cfi[0];
            target = slot_target[0];
            count = first_count;
            differs = slot_differs[0] || first_count_differs;
          end else if (taken_slot[1]) begin
            taken = 1'b1;
            offset = slot_offset[1];
            cfi = slot_cfi[1];
            target = slot_target[1];
            count = both_count;
            differs = slot_differs[1] || both_count_differs;
          end else if (cut && slot_valid[1]) begin
            taken = 1'b0;
            offset = slot_offset[1];
            cfi = slot_cfi[1];
            target = {`DMI_VA_W{1'b0}};
            count = both_count;
            differs = p2_p1_taken || (slot_offset[1] != p2_p1_offset) ||
                (slot_cfi[1] != p2_p1_cfi) || both_count_differs || p1_next_stray;
          end else begin
            taken = 1'b0;
            offset = LAST_OFFSET;
            cfi = `DMI_CFI_NONE;
            target = {`DMI_VA_W{1'b0}};
            count = both_count;
            differs = p2_p1_taken || (p2_p1_offset != LAST_OFFSET) ||
                (p2_p1_cfi != `DMI_CFI_NONE) || both_count_differs || p1_next_stray;
          end
        end

        assign way_taken[INDEX] = taken;
        assign way_differs[INDEX] = differs;
        assign way_offset[INDEX] = offset;
        assign way_cfi[INDEX] = cfi;
        assign way_target[INDEX] = target;
        assign way_count[INDEX] = count;
      end

      // CHECKPOINT SLOTS
      assign way_slots[exit_way*SLOTS_W+:SLOTS_W] = {
        slot_offset[1], slot_branch[1], slot_offset[0], slot_branch[0]
      };
    end
  endgenerate

  // WAY SELECT
  reg [1:0] p2_count_select;
  integer select_way;
  reg [3:0] select_index;

  wire p1_return = (p2_p1_cfi == `DMI_CFI_RET) || (p2_p1_cfi == `DMI_CFI_RETCALL);

  always @(*) begin
    p2_slots = {SLOTS_W{1'b0}};
    select_index = 4'd0;
    if (btb_hit) begin
      p2_taken = 1'b0;
      p2_offset = {`DMI_HW_IDX_W{1'b0}};
      p2_cfi = {`DMI_CFI_W{1'b0}};
      p2_target = {`DMI_VA_W{1'b0}};
      p2_differs = 1'b0;
      p2_count_select = 2'd0;
      for (select_way = 0; select_way < BTB_WAYS; select_way = select_way + 1) begin
        select_index = {select_way[1:0], tage_direction};
        p2_taken = p2_taken | (way_select[select_way] & way_taken[select_index]);
        p2_differs = p2_differs | (way_select[select_way] & way_differs[select_index]);
        p2_offset = p2_offset | ({`DMI_HW_IDX_W{way_select[select_way]}} & way_offset[select_index]);
        p2_cfi = p2_cfi | ({`DMI_CFI_W{way_select[select_way]}} & way_cfi[select_index]);
        p2_target = p2_target | ({`DMI_VA_W{way_select[select_way]}} & way_target[select_index]);
        p2_count_select = p2_count_select | ({2{way_select[select_way]}} & way_count[select_index]);
        p2_slots = p2_slots |
            ({SLOTS_W{way_select[select_way]}} & way_slots[select_way*SLOTS_W+:SLOTS_W]);
      end
    end else begin
      p2_taken = p2_p1_taken;
      p2_offset = p2_p1_offset;
      p2_cfi = p2_p1_cfi;
      p2_target = p2_p1_target;
      p2_count_select = p2_p1_count;
      p2_differs = p1_next_stray;
      if (p2_p1_taken && p1_return) begin
        p2_target  = ras_top;
        p2_differs = !ras_eq;
      end
    end
  end

  assign p2_count = p2_count_select;

  // FALL-THROUGH
  // The upper part of the block start and its increment come from the
  // register, so only a short add of the selected offset follows the select.
  wire [5:0] p2_end_low = {1'b0, p2_start[5:1]} + {2'b00, p2_offset} + 1'b1;
  assign p2_fall_through = {
    p2_end_low[5] ? p2_start_upper_plus : p2_start_upper, p2_end_low[4:0], p2_start[0]
  };

endmodule
