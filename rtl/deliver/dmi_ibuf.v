// Instruction buffer and the registered decode port.
`include "dmi_defs.vh"

module dmi_ibuf #(
    parameter FTQ_IDX_W = 6,
    parameter DEPTH     = 48  // a multiple of the eight lanes, at least 16
) (
    input wire clk,
    input wire rst,
    input wire flush,

    // LANES FROM D2
    input  wire                                in_write,
    input  wire [                         3:0] in_count,
    input  wire [  `DMI_LANES*`DMI_INST_W-1:0] in_inst,
    input  wire [              `DMI_LANES-1:0] in_rvc,
    input  wire [           `DMI_LANES*16-1:0] in_raw,
    input  wire [    `DMI_LANES*`DMI_VA_W-1:0] in_pc,
    input  wire [    `DMI_LANES*FTQ_IDX_W-1:0] in_ftq_idx,
    input  wire [`DMI_LANES*`DMI_HW_IDX_W-1:0] in_offset,
    input  wire [   `DMI_LANES*`DMI_CFI_W-1:0] in_cfi,
    input  wire [              `DMI_LANES-1:0] in_pred_taken,
    input  wire [    `DMI_LANES*`DMI_VA_W-1:0] in_pred_target,
    input  wire [ `DMI_LANES*`DMI_FAULT_W-1:0] in_fault,
    input  wire [              `DMI_LANES-1:0] in_fault_upper,
    output wire                                space_ok,
    output wire                                empty,

    // DECODE PORT
    output wire                                m_dec_valid,
    input  wire                                m_dec_ready,
    output wire [              `DMI_LANES-1:0] m_dec_lane_valid,
    output wire [  `DMI_LANES*`DMI_INST_W-1:0] m_dec_inst,
    output wire [              `DMI_LANES-1:0] m_dec_rvc,
    output wire [           `DMI_LANES*16-1:0] m_dec_raw,
    output wire [    `DMI_LANES*`DMI_VA_W-1:0] m_dec_pc,
    output wire [    `DMI_LANES*FTQ_IDX_W-1:0] m_dec_ftq_idx,
    output wire [`DMI_LANES*`DMI_HW_IDX_W-1:0] m_dec_offset,
    output wire [   `DMI_LANES*`DMI_CFI_W-1:0] m_dec_cfi,
    output wire [              `DMI_LANES-1:0] m_dec_pred_taken,
    output wire [    `DMI_LANES*`DMI_VA_W-1:0] m_dec_pred_target,
    output wire [ `DMI_LANES*`DMI_FAULT_W-1:0] m_dec_fault,
    output wire [              `DMI_LANES-1:0] m_dec_fault_upper
);

  localparam LANES = `DMI_LANES;
  localparam BANKS = 8;
  localparam PTR_W = $clog2(DEPTH), ROW_W = PTR_W - 3;
  localparam [ROW_W-1:0] LAST_ROW = DEPTH[PTR_W-1:3] - 1'b1;  // rows of eight banks
  localparam [PTR_W:0] SPACE_LIMIT = DEPTH - LANES;
  localparam VA_W = `DMI_VA_W;
  localparam INST_W = `DMI_INST_W;
  localparam HW_W = `DMI_HW_IDX_W;
  localparam CFI_W = `DMI_CFI_W;
  localparam FAULT_W = `DMI_FAULT_W;

  // ENTRY FIELDS
  localparam POS_UPPER = 0;
  localparam POS_FAULT = POS_UPPER + 1;
  localparam POS_PRED_TARGET = POS_FAULT + FAULT_W;
  localparam POS_PRED_TAKEN = POS_PRED_TARGET + VA_W;
  localparam POS_CFI = POS_PRED_TAKEN + 1;
  localparam POS_OFFSET = POS_CFI + CFI_W;
  localparam POS_IDX = POS_OFFSET + HW_W;
  localparam POS_PC = POS_IDX + FTQ_IDX_W;
  localparam POS_RAW = POS_PC + VA_W;
  localparam POS_RVC = POS_RAW + 16;
  localparam POS_INST = POS_RVC + 1;
  localparam ENTRY_W = POS_INST + INST_W;

  // POINTER ADVANCE
  function automatic [PTR_W-1:0] advance;
    input [PTR_W-1:0] position;
    input [3:0] amount;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, position} + {3'd0, amount};
      advance = (sum >= DEPTH) ? sum[PTR_W-1:0] - DEPTH[PTR_W-1:0] : sum[PTR_W-1:0];
    end
  endfunction
  function automatic [ROW_W-1:0] next_row;
    input [ROW_W-1:0] row;
    begin
      next_row = (row == LAST_ROW) ? 3'd0 : row + 3'd1;
    end
  endfunction

  // PACK INPUT LANES
  reg [ENTRY_W-1:0] in_entry[0:LANES-1];
  integer pack_lane;

  always @* begin
    for (pack_lane = 0; pack_lane < LANES; pack_lane = pack_lane + 1) begin
      in_entry[pack_lane] = {
        in_inst[INST_W*pack_lane+:INST_W],
        in_rvc[pack_lane],
        in_raw[16*pack_lane+:16],
        in_pc[VA_W*pack_lane+:VA_W],
        in_ftq_idx[FTQ_IDX_W*pack_lane+:FTQ_IDX_W],
        in_offset[HW_W*pack_lane+:HW_W],
        in_cfi[CFI_W*pack_lane+:CFI_W],
        in_pred_taken[pack_lane],
        in_pred_target[VA_W*pack_lane+:VA_W],
        in_fault[FAULT_W*pack_lane+:FAULT_W],
        in_fault_upper[pack_lane]
      };
    end
  end

  // STORAGE
  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W:0] count_reg;
  reg dec_valid_reg;
  reg [3:0] dec_count_reg;
  reg [ENTRY_W-1:0] dec_entry_reg[0:LANES-1];

  wire dec_free = !dec_valid_reg || m_dec_ready;
  wire buffered = (count_reg != 0);
  wire bypass = dec_free && !buffered;
  wire [3:0] read_count = (dec_free && buffered) ?
      ((count_reg > LANES) ? LANES[3:0] : count_reg[3:0]) : 4'd0;
  wire [3:0] write_count = bypass ? 4'd0 : in_count;

  assign space_ok = (count_reg <= SPACE_LIMIT);
  assign empty = !buffered && !dec_valid_reg;

  // WRITE ROTATION
  // Every bank is written at the tail whenever D2 holds a block. Only the lanes
  // that the tail and count update take in become entries, so the flush stays
  // off the write enables of every entry.
  wire [2:0] tail_bank = tail_reg[2:0];
  wire [ROW_W-1:0] tail_row = tail_reg[PTR_W-1:3];
  reg [ROW_W-1:0] write_row[0:BANKS-1];
  reg [ENTRY_W-1:0] write_data[0:BANKS-1];
  reg [2:0] write_lane;
  integer write_bank;
  integer store_bank;

  always @* begin
    for (write_bank = 0; write_bank < BANKS; write_bank = write_bank + 1) begin
      write_lane = write_bank[2:0] - tail_bank;
      write_row[write_bank] = (write_bank[2:0] < tail_bank) ? next_row(tail_row) : tail_row;
      write_data[write_bank] = in_entry[write_lane];
    end
  end

  always @(posedge clk) begin
    for (store_bank = 0; store_bank < BANKS; store_bank = store_bank + 1) begin
      if (in_write) entry_reg[{write_row[store_bank], store_bank[2:0]}] <= write_data[store_bank];
    end
  end

  // READ ROTATION
  wire [2:0] head_bank = head_reg[2:0];
  wire [ROW_W-1:0] head_row = head_reg[PTR_W-1:3];
  reg [ENTRY_W-1:0] bank_out[0:BANKS-1];
  reg [ENTRY_W-1:0] read_entry[0:LANES-1];
  reg [ROW_W-1:0] read_row;
  reg [2:0] read_bank;
  integer row_bank;
  integer read_lane;

  always @* begin
    for (row_bank = 0; row_bank < BANKS; row_bank = row_bank + 1) begin
      read_row = (row_bank[2:0] < head_bank) ? next_row(head_row) : head_row;
      bank_out[row_bank] = entry_reg[{read_row, row_bank[2:0]}];
    end
    for (read_lane = 0; read_lane < LANES; read_lane = read_lane + 1) begin
      read_bank = head_bank + read_lane[2:0];
      read_entry[read_lane] = bank_out[read_bank];
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (rst || flush) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      head_reg  <= advance(head_reg, read_count);
      tail_reg  <= advance(tail_reg, write_count);
      count_reg <= count_reg + {3'd0, write_count} - {3'd0, read_count};
    end
  end

  // DECODE REGISTER
  always @(posedge clk) begin
    if (rst || flush) begin
      dec_valid_reg <= 1'b0;
      dec_count_reg <= 4'd0;
    end else if (dec_free) begin
      dec_valid_reg <= buffered || (in_count != 4'd0);
      dec_count_reg <= buffered ? read_count : in_count;
    end
  end

  integer dec_lane;

  always @(posedge clk) begin
    if (dec_free) begin
      for (dec_lane = 0; dec_lane < LANES; dec_lane = dec_lane + 1) begin
        dec_entry_reg[dec_lane] <= buffered ? read_entry[dec_lane] : in_entry[dec_lane];
      end
    end
  end

  // DECODE PORT FIELDS
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ENTRY_W-1:0] entry = dec_entry_reg[lane];
      assign m_dec_lane_valid[lane] = m_dec_valid && (dec_count_reg > lane);
      assign m_dec_inst[INST_W*lane+:INST_W] = entry[POS_INST+:INST_W];
      assign m_dec_rvc[lane] = entry[POS_RVC];
      assign m_dec_raw[16*lane+:16] = entry[POS_RAW+:16];
      assign m_dec_pc[VA_W*lane+:VA_W] = entry[POS_PC+:VA_W];
      assign m_dec_ftq_idx[FTQ_IDX_W*lane+:FTQ_IDX_W] = entry[POS_IDX+:FTQ_IDX_W];
      assign m_dec_offset[HW_W*lane+:HW_W] = entry[POS_OFFSET+:HW_W];
      assign m_dec_cfi[CFI_W*lane+:CFI_W] = entry[POS_CFI+:CFI_W];
      assign m_dec_pred_taken[lane] = entry[POS_PRED_TAKEN];
      assign m_dec_pred_target[VA_W*lane+:VA_W] = entry[POS_PRED_TARGET+:VA_W];
      assign m_dec_fault[FAULT_W*lane+:FAULT_W] = entry[POS_FAULT+:FAULT_W];
      assign m_dec_fault_upper[lane] = entry[POS_UPPER];
    end
  endgenerate

  assign m_dec_valid = dec_valid_reg;

endmodule
