// Order of overrides against the fetch pipeline and delivery, bound into dmi_ifu.
module dmi_override_checker #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // OVERRIDES AND REDIRECTS
    input logic               override_win,
    input logic [FTQ_IDX_W:0] override_ptr,
    input logic               override_flush_reg,
    input logic [FTQ_IDX_W:0] override_flush_ptr_reg,
    input logic               bp_p2_valid,
    input logic [FTQ_IDX_W:0] bp_p2_ptr,
    input logic               bp_p3_valid,
    input logic [FTQ_IDX_W:0] bp_p3_ptr,
    input logic               dl_pdr_valid,
    input logic [FTQ_IDX_W:0] dl_pdr_ptr,

    // FETCH, PREFETCH AND DELIVERY STAGES
    input logic               f2_valid,
    input logic [FTQ_IDX_W:0] f2_ptr,
    input logic               d1_valid,
    input logic [FTQ_IDX_W:0] d1_ptr,
    input logic               d2_valid,
    input logic [FTQ_IDX_W:0] d2_ptr,
    input logic               pf_valid,
    input logic [FTQ_IDX_W:0] pf_q1_ptr
);

  localparam int PTR_W = FTQ_IDX_W + 1;

  function automatic logic is_younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  // A PREDECODE REDIRECT IS OLDER THAN EVERY OVERRIDE OF ITS CYCLE
  a_pdr_before_p2 :
  assert property (@(posedge clk) disable iff (rst)
                   dl_pdr_valid && bp_p2_valid |-> !is_younger(dl_pdr_ptr, bp_p2_ptr));
  a_pdr_before_p3 :
  assert property (@(posedge clk) disable iff (rst)
                   dl_pdr_valid && bp_p3_valid |-> !is_younger(dl_pdr_ptr, bp_p3_ptr));

  // NOTHING YOUNGER THAN AN OVERRIDE IN F2
  a_f2_not_younger :
  assert property (@(posedge clk) disable iff (rst)
                   override_win && f2_valid |-> !is_younger(f2_ptr, override_ptr));

  // NOTHING YOUNGER THAN AN OVERRIDE REACHES D1, D2 OR THE BUFFER
  // The override's own target reaches D1 four cycles and D2 five cycles after
  // it at the earliest, so a younger block seen before then is a squashed one.
  // D2 writes the instruction buffer, so the D2 check covers the buffer too.
  logic [4:0] recent_valid;  // override of 0 to 4 cycles ago
  logic [PTR_W-1:0] recent_ptr[5];
  logic [3:0] older_valid_reg;
  logic [PTR_W-1:0] older_ptr_reg[4];

  always_ff @(posedge clk) begin
    if (rst) begin
      older_valid_reg <= '0;
    end else begin
      older_valid_reg <= recent_valid[3:0];
    end
    for (int delay = 0; delay < 4; delay++) older_ptr_reg[delay] <= recent_ptr[delay];
  end

  always_comb begin
    recent_valid = {older_valid_reg, override_win};
    recent_ptr[0] = override_ptr;
    for (int delay = 1; delay < 5; delay++) recent_ptr[delay] = older_ptr_reg[delay-1];
  end

  for (genvar delay = 0; delay <= 3; delay++) begin : g_d1
    a_d1_not_younger :
    assert property (@(posedge clk) disable iff (rst)
                     recent_valid[delay] && d1_valid |-> !is_younger(d1_ptr, recent_ptr[delay]));
  end

  for (genvar delay = 0; delay <= 4; delay++) begin : g_d2
    a_d2_not_younger :
    assert property (@(posedge clk) disable iff (rst)
                     recent_valid[delay] && d2_valid |-> !is_younger(d2_ptr, recent_ptr[delay]));
  end

  // NO PREFETCH REQUEST FOR A BLOCK THAT THE REGISTERED FLUSH NAMES
  a_pf_not_flushed :
  assert property (@(posedge clk) disable iff (rst)
                   override_flush_reg && pf_valid |->
                   !is_younger(pf_q1_ptr, override_flush_ptr_reg));

  c_override_after_f0 :
  cover property (@(posedge clk) disable iff (rst)
                  $past(override_win) && override_flush_reg && f2_valid);

endmodule

bind dmi_ifu dmi_override_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_override_checker (
    .clk                   (clk),
    .rst                   (rst),
    .override_win          (u_ftq.override_win),
    .override_ptr          (u_ftq.override_ptr),
    .override_flush_reg    (u_ftq.override_flush_reg),
    .override_flush_ptr_reg(u_ftq.override_flush_ptr_reg),
    .bp_p2_valid           (bp_p2_valid),
    .bp_p2_ptr             (bp_p2_ptr),
    .bp_p3_valid           (bp_p3_valid),
    .bp_p3_ptr             (bp_p3_ptr),
    .dl_pdr_valid          (dl_pdr_valid),
    .dl_pdr_ptr            (dl_pdr_ptr),
    .f2_valid              (u_icache.f2_valid_reg),
    .f2_ptr                (u_icache.f2_ptr_reg),
    .d1_valid              (u_deliver.u_d1.valid_reg),
    .d1_ptr                (u_deliver.u_d1.ptr_reg),
    .d2_valid              (u_deliver.u_d2.u_exit.valid_reg),
    .d2_ptr                (u_deliver.u_d2.u_exit.ptr_reg),
    .pf_valid              (pf_valid),
    .pf_q1_ptr             (u_prefetch.q1_ptr_reg)
);
