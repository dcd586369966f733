// F0 read, F1 translation and the F1 and F2 pipeline registers of the L1I.
`include "dmi_defs.vh"

module dmi_ic_pipe #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W   = 6
) (
    input wire clk,
    input wire rst,

    // FETCH REQUESTS
    input wire [  FTQ_IDX_W:0] ftq_f0_ptr,
    input wire [`DMI_VA_W-1:0] ftq_f0_read_start,
    input wire [`DMI_HW_IDX_W-1:0] ftq_f0_offset,
    input wire                     ftq_target_exit_valid,
    input wire [`DMI_HW_IDX_W-1:0] ftq_target_offset,
    input wire                 s_redirect_valid,
    input wire [`DMI_VA_W-1:0] s_redirect_target,
    input wire                 redirect_sel,
    input wire                 redirect_read,
    input wire                 redirect_take,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input wire               fn_fencei,

    // OVERRIDE EXIT
    input wire                     ftq_ovr_valid,
    input wire [      FTQ_IDX_W:0] ftq_ovr_ptr,
    input wire [`DMI_HW_IDX_W-1:0] ftq_ovr_offset,
    input wire               flush_all_reg,
    input wire               fencei_reg,

    // FETCH BUFFER
    input  wire                 push,
    input  wire                 unread,
    input  wire                 read_flushed,
    input  wire [  FTQ_IDX_W:0] buffer_ptr,
    input  wire [`DMI_VA_W-1:0] buffer_start,
    input  wire [`DMI_HW_IDX_W-1:0] buffer_offset,
    output wire                 normal_read,

    // ARRAY READ
    output wire                                   read_en,
    output wire [                  `DMI_VA_W-1:0] read_start,
    output wire [                 `DMI_SET_W-1:0] read_set,
    output wire [                 `DMI_SET_W-1:0] read_set_next,
    input  wire [                  `DMI_WAYS-1:0] read_valid_a,
    input  wire [                  `DMI_WAYS-1:0] read_valid_b,
    input  wire [       `DMI_WAYS*`DMI_TAG_W-1:0] even_tags,
    input  wire [       `DMI_WAYS*`DMI_TAG_W-1:0] odd_tags,
    input  wire [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] way_window,

    // FILL
    input wire                  fill_busy,
    input wire                  fill_valid_clr,
    input wire                  fill_valid_set,
    input wire [`DMI_SET_W-1:0] fill_set,
    input wire [`DMI_WAY_W-1:0] fill_way,
    input wire [`DMI_TAG_W-1:0] fill_tag,

    // ITLB FETCH LOOKUPS
    output wire [               1:0] ic_tlb_valid,
    output wire [   2*`DMI_VA_W-1:0] ic_tlb_vaddr,
    output wire                      ic_tlb_cancel,
    input  wire [               1:0] tlb_hit,
    input  wire [  2*`DMI_PPN_W-1:0] tlb_ppn,
    input  wire [2*`DMI_FAULT_W-1:0] tlb_fault,
    input  wire                      tlb_walk_done,
    output reg                       looked_up_reg,

    // F2 OUTCOME
    input  wire [`DMI_SET_W-1:0] f2_set_lo,
    input  wire [`DMI_SET_W-1:0] f2_set_hi,
    input  wire                  f2_cut,
    input  wire                  f2_flushed,
    input  wire                  f2_park,
    input  wire                  pkt_fire,
    input  wire                  dl_pkt_ready,
    input  wire                  park_active_reg,
    output wire                  park_held,
    output wire                  replay_read,
    output wire [           1:0] f2_retag_mark,  // lines marked in F2's first cycle

    // F1 REGISTERS
    output wire                   f1_adv,
    output reg                    f1_valid_reg,
    output reg  [    FTQ_IDX_W:0] f1_ptr_reg,
    output reg  [  `DMI_VA_W-1:0] f1_start_reg,
    output reg  [2*`DMI_WAYS-1:0] f1_lines_valid_reg,  // both sets, sampled with the macro read

    // F2 REGISTERS
    output reg                                   f2_valid_reg,
    output reg [                    FTQ_IDX_W:0] f2_ptr_reg,
    output reg [                  `DMI_VA_W-1:0] f2_start_reg,
    output wire [             `DMI_HW_IDX_W-1:0] f2_exit_offset,  // with a later override
    output reg                                   f2_target_reg,  // exit from P1 only
    output reg                                   f2_first_reg,  // first cycle in F2
    output reg [                2*`DMI_WAYS-1:0] f2_lines_valid_reg,
    output reg                                   f2_walk_seen_reg,
    output reg [                            1:0] f2_dirty_reg,  // lines marked in F2
    output reg [                2*`DMI_WAYS-1:0] f2_fresh_reg,  // ways made valid with the tag read
    output reg [                2*`DMI_WAYS-1:0] f2_retag_reg,
    output reg [                            1:0] f2_tlb_hit_reg,
    output reg [               2*`DMI_PPN_W-1:0] f2_tlb_ppn_reg,
    output reg [             2*`DMI_FAULT_W-1:0] f2_tlb_fault_reg,
    output reg [       `DMI_WAYS*`DMI_TAG_W-1:0] f2_even_tags_reg,
    output reg [       `DMI_WAYS*`DMI_TAG_W-1:0] f2_odd_tags_reg,
    output reg [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] f2_window_reg
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam VA_W = `DMI_VA_W;
  localparam SET_W = `DMI_SET_W;
  localparam WAYS = `DMI_WAYS;
  localparam PPN_W = `DMI_PPN_W;
  localparam TAG_W = `DMI_TAG_W;

  `include "dmi_ftq_age.vh"

  `include "dmi_block_end.vh"

  // PIPELINE REGISTERS
  reg f1_walk_seen_reg;
  reg [2*WAYS-1:0] f1_fresh_reg;
  reg park_held_last_reg;
  reg [2*WAYS-1:0] f1_retag_reg;  // ways of both sets retagged since the read
  reg [`DMI_HW_IDX_W-1:0] f1_offset_reg;  // exit offset
  reg f1_target_reg;  // redirect target read in the cycle before
  reg [`DMI_HW_IDX_W-1:0] f2_offset_reg;  // exit offset

  // F0 READ
  // F1 leaves in every cycle with room, so the macros may be read whenever
  // there is room, and only the blocks taken into F1 wait on the flushes. A
  // park that the registered flush drops holds no read back.
  wire f1_room = !f1_valid_reg || !f2_valid_reg || dl_pkt_ready;
  assign park_held = park_active_reg && !flush_all_reg;
  wire read_open = !fn_fencei && !park_held && f1_room && !fill_busy;

  // The head block's read in the cycle after its park ends holds back the
  // refill and move writes, as a redirect read does, so that a demand miss
  // seen before never waits behind prefetch beats. A park that the
  // registered flush drops gives no such cycle.
  always @(posedge clk) begin
    if (rst) begin
      park_held_last_reg <= 1'b0;
    end else begin
      park_held_last_reg <= park_held;
    end
  end

  assign replay_read = park_held_last_reg && !park_active_reg && !flush_all_reg;

  // A read goes ahead in the cycle of an override's flush, which names only
  // older blocks than the one F0 takes from the port, unless the buffer entry
  // it would read is one of those flushed. A redirect that waits for the
  // FTQ's ready takes the address and leaves F1 empty.
  assign normal_read = !redirect_sel && !ftq_flush_all && !read_flushed && read_open &&
      (unread || push);
  assign read_en = redirect_read || read_open;
  wire f1_load = redirect_read || normal_read;
  wire from_port = redirect_sel || !unread;
  wire [VA_W-1:0] port_start = s_redirect_valid ? s_redirect_target : ftq_f0_read_start;
  assign read_start = from_port ? port_start : buffer_start;
  wire [PTR_W-1:0] read_ptr = from_port ? ftq_f0_ptr : buffer_ptr;
  wire [`DMI_HW_IDX_W-1:0] read_offset_held = from_port ? ftq_f0_offset : buffer_offset;
  wire read_ovr = ftq_ovr_valid && (read_ptr == ftq_ovr_ptr);
  wire [`DMI_HW_IDX_W-1:0] read_offset = read_ovr ? ftq_ovr_offset : read_offset_held;
  assign read_set = read_start[13:6];
  assign read_set_next = read_set + 1'b1;

  // F1 TRANSLATION
  // The second page is looked up only when the block may need it. A redirect
  // target is looked up with its full window, because P1 gives its exit only
  // during F1. A walk started for a second page is withdrawn in the next
  // cycle when P1's exit or an override ends the block on its first page.
  // The walk of a redirect target's second page is always withdrawn, because
  // P2 may end the block on its first page only in the cycle after. F2 then
  // hands the target over without that page.
  wire f1_ovr = ftq_ovr_valid && (ftq_ovr_ptr == f1_ptr_reg);
  wire [`DMI_HW_IDX_W-1:0] f1_exit_offset = (f1_target_reg && ftq_target_exit_valid) ?
      ftq_target_offset : (f1_ovr ? ftq_ovr_offset : f1_offset_reg);
  wire f1_last_line = &f1_start_reg[11:6];
  wire f1_cross_page = f1_last_line && may_need_next(f1_start_reg[5:1], f1_offset_reg);
  wire f1_exit_cross_page = f1_last_line && may_need_next(f1_start_reg[5:1], f1_exit_offset);
  wire [VA_W-1:0] f1_next_page = {f1_start_reg[VA_W-1:12] + 1'b1, 12'd0};

  // A block that the flush names starts no walk
  wire f1_named = flushed_by(
      below(f1_ptr_reg[FTQ_IDX_W-1:0]), f1_ptr_reg[FTQ_IDX_W], ftq_partial_flush, ftq_partial_flush_ptr
  );
  wire f1_lookup = f1_valid_reg && !f1_named && !rst;

  assign ic_tlb_valid = {f1_lookup && f1_cross_page, f1_lookup};
  assign ic_tlb_vaddr = {f1_next_page, f1_start_reg};

  // WALK CANCEL
  // A walk set up by an F1 lookup reaches the port one cycle later, together
  // with the registered flushes of the lookup's cycle (the override's partial
  // flush, the flush of everything and fence.i), so the ITLB withdraws it
  // then if they drop the block. A predecode correction in the withdrawal
  // cycle withdraws it too. The terms are registers, or the partial flush,
  // which comes from D2's and the FTQ's registers, so none waits on the
  // redirect port.
  // A walk of a redirect target's second page that the first page's hit let
  // start is withdrawn the same way when P1's exit ends the block on the
  // first page.
  reg [PTR_W-1:0] looked_up_ptr_reg;
  reg [4:0] looked_up_hw_reg;  // start halfword in the line
  reg looked_up_second_reg;  // second page looked up
  reg looked_up_unneeded_reg;  // second page looked up, not reached by the exit
  reg looked_up_target_reg;  // second page of a redirect target
  reg looked_up_hit_reg;  // first page hit

  always @(posedge clk) begin
    if (rst) begin
      looked_up_reg <= 1'b0;
    end else begin
      looked_up_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    looked_up_ptr_reg <= f1_ptr_reg;
    looked_up_hw_reg <= f1_start_reg[5:1];
    looked_up_hit_reg <= tlb_hit[0];
  end

  always @(posedge clk) begin
    if (rst) begin
      looked_up_second_reg <= 1'b0;
      looked_up_unneeded_reg <= 1'b0;
      looked_up_target_reg <= 1'b0;
    end else begin
      looked_up_second_reg <= f1_cross_page;
      looked_up_unneeded_reg <= f1_cross_page && !f1_exit_cross_page;
      looked_up_target_reg <= f1_target_reg && f1_cross_page && !(&f1_start_reg[5:1]);
    end
  end

  wire ovr_first_page = ftq_ovr_valid && (ftq_ovr_ptr == looked_up_ptr_reg) &&
      looked_up_second_reg && !may_need_next(looked_up_hw_reg, ftq_ovr_offset);
  wire second_unneeded = looked_up_hit_reg &&
      (looked_up_unneeded_reg || looked_up_target_reg || ovr_first_page);

  assign ic_tlb_cancel = looked_up_reg && (flush_all_reg || fencei_reg || second_unneeded || flushed_by(
      below(
          looked_up_ptr_reg[FTQ_IDX_W-1:0]
      ),
      looked_up_ptr_reg[FTQ_IDX_W],
      ftq_partial_flush,
      ftq_partial_flush_ptr
  ));

  // F2's registers take F1's block without the redirect terms, which reach
  // only the valid bits.
  wire f1_cut = fn_fencei || f1_named;
  wire f1_flushed = f1_cut || ftq_flush_all || redirect_take;
  wire f2_free = !f2_valid_reg || pkt_fire || f2_cut;
  assign f1_adv = f1_valid_reg && !f1_cut && !f2_park && f2_free;

  // a way retagged in a set that a block in flight has sampled
  wire [SET_W-1:0] f1_set = f1_start_reg[13:6];
  wire [WAYS-1:0] fill_way_bit = {{(WAYS - 1) {1'b0}}, fill_valid_clr} << fill_way;
  wire [2*WAYS-1:0] f1_retag = {
    fill_way_bit & {WAYS{fill_set == f1_set + 1'b1}}, fill_way_bit & {WAYS{fill_set == f1_set}}
  };
  wire [2*WAYS-1:0] f2_retag = {
    fill_way_bit & {WAYS{fill_set == f2_set_hi}}, fill_way_bit & {WAYS{fill_set == f2_set_lo}}
  };

  // REPLAY MARK
  // A way made valid after the read can turn a miss of the block into a hit.
  // When the way still has the tag read at F0, F2 compares that tag with the
  // line. For a way retagged after the read, F1 keeps the tag written with
  // the valid bit, and a later retag drops it. The first F1 cycle writes
  // none, because the retag and the set are two writes, so in that cycle
  // the registers still hold the block that has just entered F2, and F2
  // compares them with its registered pages. A line is thus marked only by
  // a write of that line, also when the block waited in F1 for its walk.
  wire [WAYS-1:0] fill_set_bit = {{(WAYS - 1) {1'b0}}, fill_valid_set} << fill_way;
  wire [2*WAYS-1:0] f1_made_valid = {
    fill_set_bit & {WAYS{fill_set == f1_set + 1'b1}}, fill_set_bit & {WAYS{fill_set == f1_set}}
  };
  wire [2*WAYS-1:0] f1_fresh = (f1_fresh_reg & ~f1_retag) | (f1_made_valid & ~f1_retag_reg);
  wire [2*WAYS-1:0] f1_written = f1_made_valid & f1_retag_reg;

  reg [2*WAYS-1:0] written_reg;  // retagged ways of both sets made valid since the read
  reg [2*WAYS*TAG_W-1:0] written_tag_reg;
  reg [2*WAYS-1:0] written_last_reg;  // ways written in the cycle before
  reg [TAG_W-1:0] fill_tag_last_reg;
  reg [2*WAYS*TAG_W-1:0] written_tag;
  reg f2_new_reg;  // F2's first cycle, and so F1's first cycle or an empty F1
  wire [2*WAYS-1:0] written_next = (written_reg & ~f1_retag & {2 * WAYS{!f2_new_reg}}) | f1_written;

  wire f2_cross_page = f2_start_reg[5] && (f2_start_reg[4:1] != 4'd0) && (&f2_start_reg[11:6]);
  wire [PPN_W-1:0] f2_page_lo = f2_tlb_ppn_reg[0+:PPN_W];
  wire [PPN_W-1:0] f2_page_hi = f2_cross_page ? f2_tlb_ppn_reg[PPN_W+:PPN_W] : f2_page_lo;
  reg [2*WAYS-1:0] written_match;
  integer w;

  // The write enable waits on the redirect port, so the tag is taken one
  // cycle later from registers, and the cycle between reads it from there.
  always @(*) begin
    for (w = 0; w < 2 * WAYS; w = w + 1) begin
      written_tag[w*TAG_W+:TAG_W] = written_last_reg[w] ? fill_tag_last_reg :
          written_tag_reg[w*TAG_W+:TAG_W];
    end
    for (w = 0; w < WAYS; w = w + 1) begin
      written_match[w] = written_reg[w] && (written_tag[w*TAG_W+:TAG_W] == f2_page_lo);
      written_match[WAYS+w] = written_reg[WAYS+w] &&
          (written_tag[(WAYS+w)*TAG_W+:TAG_W] == f2_page_hi);
    end
  end

  assign f2_retag_mark = {
    f2_new_reg && (|written_match[WAYS+:WAYS]), f2_new_reg && (|written_match[0+:WAYS])
  };

  always @(posedge clk) begin
    if (rst) begin
      f2_new_reg <= 1'b0;
    end else begin
      f2_new_reg <= f1_adv;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      written_last_reg <= {2 * WAYS{1'b0}};
    end else begin
      written_last_reg <= f1_written;
    end
  end

  always @(posedge clk) begin
    fill_tag_last_reg <= fill_tag;
    for (w = 0; w < 2 * WAYS; w = w + 1) begin
      if (written_last_reg[w]) begin
        written_tag_reg[w*TAG_W+:TAG_W] <= fill_tag_last_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f1_walk_seen_reg <= 1'b0;
      written_reg <= {2 * WAYS{1'b0}};
      f1_fresh_reg <= {2 * WAYS{1'b0}};
      f1_retag_reg <= {2 * WAYS{1'b0}};
      f1_target_reg <= 1'b0;
    end else if (redirect_read || !f1_valid_reg || f1_adv || f1_flushed || f2_park) begin
      f1_valid_reg <= f1_load && !(f2_park && !redirect_read);
      f1_walk_seen_reg <= 1'b0;
      written_reg <= f1_adv ? written_next : {2 * WAYS{1'b0}};  // kept for F2's first cycle
      f1_fresh_reg <= {2 * WAYS{1'b0}};
      f1_retag_reg <= {2 * WAYS{1'b0}};
      f1_target_reg <= redirect_read;
    end else begin
      f1_target_reg <= 1'b0;
      f1_walk_seen_reg <= f1_walk_seen_reg || tlb_walk_done;
      written_reg <= written_next;
      f1_fresh_reg <= f1_fresh;
      f1_retag_reg <= f1_retag_reg | f1_retag;
    end
  end

  always @(posedge clk) begin
    if (read_en) begin
      f1_ptr_reg <= read_ptr;
      f1_start_reg <= read_start;
      f1_offset_reg <= read_offset;
      // A read launched with fence.i sees the valid bits before the clear
      f1_lines_valid_reg <= fn_fencei ? {2 * WAYS{1'b0}} : {read_valid_b, read_valid_a};
    end else begin
      f1_offset_reg <= f1_exit_offset;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      f2_valid_reg <= 1'b0;
      f2_target_reg <= 1'b0;
      f2_first_reg <= 1'b0;
      f2_walk_seen_reg <= 1'b0;
      f2_dirty_reg <= 2'b00;
      f2_fresh_reg <= {2 * WAYS{1'b0}};
      f2_retag_reg <= {2 * WAYS{1'b0}};
    end else if (f1_adv) begin
      f2_valid_reg <= !(ftq_flush_all || redirect_take);
      f2_target_reg <= f1_target_reg;
      f2_first_reg <= 1'b1;
      f2_walk_seen_reg <= f1_walk_seen_reg || tlb_walk_done;
      f2_dirty_reg <= 2'b00;
      f2_fresh_reg <= f1_fresh;
      f2_retag_reg <= f1_retag_reg | f1_retag;
    end else begin
      f2_first_reg <= 1'b0;
      if (pkt_fire || f2_flushed || f2_park) begin
        f2_valid_reg <= 1'b0;
      end
      f2_walk_seen_reg <= f2_walk_seen_reg || tlb_walk_done;
      f2_dirty_reg <= f2_dirty_reg | f2_retag_mark;
      f2_retag_reg <= f2_retag_reg | f2_retag;
    end
  end

  // F2 EXIT
  // An override that comes while the block waits in F2 ends it at once
  wire f2_ovr = ftq_ovr_valid && (ftq_ovr_ptr == f2_ptr_reg);
  assign f2_exit_offset = f2_ovr ? ftq_ovr_offset : f2_offset_reg;

  always @(posedge clk) begin
    if (!f1_adv) begin
      f2_offset_reg <= f2_exit_offset;
    end
    if (f1_adv) begin
      f2_ptr_reg <= f1_ptr_reg;
      f2_start_reg <= f1_start_reg;
      f2_offset_reg <= f1_exit_offset;
      f2_lines_valid_reg <= f1_lines_valid_reg;
      f2_tlb_hit_reg <= tlb_hit & ic_tlb_valid;
      f2_tlb_ppn_reg <= tlb_ppn;
      f2_tlb_fault_reg <= tlb_fault & {{`DMI_FAULT_W{ic_tlb_valid[1]}}, {`DMI_FAULT_W{ic_tlb_valid[0]}}};
      f2_even_tags_reg <= even_tags;
      f2_odd_tags_reg <= odd_tags;
      f2_window_reg <= way_window;
    end
  end

endmodule
