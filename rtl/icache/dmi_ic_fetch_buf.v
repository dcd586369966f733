// Fetch buffer that holds accepted blocks until F2 hands them to predecode.
`include "dmi_defs.vh"

module dmi_ic_fetch_buf #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter FIFO_DEPTH = 4,
    parameter FIFO_W = 2
) (
    input wire clk,
    input wire rst,

    // FETCH REQUESTS
    input  wire                 ftq_f0_valid,
    output wire                 ic_f0_ready,
    input  wire [  FTQ_IDX_W:0] ftq_f0_ptr,
    input  wire [`DMI_VA_W-1:0] ftq_f0_start,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_f0_offset,
    input  wire                 ftq_f0_redirect,
    input  wire                 ftq_target_exit_valid,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_target_offset,
    input  wire                 ftq_ovr_valid,
    input  wire [  FTQ_IDX_W:0] ftq_ovr_ptr,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_ovr_offset,
    output wire                 push,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input wire               redirect_take,
    input wire               fn_fencei,

    // PIPELINE
    input  wire                 normal_read,
    input  wire                 pkt_fire,
    input  wire                 f2_park,
    output wire                 unread,
    output wire                 read_flushed,
    output wire [  FTQ_IDX_W:0] rd_ptr,
    output wire [`DMI_VA_W-1:0] rd_start,
    output wire [`DMI_HW_IDX_W-1:0] rd_offset,
    output wire                 head_dropped,
    output wire [     FIFO_W:0] count,
    output wire [     FIFO_W:0] issued
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam VA_W = `DMI_VA_W;

  `include "dmi_ftq_age.vh"

  reg [PTR_W-1:0] fifo_ptr_reg  [0:FIFO_DEPTH-1];
  reg [ VA_W-1:0] fifo_start_reg[0:FIFO_DEPTH-1];
  reg [`DMI_HW_IDX_W-1:0] fifo_offset_reg[0:FIFO_DEPTH-1];  // exit offset
  reg target_head_reg;  // head taken by a redirect in the cycle before
  reg [ FIFO_W:0] head_reg;
  reg [ FIFO_W:0] tail_reg;
  reg [ FIFO_W:0] rd_reg;
  reg [ FIFO_W:0] head_next;
  reg [ FIFO_W:0] tail_next;
  reg [ FIFO_W:0] rd_next;

  assign count  = tail_reg - head_reg;
  assign issued = rd_reg - head_reg;
  assign unread = (rd_reg != tail_reg);
  wire room = (count != FIFO_DEPTH);

  assign ic_f0_ready = room && !rst;
  assign push = ftq_f0_valid && !ftq_f0_redirect && room;
  assign rd_ptr = fifo_ptr_reg[rd_reg[FIFO_W-1:0]];
  assign rd_start = fifo_start_reg[rd_reg[FIFO_W-1:0]];
  assign rd_offset = fifo_offset_reg[rd_reg[FIFO_W-1:0]];

  // FLUSH SEARCH
  // entries kept by a flush, oldest first
  reg [FIFO_W:0] keep;
  reg [FIFO_DEPTH-1:0] slot_flushed;  // by buffer slot
  reg [FIFO_DEPTH-1:0] flushed;  // by position from the head
  integer j;
  integer slot;

  always @(*) begin
    for (j = 0; j < FIFO_DEPTH; j = j + 1) begin
      slot_flushed[j] = flushed_by(
        below(
          fifo_ptr_reg[j][FTQ_IDX_W-1:0]
        ),
        fifo_ptr_reg[j][FTQ_IDX_W],
        ftq_partial_flush,
        ftq_partial_flush_ptr
      );
    end
    keep = count;
    for (j = FIFO_DEPTH - 1; j >= 0; j = j - 1) begin
      flushed[j] = ftq_flush_all || slot_flushed[head_reg[FIFO_W-1:0]+j[FIFO_W-1:0]];
      if ((j < count) && flushed[j]) begin
        keep = j[FIFO_W:0];
      end
    end
  end

  // next unread entry dropped by this cycle's flush
  assign read_flushed = unread && (issued >= keep);

  // The head's flush is its own compare, so the buffer search feeds only the
  // tail and read pointers and stays off the park and the miss unit. The
  // flush of everything reaches the park one cycle later, from the L1I's
  // register.
  assign head_dropped = (count == {(FIFO_W + 1) {1'b0}}) || slot_flushed[head_reg[FIFO_W-1:0]];

  // POINTER UPDATE
  // A packet may leave in the cycle of a fence flush, which keeps no entry, so
  // the head moves only over a kept entry.
  wire head_kept = pkt_fire && (keep != {(FIFO_W + 1) {1'b0}});
  wire [FIFO_W:0] rd_kept = (issued < keep) ? head_reg + issued : head_reg + keep;

  always @(*) begin
    head_next = head_reg;
    tail_next = tail_reg;
    rd_next   = rd_reg;
    if (redirect_take) begin
      head_next = tail_reg;
      tail_next = tail_reg + 1'b1;
      rd_next   = tail_reg + 1'b1;
    end else begin
      tail_next = head_reg + keep + {{FIFO_W{1'b0}}, push};
      head_next = head_reg + {{FIFO_W{1'b0}}, head_kept};
      if (f2_park || fn_fencei) begin
        rd_next = head_reg;
      end else begin
        rd_next = rd_kept + {{FIFO_W{1'b0}}, normal_read};
      end
    end
  end

  wire [FIFO_W-1:0] write_slot = redirect_take ? tail_reg[FIFO_W-1:0] :
      head_reg[FIFO_W-1:0] + keep[FIFO_W-1:0];

  // A redirect target enters with a full window and takes P1's exit in the
  // next cycle, and a block takes the exit of a later override, so that a
  // replay after a park fetches only what it needs. A push into the same
  // slot is a newer block and wins.
  always @(posedge clk) begin
    if (target_head_reg && ftq_target_exit_valid) begin
      fifo_offset_reg[head_reg[FIFO_W-1:0]] <= ftq_target_offset;
    end
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin
      if (ftq_ovr_valid && (fifo_ptr_reg[slot] == ftq_ovr_ptr)) begin
        fifo_offset_reg[slot] <= ftq_ovr_offset;
      end
    end
    if (redirect_take || push) begin
      fifo_ptr_reg[write_slot]    <= ftq_f0_ptr;
      fifo_start_reg[write_slot]  <= ftq_f0_start;
      fifo_offset_reg[write_slot] <= ftq_f0_offset;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {(FIFO_W + 1) {1'b0}};
      tail_reg <= {(FIFO_W + 1) {1'b0}};
      rd_reg   <= {(FIFO_W + 1) {1'b0}};
      target_head_reg <= 1'b0;
    end else begin
      target_head_reg <= redirect_take;
      head_reg <= head_next;
      tail_reg <= tail_next;
      rd_reg   <= rd_next;
    end
  end

endmodule
