// Shared types and helpers of the transaction-level reference models.
`include "dmi_defs.vh"

package dmi_tlm_pkg;

  // RUN TOTALS
  // Every bound model adds to these, so a testbench can check that one ran.
  int bpu_blocks_compared = 0;
  int bpu_mismatches = 0;
  int icache_packets_compared = 0;
  int icache_mismatches = 0;
  int icache_refetches = 0;  // of them, lines requested again after a use

  // EXIT OF A BLOCK
  typedef struct packed {
    logic                     taken;
    logic [`DMI_HW_IDX_W-1:0] offset;
    logic [`DMI_CFI_W-1:0]    cfi;
    logic [`DMI_VA_W-1:0]     target;
  } exit_t;

  // MAIN BTB AND BIMODAL LAYOUT
  localparam int BtbSets = 1024;
  localparam int BtbWays = 4;
  localparam int BtbBanks = 4;
  localparam int BtbSweepRows = 256;  // rows of one BTB macro
  localparam int BimRows = 4096;
  localparam int BimBanks = 8;
  localparam int TrainQueueDepth = 4;

  typedef struct packed {
    logic [19:0]              low;  // target bits 20:1
    logic [1:0]               code;
    logic [`DMI_CFI_W-1:0]    cfi;
    logic [`DMI_HW_IDX_W-1:0] offset;
    logic                     valid;
  } btb_slot_t;

  typedef struct packed {
    logic [45:0] zero;
    btb_slot_t   slot1;
    btb_slot_t   slot0;
    logic        cut;
    logic [19:0] tag;
    logic        valid;
  } btb_entry_t;

  function automatic logic [9:0] btb_set(input logic [`DMI_VA_W-1:0] start);
    return start[14:5] ^ start[24:15];
  endfunction

  function automatic logic [19:0] btb_tag(input logic [`DMI_VA_W-1:0] start);
    return {start[4:1], start[30:15] ^ start[46:31]};
  endfunction

  function automatic logic [11:0] bim_row(input logic [`DMI_VA_W-1:0] start);
    return start[16:5] ^ start[28:17] ^ {8'b0, start[4:1]};
  endfunction

  function automatic btb_slot_t entry_slot(input btb_entry_t entry, input int k);
    return k == 0 ? entry.slot0 : entry.slot1;
  endfunction

  // Code 3 has no candidate; callers never use it for a target.
  function automatic logic [42:0] upper_candidate(input logic [`DMI_VA_W-1:0] start,
                                                  input logic [1:0] code);
    case (code)
      2'd1: return start[63:21] + 43'd1;
      2'd2: return start[63:21] - 43'd1;
      default: return start[63:21];
    endcase
  endfunction

  function automatic logic [`DMI_VA_W-1:0] slot_target(input logic [`DMI_VA_W-1:0] start,
                                                       input btb_slot_t slot);
    return {upper_candidate(start, slot.code), slot.low, 1'b0};
  endfunction

  function automatic logic [1:0] counter_step(input logic [1:0] counter, input bit up);
    if (up) return counter == 2'd3 ? counter : counter + 2'd1;
    return counter == 2'd0 ? counter : counter - 2'd1;
  endfunction

  function automatic bit is_return(input logic [`DMI_CFI_W-1:0] cfi);
    return cfi == `DMI_CFI_RET || cfi == `DMI_CFI_RETCALL;
  endfunction

  // RETURN STACK OPERATION OF A BLOCK
  typedef enum logic [1:0] {
    RAS_NONE,
    RAS_PUSH,
    RAS_POP,
    RAS_POP_PUSH
  } ras_op_e;

  function automatic logic [`DMI_VA_W-1:0] after_offset(input logic [`DMI_VA_W-1:0] start,
                                                        input logic [`DMI_HW_IDX_W-1:0] offset);
    return start + 64'(2 * (int'(offset) + 1));
  endfunction

  function automatic logic [`DMI_VA_W-1:0] next_start(input logic [`DMI_VA_W-1:0] start,
                                                      input exit_t exit);
    return exit.taken ? exit.target : after_offset(start, exit.offset);
  endfunction

  function automatic ras_op_e cfi_ras_op(input logic [`DMI_CFI_W-1:0] cfi);
    case (cfi)
      `DMI_CFI_CALL, `DMI_CFI_ICALL: return RAS_PUSH;
      `DMI_CFI_RET: return RAS_POP;
      `DMI_CFI_RETCALL: return RAS_POP_PUSH;
      default: return RAS_NONE;
    endcase
  endfunction

  function automatic ras_op_e kind_ras_op(input logic [`DMI_KIND_W-1:0] kind);
    case (kind)
      `DMI_KIND_CALL, `DMI_KIND_ICALL: return RAS_PUSH;
      `DMI_KIND_RET: return RAS_POP;
      `DMI_KIND_RETCALL: return RAS_POP_PUSH;
      default: return RAS_NONE;
    endcase
  endfunction

  function automatic string exit_str(input exit_t exit);
    return $sformatf("taken=%0d offset=%0d cfi=%0d target=%h", exit.taken, exit.offset, exit.cfi,
                     exit.target);
  endfunction

  // FTQ POINTERS
  // a is younger than b when (a - b) modulo twice the depth lies in 1 to the depth
  function automatic bit ptr_younger(input int a, input int b, input int entries);
    int diff;
    diff = (a - b) % (2 * entries);
    if (diff < 0) diff += 2 * entries;
    return diff >= 1 && diff <= entries;
  endfunction

  function automatic int ptr_add(input int a, input int n, input int entries);
    int sum;
    sum = (a + n) % (2 * entries);
    if (sum < 0) sum += 2 * entries;
    return sum;
  endfunction

endpackage
