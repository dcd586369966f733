// Exit records read ahead of D2 and the skid entry at each flush, bound into dmi_ifu.
module dmi_exit_record_checker #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // FLUSH SOURCES
    input logic backend_fire,
    input logic fn_flush,
    input logic override_flush_reg,
    input logic pdr_request,

    // DELIVERY STATE
    input logic               flush_all_reg,
    input logic               skid_valid,
    input logic               d2_valid,
    input logic               d2_second,
    input logic               d2_flushed,
    input logic               d2_correct,
    input logic               d2_need_second,
    input logic [FTQ_IDX_W:0] d2_ptr,
    input logic               d2_exit_taken,
    input logic [        3:0] d2_exit_offset,

    // FTQ ENTRY OF THE BLOCK IN D2
    input logic        entry_taken,
    input logic [ 3:0] entry_offset,
    input logic [63:0] entry_target,
    input logic [63:0] ftq_d2_target
);

  logic backend_reg = 1'b0;
  logic fence_reg = 1'b0;

  always_ff @(posedge clk) begin
    backend_reg <= backend_fire;
    fence_reg   <= fn_flush;
  end

  logic d2_first;
  assign d2_first = d2_valid && !d2_second && !flush_all_reg && !d2_flushed;

  // EXIT RECORD
  // The fields read at D1's pointer are final by D2, because P3 rewrites only
  // the target of an indirect exit and nothing else writes a block past F2.
  a_record_final :
  assert property (@(posedge clk) disable iff (rst)
                   d2_first |-> d2_exit_taken == entry_taken && d2_exit_offset == entry_offset)
  else $error("exit record of block %0d changed in the FTQ after D1 read it", d2_ptr);

  // The target register with its P3 bypass holds the entry's target.
  a_target_final :
  assert property (@(posedge clk) disable iff (rst) d2_first |-> ftq_d2_target == entry_target)
  else $error("FTQ target register differs from the entry of block %0d", d2_ptr);

  // SKID ENTRY AT EACH FLUSH KIND
  c_skid_full_at_correction :
  cover property (@(posedge clk) disable iff (rst) skid_valid && d2_correct);
  c_skid_full_at_redirect :
  cover property (@(posedge clk) disable iff (rst) skid_valid && flush_all_reg && backend_reg);
  c_skid_full_at_fence :
  cover property (@(posedge clk) disable iff (rst) skid_valid && flush_all_reg && fence_reg);
  c_skid_full_at_override_flush :
  cover property (@(posedge clk) disable iff (rst) skid_valid && override_flush_reg && !pdr_request);
  c_correct_first_of_two :
  cover property (@(posedge clk) disable iff (rst) d2_correct && !d2_second && d2_need_second);

endmodule

bind dmi_ifu dmi_exit_record_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_exit_record_checker (
    .clk               (clk),
    .rst               (rst),
    .backend_fire      (u_ftq.backend_fire),
    .fn_flush          (fn_flush),
    .override_flush_reg(u_ftq.override_flush_reg),
    .pdr_request       (u_ftq.pdr_request),
    .flush_all_reg     (u_deliver.flush_all_reg),
    .skid_valid        (u_deliver.u_d1.skid_valid_reg),
    .d2_valid          (u_deliver.u_d2.u_exit.valid_reg),
    .d2_second         (u_deliver.u_d2.u_exit.second_reg),
    .d2_flushed        (u_deliver.u_d2.u_exit.flushed),
    .d2_correct        (u_deliver.u_d2.u_exit.correct_now),
    .d2_need_second    (u_deliver.u_d2.u_exit.need_second),
    .d2_ptr            (u_deliver.u_d2.u_exit.ptr_reg),
    .d2_exit_taken     (u_deliver.u_d2.u_exit.exit_taken_reg),
    .d2_exit_offset    (u_deliver.u_d2.u_exit.exit_offset_reg),
    .entry_taken       (u_ftq.taken_reg[u_deliver.u_d2.u_exit.ptr_reg[FTQ_IDX_W-1:0]]),
    .entry_offset      (u_ftq.offset_mem[u_deliver.u_d2.u_exit.ptr_reg[FTQ_IDX_W-1:0]]),
    .entry_target      (u_ftq.target_mem[u_deliver.u_d2.u_exit.ptr_reg[FTQ_IDX_W-1:0]]),
    .ftq_d2_target     (ftq_d2_target)
);
