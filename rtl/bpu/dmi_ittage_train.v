// ITTAGE metadata regfile, commit update formation and per-table write queues.
`include "dmi_defs.vh"

module dmi_ittage_train #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter TABLES = 5,
    parameter INDEX_W = 9,
    parameter ENTRY_W = 64,
    parameter META_W = 160,
    parameter QUEUE_DEPTH = 4,
    parameter QUEUE_W = 2
) (
    input wire clk,
    input wire rst,

    // METADATA WRITE AT P3
    input wire                 meta_wr_valid,
    input wire [FTQ_IDX_W-1:0] meta_wr_index,
    input wire [   META_W-1:0] meta_wr_data,

    // COMMIT
    input  wire                   meta_rd_en,
    input  wire [  FTQ_IDX_W-1:0] meta_rd_index,
    input  wire                   accept,
    input  wire                   ftq_cm_redirected,
    input  wire [`DMI_KIND_W-1:0] ftq_cm_kind,
    input  wire                   stage_valid,
    input  wire                   train,
    input  wire                   taken,
    input  wire [ `DMI_CFI_W-1:0] cfi,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `DMI_VA_W-1:0] target,             // bit 0 is always clear
    input  wire [  `DMI_VA_W-1:0] start,              // only the bits above the stored target
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   ready,

    // TABLE WRITES
    output wire [        TABLES-1:0] wr_valid,
    input  wire [        TABLES-1:0] wr_ready,
    output wire [TABLES*INDEX_W-1:0] wr_index,
    output wire [TABLES*ENTRY_W-1:0] wr_entry
);

  // ENTRY FIELDS
  localparam ITT_TAG_W = 9;
  localparam FIELD_W = 49;
  localparam UPPER_LSB = FIELD_W + 1;
  localparam TABLE_W = 3;
  localparam FAIL_W = 6;
  localparam [TABLE_W-1:0] LAST_TABLE = TABLES;

  // METADATA FIELDS
  localparam META_TABLE_W = 21;
  localparam META_TAG_LSB = INDEX_W;
  localparam META_USEFUL_BIT = INDEX_W + ITT_TAG_W;
  localparam META_EPOCH_LSB = META_USEFUL_BIT + 1;
  localparam META_PROVIDER_LSB = TABLES * META_TABLE_W;
  localparam META_CTR_LSB = META_PROVIDER_LSB + TABLE_W;
  localparam META_FIELD_LSB = META_CTR_LSB + 2;
  localparam META_DIFFERS_BIT = META_FIELD_LSB + FIELD_W;

  localparam FIFO_W = INDEX_W + ENTRY_W;

  // METADATA REGFILE
  wire [META_W-1:0] meta;

  dmi_ram_1r1w #(
      .DEPTH (FTQ_ENTRIES),
      .WIDTH (META_W),
      .ADDR_W(FTQ_IDX_W)
  ) u_meta (
      .clk    (clk),
      .rd_en  (meta_rd_en),
      .rd_addr(meta_rd_index),
      .rd_data(meta),
      .wr_en  (meta_wr_valid),
      .wr_addr(meta_wr_index),
      .wr_data(meta_wr_data)
  );

  // COMMIT STAGE
  reg mispredict_reg;

  always @(posedge clk) begin
    if (accept) begin
      mispredict_reg <= ftq_cm_redirected &&
          ((ftq_cm_kind == `DMI_KIND_IJUMP) || (ftq_cm_kind == `DMI_KIND_ICALL));
    end
  end

  wire update = train && taken && ((cfi == `DMI_CFI_IJUMP) || (cfi == `DMI_CFI_ICALL));

  // GLOBAL EPOCH
  reg [1:0] epoch_reg;
  reg [FAIL_W-1:0] fail_count_reg;

  // SNAPSHOT
  wire [TABLE_W-1:0] provider = meta[META_PROVIDER_LSB+:TABLE_W];
  wire [1:0] old_ctr = meta[META_CTR_LSB+:2];
  wire [FIELD_W-1:0] old_field = meta[META_FIELD_LSB+:FIELD_W];
  wire alternate_differs = meta[META_DIFFERS_BIT];
  wire provider_hit = provider != {TABLE_W{1'b0}};

  reg [TABLES-1:0] useful;
  reg [TABLES-1:0] candidate;
  reg [TABLES-1:0] above;
  reg [ITT_TAG_W-1:0] provider_tag;
  reg provider_useful;
  integer k;

  always @(*) begin
    provider_tag = {ITT_TAG_W{1'b0}};
    provider_useful = 1'b0;
    for (k = 0; k < TABLES; k = k + 1) begin
      useful[k] = meta[k*META_TABLE_W+META_USEFUL_BIT] &&
          (meta[k*META_TABLE_W+META_EPOCH_LSB+:2] == epoch_reg);
      above[k] = k[TABLE_W-1:0] >= provider;
      if (provider == k[TABLE_W-1:0] + 1'b1) begin
        provider_tag = meta[k*META_TABLE_W+META_TAG_LSB+:ITT_TAG_W];
        provider_useful = useful[k];
      end
    end
  end

  // PROVIDER UPDATE
  wire [`DMI_VA_W-1:1] provider_target = {start[`DMI_VA_W-1:UPPER_LSB], old_field};
  wire correct = provider_target == target[`DMI_VA_W-1:1];
  wire [1:0] new_ctr = correct ? ((old_ctr == 2'd3) ? old_ctr : old_ctr + 1'b1) :
                                 ((old_ctr == 2'd0) ? old_ctr : old_ctr - 1'b1);
  wire [FIELD_W-1:0] new_field = (!correct && (old_ctr == 2'd0)) ? target[FIELD_W:1] : old_field;
  wire new_useful = alternate_differs ? correct : provider_useful;
  wire provider_write = update && provider_hit &&
      ((new_ctr != old_ctr) || (new_field != old_field) || (new_useful != provider_useful));
  wire [ENTRY_W-1:0] provider_entry = {
    epoch_reg, new_field, new_useful, new_ctr, provider_tag, 1'b1
  };

  // ALLOCATION
  reg [TABLE_W-1:0] alloc_table;  // zero when no table is free
  integer j;

  always @(*) begin
    alloc_table = {TABLE_W{1'b0}};
    for (j = TABLES - 1; j >= 0; j = j - 1) begin
      candidate[j] = above[j] && !useful[j];
      if (candidate[j]) begin
        alloc_table = j[TABLE_W-1:0] + 1'b1;
      end
    end
  end

  wire allocate = update && mispredict_reg && (provider != LAST_TABLE);
  wire alloc_found = alloc_table != {TABLE_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg <= 2'd0;
      fail_count_reg <= {FAIL_W{1'b0}};
    end else if (allocate && alloc_found) begin
      if (fail_count_reg != {FAIL_W{1'b0}}) begin
        fail_count_reg <= fail_count_reg - 1'b1;
      end
    end else if (allocate) begin
      if (&fail_count_reg) begin
        fail_count_reg <= {FAIL_W{1'b0}};
        epoch_reg <= epoch_reg + 1'b1;
      end else begin
        fail_count_reg <= fail_count_reg + 1'b1;
      end
    end
  end

  // QUEUES
  wire [TABLES-1:0] table_space;

  assign ready = &table_space;

  genvar queue;
  generate
    for (queue = 0; queue < TABLES; queue = queue + 1) begin : g_queue
      localparam [TABLE_W-1:0] TABLE_ID = queue + 1;
      wire write_provider = provider_write && (provider == TABLE_ID);
      wire write_alloc = allocate && (alloc_table == TABLE_ID);
      wire push = write_provider || write_alloc;
      wire pop = wr_valid[queue] && wr_ready[queue];
      wire [INDEX_W-1:0] index = meta[queue*META_TABLE_W+:INDEX_W];
      wire [ENTRY_W-1:0] alloc_entry = {
        epoch_reg,
        target[FIELD_W:1],
        1'b0,
        2'd1,
        meta[queue*META_TABLE_W+META_TAG_LSB+:ITT_TAG_W],
        1'b1
      };
      reg [FIFO_W-1:0] fifo[0:QUEUE_DEPTH-1];
      reg [QUEUE_W-1:0] head_reg;
      reg [QUEUE_W-1:0] tail_reg;
      reg [QUEUE_W:0] count_reg;

      assign table_space[queue] = (count_reg + {{QUEUE_W{1'b0}}, stage_valid}) < QUEUE_DEPTH;
      assign wr_valid[queue] = count_reg != {(QUEUE_W + 1) {1'b0}};
      assign {wr_index[queue*INDEX_W+:INDEX_W], wr_entry[queue*ENTRY_W+:ENTRY_W]} = fifo[head_reg];

      always @(posedge clk) begin
        if (rst) begin
          head_reg  <= {QUEUE_W{1'b0}};
          tail_reg  <= {QUEUE_W{1'b0}};
          count_reg <= {(QUEUE_W + 1) {1'b0}};
        end else begin
          if (push) begin
            tail_reg <= tail_reg + 1'b1;
          end
          if (pop) begin
            head_reg <= head_reg + 1'b1;
          end
          count_reg <= count_reg + {{QUEUE_W{1'b0}}, push} - {{QUEUE_W{1'b0}}, pop};
        end
      end

      always @(posedge clk) begin
        if (push) begin
          fifo[tail_reg] <= {index, write_provider ? provider_entry : alloc_entry};
        end
      end
    end
  endgenerate

endmodule
