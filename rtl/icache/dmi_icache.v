// L1 instruction cache with the F0 to F2 fetch pipeline and the miss unit.
`include "dmi_defs.vh"

module dmi_icache #(
    parameter VARIANT = 0,
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter PB_LINES = 16  // prefetch buffer lines of variant B, a power of two
) (
    input wire clk,
    input wire rst,

    // FETCH REQUESTS
    input  wire                 ftq_f0_valid,
    output wire                 ic_f0_ready,
    input  wire [  FTQ_IDX_W:0] ftq_f0_ptr,
    input  wire [`DMI_VA_W-1:0] ftq_f0_start,
    input  wire                 ftq_f0_redirect,
    input  wire                 ftq_f0_pdr,
    input  wire [`DMI_VA_W-1:0] ftq_f0_read_start,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_f0_offset,
    input  wire                 ftq_target_exit_valid,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_target_offset,
    output wire                 ic_whole_valid,
    output wire [  FTQ_IDX_W:0] ic_whole_ptr,

    // BACKEND REDIRECT PORT
    input wire                 s_redirect_valid,
    input wire [`DMI_VA_W-1:0] s_redirect_target,
    input wire                 ftq_redirect_ready,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // OVERRIDE EXIT
    input wire                     ftq_ovr_valid,
    input wire [      FTQ_IDX_W:0] ftq_ovr_ptr,
    input wire [`DMI_HW_IDX_W-1:0] ftq_ovr_offset,

    // ITLB FETCH LOOKUPS
    output wire [               1:0] ic_tlb_valid,
    output wire [   2*`DMI_VA_W-1:0] ic_tlb_vaddr,
    output wire                      ic_tlb_cancel,
    input  wire [               1:0] tlb_hit,
    input  wire [  2*`DMI_PPN_W-1:0] tlb_ppn,
    input  wire [2*`DMI_FAULT_W-1:0] tlb_fault,
    input  wire                      tlb_walk_done,

    // PROTECTION CONFIGURATION
    input wire [                     `DMI_PRIV_W-1:0] csr_priv,
    input wire [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,

    // FETCH PACKET TO PREDECODE
    output wire                         ic_pkt_valid,
    input  wire                         dl_pkt_ready,
    output wire [          FTQ_IDX_W:0] ic_pkt_ptr,
    output wire [        `DMI_VA_W-1:0] ic_pkt_start,
    output wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    output wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    output wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    output wire                         ic_pkt_whole,

    // FENCE
    input wire fn_fencei,

    // AXI4 READ
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DMI_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `DMI_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    // PREFETCH ENGINE
    input  wire                                 pf_probe_en,
    input  wire [               `DMI_SET_W-1:0] pf_probe_set,
    output wire [     `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags,
    output wire [     `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags,
    output wire [                `DMI_WAYS-1:0] ic_probe_valid,
    output wire                                 ic_probe_done,
    input  wire                                 pf_valid,
    input  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input  wire [               `DMI_SET_W-1:0] pf_set,
    input  wire                                 pf_crit,
    output wire                                 pf_accept,
    output wire                                 pf_match,

    // EVENTS
    output wire ic_demand_miss,
    output wire ic_miss_parked,
    output wire ic_pf_issued,
    output wire ic_pf_used,
    output wire ic_pf_late,
    output wire ic_pf_unused,
    output wire ic_pf_done
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam VA_W = `DMI_VA_W;
  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam TAG_W = `DMI_TAG_W;
  localparam PPN_W = `DMI_PPN_W;
  localparam WIN_W = `DMI_BLOCK_DATA_W;
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam FAULT_W = `DMI_FAULT_W;
  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam IDX_W = (MSHR_COUNT > 1) ? $clog2(MSHR_COUNT) : 1;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = 2;

  // RESET AT THE PORTS
  // The reset reaches the logic only through the flop reset pins and the
  // gates on the valid and ready outputs, so it stays off the F2 and
  // allocation paths. Whatever the pipeline computes in a reset cycle is
  // overwritten by the reset of every control flop.
  wire             redirect_take = ftq_f0_valid && ftq_f0_redirect;

  // REDIRECT READ
  // The read address takes the port's target whenever the port's valid is
  // high, and the FTQ offers F0 nothing while a redirect waits, so the
  // address never waits on the FTQ's ready. The read itself, its refill
  // write yield and F1's load wait only for the ready's compare, never for
  // the FTQ's arbitration. Every redirect read is the one that
  // redirect_take restarts.
  wire             redirect_sel = s_redirect_valid || ftq_f0_pdr;
  wire             redirect_read = (s_redirect_valid && ftq_redirect_ready) || ftq_f0_pdr;

  // REGISTERED DROP
  // A backend redirect or fence flush drops F2's block one cycle late. F2's
  // lookup and packet do not wait on it, and the miss unit, the park, the
  // ITLB's walk and the counters undo or drop their share from these.
  reg              flush_all_reg;
  reg              fencei_reg;

  always @(posedge clk) begin
    if (rst) begin
      flush_all_reg <= 1'b0;
      fencei_reg <= 1'b0;
    end else begin
      flush_all_reg <= ftq_flush_all;
      fencei_reg <= fn_fencei;
    end
  end

  // FETCH BUFFER
  // Blocks stay here from acceptance until F2 hands them to predecode, so a
  // parked block and the blocks behind it are read again without the FTQ.
  wire             push;
  wire             unread;
  wire             read_flushed;
  wire             head_dropped;
  wire [ FIFO_W:0] count;
  wire [ FIFO_W:0] issued;
  wire [PTR_W-1:0] buffer_ptr;
  wire [ VA_W-1:0] buffer_start;
  wire [`DMI_HW_IDX_W-1:0] buffer_offset;
  wire             pkt_fire;
  wire             f2_park;
  wire             normal_read;

  dmi_ic_fetch_buf #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .FIFO_DEPTH (FIFO_DEPTH),
      .FIFO_W     (FIFO_W)
  ) u_fetch_buf (
      .clk                  (clk),
      .rst                  (rst),
      .ftq_f0_valid         (ftq_f0_valid),
      .ic_f0_ready          (ic_f0_ready),
      .ftq_f0_ptr           (ftq_f0_ptr),
      .ftq_f0_start         (ftq_f0_start),
      .ftq_f0_offset        (ftq_f0_offset),
      .ftq_target_exit_valid(ftq_target_exit_valid),
      .ftq_target_offset    (ftq_target_offset),
      .ftq_ovr_valid        (ftq_ovr_valid),
      .ftq_ovr_ptr          (ftq_ovr_ptr),
      .ftq_ovr_offset       (ftq_ovr_offset),
      .ftq_f0_redirect      (ftq_f0_redirect),
      .push                 (push),
      .ftq_flush_all        (ftq_flush_all),
      .ftq_partial_flush    (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .redirect_take        (redirect_take),
      .fn_fencei            (fn_fencei),
      .normal_read          (normal_read),
      .pkt_fire             (pkt_fire),
      .f2_park              (f2_park),
      .unread               (unread),
      .read_flushed         (read_flushed),
      .rd_ptr               (buffer_ptr),
      .rd_start             (buffer_start),
      .rd_offset            (buffer_offset),
      .head_dropped         (head_dropped),
      .count                (count),
      .issued               (issued)
  );

  // PIPELINE REGISTERS
  wire f1_valid_reg;
  wire [PTR_W-1:0] f1_ptr_reg;
  wire [VA_W-1:0] f1_start_reg;
  wire [2*WAYS-1:0] f1_lines_valid_reg;  // both sets, sampled with the macro read

  wire f2_valid_reg;
  wire [PTR_W-1:0] f2_ptr_reg;
  wire [VA_W-1:0] f2_start_reg;
  wire [`DMI_HW_IDX_W-1:0] f2_exit_offset;
  wire f2_first_reg;
  wire lk_drop_hi;
  wire f2_target_reg;
  wire [2*WAYS-1:0] f2_lines_valid_reg;
  wire f2_walk_seen_reg;
  wire [1:0] f2_dirty_reg;
  wire [1:0] f2_retag_mark;
  wire [2*WAYS-1:0] f2_fresh_reg;
  wire [2*WAYS-1:0] f2_retag_reg;
  wire [1:0] f2_tlb_hit_reg;
  wire [2*PPN_W-1:0] f2_tlb_ppn_reg;
  wire [2*FAULT_W-1:0] f2_tlb_fault_reg;
  wire [WAYS*TAG_W-1:0] f2_even_tags_reg;
  wire [WAYS*TAG_W-1:0] f2_odd_tags_reg;
  wire [WAYS*WIN_W-1:0] f2_window_reg;

  // PARK STATE
  wire park_active_reg;
  wire park_any_reg;
  wire [MSHR_COUNT-1:0] park_own_reg;
  wire abandon;
  wire [1:0] prot_deny_reg;
  wire [1:0] prot_uncached_reg;
  wire demand_miss_reg;

  // MISS UNIT STATUS
  wire [MSHR_COUNT-1:0] mshr_live;
  wire [MSHR_COUNT-1:0] mshr_busy;
  wire [MSHR_COUNT-1:0] done_error;
  wire any_freed;
  wire [1:0] lk_match;
  wire [1:0] lk_wait_free;
  wire [1:0] lk_alloc;
  wire [2*IDX_W-1:0] lk_idx;
  wire [1:0] lk_move;
  wire move_live;
  wire fill_busy;
  wire fill_tag_wanted;
  wire fill_data_we;
  wire fill_tag_we;
  wire [SET_W-1:0] fill_set;
  wire [WAY_W-1:0] fill_way;
  wire fill_half;
  wire [HALF_W-1:0] fill_data;
  wire [TAG_W-1:0] fill_tag;
  wire fill_valid_clr;
  wire fill_valid_set;
  wire [1:0] uc_valid;
  wire [2*LINE_W-1:0] uc_line;
  wire [4*HALF_W-1:0] uc_data;

  // PREFETCH BUFFER SIGNALS
  wire [2*PB_LINES-1:0] pb_entry;
  wire [1:0] pb_hit;
  wire [4*HALF_W-1:0] pb_data;

  // F2 LOOKUP AND OUTCOME
  wire [SET_W-1:0] f2_set_lo;
  wire [SET_W-1:0] f2_set_hi;
  wire f2_cross_line;
  wire [LINE_W-1:0] line_lo;
  wire [LINE_W-1:0] line_hi;
  wire [WAYS-1:0] hit_lo;
  wire [WAYS-1:0] hit_hi;
  wire [WAY_W-1:0] way_lo;
  wire [WAY_W-1:0] way_hi;
  wire f2_cut;
  wire f2_flushed;
  wire [1:0] lk_need;
  wire lk_fire;
  wire [1:0] lk_replay;
  wire [1:0] touch_valid;
  wire [1:0] pb_use;
  wire pf_yield;
  wire [PB_LINES-1:0] pb_protect;
  wire [1:0] uc_consume;

  // F0 READ AND F1
  wire park_held;
  wire replay_read;
  wire read_en;
  wire [VA_W-1:0] read_start;
  wire [SET_W-1:0] read_set;
  wire [SET_W-1:0] read_set_next;
  wire [WAYS-1:0] read_valid_a;
  wire [WAYS-1:0] read_valid_b;
  wire [WAYS*WIN_W-1:0] way_window;
  wire [WAYS*TAG_W-1:0] even_tags;
  wire [WAYS*TAG_W-1:0] odd_tags;
  wire looked_up_reg;
  wire f1_adv;

  // F2 LOOKUP, FAULTS, OUTCOME, PACKET AND PARK
  dmi_ic_f2 #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .MSHR_COUNT (MSHR_COUNT),
      .IDX_W      (IDX_W),
      .PB_LINES   (PB_LINES)
  ) u_f2 (
      .clk                  (clk),
      .rst                  (rst),
      .ftq_flush_all        (ftq_flush_all),
      .ftq_partial_flush    (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .redirect_take        (redirect_take),
      .ftq_ovr_valid        (ftq_ovr_valid),
      .ftq_ovr_ptr          (ftq_ovr_ptr),
      .ftq_ovr_offset       (ftq_ovr_offset),
      .f2_valid_reg         (f2_valid_reg),
      .f2_ptr_reg           (f2_ptr_reg),
      .f2_start_reg         (f2_start_reg),
      .f2_exit_offset       (f2_exit_offset),
      .f2_target_reg        (f2_target_reg),
      .f2_first_reg         (f2_first_reg),
      .f2_lines_valid_reg   (f2_lines_valid_reg),
      .f2_dirty_reg         (f2_dirty_reg),
      .f2_retag_mark        (f2_retag_mark),
      .f2_fresh_reg         (f2_fresh_reg),
      .f2_retag_reg         (f2_retag_reg),
      .f2_tlb_hit_reg       (f2_tlb_hit_reg),
      .f2_tlb_ppn_reg       (f2_tlb_ppn_reg),
      .f2_tlb_fault_reg     (f2_tlb_fault_reg),
      .f2_even_tags_reg     (f2_even_tags_reg),
      .f2_odd_tags_reg      (f2_odd_tags_reg),
      .f2_window_reg        (f2_window_reg),
      .csr_priv             (csr_priv),
      .csr_pmpcfg           (csr_pmpcfg),
      .csr_pmpaddr          (csr_pmpaddr),
      .csr_pma_base         (csr_pma_base),
      .csr_pma_limit        (csr_pma_limit),
      .csr_pma_attr         (csr_pma_attr),
      .f2_set_lo            (f2_set_lo),
      .f2_set_hi            (f2_set_hi),
      .f2_cross_line        (f2_cross_line),
      .line_lo              (line_lo),
      .line_hi              (line_hi),
      .hit_lo               (hit_lo),
      .hit_hi               (hit_hi),
      .way_lo               (way_lo),
      .way_hi               (way_hi),
      .flush_all_reg        (flush_all_reg),
      .head_dropped         (head_dropped),
      .f2_walk_seen_reg     (f2_walk_seen_reg),
      .tlb_walk_done        (tlb_walk_done),
      .park_active_reg      (park_active_reg),
      .park_any_reg         (park_any_reg),
      .park_own_reg         (park_own_reg),
      .abandon              (abandon),
      .prot_deny_reg        (prot_deny_reg),
      .prot_uncached_reg    (prot_uncached_reg),
      .demand_miss_reg      (demand_miss_reg),
      .mshr_live            (mshr_live),
      .mshr_busy            (mshr_busy),
      .done_error           (done_error),
      .any_freed            (any_freed),
      .move_live            (move_live),
      .lk_match             (lk_match),
      .lk_wait_free         (lk_wait_free),
      .lk_alloc             (lk_alloc),
      .lk_idx               (lk_idx),
      .lk_move              (lk_move),
      .lk_need              (lk_need),
      .lk_fire              (lk_fire),
      .lk_replay            (lk_replay),
      .lk_drop_hi           (lk_drop_hi),
      .uc_valid             (uc_valid),
      .uc_line              (uc_line),
      .uc_data              (uc_data),
      .uc_consume           (uc_consume),
      .pb_entry             (pb_entry),
      .pb_hit               (pb_hit),
      .pb_data              (pb_data),
      .pb_use               (pb_use),
      .pb_protect           (pb_protect),
      .pf_yield             (pf_yield),
      .f2_cut               (f2_cut),
      .f2_flushed           (f2_flushed),
      .pkt_fire             (pkt_fire),
      .f2_park              (f2_park),
      .touch_valid          (touch_valid),
      .ic_pkt_valid         (ic_pkt_valid),
      .dl_pkt_ready         (dl_pkt_ready),
      .ic_pkt_ptr           (ic_pkt_ptr),
      .ic_pkt_start         (ic_pkt_start),
      .ic_pkt_data          (ic_pkt_data),
      .ic_pkt_fault_lo      (ic_pkt_fault_lo),
      .ic_whole_valid       (ic_whole_valid),
      .ic_whole_ptr         (ic_whole_ptr),
      .ic_pkt_fault_hi      (ic_pkt_fault_hi),
      .ic_pkt_whole         (ic_pkt_whole)
  );

  // F0 READ, F1 TRANSLATION, WALK CANCEL AND PIPELINE REGISTERS
  dmi_ic_pipe #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_pipe (
      .clk                  (clk),
      .rst                  (rst),
      .ftq_f0_ptr           (ftq_f0_ptr),
      .ftq_f0_read_start    (ftq_f0_read_start),
      .ftq_f0_offset        (ftq_f0_offset),
      .ftq_target_exit_valid(ftq_target_exit_valid),
      .ftq_target_offset    (ftq_target_offset),
      .s_redirect_valid     (s_redirect_valid),
      .s_redirect_target    (s_redirect_target),
      .redirect_sel         (redirect_sel),
      .redirect_read        (redirect_read),
      .redirect_take        (redirect_take),
      .ftq_flush_all        (ftq_flush_all),
      .ftq_partial_flush    (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .fn_fencei            (fn_fencei),
      .ftq_ovr_valid        (ftq_ovr_valid),
      .ftq_ovr_ptr          (ftq_ovr_ptr),
      .ftq_ovr_offset       (ftq_ovr_offset),
      .flush_all_reg        (flush_all_reg),
      .fencei_reg           (fencei_reg),
      .push                 (push),
      .unread               (unread),
      .read_flushed         (read_flushed),
      .buffer_ptr           (buffer_ptr),
      .buffer_start         (buffer_start),
      .buffer_offset        (buffer_offset),
      .normal_read          (normal_read),
      .read_en              (read_en),
      .read_start           (read_start),
      .read_set             (read_set),
      .read_set_next        (read_set_next),
      .read_valid_a         (read_valid_a),
      .read_valid_b         (read_valid_b),
      .even_tags            (even_tags),
      .odd_tags             (odd_tags),
      .way_window           (way_window),
      .fill_busy            (fill_busy),
      .fill_valid_clr       (fill_valid_clr),
      .fill_valid_set       (fill_valid_set),
      .fill_set             (fill_set),
      .fill_way             (fill_way),
      .fill_tag             (fill_tag),
      .ic_tlb_valid         (ic_tlb_valid),
      .ic_tlb_vaddr         (ic_tlb_vaddr),
      .ic_tlb_cancel        (ic_tlb_cancel),
      .tlb_hit              (tlb_hit),
      .tlb_ppn              (tlb_ppn),
      .tlb_fault            (tlb_fault),
      .tlb_walk_done        (tlb_walk_done),
      .looked_up_reg        (looked_up_reg),
      .f2_set_lo            (f2_set_lo),
      .f2_set_hi            (f2_set_hi),
      .f2_cut               (f2_cut),
      .f2_flushed           (f2_flushed),
      .f2_park              (f2_park),
      .pkt_fire             (pkt_fire),
      .dl_pkt_ready         (dl_pkt_ready),
      .park_active_reg      (park_active_reg),
      .park_held            (park_held),
      .replay_read          (replay_read),
      .f1_adv               (f1_adv),
      .f1_valid_reg         (f1_valid_reg),
      .f1_ptr_reg           (f1_ptr_reg),
      .f1_start_reg         (f1_start_reg),
      .f1_lines_valid_reg   (f1_lines_valid_reg),
      .f2_valid_reg         (f2_valid_reg),
      .f2_ptr_reg           (f2_ptr_reg),
      .f2_start_reg         (f2_start_reg),
      .f2_exit_offset       (f2_exit_offset),
      .f2_target_reg        (f2_target_reg),
      .f2_first_reg         (f2_first_reg),
      .f2_lines_valid_reg   (f2_lines_valid_reg),
      .f2_walk_seen_reg     (f2_walk_seen_reg),
      .f2_dirty_reg         (f2_dirty_reg),
      .f2_retag_mark        (f2_retag_mark),
      .f2_fresh_reg         (f2_fresh_reg),
      .f2_retag_reg         (f2_retag_reg),
      .f2_tlb_hit_reg       (f2_tlb_hit_reg),
      .f2_tlb_ppn_reg       (f2_tlb_ppn_reg),
      .f2_tlb_fault_reg     (f2_tlb_fault_reg),
      .f2_even_tags_reg     (f2_even_tags_reg),
      .f2_odd_tags_reg      (f2_odd_tags_reg),
      .f2_window_reg        (f2_window_reg)
  );

  // Refill and move writes wait for a redirect read and for the read after a park
  wire write_block = redirect_read || replay_read;

  // A lookup or park that the registered flush drops is not counted
  assign ic_demand_miss = demand_miss_reg && !flush_all_reg;
  assign ic_miss_parked = park_held;

  // ARRAYS
  dmi_ic_arrays u_arrays (
      .clk               (clk),
      .rst               (rst),
      .fn_fencei         (fn_fencei),
      .read_en           (read_en),
      .read_start        (read_start),
      .read_set          (read_set),
      .read_set_next     (read_set_next),
      .f1_start_reg      (f1_start_reg),
      .read_valid_a      (read_valid_a),
      .read_valid_b      (read_valid_b),
      .way_window        (way_window),
      .even_tags         (even_tags),
      .odd_tags          (odd_tags),
      .pf_probe_en       (pf_probe_en),
      .pf_probe_set      (pf_probe_set),
      .ic_probe_even_tags(ic_probe_even_tags),
      .ic_probe_odd_tags (ic_probe_odd_tags),
      .ic_probe_valid    (ic_probe_valid),
      .ic_probe_done     (ic_probe_done),
      .fill_tag_wanted   (fill_tag_wanted),
      .fill_data_we      (fill_data_we),
      .fill_tag_we       (fill_tag_we),
      .fill_set          (fill_set),
      .fill_way          (fill_way),
      .fill_half         (fill_half),
      .fill_data         (fill_data),
      .fill_tag          (fill_tag),
      .fill_valid_clr    (fill_valid_clr),
      .fill_valid_set    (fill_valid_set)
  );

  // MISS UNIT, PREFETCH BUFFER AND PREFETCH EVENTS
  dmi_ic_refill #(
      .VARIANT    (VARIANT),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP),
      .IDX_W      (IDX_W),
      .PB_LINES   (PB_LINES)
  ) u_refill (
      .clk              (clk),
      .rst              (rst),
      .fn_fencei        (fn_fencei),
      .lk_fire          (lk_fire),
      .lk_need          (lk_need),
      .lk_drop_hi       (lk_drop_hi),
      .line_lo          (line_lo),
      .line_hi          (line_hi),
      .f2_set_lo        (f2_set_lo),
      .f2_set_hi        (f2_set_hi),
      .f2_start_reg     (f2_start_reg),
      .f2_next_ppn      (f2_tlb_ppn_reg[PPN_W+:PPN_W]),
      .lk_match         (lk_match),
      .lk_wait_free     (lk_wait_free),
      .lk_alloc         (lk_alloc),
      .lk_idx           (lk_idx),
      .lk_move          (lk_move),
      .flush_all_reg    (flush_all_reg),
      .head_dropped     (head_dropped),
      .write_block      (write_block),
      .prot_deny_reg    (prot_deny_reg),
      .prot_uncached_reg(prot_uncached_reg),
      .abandon          (abandon),
      .park_own_reg     (park_own_reg),
      .mshr_live        (mshr_live),
      .mshr_busy        (mshr_busy),
      .done_error       (done_error),
      .any_freed        (any_freed),
      .move_live        (move_live),
      .touch_valid      (touch_valid),
      .way_lo           (way_lo),
      .way_hi           (way_hi),
      .hit_lo           (hit_lo),
      .hit_hi           (hit_hi),
      .fill_busy        (fill_busy),
      .fill_tag_wanted  (fill_tag_wanted),
      .fill_data_we     (fill_data_we),
      .fill_tag_we      (fill_tag_we),
      .fill_set         (fill_set),
      .fill_way         (fill_way),
      .fill_half        (fill_half),
      .fill_data        (fill_data),
      .fill_tag         (fill_tag),
      .fill_valid_clr   (fill_valid_clr),
      .fill_valid_set   (fill_valid_set),
      .uc_consume       (uc_consume),
      .uc_valid         (uc_valid),
      .uc_line          (uc_line),
      .uc_data          (uc_data),
      .pb_use           (pb_use),
      .pb_protect       (pb_protect),
      .pf_yield         (pf_yield),
      .pb_entry         (pb_entry),
      .pb_hit           (pb_hit),
      .pb_data          (pb_data),
      .pf_valid         (pf_valid),
      .pf_line          (pf_line),
      .pf_set           (pf_set),
      .pf_crit          (pf_crit),
      .pf_accept        (pf_accept),
      .pf_match         (pf_match),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .ic_pf_issued     (ic_pf_issued),
      .ic_pf_used       (ic_pf_used),
      .ic_pf_late       (ic_pf_late),
      .ic_pf_unused     (ic_pf_unused),
      .ic_pf_done       (ic_pf_done)
  );

  // The buffer counts, the park cause, the F1 state, the crossing and the
  // replayed lines are for the checkers
  wire unused_status = |{count, issued, park_any_reg, f1_valid_reg, f1_ptr_reg, f1_lines_valid_reg,
      looked_up_reg, f1_adv, f2_cross_line, lk_replay};

endmodule
