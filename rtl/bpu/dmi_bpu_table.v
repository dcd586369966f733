// Banked predictor table of single-port macros, one macro per bank and way.
`include "dmi_defs.vh"

module dmi_bpu_table #(
    parameter SET_W = 10,
    parameter BANK_W = 2,
    parameter WAYS = 4,
    parameter ENTRY_W = 128
) (
    input wire clk,
    input wire rst,

    // LOOKUP
    input  wire                    lookup_en,
    input  wire [       SET_W-1:0] lookup_set,
    output wire [WAYS*ENTRY_W-1:0] lookup_ways,

    // TRAINING WRITE
    input  wire                    wr_valid,
    output wire                    wr_ready,
    input  wire [       SET_W-1:0] wr_set,
    input  wire [        WAYS-1:0] wr_ways,
    input  wire [WAYS*ENTRY_W-1:0] wr_entries,

    // INIT SWEEP
    input wire                    sweep_valid,
    input wire [SET_W-BANK_W-1:0] sweep_row
);

  localparam BANKS = 1 << BANK_W;
  localparam ROW_W = SET_W - BANK_W;
  localparam ROWS = 1 << ROW_W;

  // BANK SELECT
  wire [BANK_W-1:0] lookup_bank = lookup_set[BANK_W-1:0];
  wire [BANK_W-1:0] wr_bank = wr_set[BANK_W-1:0];
  reg  [BANK_W-1:0] read_bank_reg;

  assign wr_ready = !(lookup_en && (lookup_bank == wr_bank));

  always @(posedge clk) begin
    if (rst) begin
      read_bank_reg <= {BANK_W{1'b0}};
    end else if (lookup_en) begin
      read_bank_reg <= lookup_bank;
    end
  end

  // MACROS
  wire [ENTRY_W-1:0] bank_rdata[0:BANKS*WAYS-1];

  genvar bank;
  genvar way;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire bank_read = lookup_en && (lookup_bank == bank);
        wire bank_write = wr_valid && wr_ready && (wr_bank == bank) && wr_ways[way];
        wire macro_en = sweep_valid || bank_read || bank_write;
        wire macro_we = sweep_valid || !bank_read;
        wire [ROW_W-1:0] macro_addr = sweep_valid ? sweep_row :
                                      bank_read ? lookup_set[SET_W-1:BANK_W] :
                                      wr_set[SET_W-1:BANK_W];
        wire [ENTRY_W-1:0] macro_wdata = sweep_valid ? {ENTRY_W{1'b0}} : wr_entries[way*ENTRY_W+:ENTRY_W];

        dmi_ram_1rw #(
            .DEPTH (ROWS),
            .WIDTH (ENTRY_W),
            .ADDR_W(ROW_W)
        ) u_macro (
            .clk  (clk),
            .en   (macro_en),
            .we   (macro_we),
            .addr (macro_addr),
            .wdata(macro_wdata),
            .rdata(bank_rdata[bank*WAYS+way])
        );
      end
    end
  endgenerate

  // WAY OUTPUT
  genvar out_way;
  generate
    for (out_way = 0; out_way < WAYS; out_way = out_way + 1) begin : g_out
      assign lookup_ways[out_way*ENTRY_W+:ENTRY_W] = bank_rdata[read_bank_reg*WAYS+out_way];
    end
  endgenerate

endmodule
