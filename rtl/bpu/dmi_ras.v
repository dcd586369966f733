// Return address stack, a speculative linked list over a committed stack.
`include "dmi_defs.vh"

module dmi_ras #(
    parameter NODE_W = 5,  // 32 nodes and 32 committed entries
    parameter STATE_W = 3 * NODE_W + 3
) (
    input wire clk,
    input wire rst,

    // VIEW AND CHECKPOINT STATE
    output wire [`DMI_VA_W-1:0] top_addr,
    output wire [  STATE_W-1:0] state,

    // P2 PUSH AND POP
    input wire                 spec_valid,
    input wire                 spec_cancel,
    input wire                 spec_pop,
    input wire                 spec_push,
    input wire [`DMI_VA_W-1:0] spec_addr,

    // REPAIR
    input wire                 restore_valid,
    input wire [  STATE_W-1:0] restore_state,
    input wire                 restore_pop,
    input wire                 restore_push,
    input wire [`DMI_VA_W-1:0] restore_addr,

    // COMMIT
    input wire                 cm_valid,
    input wire                 cm_pop,
    input wire                 cm_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DMI_VA_W-1:0] cm_addr,     // halfword aligned
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                 cm_free,
    input wire [     NODE_W:0] cm_free_ptr,

    // EVENTS
    output wire drop
);

  localparam NODES = 1 << NODE_W;
  localparam PTR_W = NODE_W + 1;  // node pointer with wrap bit

  // SPECULATIVE STATE
  wire [    PTR_W-1:0] bptr_next;
  reg  [    PTR_W-1:0] top_reg;
  reg                  top_live_reg;
  reg  [    PTR_W-1:0] wptr_reg;
  reg  [   NODE_W-1:0] sp_reg;
  reg  [    PTR_W-1:0] bptr_reg;  // oldest live node

  // NODES
  reg  [`DMI_VA_W-1:1] node_addr                     [0:NODES-1];
  reg  [    PTR_W-1:0] node_link                     [0:NODES-1];
  reg  [    NODES-1:0] node_link_live;

  // COMMITTED STACK
  reg  [`DMI_VA_W-1:1] commit_addr                   [0:NODES-1];
  reg  [   NODE_W-1:0] csp_reg;

  // A pointer is live when it lies between the oldest live node and the
  // write pointer. Live windows never exceed 32 nodes, so the wrap bit is
  // enough as long as a pointer is dropped once it falls behind.
  function in_window;
    input [PTR_W-1:0] pointer;
    input [PTR_W-1:0] bottom;
    input [PTR_W-1:0] write;
    reg [PTR_W-1:0] distance;
    reg [PTR_W-1:0] length;
    begin
      distance  = pointer - bottom;
      length    = write - bottom;
      in_window = distance < length;
    end
  endfunction

  assign state = {sp_reg, wptr_reg, top_live_reg, top_reg};
  assign top_addr = top_live_reg ? {node_addr[top_reg[NODE_W-1:0]], 1'b0} :
                                   {commit_addr[sp_reg], 1'b0};

  // STATE UPDATE
  assign bptr_next = cm_free ? cm_free_ptr : bptr_reg;

  // BASE STATE
  wire [PTR_W-1:0] restore_top = restore_state[PTR_W-1:0];
  wire restore_live = restore_state[PTR_W];
  wire [PTR_W-1:0] restore_wptr = restore_state[2*PTR_W:PTR_W+1];
  wire [NODE_W-1:0] restore_sp = restore_state[STATE_W-1:2*PTR_W+1];

  wire [PTR_W-1:0] base_top = restore_valid ? restore_top : top_reg;
  wire base_live = restore_valid ? (restore_live && in_window(
      restore_top, bptr_reg, restore_wptr
  )) : top_live_reg;
  wire [PTR_W-1:0] base_wptr = restore_valid ? restore_wptr : wptr_reg;
  wire [NODE_W-1:0] base_sp = restore_valid ? restore_sp : sp_reg;
  wire do_pop = restore_valid ? restore_pop : (spec_valid && spec_pop);
  wire do_push = restore_valid ? restore_push : (spec_valid && spec_push);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DMI_VA_W-1:0] push_addr = restore_valid ? restore_addr : spec_addr;  // halfword aligned
  /* verilator lint_on UNUSEDSIGNAL */

  // POP
  wire [NODE_W-1:0] base_index = base_top[NODE_W-1:0];
  wire [PTR_W-1:0] pop_top = (do_pop && base_live) ? node_link[base_index] : base_top;
  wire pop_live = do_pop ? (base_live && node_link_live[base_index]) : base_live;
  wire [NODE_W-1:0] pop_sp = do_pop ? base_sp - 1'b1 : base_sp;

  // PUSH
  wire [PTR_W-1:0] occupancy = base_wptr - bptr_reg;
  wire full = occupancy == NODES[PTR_W-1:0];
  wire push_node = do_push && !full;
  wire [PTR_W-1:0] push_top = push_node ? base_wptr : pop_top;
  wire push_live = push_node ? 1'b1 : (do_push ? 1'b0 : pop_live);
  wire [PTR_W-1:0] push_wptr = push_node ? base_wptr + 1'b1 : base_wptr;
  wire [NODE_W-1:0] push_sp = do_push ? pop_sp + 1'b1 : pop_sp;

  // LATE CANCEL
  // A redirect cancels the P2 push or pop late in the cycle, so the next
  // state is formed with the P2 update and selected against the held state
  // at the end. A restore does not depend on P2 and is never cancelled.
  wire cancel = spec_cancel && !restore_valid;
  wire hold_live = top_live_reg && in_window(top_reg, bptr_next, wptr_reg);
  wire update_live = push_live && in_window(push_top, bptr_next, push_wptr);
  wire write_node = push_node && !cancel;

  assign drop = do_push && full && !cancel;


  always @(posedge clk) begin
    if (rst) begin
      top_reg <= {PTR_W{1'b0}};
      top_live_reg <= 1'b0;
      wptr_reg <= {PTR_W{1'b0}};
      sp_reg <= {NODE_W{1'b0}};
      bptr_reg <= {PTR_W{1'b0}};
    end else begin
      top_reg <= cancel ? top_reg : push_top;
      top_live_reg <= cancel ? hold_live : update_live;
      wptr_reg <= cancel ? wptr_reg : push_wptr;
      sp_reg <= cancel ? sp_reg : push_sp;
      bptr_reg <= bptr_next;
    end
  end

  always @(posedge clk) begin
    if (write_node) begin
      node_addr[base_wptr[NODE_W-1:0]] <= push_addr[`DMI_VA_W-1:1];
      node_link[base_wptr[NODE_W-1:0]] <= pop_top;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      node_link_live <= {NODES{1'b0}};
    end else if (write_node) begin
      node_link_live[base_wptr[NODE_W-1:0]] <= pop_live;
    end
  end

  // COMMITTED STACK UPDATE
  wire [NODE_W-1:0] commit_pop_sp = (cm_valid && cm_pop) ? csp_reg - 1'b1 : csp_reg;
  wire [NODE_W-1:0] commit_push_sp = (cm_valid && cm_push) ? commit_pop_sp + 1'b1 : commit_pop_sp;
  integer entry;

  // Committed entries are reset so that a return with an empty stack
  // predicts a defined address.
  always @(posedge clk) begin
    if (rst) begin
      csp_reg <= {NODE_W{1'b0}};
      for (entry = 0; entry < NODES; entry = entry + 1) begin
        commit_addr[entry] <= {(`DMI_VA_W - 1) {1'b0}};
      end
    end else begin
      csp_reg <= commit_push_sp;
      if (cm_valid && cm_push) begin
        commit_addr[commit_push_sp] <= cm_addr[`DMI_VA_W-1:1];
      end
    end
  end

endmodule
