// Move record of variant B, which writes a prefetch buffer line into the L1I.
`include "dmi_defs.vh"

module dmi_miss_move #(
    parameter VARIANT = 0,
    parameter LINE_W = 50,
    parameter PB_LINES = 16,
    parameter PB_ENTRY_W = 4
) (
    input wire clk,
    input wire rst,
    input wire fencei_reg,

    // LOOKUPS
    input  wire [    2*LINE_W-1:0] lk_line,
    input  wire [2*`DMI_SET_W-1:0] lk_set,
    input  wire [      LINE_W-1:0] pf_line,
    output wire                    mv_match_lo,
    output wire                    mv_match_hi,
    output wire                    mv_match_pf,

    // START
    input  wire [             1:0] mv_req,
    input  wire [2*PB_ENTRY_W-1:0] mv_req_entry,
    input  wire                    lo_blocked,
    input  wire                    hi_blocked,
    input  wire [    PB_LINES-1:0] held_buffer,
    input  wire [  `DMI_WAY_W-1:0] victim_lo,
    input  wire [  `DMI_WAY_W-1:0] victim_hi,
    output wire                    mv_start_lo,
    output wire                    mv_start_hi,
    output wire                    mv_start,

    // START OF A PENDING LINE
    input  wire                  pend_valid,
    input  wire [PB_ENTRY_W-1:0] pend_entry,
    input  wire [`DMI_SET_W-1:0] pend_set,
    input  wire [    LINE_W-1:0] pend_line,
    input  wire                  pend_blocked,
    input  wire [`DMI_WAY_W-1:0] victim_pend,
    output wire                  mv_start_pend,

    // WRITES
    input  wire                write_block,
    input  wire                beat_waiting,
    input  wire [PB_LINES-1:0] pb_protect,
    output wire                mv_go,
    output wire                mv_release,

    // RECORD
    output wire                  mv_live,
    output wire                  mv_done,
    output reg                   mv_half_reg,   // next half to write
    output reg  [    LINE_W-1:0] mv_line_reg,
    output reg  [`DMI_SET_W-1:0] mv_set_reg,
    output reg  [`DMI_WAY_W-1:0] mv_way_reg,
    output reg  [PB_ENTRY_W-1:0] mv_entry_reg
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam BUFFERED = (VARIANT != 0);

  // MOVE STATES
  localparam MV_FREE = 2'd0;
  localparam MV_WRITE = 2'd1;
  localparam MV_DONE = 2'd2;

  reg [1:0] mv_state_reg;
  reg [1:0] mv_state_next;
  reg mv_half_next;
  reg mv_hold_reg;
  reg mv_hold_next;
  reg [LINE_W-1:0] mv_line_next;
  reg [SET_W-1:0] mv_set_next;
  reg [WAY_W-1:0] mv_way_next;
  reg [PB_ENTRY_W-1:0] mv_entry_next;

  wire mv_writing = mv_state_reg == MV_WRITE;

  assign mv_live = mv_state_reg != MV_FREE;
  assign mv_done = mv_state_reg == MV_DONE;
  assign mv_match_lo = mv_live && (mv_line_reg == lk_line[0+:LINE_W]);
  assign mv_match_hi = mv_live && (mv_line_reg == lk_line[LINE_W+:LINE_W]);
  assign mv_match_pf = mv_live && (mv_line_reg == pf_line);

  // MOVE START
  // A move is an allocation, so it needs the conditions of one and the
  // buffer line must not be the victim of a prefetch refill.
  wire [PB_ENTRY_W-1:0] mv_req_lo = mv_req_entry[0+:PB_ENTRY_W];
  wire [PB_ENTRY_W-1:0] mv_req_hi = mv_req_entry[PB_ENTRY_W+:PB_ENTRY_W];
  wire mv_open = BUFFERED && !fencei_reg && !mv_live;

  assign mv_start_lo = mv_open && mv_req[0] && !lo_blocked && !held_buffer[mv_req_lo];
  assign mv_start_hi = mv_open && mv_req[1] && !mv_start_lo && !hi_blocked &&
      !held_buffer[mv_req_hi];

  // A used line that did not move on its use starts from its pending mark in
  // a cycle without a use, lookup or prefetch allocation. pend_blocked gives
  // these and a full set or a record still holding the buffer line.
  assign mv_start_pend = mv_open && !(|mv_req) && pend_valid && !pend_blocked;
  assign mv_start = mv_start_lo || mv_start_hi || mv_start_pend;

  // MOVE WRITES
  // A move write takes the port after a redirect read and an L1I beat. In
  // the cycle after a fence.i the record is stale before it frees.
  assign mv_go = mv_writing && !write_block && !beat_waiting && !fencei_reg;

  // The buffer line is cleared as the record frees, not at the second write,
  // so that a block whose F0 read came before the L1I valid bit still finds
  // the line in the buffer. The clear waits while a packet that takes the
  // line waits for predecode.
  assign mv_release = mv_done && mv_hold_reg && !pb_protect[mv_entry_reg];

  // MOVE NEXT STATE
  always @(*) begin
    mv_state_next = mv_state_reg;
    mv_half_next  = mv_half_reg;
    mv_hold_next  = mv_hold_reg;
    mv_line_next  = mv_line_reg;
    mv_set_next   = mv_set_reg;
    mv_way_next   = mv_way_reg;
    mv_entry_next = mv_entry_reg;

    if (mv_go) begin
      mv_half_next = 1'b1;
      if (mv_half_reg) begin
        mv_state_next = MV_DONE;
        mv_hold_next  = 1'b0;
      end
    end

    if (mv_done) begin
      if (mv_release) begin
        mv_state_next = MV_FREE;
      end
      mv_hold_next = 1'b1;
    end

    if (mv_start) begin
      mv_state_next = MV_WRITE;
      mv_half_next  = 1'b0;
      mv_hold_next  = 1'b0;
      if (mv_start_lo) begin
        mv_line_next  = lk_line[0+:LINE_W];
        mv_set_next   = lk_set[0+:SET_W];
        mv_way_next   = victim_lo;
        mv_entry_next = mv_req_lo;
      end else if (mv_start_hi) begin
        mv_line_next  = lk_line[LINE_W+:LINE_W];
        mv_set_next   = lk_set[SET_W+:SET_W];
        mv_way_next   = victim_hi;
        mv_entry_next = mv_req_hi;
      end else begin
        mv_line_next  = pend_line;
        mv_set_next   = pend_set;
        mv_way_next   = victim_pend;
        mv_entry_next = pend_entry;
      end
    end

    // A move that fence.i makes stale, also one started in its cycle, writes
    // nothing more, so it frees at once
    if (fencei_reg) begin
      mv_state_next = MV_FREE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mv_state_reg <= MV_FREE;
      mv_half_reg  <= 1'b0;
      mv_hold_reg  <= 1'b0;
      mv_set_reg   <= {SET_W{1'b0}};
      mv_way_reg   <= {WAY_W{1'b0}};
      mv_entry_reg <= {PB_ENTRY_W{1'b0}};
    end else begin
      mv_state_reg <= mv_state_next;
      mv_half_reg  <= mv_half_next;
      mv_hold_reg  <= mv_hold_next;
      mv_set_reg   <= mv_set_next;
      mv_way_reg   <= mv_way_next;
      mv_entry_reg <= mv_entry_next;
    end
  end

  // The moved line is matched only while the record is live
  always @(posedge clk) begin
    mv_line_reg <= mv_line_next;
  end

endmodule
