// Park, wake and sticky faults of the head block after an F2 miss.
`include "dmi_defs.vh"

module dmi_ic_park #(
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4
) (
    input wire clk,
    input wire rst,

    // HEAD BLOCK
    input wire flush_all_reg,  // everything flushed in the previous cycle
    input wire head_dropped,
    input wire pkt_fire,
    input wire f2_park,
    input wire tlb_miss_any,
    input wire f2_walk_seen_reg,
    input wire tlb_walk_done,

    // MISS LOOKUP
    input wire                  lk_fire,
    input wire [           1:0] lk_need,
    input wire [           1:0] lk_alloc,
    input wire [           1:0] lk_own,
    input wire [           1:0] lk_move,
    input wire [           1:0] lk_no_room,
    input wire [   2*IDX_W-1:0] lk_idx,
    input wire [MSHR_COUNT-1:0] own_mask,
    input wire [MSHR_COUNT-1:0] wait_mask,

    // PROTECTION OF THE LOOKUP LINES
    input wire [1:0] deny,
    input wire [1:0] uncached,

    // MISS UNIT STATUS
    input wire [MSHR_COUNT-1:0] mshr_live,
    input wire [MSHR_COUNT-1:0] mshr_busy,
    input wire [MSHR_COUNT-1:0] done_error,
    input wire                  any_freed,
    input wire                  move_live,

    // PARK STATE
    output reg                     park_active_reg,
    output reg                     park_any_reg,
    output reg  [  MSHR_COUNT-1:0] park_own_reg,
    output wire                    abandon,
    output reg  [`DMI_FAULT_W-1:0] sticky_lo_reg,      // fault found for the head block's lines
    output reg  [`DMI_FAULT_W-1:0] sticky_hi_reg,
    output reg  [             1:0] prot_deny_reg,
    output reg  [             1:0] prot_uncached_reg,
    output reg                     demand_miss_reg
);

  reg park_walk_reg;
  reg park_walk_seen_reg;
  reg park_seen_free_reg;
  reg park_move_reg;  // waits for the move record to free
  reg [MSHR_COUNT-1:0] park_free_reg;
  reg [1:0] park_owner_valid_reg;
  reg [2*IDX_W-1:0] park_owner_idx_reg;
  reg [1:0] prot_alloc_reg;

  // PARK AND REPLAY
  // The miss unit registers the abandon before it converts the MSHRs. A
  // backend redirect or fence flush drops the head one cycle late, so a block
  // that parked in the flush's own cycle is abandoned as well.
  wire head_flushed = head_dropped || flush_all_reg;
  assign abandon = park_active_reg && head_flushed;
  wire park_wake = (park_own_reg == {MSHR_COUNT{1'b0}}) &&
      (park_free_reg == {MSHR_COUNT{1'b0}}) && !park_move_reg &&
      (!park_any_reg || park_seen_free_reg) &&
      (!park_walk_reg || park_walk_seen_reg);
  wire head_leaves = pkt_fire || head_flushed;

  always @(posedge clk) begin
    if (rst) begin
      park_active_reg <= 1'b0;
      park_walk_reg <= 1'b0;
      park_walk_seen_reg <= 1'b0;
      park_any_reg <= 1'b0;
      park_seen_free_reg <= 1'b0;
      park_move_reg <= 1'b0;
      park_own_reg <= {MSHR_COUNT{1'b0}};
      park_free_reg <= {MSHR_COUNT{1'b0}};
      park_owner_valid_reg <= 2'b00;
      park_owner_idx_reg <= {2 * IDX_W{1'b0}};
    end else if (abandon || flush_all_reg) begin
      park_active_reg <= 1'b0;
      park_move_reg <= 1'b0;
      park_own_reg <= {MSHR_COUNT{1'b0}};
      park_free_reg <= {MSHR_COUNT{1'b0}};
      park_owner_valid_reg <= 2'b00;
    end else if (f2_park) begin
      park_active_reg <= 1'b1;
      park_walk_reg <= tlb_miss_any;
      park_walk_seen_reg <= f2_walk_seen_reg || tlb_walk_done;
      park_any_reg <= lk_fire && (|lk_no_room);
      park_seen_free_reg <= 1'b0;
      park_move_reg <= lk_fire && (|(lk_need & lk_move));
      park_own_reg <= lk_fire ? own_mask : {MSHR_COUNT{1'b0}};
      park_free_reg <= lk_fire ? wait_mask : {MSHR_COUNT{1'b0}};
      park_owner_valid_reg <= lk_fire ? lk_own : 2'b00;
      park_owner_idx_reg <= lk_idx;
    end else if (park_active_reg && park_wake) begin
      park_active_reg <= 1'b0;
      park_owner_valid_reg <= 2'b00;
    end else begin
      park_own_reg <= park_own_reg & mshr_busy;
      park_free_reg <= park_free_reg & mshr_live;
      park_move_reg <= park_move_reg && move_live;
      park_seen_free_reg <= park_seen_free_reg || any_freed;
      park_walk_seen_reg <= park_walk_seen_reg || tlb_walk_done;
    end
  end

  // STICKY FAULTS OF THE HEAD BLOCK
  // An owner that finished without an error may be reallocated to another
  // line while the park waits for the other owner, so only an owner that is
  // still busy for the block gives it a fault.
  wire [IDX_W-1:0] owner_lo = park_owner_idx_reg[0+:IDX_W];
  wire [IDX_W-1:0] owner_hi = park_owner_idx_reg[IDX_W+:IDX_W];
  wire error_lo = park_active_reg && park_owner_valid_reg[0] && park_own_reg[owner_lo] &&
      done_error[owner_lo];
  wire error_hi = park_active_reg && park_owner_valid_reg[1] && park_own_reg[owner_hi] &&
      done_error[owner_hi];

  always @(posedge clk) begin
    if (rst || head_leaves) begin
      sticky_lo_reg <= `DMI_FAULT_NONE;
      sticky_hi_reg <= `DMI_FAULT_NONE;
    end else begin
      if ((prot_alloc_reg[0] && prot_deny_reg[0]) || error_lo) begin
        sticky_lo_reg <= `DMI_FAULT_ACCESS;
      end
      if ((prot_alloc_reg[1] && prot_deny_reg[1]) || error_hi) begin
        sticky_hi_reg <= `DMI_FAULT_ACCESS;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      prot_deny_reg <= 2'b00;
      prot_uncached_reg <= 2'b00;
      prot_alloc_reg <= 2'b00;
      demand_miss_reg <= 1'b0;
    end else begin
      prot_deny_reg <= deny;
      prot_uncached_reg <= uncached;
      // a short packet's lookup belongs to a block that has left
      prot_alloc_reg <= (lk_fire && f2_park) ? lk_alloc : 2'b00;
      demand_miss_reg <= lk_fire && (|lk_own);
    end
  end

endmodule
