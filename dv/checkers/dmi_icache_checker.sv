`include "dmi_defs.vh"

module dmi_icache_checker #(
    parameter FTQ_IDX_W = 6
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         ftq_f0_valid,
    input logic                         ftq_f0_redirect,
    input logic [          FTQ_IDX_W:0] ftq_f0_ptr,
    input logic                         ftq_flush_all,
    input logic                         ftq_partial_flush,
    input logic [          FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic                         fn_fencei,
    input logic                         ic_f0_ready,
    input logic [                  1:0] ic_tlb_valid,
    input logic                         ic_pkt_valid,
    input logic                         dl_pkt_ready,
    input logic [          FTQ_IDX_W:0] ic_pkt_ptr,
    input logic [        `DMI_VA_W-1:0] ic_pkt_start,
    input logic [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input logic [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input logic                         ic_pkt_whole,
    input logic                         redirect_take,
    input logic                         s_redirect_valid,
    input logic                         ftq_redirect_ready,
    input logic                         read_en,
    input logic                         redirect_read,
    input logic                         unread,
    input logic                         fill_busy,
    input logic                         f1_valid_reg,
    input logic [          FTQ_IDX_W:0] f1_ptr_reg,
    input logic                         lk_fire,
    input logic                         pkt_fire,
    input logic                         f2_valid_reg,
    input logic [          FTQ_IDX_W:0] f2_ptr_reg,
    input logic                         park_active_reg,
    input logic                         flush_all_reg,
    input logic                         fencei_reg,
    input logic                         looked_up_reg,
    input logic                         ic_tlb_cancel,
    input logic [        `DMI_WAYS-1:0] hit_lo,
    input logic [        `DMI_WAYS-1:0] hit_hi,
    input logic                         f1_adv,
    input logic [                  1:0] touch_valid,
    input logic [       `DMI_SET_W-1:0] f2_set_lo,
    input logic [       `DMI_SET_W-1:0] f2_set_hi,
    input logic [       `DMI_WAY_W-1:0] way_lo,
    input logic [       `DMI_WAY_W-1:0] way_hi,
    input logic                         fill_valid_clr,
    input logic                         fill_valid_set,
    input logic [       `DMI_SET_W-1:0] fill_set,
    input logic [       `DMI_WAY_W-1:0] fill_way,
    input logic [       `DMI_TAG_W-1:0] fill_tag,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_lo,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_hi,
    input logic [                  1:0] lk_replay,
    input logic [                  2:0] count,
    input logic [                  2:0] issued
);

  wire flush_any = ftq_flush_all || ftq_partial_flush || fn_fencei;

  function automatic logic is_younger(logic [FTQ_IDX_W:0] a, logic [FTQ_IDX_W:0] b);
    logic [FTQ_IDX_W:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (FTQ_IDX_W + 2)'(1 << FTQ_IDX_W);
  endfunction

  // RESET
  assert property (@(posedge clk) rst |-> !ic_pkt_valid && !ic_f0_ready && (ic_tlb_valid == 2'b00))
  else $error("output valid or ready during reset");

  // ENVIRONMENT: a fence flushes everything, which drops F2's lookup of its
  // cycle one cycle later
  assert property (@(posedge clk) disable iff (rst) fn_fencei |-> ftq_flush_all)
  else $error("fence.i without the flush of everything");

  // FENCE.I: F2 is empty in the cycle after the fence, so no lookup meets
  // the records before the registered fence marks them
  assert property (@(posedge clk) disable iff (rst) fencei_reg |-> !f2_valid_reg && !lk_fire)
  else $error("F2 lookup in the cycle after fence.i");

  // ENVIRONMENT: a redirect flushes everything older in F0 to F2
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_valid && ftq_f0_redirect |-> ftq_flush_all || ftq_partial_flush)
  else $error("redirect without a flush");

  // PACKET HANDSHAKE
  // A packet handed over without its second line may take that line's bytes
  // and raise ic_pkt_whole while it waits, because its bytes past the first
  // line are undefined. Everything else holds, and a whole packet stays whole.
  logic [`DMI_BLOCK_DATA_W-1:0] first_line_mask;
  logic [`DMI_BLOCK_DATA_W-1:0] pkt_first_line;
  always_comb begin
    for (int b = 0; b < `DMI_BLOCK_DATA_W / 8; b++) begin
      first_line_mask[8*b+:8] = {8{(7'(ic_pkt_start[5:0]) + 7'(b)) < 7'd64}};
    end
  end
  assign pkt_first_line = ic_pkt_data & first_line_mask;

  assert property (@(posedge clk) disable iff (rst)
                   ic_pkt_valid && !dl_pkt_ready && !flush_any |=>
                   $stable(
      ic_pkt_ptr
  ) && $stable(
      ic_pkt_start
  ) && $stable(
      pkt_first_line
  ) && $stable(
      ic_pkt_fault_lo
  ) && $stable(
      ic_pkt_fault_hi
  ) && (!$past(
      ic_pkt_whole
  ) || (ic_pkt_whole && $stable(
      ic_pkt_data
  ))) && (ic_pkt_valid || ftq_flush_all || ftq_partial_flush || fn_fencei || redirect_take))
  else $error("packet changed while waiting for predecode");

  // LAST HALFWORD START: a 32-bit instruction there waits for its second line
  a_last_halfword_whole :
  assert property (@(posedge clk) disable iff (rst)
                   ic_pkt_valid && (&ic_pkt_start[5:1]) && (&ic_pkt_data[1:0]) |->
                   ic_pkt_whole || (ic_pkt_fault_lo != `DMI_FAULT_NONE))
  else $error("32-bit instruction in a line's last halfword without its second line");

  // REDIRECT CHAIN: the target is in F2 two cycles after the redirect
  assert property (@(posedge clk) disable iff (rst)
                   redirect_take ##1 (!flush_any && !rst && !redirect_take) |=>
                   f2_valid_reg && (f2_ptr_reg == $past(
      ftq_f0_ptr, 2
  )))
  else $error("redirect target not in F2 in cycle 2");

  // MACRO PORT: a fetch read never meets a refill write
  assert property (@(posedge clk) disable iff (rst) !(read_en && fill_busy))
  else $error("fetch read and refill write in one cycle");
  assert property (@(posedge clk) disable iff (rst)
                   !(s_redirect_valid && ftq_redirect_ready && fill_busy))
  else $error("refill write beside a redirect that transfers");

  // REDIRECT READS: every redirect read is the read of a transferred redirect
  assert property (@(posedge clk) disable iff (rst) redirect_read == redirect_take)
  else $error("redirect read without its redirect");
  assert property (@(posedge clk) disable iff (rst) redirect_read |-> !fill_busy)
  else $error("refill write beside a redirect read");

  // REGISTERED DROP: a walk set up by a block that the flush of everything or
  // fence.i dropped in F1 is withdrawn in its first cycle
  assert property (@(posedge clk) disable iff (rst)
                   looked_up_reg && (flush_all_reg || fencei_reg) |-> ic_tlb_cancel)
  else $error("walk of a block dropped in F1 not withdrawn");

  // FLUSHED BLOCKS: no walk, no MSHR allocation, no packet
  assert property (@(posedge clk) disable iff (rst)
                   ftq_partial_flush && f1_valid_reg && is_younger(f1_ptr_reg, ftq_partial_flush_ptr) |->
                   ic_tlb_valid == 2'b00)
  else $error("walk lookup for a block that the flush names");
  assert property (@(posedge clk) disable iff (rst)
                   ftq_partial_flush && f2_valid_reg && is_younger(f2_ptr_reg, ftq_partial_flush_ptr) |->
                   !lk_fire && !pkt_fire)
  else $error("MSHR lookup or packet for a block that the flush names");

  // FETCH BUFFER
  assert property (@(posedge clk) disable iff (rst) (count <= 3'd4) && (issued <= count))
  else $error("fetch buffer pointers out of order");

  // BLOCKING MISS: nothing is read behind a parked block, except the target
  // of a redirect that drops the park one cycle late
  assert property (@(posedge clk) disable iff (rst)
                   park_active_reg && !flush_all_reg |-> !f1_valid_reg && !f2_valid_reg)
  else $error("block in flight behind a parked block");

  // ONE COPY OF A LINE PER SET
  assert property (@(posedge clk) disable iff (rst) f2_valid_reg |-> $onehot0(
      hit_lo
  ) && $onehot0(
      hit_hi
  ))
  else $error("two ways hit on one line");

  // USE OF THE COPY READ
  // A packet's use touches a way and clears its mark only while the way still
  // holds the copy that the block's F0 read found. The cycle of every retag
  // and of the read of the blocks in F1 and F2 is kept here.
  longint now = 0;
  longint retag_cycle[(1<<`DMI_SET_W)*`DMI_WAYS];
  longint f1_read_cycle = 0;
  longint f2_read_cycle = 0;

  initial foreach (retag_cycle[i]) retag_cycle[i] = -1;

  always @(posedge clk) begin
    now <= now + 1;
    if (fill_valid_clr) retag_cycle[{fill_set, fill_way}] <= now;
    if (read_en) f1_read_cycle <= now;
    if (f1_adv) f2_read_cycle <= f1_read_cycle;
  end

  wire retagged_lo = retag_cycle[{f2_set_lo, way_lo}] >= f2_read_cycle;
  wire retagged_hi = retag_cycle[{f2_set_hi, way_hi}] >= f2_read_cycle;

  assert property (@(posedge clk) disable iff (rst)
                   !(touch_valid[0] && retagged_lo) && !(touch_valid[1] && retagged_hi))
  else $error("packet used a way retagged after its read");

  // REPLAY MARK
  // A missing line replays instead of allocating only when a fill or move
  // write made that very line valid in its set after the block's read, also
  // when its page was walked while the block was held in F1.
  longint valid_cycle[(1<<`DMI_SET_W)*`DMI_WAYS];
  logic [`DMI_TAG_W-1:0] valid_tag[(1<<`DMI_SET_W)*`DMI_WAYS];
  logic [1:0] own_write;

  initial foreach (valid_cycle[i]) valid_cycle[i] = -1;

  always @(posedge clk) begin
    if (fill_valid_set) begin
      valid_cycle[{fill_set, fill_way}] <= now;
      valid_tag[{fill_set, fill_way}] <= fill_tag;
    end
  end

  always_comb begin
    own_write = 2'b00;
    for (int w = 0; w < `DMI_WAYS; w++) begin
      if (valid_cycle[{f2_set_lo, w[`DMI_WAY_W-1:0]}] > f2_read_cycle &&
          valid_tag[{f2_set_lo, w[`DMI_WAY_W-1:0]}] == line_lo[$bits(line_lo)-1-:`DMI_TAG_W])
        own_write[0] = 1'b1;
      if (valid_cycle[{f2_set_hi, w[`DMI_WAY_W-1:0]}] > f2_read_cycle &&
          valid_tag[{f2_set_hi, w[`DMI_WAY_W-1:0]}] == line_hi[$bits(line_hi)-1-:`DMI_TAG_W])
        own_write[1] = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
                   f2_valid_reg && (lk_replay != 2'b00) |->
                   ((own_write | ~lk_replay) == 2'b11))
  else $error("line replayed without a write of that line after the read");

endmodule

bind dmi_icache dmi_icache_checker #(.FTQ_IDX_W(FTQ_IDX_W)) u_icache_checker (.*);
