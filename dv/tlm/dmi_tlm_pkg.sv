// Shared types and helpers of the transaction-level reference models.
`include "dmi_defs.vh"

package dmi_tlm_pkg;

  // EXIT OF A BLOCK
  typedef struct packed {
    logic                     taken;
    logic [`DMI_HW_IDX_W-1:0] offset;
    logic [`DMI_CFI_W-1:0]    cfi;
    logic [`DMI_VA_W-1:0]     target;
  } exit_t;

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
