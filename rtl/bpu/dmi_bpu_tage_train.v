// Tagged table updates and the use-alternate counter formed from the prediction snapshot.
module dmi_bpu_tage_train #(
    parameter TABLES  = 6,
    parameter INDEX_W = 10,
    parameter TAG_W   = 12,
    parameter ENTRY_W = 18
) (
    // COMMITTED SLOTS
    input wire [1:0] slot_train,
    input wire [1:0] slot_outcome,

    // SNAPSHOT AT P2
    input wire [TABLES*(INDEX_W+TAG_W+2*ENTRY_W)-1:0] snapshot,
    input wire [                                 5:0] provider,
    input wire [                                 1:0] alt_pred,
    input wire [                                 1:0] direction,

    // USE-ALTERNATE COUNTER
    input  wire [3:0] use_alt,
    output reg  [3:0] use_alt_next,

    // QUEUE PUSH
    output wire [          TABLES-1:0] push,
    output wire [  TABLES*INDEX_W-1:0] push_index,
    output wire [        2*TABLES-1:0] push_slots,
    output wire [2*TABLES*ENTRY_W-1:0] push_entries
);

  localparam SNAP_W = INDEX_W + TAG_W + 2 * ENTRY_W;
  localparam CTR_LSB = 1 + TAG_W;
  localparam USEFUL_LSB = CTR_LSB + 3;
  localparam [2:0] CTR_MAX = 3'b011;
  localparam [2:0] CTR_MIN = 3'b100;
  localparam [2:0] CTR_WEAK_TAKEN = 3'b000;
  localparam [2:0] CTR_WEAK_NOT_TAKEN = 3'b111;

  // SLOT UPDATES
  reg     [ ENTRY_W-1:0] old_entry      [0:2*TABLES-1];
  reg     [ ENTRY_W-1:0] new_entry      [0:2*TABLES-1];
  reg     [2*TABLES-1:0] write_slot;
  reg     [         2:0] provider_table;
  reg     [ ENTRY_W-1:0] provider_entry;
  reg     [         2:0] ctr;
  reg     [         1:0] useful;
  reg                    provider_pred;
  reg                    outcome;
  reg                    allocated;
  integer                slot;
  integer                tage_table;

  always @(*) begin
    use_alt_next = use_alt;
    write_slot   = {2 * TABLES{1'b0}};
    allocated    = 1'b0;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
        old_entry[2*tage_table+slot] =
            snapshot[tage_table*SNAP_W+INDEX_W+TAG_W+slot*ENTRY_W+:ENTRY_W];
        new_entry[2*tage_table+slot] = old_entry[2*tage_table+slot];
      end
      provider_table = provider[3*slot+:3];
      outcome = slot_outcome[slot];
      provider_entry = {ENTRY_W{1'b0}};
      for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
        if (provider_table == tage_table[2:0] + 3'd1) begin
          provider_entry = old_entry[2*tage_table+slot];
        end
      end
      provider_pred = !provider_entry[CTR_LSB+2];
      ctr = provider_entry[CTR_LSB+:3];
      useful = provider_entry[USEFUL_LSB+:2];

      if (slot_train[slot]) begin
        // Provider counter and useful bits
        for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
          if (provider_table == tage_table[2:0] + 3'd1) begin
            if (outcome && (ctr != CTR_MAX)) begin
              new_entry[2*tage_table+slot][CTR_LSB+:3] = ctr + 3'd1;
            end else if (!outcome && (ctr != CTR_MIN)) begin
              new_entry[2*tage_table+slot][CTR_LSB+:3] = ctr - 3'd1;
            end
            if (provider_pred != alt_pred[slot]) begin
              if ((provider_pred == outcome) && (useful != 2'd3)) begin
                new_entry[2*tage_table+slot][USEFUL_LSB+:2] = useful + 2'd1;
              end else if ((provider_pred != outcome) && (useful != 2'd0)) begin
                new_entry[2*tage_table+slot][USEFUL_LSB+:2] = useful - 2'd1;
              end
            end
          end
        end

        // Use-alternate counter on a new provider
        if ((provider_table != 3'd0) && (useful == 2'd0) &&
            ((ctr == CTR_WEAK_TAKEN) || (ctr == CTR_WEAK_NOT_TAKEN)) &&
            (provider_pred != alt_pred[slot])) begin
          if ((alt_pred[slot] == outcome) && (use_alt_next != 4'd15)) begin
            use_alt_next = use_alt_next + 4'd1;
          end else if ((alt_pred[slot] != outcome) && (use_alt_next != 4'd0)) begin
            use_alt_next = use_alt_next - 4'd1;
          end
        end

        // Allocation above the provider, or useful decay when none is free
        if (direction[slot] != outcome) begin
          allocated = 1'b0;
          for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
            if ((tage_table[2:0] + 3'd1 > provider_table) && !allocated &&
                (old_entry[2*tage_table+slot][USEFUL_LSB+:2] == 2'd0)) begin
              allocated = 1'b1;
              new_entry[2*tage_table+slot] = {
                2'd0,
                outcome ? CTR_WEAK_TAKEN : CTR_WEAK_NOT_TAKEN,
                snapshot[tage_table*SNAP_W+INDEX_W+:TAG_W],
                1'b1
              };
            end
          end
          if (!allocated) begin
            for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
              if (tage_table[2:0] + 3'd1 > provider_table) begin
                new_entry[2*tage_table+slot][USEFUL_LSB+:2] =
                    old_entry[2*tage_table+slot][USEFUL_LSB+:2] - 2'd1;
              end
            end
          end
        end
      end

      for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
        write_slot[2*tage_table+slot] =
            new_entry[2*tage_table+slot] != old_entry[2*tage_table+slot];
      end
    end
  end

  // QUEUE PUSH
  genvar push_table;
  generate
    for (push_table = 0; push_table < TABLES; push_table = push_table + 1) begin : g_push
      assign push[push_table] = |write_slot[2*push_table+:2];
      assign push_index[push_table*INDEX_W+:INDEX_W] = snapshot[push_table*SNAP_W+:INDEX_W];
      assign push_slots[2*push_table+:2] = write_slot[2*push_table+:2];
      assign push_entries[2*push_table*ENTRY_W+:2*ENTRY_W] = {
        new_entry[2*push_table+1], new_entry[2*push_table]
      };
    end
  endgenerate

endmodule
