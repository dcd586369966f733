// Top-level testbench of the Delmar IFU.
module tb_top #(
    parameter int VARIANT = 0
);
  import tb_pkg::*;

  localparam int FTQ_ENTRIES = 64;
  localparam int FTQ_IDX_W = 6;

  logic clk;
  logic rst;

  // BACKEND PORTS
  wire                  s_redirect_valid;
  wire                  s_redirect_ready;
  wire [FTQ_IDX_W-1:0]  s_redirect_idx;
  wire [3:0]            s_redirect_offset;
  wire [3:0]            s_redirect_kind;
  wire [63:0]           s_redirect_target;
  wire                  s_commit_valid;
  wire                  s_commit_ready;
  wire [FTQ_IDX_W-1:0]  s_commit_idx;
  wire                  s_fence_valid;
  wire                  s_fence_ready;
  wire                  s_fence_kind;
  wire [63:0]           s_fence_vaddr;
  wire [15:0]           s_fence_asid;
  wire                  s_fence_vaddr_valid;
  wire                  s_fence_asid_valid;
  wire [1:0]            csr_priv;
  wire [63:0]           csr_satp;
  wire [127:0]          csr_pmpcfg;
  wire [863:0]          csr_pmpaddr;
  wire [351:0]          csr_pma_base;
  wire [351:0]          csr_pma_limit;
  wire [23:0]           csr_pma_attr;
  wire [63:0]           csr_boot_addr;

  // DECODE PORT
  wire                  m_dec_valid;
  wire                  m_dec_ready;
  wire [7:0]            m_dec_lane_valid;
  wire [255:0]          m_dec_inst;
  wire [7:0]            m_dec_rvc;
  wire [127:0]          m_dec_raw;
  wire [511:0]          m_dec_pc;
  wire [8*FTQ_IDX_W-1:0] m_dec_ftq_idx;
  wire [31:0]           m_dec_offset;
  wire [23:0]           m_dec_cfi;
  wire [7:0]            m_dec_pred_taken;
  wire [511:0]          m_dec_pred_target;
  wire [15:0]           m_dec_fault;
  wire [7:0]            m_dec_fault_upper;

  // AXI4 READ
  wire                  m_axi_arvalid;
  wire                  m_axi_arready;
  wire [3:0]            m_axi_arid;
  wire [55:0]           m_axi_araddr;
  wire [7:0]            m_axi_arlen;
  wire [2:0]            m_axi_arsize;
  wire [1:0]            m_axi_arburst;
  wire [3:0]            m_axi_arcache;
  wire [2:0]            m_axi_arprot;
  wire                  m_axi_rvalid;
  wire                  m_axi_rready;
  wire [3:0]            m_axi_rid;
  wire [255:0]          m_axi_rdata;
  wire [1:0]            m_axi_rresp;
  wire                  m_axi_rlast;

  // L2 TLB
  wire                  m_tlb_req_valid;
  wire                  m_tlb_req_ready;
  wire [35:0]           m_tlb_req_vpn;
  wire [15:0]           m_tlb_req_asid;
  wire [63:0]           m_tlb_req_satp;
  wire                  m_tlb_resp_valid;
  wire [35:0]           m_tlb_resp_vpn;
  wire [15:0]           m_tlb_resp_asid;
  wire [63:0]           m_tlb_resp_pte;
  wire [1:0]            m_tlb_resp_level;
  wire [1:0]            m_tlb_resp_fault;

  // HINT AND REGISTERS
  wire                  m_hint_valid;
  wire                  m_hint_ready;
  wire [55:0]           m_hint_addr;
  logic                 s_reg_req_valid;
  wire                  s_reg_req_ready;
  logic                 s_reg_req_write;
  logic [7:0]           s_reg_req_addr;
  logic [63:0]          s_reg_req_wdata;
  wire                  s_reg_resp_valid;
  wire [63:0]           s_reg_resp_rdata;
  wire                  s_reg_resp_error;

  wire                  redirect_pending;
  wire                  backend_done;

  // SETTINGS
  string test_name = "top";
  longint unsigned seed = 1;
  longint unsigned max_cycles = 2_000_000;
  longint unsigned watchdog = 5000;
  int unsigned reset_count = 0;
  int unsigned reset_gap_min = 500;
  int unsigned reset_gap_max = 4000;
  int unsigned latency_min_count = 0;
  bit latency_cover = 0;
  int unsigned pdr_latency_min = 0;  // qualified predecode corrections
  int unsigned pdr_long_min = 0;  // of them, corrections of blocks of more than 8 lanes
  int unsigned first_line_override_min = 0;  // qualified targets whose exit P2 moved into the first line
  int unsigned taken_limit_milli = 0;
  int unsigned t4_limit = 4;
  int unsigned t4_min_count = 0;
  int unsigned t4_full_min_count = 0;
  int unsigned stale_refill_min = 0;
  int unsigned stale_move_min = 0;
  int unsigned stale_set_min = 0;
  int unsigned stale_t4_min = 0;
  int unsigned fill_t4_min = 0;  // redirects to missing lines with a fill in their set
  int unsigned except_min = 0;  // redirects to a block predicted to exit in its first line
  int unsigned except_offset0_min = 0;  // redirects to except_target given an exit at offset 0
  int unsigned except_offset0 = 0;
  logic [63:0] redirect_last_target = '0;
  int unsigned flushed_prefetch_min = 0;
  int unsigned f2_case_min = 0;  // each case of tb_f2_redirect_pkg at least this often
  int unsigned hint_min_count = 0;
  int unsigned hint_hold_min = 0;
  bit lead_write = 0;
  logic [63:0] lead_value = 64'h20_0410;
  longint unsigned lead_pair_cycle = 0;  // cycle of the first of two LEAD writes in a row
  bit target3 = 0;
  bit target3_off = 0;
  longint unsigned target3_baseline = 0;
  tb_random random;

  // DESIGN UNDER TEST
`ifdef TB_SELFTEST
  tb_ifu_model #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W(FTQ_IDX_W)
  ) dut (
`else
  dmi_ifu #(
      .VARIANT(VARIANT)
  ) dut (
`endif
      .clk(clk),
      .rst(rst),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_ready(s_redirect_ready),
      .s_redirect_idx(s_redirect_idx),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_kind(s_redirect_kind),
      .s_redirect_target(s_redirect_target),
      .s_commit_valid(s_commit_valid),
      .s_commit_ready(s_commit_ready),
      .s_commit_idx(s_commit_idx),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_kind(s_fence_kind),
      .s_fence_vaddr(s_fence_vaddr),
      .s_fence_asid(s_fence_asid),
      .s_fence_vaddr_valid(s_fence_vaddr_valid),
      .s_fence_asid_valid(s_fence_asid_valid),
      .csr_priv(csr_priv),
      .csr_satp(csr_satp),
      .csr_pmpcfg(csr_pmpcfg),
      .csr_pmpaddr(csr_pmpaddr),
      .csr_pma_base(csr_pma_base),
      .csr_pma_limit(csr_pma_limit),
      .csr_pma_attr(csr_pma_attr),
      .csr_boot_addr(csr_boot_addr),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_lane_valid(m_dec_lane_valid),
      .m_dec_inst(m_dec_inst),
      .m_dec_rvc(m_dec_rvc),
      .m_dec_raw(m_dec_raw),
      .m_dec_pc(m_dec_pc),
      .m_dec_ftq_idx(m_dec_ftq_idx),
      .m_dec_offset(m_dec_offset),
      .m_dec_cfi(m_dec_cfi),
      .m_dec_pred_taken(m_dec_pred_taken),
      .m_dec_pred_target(m_dec_pred_target),
      .m_dec_fault(m_dec_fault),
      .m_dec_fault_upper(m_dec_fault_upper),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_tlb_req_valid(m_tlb_req_valid),
      .m_tlb_req_ready(m_tlb_req_ready),
      .m_tlb_req_vpn(m_tlb_req_vpn),
      .m_tlb_req_asid(m_tlb_req_asid),
      .m_tlb_req_satp(m_tlb_req_satp),
      .m_tlb_resp_valid(m_tlb_resp_valid),
      .m_tlb_resp_vpn(m_tlb_resp_vpn),
      .m_tlb_resp_asid(m_tlb_resp_asid),
      .m_tlb_resp_pte(m_tlb_resp_pte),
      .m_tlb_resp_level(m_tlb_resp_level),
      .m_tlb_resp_fault(m_tlb_resp_fault),
      .m_hint_valid(m_hint_valid),
      .m_hint_ready(m_hint_ready),
      .m_hint_addr(m_hint_addr),
      .s_reg_req_valid(s_reg_req_valid),
      .s_reg_req_ready(s_reg_req_ready),
      .s_reg_req_write(s_reg_req_write),
      .s_reg_req_addr(s_reg_req_addr),
      .s_reg_req_wdata(s_reg_req_wdata),
      .s_reg_resp_valid(s_reg_resp_valid),
      .s_reg_resp_rdata(s_reg_resp_rdata),
      .s_reg_resp_error(s_reg_resp_error)
  );

  // MODELS
  tb_backend #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W(FTQ_IDX_W)
  ) backend (
      .clk(clk),
      .rst(rst),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_ready(s_redirect_ready),
      .s_redirect_idx(s_redirect_idx),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_kind(s_redirect_kind),
      .s_redirect_target(s_redirect_target),
      .s_commit_valid(s_commit_valid),
      .s_commit_ready(s_commit_ready),
      .s_commit_idx(s_commit_idx),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_kind(s_fence_kind),
      .s_fence_vaddr(s_fence_vaddr),
      .s_fence_asid(s_fence_asid),
      .s_fence_vaddr_valid(s_fence_vaddr_valid),
      .s_fence_asid_valid(s_fence_asid_valid),
      .csr_priv(csr_priv),
      .csr_satp(csr_satp),
      .csr_pmpcfg(csr_pmpcfg),
      .csr_pmpaddr(csr_pmpaddr),
      .csr_pma_base(csr_pma_base),
      .csr_pma_limit(csr_pma_limit),
      .csr_pma_attr(csr_pma_attr),
      .csr_boot_addr(csr_boot_addr),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_lane_valid(m_dec_lane_valid),
      .m_dec_inst(m_dec_inst),
      .m_dec_rvc(m_dec_rvc),
      .m_dec_raw(m_dec_raw),
      .m_dec_pc(m_dec_pc),
      .m_dec_ftq_idx(m_dec_ftq_idx),
      .m_dec_offset(m_dec_offset),
      .m_dec_cfi(m_dec_cfi),
      .m_dec_pred_taken(m_dec_pred_taken),
      .m_dec_pred_target(m_dec_pred_target),
      .m_dec_fault(m_dec_fault),
      .m_dec_fault_upper(m_dec_fault_upper),
      .redirect_pending(redirect_pending),
      .done(backend_done)
  );

  // An ID's drain count rises when a reclaim or re-arm gives up the requests outstanding on it
  wire [47:0] l2_drain = dut.u_icache.u_refill.u_miss.drain_reg;
  logic [47:0] l2_drain_seen;
  logic [15:0] l2_discard_ids;

  always @(posedge clk) l2_drain_seen <= rst ? '0 : l2_drain;

  always_comb
    for (int i = 0; i < 16; i++) l2_discard_ids[i] = !rst && l2_drain[i*3+:3] > l2_drain_seen[i*3+:3];

  tb_l2_axi l2 (
      .clk(clk),
      .rst(rst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .redirect_pending(redirect_pending),
      .redirect_valid(s_redirect_valid),
      .discard_ids(l2_discard_ids)
  );

  // A fence, a satp or privilege change and a change of the PMP or PMA
  // inputs empty the hint queue, so a waiting hint may be withdrawn in the
  // next cycle.
  logic [63:0] hint_satp_reg;
  logic [1:0] hint_priv_reg;
  logic [1719:0] hint_prot_reg;
  logic hint_withdraw_ok;
  wire [1719:0] hint_prot = {csr_pmpcfg, csr_pmpaddr, csr_pma_base, csr_pma_limit, csr_pma_attr};

  always @(posedge clk) begin
    hint_satp_reg <= csr_satp;
    hint_priv_reg <= csr_priv;
    hint_prot_reg <= hint_prot;
    hint_withdraw_ok <= (s_fence_valid && s_fence_ready) || csr_satp != hint_satp_reg ||
        csr_priv != hint_priv_reg || hint_prot != hint_prot_reg;
  end

  tb_l2_hint l2_hint (
      .clk(clk),
      .rst(rst),
      .withdraw_ok(hint_withdraw_ok),
      .m_hint_valid(m_hint_valid),
      .m_hint_ready(m_hint_ready),
      .m_hint_addr(m_hint_addr)
  );

  tb_l2_tlb l2_tlb (
      .clk(clk),
      .rst(rst),
      .m_tlb_req_valid(m_tlb_req_valid),
      .m_tlb_req_ready(m_tlb_req_ready),
      .m_tlb_req_vpn(m_tlb_req_vpn),
      .m_tlb_req_asid(m_tlb_req_asid),
      .m_tlb_req_satp(m_tlb_req_satp),
      .m_tlb_resp_valid(m_tlb_resp_valid),
      .m_tlb_resp_vpn(m_tlb_resp_vpn),
      .m_tlb_resp_asid(m_tlb_resp_asid),
      .m_tlb_resp_pte(m_tlb_resp_pte),
      .m_tlb_resp_level(m_tlb_resp_level),
      .m_tlb_resp_fault(m_tlb_resp_fault)
  );

  // CLOCK
  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ITTAGE OVERRIDE BUBBLES
  // Each P3 override that the FTQ takes is timed from the P1 write of the
  // overriding block to the P1 write of the block at its new target. The
  // behavioural IFU of the self-test has no prediction unit, so it counts none.
  int unsigned override_min_count = 0;
  int unsigned ras_drop_min = 0;
  int ret_stack_miss_max = -1;  // returns predicted to a wrong address, -1 for any number
  longint unsigned override_count = 0;
  longint unsigned override_measured = 0;
  longint unsigned override_wrong = 0;
  longint unsigned override_histogram[8];
  longint unsigned p1_write_cycle[2*FTQ_ENTRIES];
  bit override_open;
  longint unsigned override_from;
  logic [63:0] override_target;
  int unsigned override_walk_min_count = 0;
  int unsigned first_override_min = 0;  // each case of tb_override_pkg at least this often
  int unsigned itt_far_min = 0;  // far indirect targets that ITTAGE must predict
  longint unsigned override_walks = 0;  // overrides whose target page then missed in the ITLB
  bit override_walk_open;
  longint unsigned override_walk_cycle;
  logic [35:0] override_walk_vpn;

`ifndef TB_SELFTEST
  always @(posedge clk) begin
    longint unsigned bubbles;
    if (rst) begin
      override_open <= 0;
      override_walk_open <= 0;
    end else begin
      if (override_walk_open && m_tlb_req_valid && m_tlb_req_ready
          && m_tlb_req_vpn == override_walk_vpn) begin
        override_walks++;
        override_walk_open <= 0;
      end else if (override_walk_open && cycle - override_walk_cycle > 64) begin
        override_walk_open <= 0;
      end
      if (dut.u_bpu.bp_p1_valid && dut.u_bpu.ftq_alloc_ready)
        p1_write_cycle[dut.u_bpu.ftq_alloc_ptr] <= cycle;
      if (override_open) begin
        override_open <= 0;
        if (!dut.u_bpu.ftq_rec_valid && dut.u_bpu.ftq_alloc_ready) begin
          override_measured++;
          bubbles = cycle - override_from - 1;
          override_histogram[bubbles > 7 ? 7 : bubbles]++;
          if (bubbles != 2 || !dut.u_bpu.bp_p1_valid || dut.u_bpu.bp_p1_start != override_target)
            override_wrong++;
        end
      end
      if (dut.u_bpu.bp_p3_valid && !dut.u_bpu.ftq_rec_valid) begin
        override_count++;
        override_open <= 1;
        override_from <= p1_write_cycle[dut.u_bpu.bp_p3_ptr];
        override_target <= dut.u_bpu.bp_p3_target;
        override_walk_open <= 1;
        override_walk_cycle <= cycle;
        override_walk_vpn <= dut.u_bpu.bp_p3_target[47:12];
      end
    end
  end
`endif

  // SHORT PACKETS
  // Packets that delivery takes with ic_pkt_whole low across a line end, counted when their
  // second line faults, and packets that waited short and were taken whole
  int unsigned short_fault_min = 0;
  longint unsigned short_fault_packets = 0;
  longint unsigned short_whole_packets = 0;
`ifndef TB_SELFTEST
  bit short_waiting;
  logic [FTQ_IDX_W:0] short_waiting_ptr;
  wire packet_crosses = dut.u_icache.ic_pkt_start[5] && dut.u_icache.ic_pkt_start[4:1] != 0;

  always @(posedge clk) begin
    if (rst) begin
      short_waiting <= 0;
    end else begin
      if (dut.u_icache.ic_pkt_valid && dut.u_icache.dl_pkt_ready) begin
        if (!dut.u_icache.ic_pkt_whole && packet_crosses && dut.u_icache.ic_pkt_fault_lo == 0
            && dut.u_icache.ic_pkt_fault_hi != 0)
          short_fault_packets++;
        if (dut.u_icache.ic_pkt_whole && short_waiting
            && short_waiting_ptr == dut.u_icache.ic_pkt_ptr)
          short_whole_packets++;
      end
      short_waiting <= dut.u_icache.ic_pkt_valid && !dut.u_icache.dl_pkt_ready
          && !dut.u_icache.ic_pkt_whole && packet_crosses;
      short_waiting_ptr <= dut.u_icache.ic_pkt_ptr;
    end
  end
`endif

  // STALE RECORDS AFTER FENCE.I
  // A fence.i that the backend holds for alignment is raised at the falling edge of a cycle in
  // which F2 allocates an MSHR or starts a move. Every fence.i is then counted by what started
  // in its cycle and by the most lines of one set with a burst outstanding.
  longint unsigned fence_refill_starts = 0;
  longint unsigned fence_move_starts = 0;
  longint unsigned fence_stale_sets = 0;
  int fence_set_worst = 0;

`ifndef TB_SELFTEST
  always @(negedge clk) begin
    if (!rst && backend.align_waiting && !s_fence_valid && !backend.fence_window) begin
      if (backend.align_move ? dut.u_icache.u_refill.mv_start != 0
                             : (dut.u_icache.lk_fire && dut.u_icache.lk_alloc != 0))
        backend.raise_aligned_fence();
    end
  end

  always @(posedge clk) begin
    int most;
    if (!rst && s_fence_valid && s_fence_ready && s_fence_kind == 0) begin
      if (dut.u_icache.lk_fire && dut.u_icache.lk_alloc != 0) fence_refill_starts++;
      if (dut.u_icache.u_refill.mv_start != 0) fence_move_starts++;
      most = most_lines_in_one_set();
      if (most >= 4) fence_stale_sets++;
      if (most > fence_set_worst) fence_set_worst = most;
    end
  end
`endif

  // FENCE.I WINDOW
  // A held fence.i is raised on the ready case raised least so far (see below). Every
  // case has a demand miss in F2 in the fence's cycle (a lookup that allocates or merges, or a
  // parked block), because the fence empties F2 for the cycle after it. For a move the lookup
  // that starts it is the miss. A move in the cycle after the fence is one that started in the
  // cycle before the fence, so that its valid write lands in the cycle after, and its lookup
  // was in that cycle. A burst fills the
  // prefetch buffer when its MSHR was of the prefetch class at its AR.
  localparam int FenceCases = 6;
  localparam int FenceBeat = 0;  // last beat of an L1I refill in the fence's cycle
  localparam int FenceBeatNext = 1;  // and in the cycle after
  localparam int FenceMove = 2;  // move start in the fence's cycle
  localparam int FenceMoveNext = 3;  // move valid write in the cycle after
  localparam int FenceBuffer = 4;  // last beat of a prefetch buffer refill in the fence's cycle
  localparam int FenceBufferNext = 5;  // and in the cycle after
  localparam int FenceAimed = VARIANT != 0 ? FenceCases : 2;
  longint unsigned fence_case_count[FenceCases];
  longint unsigned fence_case_raised[FenceCases];  // fences raised on the case, before the fence
  int unsigned fence_case_min = 0;
  int fence_window_wait = 0;
  bit move_before = 0;  // a move started in the cycle before
  bit f1_held = 0;  // F1's lookup of the cycle before
  logic [63:0] f1_held_start;
  bit fence_next_open = 0;  // the fence.i of the cycle before had a demand miss in F2
  longint unsigned fence_window_fences = 0;
  longint unsigned fence_window_misses = 0;
  longint unsigned fence_drop_cycle = 0;
  bit fence_drop_valid[2];
  longint unsigned fence_drop_line[2];
  int fence_drop_id[2];
  longint unsigned fence_drop_ars = 0;
  longint unsigned fence_drop_lines = 0;
  longint unsigned fence_raised_allocs = 0;  // raised on a lookup that allocated
  longint unsigned fence_window_cycles = 0;  // cycles a fence.i waited for its case
  longint unsigned fence_window_allocs = 0;  // of them with an F2 allocation
  longint unsigned fence_window_merges = 0;  // of them with an F2 merge
  longint unsigned fence_window_parked = 0;  // of them with a parked block
  longint unsigned fence_window_beats = 0;  // of them with an L1I refill's last beat

  function automatic string fence_case_name(int index);
    case (index)
      FenceBeat: return "L1I refill last beat in the fence's cycle";
      FenceBeatNext: return "L1I refill last beat in the cycle after";
      FenceMove: return "move start in the fence's cycle";
      FenceMoveNext: return "move valid write in the cycle after (start in the cycle before)";
      FenceBuffer: return "buffer refill last beat in the fence's cycle";
      default: return "buffer refill last beat in the cycle after";
    endcase
  endfunction

`ifndef TB_SELFTEST
  wire fence_f2_miss = dut.u_icache.ic_miss_parked || (dut.u_icache.u_refill.lk_fire
      && (dut.u_icache.u_refill.lk_alloc | dut.u_icache.u_refill.lk_match) != 0);
  wire fence_last_beat = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire fence_buffer_beat = VARIANT != 0 && fence_last_beat && axi_id_buffer[m_axi_rid];
  wire fence_move_start = VARIANT != 0 && dut.u_icache.u_refill.mv_start != 0;

  always @(posedge clk)
    if (m_axi_arvalid && m_axi_arready) axi_id_buffer[m_axi_arid] = mshr_prefetch_live[m_axi_arid];

  always @(negedge clk) begin
    bit ok[FenceCases];
    bit channel_free;
    int pick;
    longint unsigned need;
    int rarest;
    int patience;
    fence_window_open = !rst && backend.fence_window && backend.align_waiting && !s_fence_valid;
    // F1 looks up a block that it did not hold in the cycle before, with a line not filled, or
    // F2 holds a parked block
    f2_miss_soon = dut.u_icache.ic_tlb_valid[0]
        && !(f1_held && f1_held_start == dut.u_icache.ic_tlb_vaddr[63:0])
        && (!line_resident.exists(dut.u_icache.ic_tlb_vaddr[63:6])
            || !line_resident.exists((dut.u_icache.ic_tlb_vaddr[63:0] + 31) >> 6));
    f2_miss_soon |= dut.u_icache.ic_miss_parked;
    // The kind of the two cases in the fence's cycle that was raised less, except that L1I
    // beats are kept for the cycle after while that case lags.
    fence_soon_kind = VARIANT == 0 ? 3
        : fence_case_raised[FenceBeatNext] < fence_case_raised[FenceBeat]
          && fence_case_raised[FenceBeatNext] < (fence_case_min != 0 ? fence_case_min : 10) + 5 ? 2
        : fence_case_raised[FenceBeat] <= fence_case_raised[FenceBuffer] ? 1 : 2;
    f1_held = dut.u_icache.ic_tlb_valid[0];
    f1_held_start = dut.u_icache.ic_tlb_vaddr[63:0];
    if (!fence_window_open) fence_window_wait = 0;
    if (fence_window_open) begin
      fence_window_cycles++;
      if (dut.u_icache.u_refill.lk_fire && dut.u_icache.u_refill.lk_alloc != 0) fence_window_allocs++;
      if (dut.u_icache.u_refill.lk_fire && dut.u_icache.u_refill.lk_match != 0) fence_window_merges++;
      if (dut.u_icache.ic_miss_parked) fence_window_parked++;
      if (fence_last_beat && !fence_buffer_beat) fence_window_beats++;
      channel_free = !(m_axi_rvalid && !m_axi_rready);
      ok[FenceBeat] = fence_f2_miss && fence_last_beat && !fence_buffer_beat;
      ok[FenceBeatNext] = fence_f2_miss && channel_free && l2_last_ready[VARIANT != 0 ? 1 : 3];
      ok[FenceMove] = fence_move_start;
      ok[FenceMoveNext] = VARIANT != 0 && move_before;
      ok[FenceBuffer] = fence_f2_miss && fence_buffer_beat;
      ok[FenceBufferNext] = VARIANT != 0 && fence_f2_miss && channel_free && l2_last_ready[2];
      // The ready case raised least so far goes. While some case is short of its minimum, one
      // that is not waits 30 cycles, or 150 while an L1I refill's case is short and one is in
      // flight, because the prefetch buffer serves most lines in variant B.
      pick = -1;
      for (int i = 0; i < FenceAimed; i++)
        if (ok[i] && (pick < 0 || fence_case_raised[i] < fence_case_raised[pick])) pick = i;
      need = (fence_case_min != 0 ? fence_case_min : 10) + 5;  // aim past the minimum
      rarest = 0;
      for (int i = 1; i < FenceAimed; i++)
        if (fence_case_raised[i] < fence_case_raised[rarest]) rarest = i;
      patience = (fence_case_raised[FenceBeat] < need || fence_case_raised[FenceBeatNext] < need)
          && l2_l1i_bursts > 0 ? 150 : 30;
      if (pick >= 0 && fence_case_raised[pick] >= need && fence_case_raised[rarest] < need
          && fence_window_wait < patience)
        pick = -1;
      // a move start waits a cycle while moves in the cycle after lag behind
      if (pick == FenceMove && fence_case_raised[FenceMoveNext] < fence_case_raised[FenceMove])
        pick = -1;
      // A quarter of the fences wait for a lookup that allocates, so that its MSHRs are dropped,
      // unless the rarest case is at hand.
      if (pick >= 0 && fence_case_raised[pick] >= need && dut.u_icache.u_refill.lk_alloc == 0
          && fence_window_wait < 30
          && 4 * fence_raised_allocs < fence_window_fences)
        pick = -1;
      if (pick >= 0) begin
        if (pick == FenceBeatNext) fence_push_kind = VARIANT != 0 ? 1 : 3;
        if (pick == FenceBufferNext) fence_push_kind = 2;
        fence_case_raised[pick]++;
        if (dut.u_icache.u_refill.lk_alloc != 0) fence_raised_allocs++;
        backend.raise_aligned_fence();
        fence_window_open = 0;
        fence_window_wait = 0;
      end else begin
        fence_window_wait++;
      end
    end
  end

  // Cases are counted from what the ports and the lookup showed, and an AR of an MSHR that
  // the fence's lookup allocated fails the test in the two cycles after the fence.
  always @(posedge clk) begin
    if (rst || !backend.fence_window) begin
      fence_next_open <= 0;
      move_before <= 0;
    end else begin
      if (fence_next_open && fence_last_beat)
        fence_case_count[fence_buffer_beat ? FenceBufferNext : FenceBeatNext]++;
      fence_next_open <= 0;
      if (s_fence_valid && s_fence_ready && s_fence_kind == 0) begin
        fence_window_fences++;
        if (fence_f2_miss) begin
          fence_window_misses++;
          if (fence_last_beat) fence_case_count[fence_buffer_beat ? FenceBuffer : FenceBeat]++;
          fence_next_open <= 1;
        end
        if (VARIANT != 0 && move_before) fence_case_count[FenceMoveNext]++;
        if (fence_move_start) fence_case_count[FenceMove]++;
        fence_drop_cycle = cycle;
        for (int k = 0; k < 2; k++) begin
          fence_drop_valid[k] = dut.u_icache.u_refill.lk_fire && dut.u_icache.u_refill.lk_alloc[k];
          fence_drop_line[k] = k == 0 ? longint'(dut.u_icache.u_refill.line_lo)
                                      : longint'(dut.u_icache.u_refill.line_hi);
          fence_drop_id[k] = int'(dut.u_icache.u_refill.lk_idx[4*k+:4]);
          if (fence_drop_valid[k]) fence_drop_lines++;
        end
      end else if (cycle <= fence_drop_cycle + 2 && m_axi_arvalid) begin
        for (int k = 0; k < 2; k++)
          if (fence_drop_valid[k] && int'(m_axi_arid) == fence_drop_id[k]
              && (longint'(m_axi_araddr) >> 6) == fence_drop_line[k]) begin
            fence_drop_ars++;
            fence_drop_valid[k] = 0;
            tb_error($sformatf("fence.i window: AR ID %0d for line %h in cycle %0d, allocated by the lookup that the fence.i of cycle %0d dropped",
                               m_axi_arid, longint'(m_axi_araddr) & ~64'h3f, cycle, fence_drop_cycle));
          end
      end
      move_before <= fence_move_start;
    end
  end
`endif

  // REDIRECT ON AN L1I FILL
  // A held redirect is raised at the falling edge of a cycle with an L1I valid-bit write, or in
  // a quarter of the cases with the first write of a line (tag and valid clear), so that its
  // read holds the write back and the valid bit is set in cycle 1 or 2 of the redirect.
  bit fill_open = 0;
  longint unsigned fill_start;
  int fill_sets[2];
  int fill_first;
  longint unsigned fill_first_writes = 0;  // raised on a first write

`ifndef TB_SELFTEST
  always @(negedge clk) begin
    if (!rst && fill_redirect_armed && !fill_redirect_now && !s_fence_valid
        && !f2_redirect_now) begin
      if (dut.u_icache.fill_valid_set) begin
        void'(backend.raise_fill_redirect(int'(dut.u_icache.fill_set)));
      end else if (dut.u_icache.fill_valid_clr && random.chance(25)) begin
        if (backend.raise_fill_redirect(int'(dut.u_icache.fill_set))) fill_first_writes++;
      end
    end
  end

  // P1's exit of a redirect target reaches the L1I in cycle 1
  always @(posedge clk) begin
    if (s_redirect_valid && s_redirect_ready) redirect_last_target <= s_redirect_target;
    if (!rst && dut.ftq_target_exit_valid && dut.ftq_target_offset == '0 &&
        redirect_last_target == backend.except_target)
      except_offset0++;
  end

  // First valid-bit write in either set of the target's 32 bytes in cycles 0 to 2 of every
  // backend redirect, and whether an MSHR is free in cycle 2, when F2 detects the miss
  always @(posedge clk) begin
    longint unsigned age;
    if (rst) begin
      fill_open <= 0;
    end else begin
      if (s_redirect_valid && s_redirect_ready) begin
        fill_open = 1;
        fill_start = cycle;
        fill_sets[0] = int'((s_redirect_target >> 6) & 64'hff);
        fill_sets[1] = int'(((s_redirect_target + 31) >> 6) & 64'hff);
        fill_first = -1;
      end
      if (fill_open) begin
        age = cycle - fill_start;
        if (fill_first < 0 && dut.u_icache.fill_valid_set
            && (int'(dut.u_icache.fill_set) == fill_sets[0]
                || int'(dut.u_icache.fill_set) == fill_sets[1]))
          fill_first = int'(age);
        if (age >= 2) begin
          backend.note_fill(fill_start, fill_first, mshr_live_count < 16);
          fill_open = 0;
        end
      end
    end
  end
`endif

  // BLOCKS THAT END IN THEIR FIRST LINE
`ifndef TB_SELFTEST
  tb_first_line_monitor #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W(FTQ_IDX_W)
  ) first_line (
      .clk(clk),
      .rst(rst),
      .bp_p2_valid(dut.u_bpu.bp_p2_valid),
      .bp_p2_ptr(dut.u_bpu.bp_p2_ptr),
      .ftq_rec_valid(dut.u_bpu.ftq_rec_valid),
      .ftq_f0_valid(dut.u_icache.ftq_f0_valid),
      .ic_f0_ready(dut.u_icache.ic_f0_ready),
      .ftq_f0_ptr(dut.u_icache.ftq_f0_ptr),
      .ftq_f0_start(dut.u_icache.ftq_f0_start),
      .ftq_f0_redirect(dut.u_icache.ftq_f0_redirect),
      .f1_valid(dut.u_icache.u_pipe.f1_valid_reg),
      .f1_ptr(dut.u_icache.u_pipe.f1_ptr_reg),
      .ic_tlb_valid(dut.u_icache.ic_tlb_valid),
      .ic_tlb_vaddr(dut.u_icache.ic_tlb_vaddr),
      .tlb_hit(dut.u_icache.tlb_hit),
      .f2_ptr(dut.u_icache.u_f2.f2_ptr_reg),
      .lk_fire(dut.u_icache.u_f2.lk_fire),
      .lk_need(dut.u_icache.u_f2.lk_need),
      .lk_alloc(dut.u_icache.u_refill.lk_alloc),
      .lk_merge(dut.u_icache.u_refill.lk_merge),
      .lk_idx(dut.u_icache.u_refill.lk_idx),
      .mshr_prefetch(dut.u_icache.u_refill.mshr_prefetch),
      .line_hi(dut.u_icache.u_f2.line_hi),
      .line_lo(dut.u_icache.u_f2.line_lo),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_tlb_req_valid(m_tlb_req_valid),
      .m_tlb_req_ready(m_tlb_req_ready),
      .m_tlb_req_vpn(m_tlb_req_vpn),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_ready(s_redirect_ready),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_lane_valid(m_dec_lane_valid),
      .m_dec_pc(m_dec_pc),
      .m_dec_ftq_idx(m_dec_ftq_idx),
      .m_dec_offset(m_dec_offset),
      .m_dec_rvc(m_dec_rvc),
      .m_dec_pred_taken(m_dec_pred_taken),
      .m_dec_fault(m_dec_fault)
  );
`endif

  // PASSES THROUGH A BLOCK THAT ENDS IN ITS FIRST LINE
  // A pass is a delivery of the block at pass_block with its exit at pass_exit predicted taken.
  // Each pass after the first must come without an AR for the line pass_forbid since the pass
  // before, and its first lane within pass_gap_max cycles of the lane before it, which is less
  // than the L2's shortest latency, so that it waited for no burst of that line.
  longint unsigned pass_block = 0;
  longint unsigned pass_exit = 0;
  longint unsigned pass_forbid = 0;
  int unsigned pass_min = 0;
  int unsigned pass_gap_max = 10;
  longint unsigned pass_count = 0;  // passes with the exit predicted taken
  longint unsigned pass_checked = 0;  // of them after the first
  longint unsigned pass_p2 = 0;  // of those, with the exit given by a P2 override
  longint unsigned pass_ar = 0;  // of those, with an AR for pass_forbid
  longint unsigned pass_waited = 0;  // of those, with the first lane late
  int pass_gap_worst = 0;
  longint unsigned pass_last_cycle;
  longint unsigned pass_lane_cycle = 0;  // cycle of the latest lane delivered
  int pass_gap;
  longint unsigned pass_forbid_ar;  // cycle of the latest ARVALID for pass_forbid, 0 for none
  longint unsigned p1_start[2*FTQ_ENTRIES];
  bit pass_p2_open = 0;

  initial begin
    void'($value$plusargs("pass_block=%h", pass_block));
    void'($value$plusargs("pass_exit=%h", pass_exit));
    void'($value$plusargs("pass_forbid=%h", pass_forbid));
    void'($value$plusargs("pass_min=%d", pass_min));
    void'($value$plusargs("pass_gap_max=%d", pass_gap_max));
  end

`ifndef TB_SELFTEST
  always @(posedge clk) begin
    longint unsigned pc;
    longint unsigned start;
    bit rvc;
    if (rst) begin
      pass_forbid_ar = 0;
      pass_p2_open = 0;
    end else if (pass_block != 0) begin
      if (m_axi_arvalid && (longint'(m_axi_araddr) >> 6) == (pass_forbid >> 6))
        pass_forbid_ar = cycle;
      if (dut.u_bpu.bp_p1_valid && dut.u_bpu.ftq_alloc_ready)
        p1_start[dut.u_bpu.ftq_alloc_ptr] = dut.u_bpu.bp_p1_start;
      if (dut.u_bpu.bp_p2_valid && !dut.u_bpu.ftq_rec_valid && dut.u_bpu.bp_p2_taken
          && p1_start[dut.u_bpu.bp_p2_ptr] == pass_block)
        pass_p2_open = 1;
      if (m_dec_valid && m_dec_ready)
        for (int i = 0; i < 8; i++) begin
          if (!m_dec_lane_valid[i]) break;
          pc = m_dec_pc[64*i+:64];
          rvc = m_dec_rvc[i];
          if (pc == pass_block) pass_gap = i == 0 ? int'(cycle - pass_lane_cycle) : 0;
          start = pc + (rvc ? 2 : 4) - 2 * longint'(m_dec_offset[4*i+:4] + 1);
          if (pc == pass_exit && start == pass_block && m_dec_pred_taken[i]
              && m_dec_fault[2*i+:2] == 0) begin
            pass_count++;
            if (pass_count > 1) begin
              pass_checked++;
              if (pass_p2_open) pass_p2++;
              if (pass_gap > pass_gap_worst) pass_gap_worst = pass_gap;
              if (pass_forbid_ar > pass_last_cycle) begin
                pass_ar++;
                tb_error($sformatf("pass %0d through the block at %h, whose exit at %h is predicted taken: ARVALID for %h in cycle %0d, after the pass of cycle %0d",
                                   pass_count, pass_block, pass_exit, pass_forbid, pass_forbid_ar,
                                   pass_last_cycle));
              end
              if (pass_gap > pass_gap_max) begin
                pass_waited++;
                tb_error($sformatf("pass %0d through the block at %h: its first lane came %0d cycles after the lane before it in cycle %0d (at most %0d)",
                                   pass_count, pass_block, pass_gap, cycle, pass_gap_max));
              end
            end
            pass_last_cycle = cycle;
            pass_p2_open = 0;
          end
          pass_lane_cycle = cycle;
        end
    end
  end
`endif

  // SECOND LINE OF A SHORT REDIRECT TARGET
  // A backend redirect in cycle 0 to a target whose first line is resident, whose 32 bytes
  // cross into a second line that is missing with no burst outstanding, and whose block's
  // predicted exit (after the P2 and P3 overrides) lies past the first line, must show ARVALID
  // for the second line by cycle 4 (target 4 from the lookup in cycle 2) and its first lane on
  // the decode port by cycle 5 (target 1). Delivery may cut such a block at the line end, so
  // the exit is taken from the prediction unit's writes and overrides of the entry.
  localparam int SecondArBound = 4;
  localparam int SecondLaneBound = 5;
  int unsigned second_ar_min = 0;
  bit second_open = 0;
  longint unsigned second_start;
  longint unsigned second_target;
  longint unsigned second_lines[2];
  string second_reason;
  int second_ar_age;  // -1 until ARVALID for the second line
  int second_lane_age;  // -1 until the first lane
  int second_idx;
  longint unsigned predicted_start[FTQ_ENTRIES];
  longint unsigned predicted_end[FTQ_ENTRIES];
  longint unsigned second_count = 0;
  longint unsigned second_ar_late = 0;
  longint unsigned second_lane_late = 0;
  int second_ar_worst = 0;
  int second_lane_worst = 0;
  longint unsigned second_ar_histogram[16];
  longint unsigned second_lane_histogram[16];
  bit second_offsets[int];
  int second_skipped[string];

  initial void'($value$plusargs("second_ar_min=%d", second_ar_min));

  function automatic void second_skip(string reason);
    if (!second_skipped.exists(reason)) second_skipped[reason] = 0;
    second_skipped[reason]++;
    second_open = 0;
  endfunction

  function automatic void second_finish();
    second_open = 0;
    if (predicted_start[second_idx] != second_target) begin
      second_skip("no prediction of the target's entry");
      return;
    end
    if (predicted_end[second_idx] <= (second_lines[0] + 1) << 6) begin
      second_skip("exit in the first line");
      return;
    end
    if (second_reason != "") begin
      second_skip(second_reason);
      return;
    end
    second_count++;
    second_offsets[int'(second_target[5:0])] = 1;
    second_ar_histogram[second_ar_age < 0 || second_ar_age > 15 ? 15 : second_ar_age]++;
    second_lane_histogram[second_lane_age > 15 ? 15 : second_lane_age]++;
    if (second_ar_age < 0 || second_ar_age > second_ar_worst)
      second_ar_worst = second_ar_age < 0 ? 99 : second_ar_age;
    if (second_lane_age > second_lane_worst) second_lane_worst = second_lane_age;
    if (second_ar_age < 0 || second_ar_age > SecondArBound) begin
      second_ar_late++;
      tb_error($sformatf("target 4: redirect of cycle %0d to %h, first line resident, second line %h missing with no burst outstanding and needed by the block: ARVALID for it %s",
                         second_start, second_target, second_lines[1] << 6,
                         second_ar_age < 0 ? "not seen" : $sformatf("in cycle %0d (bound %0d)", second_ar_age,
                                                       SecondArBound)));
    end
    if (second_lane_age > SecondLaneBound) begin
      second_lane_late++;
      tb_error($sformatf("target 1: redirect of cycle %0d to %h with its first line resident reached decode in cycle %0d (bound %0d)",
                         second_start, second_target, second_lane_age, SecondLaneBound));
    end
  endfunction

`ifndef TB_SELFTEST
  always @(posedge clk) begin
    longint unsigned age;
    int idx;
    if (rst) begin
      second_open = 0;
    end else if (second_ar_min != 0) begin
      // predicted exit of each entry
      if (dut.u_bpu.bp_p1_valid && dut.u_bpu.ftq_alloc_ready) begin
        idx = int'(dut.u_bpu.ftq_alloc_ptr) % FTQ_ENTRIES;
        predicted_start[idx] = dut.u_bpu.bp_p1_start;
        predicted_end[idx] = dut.u_bpu.bp_p1_start + 2 * (longint'(dut.u_bpu.bp_p1_offset) + 1);
      end
      if (dut.u_bpu.bp_p2_valid && !dut.u_bpu.ftq_rec_valid) begin
        idx = int'(dut.u_bpu.bp_p2_ptr) % FTQ_ENTRIES;
        predicted_end[idx] = predicted_start[idx] + 2 * (longint'(dut.u_bpu.bp_p2_offset) + 1);
      end
      if (dut.u_bpu.bp_p3_valid && !dut.u_bpu.ftq_rec_valid) begin
        idx = int'(dut.u_bpu.bp_p3_ptr) % FTQ_ENTRIES;
        predicted_end[idx] = predicted_start[idx] + 2 * (longint'(dut.u_bpu.bp_p3_offset) + 1);
      end

      age = cycle - second_start;
      if (second_open) begin
        if (second_ar_age < 0 && m_axi_arvalid
            && (longint'(m_axi_araddr) >> 6) == second_lines[1])
          second_ar_age = int'(age);
        if (!m_dec_ready) second_reason = "decode ready low after the redirect";
        if (second_lane_age < 0 && m_dec_valid && m_dec_ready) begin
          if (m_dec_pc[63:0] != second_target || m_dec_fault[1:0] != 0) begin
            second_skip("first lane not the target");
          end else begin
            second_lane_age = int'(age);
            second_idx = int'(m_dec_ftq_idx[FTQ_IDX_W-1:0]);
          end
        end
        // the record waits for the AR up to 64 cycles, so that a late one is timed
        if (second_open && second_lane_age >= 0 && age >= SecondArBound
            && (second_ar_age >= 0 || age >= 64))
          second_finish();
        if (second_open && age > 64) second_skip("first lane not within 64 cycles");
      end
      if (second_open && ((s_fence_valid && s_fence_ready) || (s_redirect_valid && s_redirect_ready))) begin
        if (second_lane_age >= 0 && age >= SecondArBound) second_finish();
        else second_skip("redirect or fence before the first lane");
      end
      if (s_redirect_valid && s_redirect_ready) begin
        second_target = s_redirect_target;
        second_lines[0] = s_redirect_target >> 6;
        second_lines[1] = (s_redirect_target + 31) >> 6;
        if (second_lines[0] != second_lines[1]) begin
          second_open = 1;
          second_start = cycle;
          second_reason = "";
          second_ar_age = -1;
          second_lane_age = -1;
          if (csr_priv != 2'd3 && csr_satp[63:60] != 0)
            second_reason = "translated";
          else if (!line_resident.exists(second_lines[0])
                   || line_resident[second_lines[0]] + 8 > cycle
                   || !backend.model_holds(s_redirect_target, second_lines[0])
                   || (line_outstanding.exists(second_lines[0])
                       && line_outstanding[second_lines[0]] > 0))
            second_reason = "first line not resident";
          else if (line_resident.exists(second_lines[1])
                   && backend.model_holds(s_redirect_target + 31, second_lines[1]))
            second_reason = "second line resident";
          else if (line_outstanding.exists(second_lines[1]) && line_outstanding[second_lines[1]] > 0)
            second_reason = "burst of the second line outstanding";
          else if (m_axi_arvalid && !m_axi_arready)
            second_reason = "an AR waiting for ARREADY";
        end
      end
    end
  end
`endif

  task automatic report_first_line(bit complete);
    string line;
`ifndef TB_SELFTEST
    tb_first_line_pkg::report(complete);
`endif
    if (pass_block != 0) begin
      $display("  passes through the block at %h with its exit at %h predicted taken: %0d, checked %0d (exit from P2 %0d), with an AR for %h %0d, first lane more than %0d cycles after the lane before %0d (worst %0d)",
               pass_block, pass_exit, pass_count, pass_checked, pass_p2, pass_forbid, pass_ar,
               pass_gap_max, pass_waited, pass_gap_worst);
      if (complete && pass_p2 < pass_min)
        tb_error($sformatf("only %0d checked passes through the block at %h with its exit from P2, the test needs %0d",
                           pass_p2, pass_block, pass_min));
    end
    if (second_ar_min != 0) begin
      $display("  redirects to a resident first line needing a missing second line: %0d qualified (%0d offsets of the line), ARVALID for the second line worst %0d cycles (bound %0d), over bound %0d; first lane worst %0d cycles (bound %0d), over bound %0d",
               second_count, second_offsets.num(), second_ar_worst, SecondArBound, second_ar_late,
               second_lane_worst, SecondLaneBound, second_lane_late);
      line = "  second line ARVALID histogram (cycles:count):";
      for (int i = 0; i < 16; i++)
        if (second_ar_histogram[i] != 0)
          line = {line, $sformatf(" %0d:%0d", i, second_ar_histogram[i])};
      $display("%s", line);
      line = "  first lane histogram (cycles:count):";
      for (int i = 0; i < 16; i++)
        if (second_lane_histogram[i] != 0)
          line = {line, $sformatf(" %0d:%0d", i, second_lane_histogram[i])};
      $display("%s", line);
      foreach (second_skipped[reason])
        $display("  redirects across two lines not qualified, %s: %0d", reason, second_skipped[reason]);
      if (complete && second_count < second_ar_min)
        tb_error($sformatf("only %0d qualified redirects needing a missing second line, the test needs %0d",
                           second_count, second_ar_min));
    end
  endtask

  // RESET SEQUENCE
  longint unsigned resets_done = 0;
  longint unsigned resets_with_bursts = 0;
  longint unsigned resets_with_walk = 0;
  bit first_cycle_check;
  bit register_busy;
  bit ctrl_override;  // +ctrl=<hex> writes CTRL after every reset
  logic [63:0] ctrl_value;

  initial begin
    int gap;
    int wait_cycles;
    int reset_cycles;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("resets=%d", reset_count));
    void'($value$plusargs("reset_gap_min=%d", reset_gap_min));
    void'($value$plusargs("reset_gap_max=%d", reset_gap_max));
    void'($value$plusargs("latency_min_count=%d", latency_min_count));
    void'($value$plusargs("pdr_latency_min=%d", pdr_latency_min));
    void'($value$plusargs("pdr_long_min=%d", pdr_long_min));
    void'($value$plusargs("first_line_override_min=%d", first_line_override_min));
    void'($value$plusargs("override_min_count=%d", override_min_count));
    void'($value$plusargs("ras_drop_min=%d", ras_drop_min));
    void'($value$plusargs("ret_stack_miss_max=%d", ret_stack_miss_max));
    void'($value$plusargs("override_walk_min_count=%d", override_walk_min_count));
    void'($value$plusargs("short_fault_min=%d", short_fault_min));
    void'($value$plusargs("first_override_min=%d", first_override_min));
    tb_override_pkg::check_timing = first_override_min != 0;
    void'($value$plusargs("itt_far_min=%d", itt_far_min));
    void'($value$plusargs("taken_limit_milli=%d", taken_limit_milli));
    void'($value$plusargs("t4_limit=%d", t4_limit));
    void'($value$plusargs("t4_min_count=%d", t4_min_count));
    void'($value$plusargs("t4_full_min_count=%d", t4_full_min_count));
    void'($value$plusargs("stale_refill_min=%d", stale_refill_min));
    void'($value$plusargs("stale_move_min=%d", stale_move_min));
    void'($value$plusargs("stale_set_min=%d", stale_set_min));
    void'($value$plusargs("stale_t4_min=%d", stale_t4_min));
    void'($value$plusargs("fill_t4_min=%d", fill_t4_min));
    void'($value$plusargs("except_min=%d", except_min));
    void'($value$plusargs("except_offset0_min=%d", except_offset0_min));
    void'($value$plusargs("fence_case_min=%d", fence_case_min));
    backend.align_moves = VARIANT != 0;
    void'($value$plusargs("flushed_prefetch_min=%d", flushed_prefetch_min));
    void'($value$plusargs("f2_case_min=%d", f2_case_min));
    void'($value$plusargs("hint_min_count=%d", hint_min_count));
    void'($value$plusargs("hint_hold_min=%d", hint_hold_min));
    if ($value$plusargs("lead=%h", lead_value)) lead_write = 1;
    void'($value$plusargs("lead_pair=%d", lead_pair_cycle));
    if ($test$plusargs("target3_off")) target3_off = 1;
    if ($value$plusargs("target3_baseline=%d", target3_baseline)) target3 = 1;
    void'($value$plusargs("max_errors=%d", max_errors));
    if ($test$plusargs("latency_cover")) latency_cover = 1;
    if ($value$plusargs("ctrl=%h", ctrl_value)) ctrl_override = 1;
    random = new(seed, 4);
    rst = 1;
    s_reg_req_valid = 0;
    s_reg_req_write = 0;
    s_reg_req_addr = 0;
    s_reg_req_wdata = 0;
    first_cycle_check = 0;
    register_busy = 0;
    reset_cycles = random.range(1, 8);
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    $display("reset for %0d cycles", reset_cycles);
    repeat (reset_cycles) @(posedge clk);
    release_reset();
    for (int i = 0; i < reset_count; i++) begin
      gap = random.range(reset_gap_min, reset_gap_max);
      for (int wait_gap = 0; wait_gap < gap && !backend_done; wait_gap++) @(posedge clk);
      // wait for bursts and, where translation is on, a walk in flight
      wait_cycles = 0;
      while (!backend_done && wait_cycles < 3000 && !(axi_outstanding > 0
             && (tlb_busy || wait_cycles > 1500 || csr_satp[63:60] == 0))) begin
        @(posedge clk);
        wait_cycles++;
      end
      $display("@%0d reset in mid-traffic: %0d bursts outstanding, walk in flight %0d", cycle,
               axi_outstanding, tlb_busy);
      if (axi_outstanding > 0) resets_with_bursts++;
      if (tlb_busy) resets_with_walk++;
      rst <= 1;
      repeat (random.range(1, 5)) @(posedge clk);
      resets_done++;
      release_reset();
    end
  end

  task automatic release_reset();
    rst <= 0;
    scoreboard_reset();
    last_progress = cycle;
    // a register read in the first cycle after reset
    s_reg_req_valid <= 1;
    s_reg_req_write <= 0;
    s_reg_req_addr <= 8'h00;
    first_cycle_check = 1;
    register_busy = 1;
    @(posedge clk);
    s_reg_req_valid <= 0;
    @(posedge clk);
    if (ctrl_override) begin
      s_reg_req_valid <= 1;
      s_reg_req_write <= 1;
      s_reg_req_addr  <= 8'h00;
      s_reg_req_wdata <= ctrl_value;
      @(posedge clk);
      s_reg_req_valid <= 0;
      s_reg_req_write <= 0;
      @(posedge clk);
    end
    if (lead_write) write_register(8'h08, lead_value);
    register_busy = 0;
  endtask

  // One register write, one cycle after the previous access.
  task automatic write_register(logic [7:0] addr, logic [63:0] value);
    s_reg_req_valid <= 1;
    s_reg_req_write <= 1;
    s_reg_req_addr <= addr;
    s_reg_req_wdata <= value;
    @(posedge clk);
    s_reg_req_valid <= 0;
    s_reg_req_write <= 0;
    @(posedge clk);
    if (s_reg_resp_error) tb_error($sformatf("register write to %h answered with an error", addr));
  endtask

  // TWO LEAD WRITES IN A ROW
  // LEAD is written with initial lead 10 and in the next cycle with initial lead 20, minimum
  // and maximum unchanged. The lead reloads at each change, so STATUS shows 20 a few cycles on.
  localparam logic [63:0] LeadFirst = 64'h20_040a;
  localparam logic [63:0] LeadSecond = 64'h20_0414;
  localparam int LeadPairRead = 5;  // cycles from the second write to the STATUS read
  bit lead_pair_done = 0;

  initial begin
    #1;
    if (lead_pair_cycle != 0) begin
      while (rst || cycle < lead_pair_cycle || register_busy) @(posedge clk);
      register_busy = 1;
      s_reg_req_valid <= 1;
      s_reg_req_write <= 1;
      s_reg_req_addr  <= 8'h08;
      s_reg_req_wdata <= LeadFirst;
      @(posedge clk);
      $display("@%0d LEAD written with %h, then %h in the next cycle", cycle, LeadFirst, LeadSecond);
      s_reg_req_wdata <= LeadSecond;
      @(posedge clk);
      s_reg_req_valid <= 0;
      s_reg_req_write <= 0;
      @(posedge clk);
      if (s_reg_resp_error) tb_error("LEAD write answered with an error");
      repeat (LeadPairRead - 2) @(posedge clk);
      s_reg_req_valid <= 1;
      s_reg_req_addr  <= 8'h10;
      @(posedge clk);
      s_reg_req_valid <= 0;
      @(posedge clk);
      $display("@%0d STATUS %h after the two LEAD writes", cycle, s_reg_resp_rdata);
      if (s_reg_resp_error || s_reg_resp_rdata[13:8] != LeadSecond[5:0])
        tb_error($sformatf("STATUS lead %0d after two LEAD writes in a row, expected %0d",
                           s_reg_resp_rdata[13:8], LeadSecond[5:0]));
      lead_pair_done = 1;
      register_busy = 0;
    end
  end

  // PORT RULES
  bit register_expect;
  logic [7:0] register_expect_addr;
  bit register_expect_reset;

  always @(posedge clk) begin
    if (rst) begin
      if (m_dec_valid || m_axi_arvalid || m_tlb_req_valid || m_hint_valid || s_reg_resp_valid)
        tb_error($sformatf("valid output high during reset (dec %0d ar %0d tlb %0d hint %0d reg %0d)",
                           m_dec_valid, m_axi_arvalid, m_tlb_req_valid, m_hint_valid,
                           s_reg_resp_valid));
      if (s_redirect_ready || s_commit_ready || s_fence_ready || s_reg_req_ready || m_axi_rready)
        tb_error($sformatf("ready output high during reset (redirect %0d commit %0d fence %0d reg %0d rready %0d)",
                           s_redirect_ready, s_commit_ready, s_fence_ready, s_reg_req_ready,
                           m_axi_rready));
      register_expect <= 0;
    end else begin
      if (first_cycle_check) begin
        first_cycle_check <= 0;
        if (!s_redirect_ready || !s_commit_ready || !s_fence_ready || !s_reg_req_ready
            || !m_axi_rready)
          tb_error($sformatf("a port is not ready in the first cycle after reset (redirect %0d commit %0d fence %0d reg %0d rready %0d)",
                             s_redirect_ready, s_commit_ready, s_fence_ready, s_reg_req_ready,
                             m_axi_rready));
      end
      if (VARIANT == 0 && m_hint_valid) tb_error("m_hint_valid high in variant F");
      if (!s_reg_req_ready) tb_error("s_reg_req_ready low outside reset");
      if (s_reg_resp_valid != register_expect)
        tb_error($sformatf("s_reg_resp_valid %0d, expected %0d", s_reg_resp_valid,
                           register_expect));
      if (register_expect && register_expect_reset && register_expect_addr == 8'h00
          && (s_reg_resp_rdata != 64'h1 || s_reg_resp_error))
        tb_error($sformatf("CTRL read %h error %0d after reset, expected 1", s_reg_resp_rdata,
                           s_reg_resp_error));
      register_expect <= s_reg_req_valid && s_reg_req_ready;
      register_expect_addr <= s_reg_req_addr;
      register_expect_reset <= first_cycle_check;
    end
  end

  // PORT SIGNATURE
  // A hash of every decode transfer and AR with its cycle. Two runs that differ only in
  // what the hint receiver does must give the same signature.
  logic [63:0] signature = 64'h0;

  function automatic logic [63:0] mix(logic [63:0] state, logic [63:0] value);
    logic [63:0] x;
    x = (state ^ value) * 64'h9E3779B97F4A7C15;
    return x ^ (x >> 29);
  endfunction

  // FLUSHED PREFETCHES
  // Every prefetch in flight at a backend redirect serves a block younger than the
  // redirected entry, so its refill is a refill for a flushed prefetch.
  longint unsigned redirect_cycle = 0;
  bit redirect_seen = 0;
  longint unsigned flushed_prefetch_beats = 0;

  always @(posedge clk) begin
    if (rst) begin
      redirect_seen = 0;
    end else begin
      if (m_dec_valid && m_dec_ready)
        signature = mix(mix(signature, cycle), {m_dec_lane_valid, m_dec_pc[55:0]});
      if (m_axi_arvalid && m_axi_arready)
        signature = mix(mix(signature, cycle), {m_axi_arid, 4'd0, m_axi_araddr});
      if (s_redirect_valid && s_redirect_ready) begin
        redirect_cycle = cycle;
        redirect_seen = 1;
      end
      if (m_axi_rvalid && m_axi_rready && mshr_prefetch_live[m_axi_rid] && redirect_seen
          && cycle <= redirect_cycle + 1)
        flushed_prefetch_beats++;
    end
  end

  // WATCHDOG AND END OF TEST
  always @(posedge clk) begin
    if (!rst && cycle > last_progress + watchdog) begin
      tb_error($sformatf("hang: no decode transfer or commit for %0d cycles", watchdog));
      $display("bursts outstanding %0d, walk in flight %0d, ARVALID %0d, m_dec_valid %0d",
               axi_outstanding, tlb_busy, m_axi_arvalid, m_dec_valid);
      backend.dump_history();
    end
    if (cycle >= max_cycles && !backend_done)
      tb_error($sformatf("cycle limit %0d reached after %0d instructions", max_cycles,
                         backend.retired));
    if (stop_request) finish_test();
    if (backend_done && !register_busy && resets_done == reset_count) finish_test();
  end

  // REGISTER READOUT
  function automatic string register_name(logic [7:0] addr);
    case (addr)
      8'h00: return "CTRL";
      8'h08: return "LEAD";
      8'h10: return "STATUS";
      8'h20: return "DEMAND_MISS";
      8'h28: return "MISS_STALL";
      8'h30: return "PF_ISSUED";
      8'h38: return "PF_USED";
      8'h40: return "PF_LATE";
      8'h48: return "PF_UNUSED";
      8'h50: return "RAS_DROP";
      default: return "unmapped";
    endcase
  endfunction

  logic [63:0] register_values[11];

  task automatic read_registers();
    logic [7:0] addresses[11];
    logic [63:0] values[11];
    addresses = '{8'h00, 8'h08, 8'h10, 8'h20, 8'h28, 8'h30, 8'h38, 8'h40, 8'h48, 8'h50, 8'h18};
    register_busy = 1;
    foreach (addresses[i]) begin
      s_reg_req_valid <= 1;
      s_reg_req_write <= 0;
      s_reg_req_addr <= addresses[i];
      @(posedge clk);
      s_reg_req_valid <= 0;
      @(posedge clk);
      values[i] = s_reg_resp_rdata;
      if (s_reg_resp_error != (addresses[i] == 8'h18))
        tb_error($sformatf("register %s read error %0d", register_name(addresses[i]),
                           s_reg_resp_error));
      if (i < 10) $display("register %-12s %h", register_name(addresses[i]), values[i]);
    end
    if (values[2][0] != (VARIANT != 0)) tb_error("STATUS reports the wrong variant");
    if (values[9] < ras_drop_min)
      tb_error($sformatf("return stack: %0d dropped pushes, the test needs %0d", values[9],
                         ras_drop_min));
    if (values[6] + values[8] > values[5])
      tb_error("PF_USED plus PF_UNUSED exceeds PF_ISSUED");
    if (values[0][0] != (ctrl_override ? ctrl_value[0] : 1'b1))
      tb_error($sformatf("CTRL reads %h, prefetch enable written as %0d", values[0], ctrl_value[0]));
    register_values = values;
  endtask

  // TARGET 3
  // The prefetch counters lag their events, so they are read again after 2,048 quiet cycles.
  // The stall figure is taken at the end of the trace, before the quiet cycles.
  task automatic target3_check();
    longint unsigned stall;
    longint unsigned issued;
    longint unsigned used;
    longint unsigned late;
    longint unsigned unused;
    real cut;
    real share;
    stall = register_values[4];
    repeat (2048) @(posedge clk);
    read_registers();
    issued = register_values[5];
    used = register_values[6];
    late = register_values[7];
    unused = register_values[8];
    if (target3_off) begin
      $display("target 3 baseline: MISS_STALL %0d with prefetch off, demand misses %0d", stall,
               register_values[3]);
      // PF_LATE still counts demand merges into abandoned demand misses that joined the
      // prefetch class, as the prefetch note specifies, so it is not checked here.
      $display("target 3 baseline: PF_LATE %0d from abandoned demand misses", late);
      if (issued != 0 || used != 0 || unused != 0)
        tb_error($sformatf("target 3: prefetch counters move with prefetch off (issued %0d used %0d unused %0d)",
                           issued, used, unused));
      return;
    end
    cut = target3_baseline == 0 ? 0.0 : 1.0 - real'(stall) / real'(target3_baseline);
    share = used + late + unused == 0 ? 0.0 : real'(used + late) / real'(used + late + unused);
    $display("target 3: miss stall cycles %0d with prefetch off, %0d with prefetch on, cut %0.1f%% (target at least 50%%)",
             target3_baseline, stall, 100.0 * cut);
    $display("target 3: prefetches issued %0d, used %0d, late %0d, unused %0d, used before eviction %0.1f%% (target at least 70%%)",
             issued, used, late, unused, 100.0 * share);
    $display("target 3: PF_USED / (PF_USED + PF_UNUSED), which leaves late lines out, is %0.1f%%",
             used + unused == 0 ? 0.0 : 100.0 * real'(used) / real'(used + unused));
    if (target3_baseline == 0) tb_error("target 3: the run with prefetch off had no miss stall");
    else if (2 * stall > target3_baseline)
      tb_error($sformatf("target 3: miss stall cycles cut by %0.1f%%, less than half", 100.0 * cut));
    if (10 * (used + late) < 7 * (used + late + unused) || used + late + unused == 0)
      tb_error($sformatf("target 3: %0.1f%% of prefetched lines used before eviction, less than 70%%",
                         100.0 * share));
  endtask

  bit finishing = 0;

  task automatic finish_test();
    if (finishing) return;
    finishing = 1;
    if (!stop_request) read_registers();
    if (!stop_request && (target3 || target3_off)) target3_check();
    report();
    if (error_count == 0) begin
      $display("PASS %s: %0d instructions in %0d cycles, seed %0d", test_name, backend.retired,
               cycle, seed);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first at: %s", test_name, error_count, first_error);
      $fatal(1, "test failed");
    end
  endtask

  // SUMMARY
  function automatic string percent(longint unsigned part, longint unsigned whole);
    if (whole == 0) return "none";
    return $sformatf("%0.2f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  task automatic report();
    string line;
    real per_taken;
    bit complete;
    // a run stopped by an error has not reached its counts, so only its first error counts
    complete = !stop_request;
    $display("summary of %s (seed %0d)", test_name, seed);
    $display("  retired %0d, lanes %0d (wrong path %0d), bundles %0d, commits %0d, fences %0d",
             backend.retired, backend.lanes_seen, backend.wrong_path_lanes, backend.bundles,
             backend.commits, backend.fences);
    line = "  redirects by kind:";
    for (int i = 0; i < 10; i++) line = {line, $sformatf(" %0d", backend.redirects[i])};
    $display("%s", line);
    $display("  conditional branches %0d, redirected %0d (%0.2f%%)", backend.conditional_retired,
             backend.redirects[0] + backend.redirects[1],
             backend.conditional_retired == 0 ? 0.0 :
             100.0 * real'(backend.redirects[0] + backend.redirects[1])
             / real'(backend.conditional_retired));
    $display("  ARs %0d (most outstanding %0d, injected errors %0d), walks %0d (faults %0d)",
             l2.ar_count, l2.max_outstanding, l2.error_count_injected, l2_tlb.request_count,
             l2_tlb.fault_count);
    $display("  resets in mid-traffic %0d, FTQ-full redirects %0d (ready low %0d cycles), code rewrites %0d, remaps %0d, L2 error retries %0d",
             resets_done, backend.fill_redirects, backend.ready_low_cycles, backend.smc_done,
             backend.remap_done, backend.transient_faults);
    $display("  predicted-taken lanes that are no control-flow instruction: %0d",
             backend.taken_not_cfi);
`ifndef TB_SELFTEST
    $display("  prediction model: %0d blocks compared, %0d mismatches",
             dmi_tlm_pkg::bpu_blocks_compared, dmi_tlm_pkg::bpu_mismatches);
    if (dmi_tlm_pkg::bpu_blocks_compared == 0) tb_error("prediction model compared no block");
    if (dmi_tlm_pkg::bpu_mismatches != 0) tb_error("prediction model mismatches");
    $display("  L1I model: %0d packets compared, %0d mismatches, %0d of them lines requested again after a use",
             dmi_tlm_pkg::icache_packets_compared, dmi_tlm_pkg::icache_mismatches,
             dmi_tlm_pkg::icache_refetches);
    if (dmi_tlm_pkg::icache_packets_compared == 0) tb_error("L1I model compared no packet");
    if (dmi_tlm_pkg::icache_mismatches != 0) tb_error("L1I model mismatches");
    if (complete && lead_pair_cycle != 0 && !lead_pair_done)
      tb_error($sformatf("the two LEAD writes of cycle %0d were not made", lead_pair_cycle));
    $display("  indirect targets out of the main BTB's reach: %0d committed, %0d of them predicted by ITTAGE",
             dut.u_bpu.u_tlm_bpu.itt_far_commits, dut.u_bpu.u_tlm_bpu.itt_far_correct);
    if (complete && dut.u_bpu.u_tlm_bpu.itt_far_correct < itt_far_min)
      tb_error($sformatf("ITTAGE predicted %0d far indirect targets, the test needs %0d",
                         dut.u_bpu.u_tlm_bpu.itt_far_correct, itt_far_min));
`endif
    $display("  mispredictions: conditional %0d of %0d (%s), indirect %0d of %0d (%s), return %0d of %0d (%s)",
             backend.branch_misses, backend.branches, percent(backend.branch_misses, backend.branches),
             backend.indirect_misses, backend.indirects,
             percent(backend.indirect_misses, backend.indirects), backend.return_misses,
             backend.returns, percent(backend.return_misses, backend.returns));
    $display("  returns predicted taken to a wrong address: %0d, returns not predicted taken: %0d",
             backend.return_stack_misses, backend.return_misses - backend.return_stack_misses);
    if (complete && (backend.fill_redirects < backend.ftq_fill_count || (backend.ftq_fill_count != 0
        && backend.ready_low_cycles == 0)))
      tb_error($sformatf("FTQ-full test: %0d of %0d episodes, redirect ready low for %0d cycles",
                         backend.fill_redirects, backend.ftq_fill_count,
                         backend.ready_low_cycles));
    if (complete && backend.smc_done < backend.smc_count)
      tb_error($sformatf("fence.i test: %0d of %0d code rewrites with misses in flight",
                         backend.smc_done, backend.smc_count));
    if (complete && backend.remap_done < backend.remap_count)
      tb_error($sformatf("sfence.vma test: %0d of %0d remaps", backend.remap_done,
                         backend.remap_count));
    if (reset_count != 0)
      $display("  resets with bursts in flight %0d, with a walk in flight %0d",
               resets_with_bursts, resets_with_walk);
    if (complete && (resets_done < reset_count || (reset_count != 0 && resets_with_bursts == 0)))
      tb_error($sformatf("reset test: %0d of %0d resets, %0d with bursts in flight", resets_done,
                         reset_count, resets_with_bursts));

    // prefetch and hints
    $display("  prefetch: R beats of prefetch MSHRs in cycle 0 or 1 of a backend redirect %0d",
             flushed_prefetch_beats);
    if (complete && flushed_prefetch_beats < flushed_prefetch_min)
      tb_error($sformatf("only %0d refill beats for flushed prefetches met a redirect, the test needs %0d",
                         flushed_prefetch_beats, flushed_prefetch_min));
    $display("  hints %0d (lines later requested %0d), hint offered with ready low %0d cycles, longest %0d, low stretches %0d",
             l2_hint.hint_count, l2_hint.requested_after_hint(), l2_hint.held_cycles,
             l2_hint.longest_hold, l2_hint.stretches);
    if (complete && l2_hint.hint_count < hint_min_count)
      tb_error($sformatf("only %0d hints, the test needs %0d", l2_hint.hint_count, hint_min_count));
    if (complete && l2_hint.longest_hold < hint_hold_min)
      tb_error($sformatf("the longest hint held with ready low lasted %0d cycles, the test needs %0d",
                         l2_hint.longest_hold, hint_hold_min));
    $display("  signature %h", signature);

    // target 1
    $display("  target 1: %0d redirects measured, %0d qualified, worst %0d cycles (bound 5), over bound %0d",
             backend.latency_count, backend.latency_qualified, backend.latency_worst,
             backend.latency_over);
    line = "  target 1 histogram (cycles:count):";
    for (int i = 0; i < 16; i++)
      if (backend.latency_histogram[i] != 0)
        line = {line, $sformatf(" %0d:%0d", i, backend.latency_histogram[i])};
    $display("%s", line);
    foreach (backend.unqualified[reason])
      $display("  target 1 not qualified, %s: %0d", reason, backend.unqualified[reason]);
    foreach (backend.unqualified_examples[i])
      $display("    %s", backend.unqualified_examples[i]);
    if (complete && backend.latency_qualified < latency_min_count)
      tb_error($sformatf("target 1: only %0d qualified redirects, the test needs %0d",
                         backend.latency_qualified, latency_min_count));
    if (complete && latency_cover) check_offset_cover();

    // target 1 from predecode corrections
    $display("  target 1 from predecode corrections: %0d taken, %0d measured, %0d qualified, worst %0d cycles (bound 5), over bound %0d, taken twice %0d",
             backend.pdr_count, backend.pdr_measured, backend.pdr_qualified, backend.pdr_worst,
             backend.pdr_over, backend.pdr_repeats);
    $display("  corrected blocks of more than 8 lanes: %0d measured, %0d qualified",
             backend.pdr_long, backend.pdr_long_qualified);
    line = "  target 1 from corrections histogram (cycles:count):";
    for (int i = 0; i < 16; i++)
      if (backend.pdr_histogram[i] != 0)
        line = {line, $sformatf(" %0d:%0d", i, backend.pdr_histogram[i])};
    $display("%s", line);
    foreach (backend.pdr_unqualified[reason])
      $display("  correction not qualified, %s: %0d", reason, backend.pdr_unqualified[reason]);
    foreach (backend.pdr_examples[i]) $display("    %s", backend.pdr_examples[i]);
    if (complete && backend.pdr_qualified < pdr_latency_min)
      tb_error($sformatf("target 1: only %0d qualified predecode corrections, the test needs %0d",
                         backend.pdr_qualified, pdr_latency_min));
    if (complete && backend.pdr_long_qualified < pdr_long_min)
      tb_error($sformatf("target 1: only %0d qualified corrections of blocks of more than 8 lanes, the test needs %0d",
                         backend.pdr_long_qualified, pdr_long_min));

    // target 1 after a P2 override into the first line
    $display("  target 1 with the exit moved into the first line at P2 and the second line missing: %0d redirects (%0d qualified), %0d corrections (%0d qualified), worst %0d cycles (bound 5)",
             backend.moved_seen[0], backend.moved_qualified[0], backend.moved_seen[1],
             backend.moved_qualified[1], backend.moved_worst);
    line = "  target 1 with the exit moved into the first line histogram (cycles:count):";
    for (int i = 0; i < 16; i++)
      if (backend.moved_histogram[i] != 0)
        line = {line, $sformatf(" %0d:%0d", i, backend.moved_histogram[i])};
    $display("%s", line);
    if (complete && backend.moved_qualified[0] + backend.moved_qualified[1] < first_line_override_min)
      tb_error($sformatf("target 1: only %0d qualified targets with the exit moved into the first line, the test needs %0d",
                         backend.moved_qualified[0] + backend.moved_qualified[1],
                         first_line_override_min));

    // A return that was not predicted taken missed in the micro BTB and the main BTB (a cold
    // block, or any block of the init sweep), so only taken returns measure the return stack.
    if (complete && ret_stack_miss_max >= 0 && backend.return_stack_misses > ret_stack_miss_max)
      tb_error($sformatf("return stack: %0d returns predicted to a wrong address, at most %0d expected",
                         backend.return_stack_misses, ret_stack_miss_max));

    // short packets
    $display("  short packets with a faulting second line: %0d, short packets taken whole after a wait: %0d",
             short_fault_packets, short_whole_packets);
    if (complete && short_fault_packets < short_fault_min)
      tb_error($sformatf("only %0d short packets with a faulting second line, the test needs %0d",
                         short_fault_packets, short_fault_min));

    // ITTAGE override
    line = "  ITTAGE overrides (bubbles:count):";
    for (int i = 0; i < 8; i++)
      if (override_histogram[i] != 0) line = {line, $sformatf(" %0d:%0d", i, override_histogram[i])};
    $display("  ITTAGE overrides: %0d taken by the FTQ, %0d measured, %0d not exactly two bubbles",
             override_count, override_measured, override_wrong);
    $display("%s", line);
    $display("  ITTAGE overrides whose target page then missed in the ITLB: %0d", override_walks);
    if (complete && override_walks < override_walk_min_count)
      tb_error($sformatf("ITTAGE override: only %0d targets missed in the ITLB, the test needs %0d",
                         override_walks, override_walk_min_count));
    if (override_wrong != 0)
      tb_error($sformatf("ITTAGE override: %0d overrides did not cost exactly two bubbles",
                         override_wrong));
    if (complete && override_measured < override_min_count)
      tb_error($sformatf("ITTAGE override: only %0d measured overrides, the test needs %0d",
                         override_measured, override_min_count));
    tb_override_pkg::report(complete, first_override_min);

    if (backend.f2_redirect_pct != 0 || f2_case_min != 0)
      tb_f2_redirect_pkg::report(complete, f2_case_min);

    // target 4
    $display("  target 4: %0d redirects to missing lines, redirect to ARVALID worst %0d cycles (bound %0d), cycles behind a waiting AR %0d, no AR seen %0d",
             backend.t4_count, backend.t4_worst, t4_limit, backend.t4_blocked_total,
             backend.t4_missing);
    line = "  target 4 histogram (cycles:count):";
    for (int i = 0; i < 16; i++)
      if (backend.t4_histogram[i] != 0)
        line = {line, $sformatf(" %0d:%0d", i, backend.t4_histogram[i])};
    $display("%s", line);
    foreach (backend.t4_examples[i]) $display("    %s", backend.t4_examples[i]);
    $display("  target 4 with every prefetch MSHR busy before the demand AR: %0d cases, worst %0d cycles (%0d cycles at the prefetch cap)",
             backend.t4_full_count, backend.t4_full_worst, prefetch_cap_cycles);
    if (complete && backend.t4_full_count < t4_full_min_count)
      tb_error($sformatf("target 4: only %0d redirects to missing lines with every prefetch MSHR busy, the test needs %0d",
                         backend.t4_full_count, t4_full_min_count));
    if (complete && backend.t4_count < t4_min_count)
      tb_error($sformatf("target 4: only %0d redirects to missing lines, the test needs %0d",
                         backend.t4_count, t4_min_count));
    if (backend.t4_count != 0 && backend.t4_worst > t4_limit)
      tb_error($sformatf("target 4: a demand miss after a redirect reached ARVALID in %0d cycles",
                         backend.t4_worst));

    // target 4 after a fill in the target's set
    if (backend.fill_set_pct != 0 || fill_t4_min != 0) begin
      $display("  redirects held for an L1I fill: %0d raised (%0d on a first write), %0d not raised within %0d cycles",
               backend.fill_raised, fill_first_writes, backend.fill_timeouts, backend.fill_wait_max);
      $display("  target 4 with an L1I valid-bit write in the target's sets in cycles 0 to 2: %0d redirects (in cycle 0/1/2: %0d/%0d/%0d), worst %0d cycles; with an MSHR free in cycle 2: %0d, worst %0d cycles (bound %0d)",
               backend.t4_fill_count, backend.t4_fill_cycles[0], backend.t4_fill_cycles[1],
               backend.t4_fill_cycles[2], backend.t4_fill_worst, backend.t4_fill_free,
               backend.t4_fill_worst_free, t4_limit);
      foreach (backend.t4_fill_examples[i]) $display("    %s", backend.t4_fill_examples[i]);
      if (complete && backend.t4_fill_free < fill_t4_min)
        tb_error($sformatf("target 4: only %0d redirects to missing lines with a fill in their set and a free MSHR, the test needs %0d",
                           backend.t4_fill_free, fill_t4_min));
      if (backend.t4_fill_worst_free > t4_limit)
        tb_error($sformatf("target 4: a redirect to a missing line with a fill in its set reached ARVALID in %0d cycles with an MSHR free",
                           backend.t4_fill_worst_free));
    end

    // redirects to a block that exits in its first line
    if (backend.except_target != 0) begin
      $display("  redirects to %h delivered: %0d, first lane predicted taken %0d, of them with an AR or walk for %h: %0d",
               backend.except_target, backend.except_count, backend.except_taken,
               backend.except_forbid, backend.except_fetches);
      if (complete && backend.except_taken < except_min)
        tb_error($sformatf("only %0d redirects to %h with the first lane predicted taken, the test needs %0d",
                           backend.except_taken, backend.except_target, except_min));
      $display("  redirects to %h given an exit at offset 0 by P1: %0d", backend.except_target,
               except_offset0);
      if (complete && except_offset0 < except_offset0_min)
        tb_error($sformatf("only %0d redirects to %h given an exit at offset 0, the test needs %0d",
                           except_offset0, backend.except_target, except_offset0_min));
      if (backend.except_forbid != 0) begin
        $display("  jump at %h first predicted taken: as a redirect target in cycle %0d, in the loop's block in cycle %0d",
                 backend.except_target, backend.except_trained ? backend.except_trained_cycle : 0,
                 backend.except_loop_trained ? backend.except_loop_cycle : 0);
        if (complete && !(backend.except_trained && backend.except_loop_trained))
          tb_error($sformatf("the check that nothing fetches %h never started, because the jump at %h was not predicted taken in both blocks",
                             backend.except_forbid, backend.except_target));
      end
    end

    report_first_line(complete);

    // stale records after fence.i
    $display("  fence.i: %0d raised on a refill or move start (%0d on a move start, %0d not aligned within 200 cycles); starts that stood in the fence's cycle: %0d refills, %0d moves; %0d with four or more lines of one set in flight (most %0d)",
             backend.align_hits, backend.align_move_hits, backend.align_timeouts,
             fence_refill_starts, fence_move_starts,
             fence_stale_sets, fence_set_worst);
    if (backend.fence_set_lines != 0)
      $display("  fence.i of a code rewrite held for %0d lines of one set in flight: %0d raised on them, %0d not within 200 cycles",
               backend.fence_set_lines, backend.set_hold_hits, backend.set_hold_timeouts);
    $display("  target 4 for lines with only a stale burst outstanding: %0d redirects, worst %0d cycles",
             backend.t4_stale_count, backend.t4_stale_worst);
    // The L1I may drop a start that meets the fence, so the fences raised on one are counted
    if (complete && backend.align_hits - backend.align_move_hits < stale_refill_min)
      tb_error($sformatf("fence.i: only %0d raised on a refill start, the test needs %0d",
                         backend.align_hits - backend.align_move_hits, stale_refill_min));
    if (complete && VARIANT != 0 && backend.align_move_hits < stale_move_min)
      tb_error($sformatf("fence.i: only %0d raised on a move start, the test needs %0d",
                         backend.align_move_hits, stale_move_min));
    if (complete && fence_stale_sets < stale_set_min)
      tb_error($sformatf("fence.i: only %0d with four lines of one set in flight, the test needs %0d",
                         fence_stale_sets, stale_set_min));
    if (complete && backend.t4_stale_count < stale_t4_min)
      tb_error($sformatf("target 4: only %0d redirects to lines with a stale burst, the test needs %0d",
                         backend.t4_stale_count, stale_t4_min));

    // fence.i window
    if (backend.fence_window) begin
      $display("  fence.i window: %0d fences, %0d with a demand miss in F2 in their cycle, %0d lines allocated by those lookups (%0d raised on an allocation), %0d ARs from them",
               fence_window_fences, fence_window_misses, fence_drop_lines, fence_raised_allocs,
               fence_drop_ars);
      $display("  fence.i window: %0d cycles waited, %0d with an F2 allocation, %0d with an F2 merge, %0d with a parked block, %0d with an L1I refill's last beat",
               fence_window_cycles, fence_window_allocs, fence_window_merges, fence_window_parked,
               fence_window_beats);
      for (int i = 0; i < FenceAimed; i++) begin
        $display("    %s: %0d (%0d fences raised on it)", fence_case_name(i), fence_case_count[i],
                 fence_case_raised[i]);
        if (complete && fence_case_count[i] < fence_case_min)
          tb_error($sformatf("fence.i window: %s only %0d times, the test needs %0d",
                             fence_case_name(i), fence_case_count[i], fence_case_min));
      end
    end

    // target 2
    if (complete && backend.taken_window != 0) begin
      if (backend.taken_window_count < backend.taken_window) begin
        tb_error($sformatf("target 2: only %0d of %0d taken branches measured",
                           backend.taken_window_count, backend.taken_window));
      end else begin
        per_taken = real'(backend.taken_window_last - backend.taken_window_first)
                  / real'(backend.taken_window_count - 1);
        $display("  target 2: %0d taken branches in %0d cycles, %0.3f cycles per taken branch, %0d redirects in the window",
                 backend.taken_window_count, backend.taken_window_last - backend.taken_window_first,
                 per_taken, backend.window_redirects);
        if (backend.window_redirects != 0)
          tb_error("target 2: backend redirects inside the measurement window");
        if (taken_limit_milli != 0 && (backend.taken_window_last - backend.taken_window_first)
            * 1000 > longint'(taken_limit_milli) * (backend.taken_window_count - 1) + 2000)
          tb_error($sformatf("target 2: %0.3f cycles per taken branch, limit %0.3f", per_taken,
                             real'(taken_limit_milli) / 1000.0));
      end
    end
  endtask

  task automatic check_offset_cover();
    int missing;
    missing = 0;
    for (int offset = 0; offset < 32; offset++)
      if (!backend.offset_seen.exists(offset)) missing++;
    $display("  target 1 qualified targets cover %0d of 32 halfword offsets of a line, last halfword of a page %0d",
             32 - missing, backend.page_end_seen);
    if (missing != 0 || !backend.page_end_seen)
      tb_error("target 1: the qualified redirects do not cover every halfword offset of a line and the last halfword of a page");
  endtask

endmodule
