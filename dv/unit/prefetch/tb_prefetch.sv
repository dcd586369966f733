`include "dmi_defs.vh"

module tb_prefetch #(
    parameter int VARIANT = 0
);

  localparam int FTQ_ENTRIES = 64;
  localparam int FTQ_IDX_W = 6;
  localparam int PTR_W = FTQ_IDX_W + 1;
  localparam int MSHR_COUNT = 16;
  localparam int PF_MSHR_CAP = 12;
  localparam int IDX_W = 4;
  localparam int LINE_W = 50;
  localparam int FILTER_ENTRIES = 8;

  // ADDRESS MAP
  // Pages 0 to 15 are ordinary code. The pages after them each break one page rule of the
  // engine: not cacheable, denied by PMP, page fault, access fault from the ITLB, not
  // executable in PMA, and a page that only a demand walk puts in the ITLB.
  localparam logic [51:0] VPAGE_BASE = 52'h10000;
  localparam int PAGES = 24;
  localparam int NC_PAGE = 16;
  localparam int DENY_PAGE = 17;
  localparam int FAULT_PAGE = 18;
  localparam int ACCESS_PAGE = 19;
  localparam int NOEXEC_PAGE = 20;
  localparam int COLD_PAGE = 21;
  localparam logic [43:0] NC_PPN = 44'h60000;
  localparam logic [43:0] DENY_PPN = 44'h50000;
  localparam logic [43:0] NOEXEC_PPN = 44'h58000;

  typedef enum int {
    KIND_GOOD,
    KIND_NC,
    KIND_DENY,
    KIND_FAULT,
    KIND_ACCESS,
    KIND_NOEXEC,
    KIND_COLD
  } page_kind_t;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;
  longint reset_end = 0;
  always #5 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) reset_end <= cycle + 1;
  end

  // CONTROL
  logic pf_enable = 1'b1;
  logic [5:0] lead_init = 6'd16;
  logic [5:0] lead_min = 6'd4;
  logic [5:0] lead_max = 6'd32;
  logic hint_enable = 1'b1;
  logic fn_fencei = 1'b0;
  logic fn_sfence_valid = 1'b0;
  logic fn_satp_change = 1'b0;
  logic [1:0] priv = `DMI_PRIV_S;
  logic [43:0] barred_ppn = '1;  // a page that a protection change has made uncacheable
  logic [43:0] stop_barred_ppn = '1;  // kept after the change is undone, for stops in flight

  // FTQ SIDE
  logic [PTR_W-1:0] ftq_pf_ptr = '0;
  logic [PTR_W-1:0] ftq_fetch_ptr = '0;
  logic [PTR_W-1:0] ftq_predict_ptr = '0;
  logic ftq_pf_flush = 1'b0;
  wire [PTR_W-1:0] pf_rd_ptr;
  logic [63:0] ftq_pf_start;
  logic ftq_pf_taken;
  logic [3:0] ftq_pf_offset;
  wire pf_advance;
  wire pf_stop_valid;
  wire [PTR_W-1:0] pf_stop_ptr;

  // ITLB PORTS
  wire pf_tlb_valid;
  wire [63:0] pf_tlb_vaddr;
  logic pf_tlb_hit;
  logic [43:0] pf_tlb_ppn;
  logic [1:0] pf_tlb_fault;
  wire [1:0] ic_tlb_valid;
  wire [127:0] ic_tlb_vaddr;
  logic [1:0] tlb_hit;
  logic [87:0] tlb_ppn;
  logic [3:0] tlb_fault;
  logic tlb_walk_done = 1'b0;

  // PROTECTION
  logic [127:0] csr_pmpcfg;
  logic [863:0] csr_pmpaddr;
  logic [351:0] csr_pma_base;
  logic [351:0] csr_pma_limit;
  logic [23:0] csr_pma_attr;

  // ENGINE TO CACHE
  wire pf_probe_en;
  wire [7:0] pf_probe_set;
  wire [175:0] ic_probe_even_tags;
  wire [175:0] ic_probe_odd_tags;
  wire [3:0] ic_probe_valid;
  wire ic_probe_done;
  wire [LINE_W-1:0] pf_buffer_line;
  wire pf_valid;
  wire [LINE_W-1:0] pf_line;
  wire [7:0] pf_set;
  wire pf_crit;
  wire pf_accept;
  wire pf_match;
  wire ic_pf_issued;
  wire ic_pf_used;
  wire ic_pf_late;
  wire ic_pf_unused;
  wire ic_pf_done;
  wire [5:0] pf_lead;
  wire m_hint_valid;
  wire [55:0] m_hint_addr;
  logic hint_ready = 1'b1;

  // Lead events can be taken from the testbench instead of the cache.
  bit lead_events_forced = 1'b0;
  logic forced_done = 1'b0;
  logic forced_late = 1'b0;
  logic forced_unused = 1'b0;

  // FETCH SIDE
  logic ftq_f0_valid = 1'b0;
  wire ic_f0_ready;
  logic [PTR_W-1:0] ftq_f0_ptr = '0;
  logic [63:0] ftq_f0_start = '0;
  logic ftq_f0_redirect = 1'b0;
  logic ftq_flush_all = 1'b0;
  logic ftq_partial_flush = 1'b0;
  logic [PTR_W-1:0] ftq_partial_flush_ptr = '0;
  wire ic_pkt_valid;
  logic dl_pkt_ready = 1'b1;
  wire [PTR_W-1:0] ic_pkt_ptr;
  wire [63:0] ic_pkt_start;
  wire [255:0] ic_pkt_data;
  wire [1:0] ic_pkt_fault_lo;
  wire [1:0] ic_pkt_fault_hi;
  wire ic_pkt_whole;
  wire ic_demand_miss;
  wire ic_miss_parked;

  // AXI
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  wire [3:0] m_axi_arid;
  wire [55:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;
  logic [3:0] m_axi_rid = '0;
  logic [255:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;

  dmi_prefetch #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_pf (
      .clk               (clk),
      .rst               (rst),
      .ctrl_pf_enable    (pf_enable),
      .ctrl_hint_enable  (hint_enable),
      .ctrl_lead_init    (lead_init),
      .ctrl_lead_min     (lead_min),
      .ctrl_lead_max     (lead_max),
      .pf_lead           (pf_lead),
      .ftq_pf_ptr        (ftq_pf_ptr),
      .ftq_fetch_ptr     (ftq_fetch_ptr),
      .ftq_predict_ptr   (ftq_predict_ptr),
      .ftq_pf_flush      (ftq_pf_flush),
      .pf_rd_ptr         (pf_rd_ptr),
      .ftq_pf_start      (ftq_pf_start),
      .ftq_pf_taken      (ftq_pf_taken),
      .ftq_pf_offset     (ftq_pf_offset),
      .pf_advance        (pf_advance),
      .pf_stop_valid     (pf_stop_valid),
      .pf_stop_ptr       (pf_stop_ptr),
      .fn_fencei         (fn_fencei),
      .fn_sfence_valid   (fn_sfence_valid),
      .fn_satp_change    (fn_satp_change),
      .csr_priv          (priv),
      .pf_tlb_valid      (pf_tlb_valid),
      .pf_tlb_vaddr      (pf_tlb_vaddr),
      .pf_tlb_hit        (pf_tlb_hit),
      .pf_tlb_ppn        (pf_tlb_ppn),
      .pf_tlb_fault      (pf_tlb_fault),
      .csr_pmpcfg        (csr_pmpcfg),
      .csr_pmpaddr       (csr_pmpaddr),
      .csr_pma_base      (csr_pma_base),
      .csr_pma_limit     (csr_pma_limit),
      .csr_pma_attr      (csr_pma_attr),
      .pf_probe_en       (pf_probe_en),
      .pf_probe_set      (pf_probe_set),
      .ic_probe_even_tags(ic_probe_even_tags),
      .ic_probe_odd_tags (ic_probe_odd_tags),
      .ic_probe_valid    (ic_probe_valid),
      .ic_probe_done     (ic_probe_done),
      .pf_buffer_line    (pf_buffer_line),
      .pf_buffer_hit     (1'b0),
      .pf_valid          (pf_valid),
      .pf_line           (pf_line),
      .pf_set            (pf_set),
      .pf_crit           (pf_crit),
      .pf_accept         (pf_accept),
      .pf_match          (pf_match),
      .ic_pf_done        (lead_events_forced ? forced_done : ic_pf_done),
      .ic_pf_late        (lead_events_forced ? forced_late : ic_pf_late),
      .ic_pf_unused      (lead_events_forced ? forced_unused : ic_pf_unused),
      .m_hint_valid      (m_hint_valid),
      .m_hint_ready      (hint_ready),
      .m_hint_addr       (m_hint_addr)
  );

  dmi_icache #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP)
  ) u_ic (
      .clk               (clk),
      .rst               (rst),
      .ftq_f0_valid      (ftq_f0_valid),
      .ic_f0_ready       (ic_f0_ready),
      .ftq_f0_ptr        (ftq_f0_ptr),
      .ftq_f0_start      (ftq_f0_start),
      .ftq_f0_redirect   (ftq_f0_redirect),
      // every redirect here is a backend redirect that fires
      .ftq_f0_pdr        (1'b0),
      .ftq_f0_read_start (ftq_f0_start),
      .ftq_f0_offset(4'hf),
      .ftq_target_exit_valid(1'b0),
      .ftq_target_offset(4'hf),
      .ic_whole_valid(),
      .ic_whole_ptr(),
      .s_redirect_valid  (ftq_f0_valid && ftq_f0_redirect),
      .s_redirect_target (ftq_f0_start),
      .ftq_redirect_ready(1'b1),
      // the FTQ flushes everything for every fence
      .ftq_flush_all     (ftq_flush_all || fn_fencei || fn_sfence_valid),
      .ftq_partial_flush (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .ftq_ovr_valid     (1'b0),
      .ftq_ovr_ptr       ('0),
      .ftq_ovr_offset    ('0),
      .ic_tlb_valid      (ic_tlb_valid),
      .ic_tlb_vaddr      (ic_tlb_vaddr),
      .ic_tlb_cancel     (),
      .tlb_hit           (tlb_hit),
      .tlb_ppn           (tlb_ppn),
      .tlb_fault         (tlb_fault),
      .tlb_walk_done     (tlb_walk_done),
      .csr_priv          (priv),
      .csr_pmpcfg        (csr_pmpcfg),
      .csr_pmpaddr       (csr_pmpaddr),
      .csr_pma_base      (csr_pma_base),
      .csr_pma_limit     (csr_pma_limit),
      .csr_pma_attr      (csr_pma_attr),
      .ic_pkt_valid      (ic_pkt_valid),
      .dl_pkt_ready      (dl_pkt_ready),
      .ic_pkt_ptr        (ic_pkt_ptr),
      .ic_pkt_start      (ic_pkt_start),
      .ic_pkt_data       (ic_pkt_data),
      .ic_pkt_fault_lo   (ic_pkt_fault_lo),
      .ic_pkt_fault_hi   (ic_pkt_fault_hi),
      .ic_pkt_whole      (ic_pkt_whole),
      .fn_fencei         (fn_fencei),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .pf_probe_en       (pf_probe_en),
      .pf_probe_set      (pf_probe_set),
      .ic_probe_even_tags(ic_probe_even_tags),
      .ic_probe_odd_tags (ic_probe_odd_tags),
      .ic_probe_valid    (ic_probe_valid),
      .ic_probe_done     (ic_probe_done),
      .pf_valid          (pf_valid),
      .pf_line           (pf_line),
      .pf_set            (pf_set),
      .pf_crit           (pf_crit),
      .pf_accept         (pf_accept),
      .pf_match          (pf_match),
      .ic_demand_miss    (ic_demand_miss),
      .ic_miss_parked    (ic_miss_parked),
      .ic_pf_issued      (ic_pf_issued),
      .ic_pf_used        (ic_pf_used),
      .ic_pf_late        (ic_pf_late),
      .ic_pf_unused      (ic_pf_unused),
      .ic_pf_done        (ic_pf_done)
  );

  // ERRORS
  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // MEMORY MODEL
  // Every line has a generation that a code change bumps.
  int unsigned line_gen[logic [LINE_W-1:0]];

  function automatic logic [15:0] mem_hw(input logic [55:0] pa);
    logic [31:0] x;
    int unsigned gen;
    gen = line_gen.exists(pa[55:6]) ? line_gen[pa[55:6]] : 0;
    x   = pa[31:1] * 32'h9E3779B1 ^ {8'd0, pa[55:32]} * 32'h85EBCA77 ^ gen * 32'hC2B2AE3D;
    x   = x ^ (x >> 15);
    x   = x * 32'h2C1B3C6D;
    return x[31:16];
  endfunction

  function automatic logic [255:0] mem_half(input logic [55:0] pa);
    logic [255:0] data;
    for (int h = 0; h < 16; h++) data[h*16+:16] = mem_hw({pa[55:5], 5'd0} + 56'(2 * h));
    return data;
  endfunction

  // PAGES
  int remap[PAGES];  // bumped by a remap, which moves the page to another physical page

  function automatic int page_of(input logic [63:0] va);
    if (va[63:12] >= VPAGE_BASE && va[63:12] < VPAGE_BASE + PAGES)
      return int'(va[63:12] - VPAGE_BASE);
    return -1;
  endfunction

  function automatic page_kind_t kind_of(input int page);
    case (page)
      NC_PAGE: return KIND_NC;
      DENY_PAGE: return KIND_DENY;
      FAULT_PAGE: return KIND_FAULT;
      ACCESS_PAGE: return KIND_ACCESS;
      NOEXEC_PAGE: return KIND_NOEXEC;
      COLD_PAGE: return KIND_COLD;
      default: return page < 0 ? KIND_FAULT : KIND_GOOD;
    endcase
  endfunction

  function automatic logic [43:0] ppn_of(input int page);
    if (page == NC_PAGE) return NC_PPN;
    if (page == DENY_PAGE) return DENY_PPN;
    if (page == NOEXEC_PAGE) return NOEXEC_PPN;
    return 44'h40000 + 44'(page * 16 + remap[page] % 16);
  endfunction

  function automatic logic [55:0] pa_of(input logic [63:0] va);
    return {ppn_of(page_of(va)), va[11:0]};
  endfunction

  function automatic logic [63:0] va_at(input int page, input int line, input int offset);
    return {VPAGE_BASE + 52'(page), 12'(line * 64 + offset)};
  endfunction

  function automatic logic [LINE_W-1:0] line_of(input logic [63:0] va);
    logic [55:0] pa = pa_of(va);
    return pa[55:6];
  endfunction

  // PMA: the not-cacheable page and the non-executable page come first, then every other page
  // is executable and cacheable. PMP: a 4 KiB NAPOT entry without X over the denied page, then
  // a NAPOT entry over the whole address space with RWX.
  initial begin
    csr_pma_base = '0;
    csr_pma_limit = '0;
    csr_pma_attr = '0;
    csr_pma_base[0*44+:44] = NC_PPN;
    csr_pma_limit[0*44+:44] = NC_PPN + 1;
    csr_pma_attr[0*3+:3] = 3'b011;
    csr_pma_base[1*44+:44] = NOEXEC_PPN;
    csr_pma_limit[1*44+:44] = NOEXEC_PPN + 1;
    csr_pma_attr[1*3+:3] = 3'b001;
    csr_pma_base[2*44+:44] = 44'h40000;
    csr_pma_limit[2*44+:44] = 44'h80000;
    csr_pma_attr[2*3+:3] = 3'b111;
    csr_pmpcfg = '0;
    csr_pmpaddr = '0;
    csr_pmpcfg[0*8+:8] = 8'h19;
    csr_pmpaddr[0*54+:54] = 54'({DENY_PPN, 12'd0} >> 2) | 54'h1ff;
    csr_pmpcfg[1*8+:8] = 8'h1f;
    csr_pmpaddr[1*54+:54] = {54{1'b1}};
  end

  // ITLB STAND-IN
  // Demand lookups start one walk at a time. The prefetch port only reads what is present.
  bit present[PAGES];
  int walk_page = -1;
  int walk_timer = 0;

  function automatic void tlb_answer(input logic [63:0] va, output logic hit, output logic [43:0] ppn,
                                     output logic [1:0] fault);
    int page = page_of(va);
    hit = 1'b0;
    ppn = '0;
    fault = `DMI_FAULT_NONE;
    if (page < 0 || page == FAULT_PAGE) fault = `DMI_FAULT_PAGE;
    else if (page == ACCESS_PAGE) fault = `DMI_FAULT_ACCESS;
    else if (present[page]) begin
      hit = 1'b1;
      ppn = ppn_of(page);
    end
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic h;
      logic [43:0] p;
      logic [1:0] f;
      tlb_answer(ic_tlb_vaddr[k*64+:64], h, p, f);
      tlb_hit[k] = ic_tlb_valid[k] && h;
      tlb_ppn[k*44+:44] = p;
      tlb_fault[k*2+:2] = ic_tlb_valid[k] ? f : `DMI_FAULT_NONE;
    end
    tlb_answer(pf_tlb_vaddr, pf_tlb_hit, pf_tlb_ppn, pf_tlb_fault);
    if (!pf_tlb_valid) begin
      pf_tlb_hit   = 1'b0;
      pf_tlb_fault = `DMI_FAULT_NONE;
    end
  end

  always @(posedge clk) begin
    tlb_walk_done <= 1'b0;
    if (rst) begin
      walk_page <= -1;
    end else if (walk_page >= 0) begin
      if (walk_timer <= 1) begin
        present[walk_page] <= 1'b1;
        tlb_walk_done <= 1'b1;
        walk_page <= -1;
      end else begin
        walk_timer <= walk_timer - 1;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        int page;
        page = page_of(ic_tlb_vaddr[k*64+:64]);
        if (ic_tlb_valid[k] && page >= 0 && page != FAULT_PAGE && page != ACCESS_PAGE &&
            !present[page] && walk_page < 0) begin
          walk_page  <= page;
          walk_timer <= 3 + int'($urandom_range(6));
        end
      end
    end
  end

  // AXI L2 MODEL
  typedef struct {
    int id;
    logic [55:0] addr;
    logic [255:0] data[2];
    longint ready_at;
    int sent;
  } burst_t;

  burst_t bursts[$];
  int l2_latency_min = 14;
  int l2_latency_max = 40;
  int arready_pct = 80;
  int presenting = -1;
  int unsigned ar_count[logic [LINE_W-1:0]];
  int ar_total = 0;

  function automatic int ars_of(input logic [LINE_W-1:0] line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      bursts.delete();
      presenting = -1;
      m_axi_rvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        if (m_axi_araddr[55:12] == DENY_PPN || m_axi_araddr[55:12] == NOEXEC_PPN)
          fail($sformatf("AR to a line that PMP or PMA denies, %h", m_axi_araddr));
        // A re-armed stale MSHR asks again for its line on its own ID while the old
        // burst is still owed, so only another ID asking for the line is a duplicate.
        foreach (bursts[i]) begin
          if (bursts[i].addr[55:6] == m_axi_araddr[55:6] && bursts[i].id != int'(m_axi_arid))
            fail($sformatf("second AR for line %h", m_axi_araddr));
        end
        b.id = int'(m_axi_arid);
        b.addr = m_axi_araddr;
        b.data[0] = mem_half(m_axi_araddr);
        b.data[1] = mem_half(m_axi_araddr ^ 56'h20);
        b.ready_at = cycle +
            longint'($urandom_range(l2_latency_max - l2_latency_min) + l2_latency_min);
        b.sent = 0;
        bursts.push_back(b);
        ar_total++;
        ar_count[m_axi_araddr[55:6]] = ars_of(m_axi_araddr[55:6]) + 1;
      end
      m_axi_arready <= ($urandom_range(99) < arready_pct);

      if (m_axi_rvalid && m_axi_rready) begin
        bursts[presenting].sent++;
        if (bursts[presenting].sent == 2) bursts.delete(presenting);
        presenting = -1;
      end
      if (presenting < 0) begin
        int ready[$];
        ready.delete();
        // bursts of one ID return in AR order
        foreach (bursts[i]) begin
          automatic bit first_of_id = 1'b1;
          for (int j = 0; j < i; j++) if (bursts[j].id == bursts[i].id) first_of_id = 1'b0;
          if (first_of_id && bursts[i].ready_at <= cycle) ready.push_back(i);
        end
        if (ready.size() != 0 && $urandom_range(99) < 80)
          presenting = ready[$urandom_range(ready.size()-1)];
      end
      if (presenting >= 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= 4'(bursts[presenting].id);
        m_axi_rdata <= bursts[presenting].data[bursts[presenting].sent];
        m_axi_rresp <= `DMI_AXI_RESP_OKAY;
        m_axi_rlast <= (bursts[presenting].sent == 1);
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  // FTQ MODEL
  // The testbench predicts a planned path of blocks, fetches them in order when fetch is
  // allowed, and moves the prefetch pointer by the rules of the prefetch note.
  typedef struct {
    logic [63:0] start;
    bit taken;
    logic [3:0] offset;
  } block_t;

  block_t entries[FTQ_ENTRIES];
  block_t plan[$];
  logic [PTR_W-1:0] commit_ptr = '0;
  int fetch_limit = 1 << 30;  // blocks fetch may still send
  bit redirect_pending = 1'b0;
  block_t redirect_block;

  function automatic int ptr_diff(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] d = a - b;
    return int'(d);
  endfunction

  // b is strictly younger than a
  function automatic bit younger(input logic [PTR_W-1:0] b, input logic [PTR_W-1:0] a);
    int d = ptr_diff(b, a);
    return d != 0 && d <= FTQ_ENTRIES;
  endfunction

  function automatic int last_hw(input block_t b);
    int last;
    last = b.taken ? int'(b.offset) + 1 : 15;
    return last > 15 ? 15 : last;
  endfunction

  // lines a block touches
  function automatic int block_lines(input block_t b, output logic [63:0] va[2]);
    logic [63:0] last_va;
    last_va = b.start + 64'(2 * last_hw(b));
    va[0] = {b.start[63:6], 6'd0};
    va[1] = {last_va[63:6], 6'd0};
    return va[1] != va[0] ? 2 : 1;
  endfunction

  always_comb begin
    block_t e;
    e = entries[pf_rd_ptr[FTQ_IDX_W-1:0]];
    ftq_pf_start  = e.start;
    ftq_pf_taken  = e.taken;
    ftq_pf_offset = e.offset;
  end

  // POINTER MOVES
  // A redirect occupies one cycle: the target is on F0, and the pointers take their new values
  // at its end, ignoring the engine's advance and stop of that cycle. ftq_pf_flush follows in
  // the next cycle. An override of entry k moves the pointers at the end of its own cycle, and
  // the flushes follow in the next cycle from registers: ftq_partial_flush with k to the L1I, and
  // ftq_pf_flush when the override cut the prefetch pointer. The FTQ ignores an advance or stop
  // in any cycle with ftq_pf_flush high.
  bit pf_pushed = 1'b0;
  bit redirect_cycle = 1'b0;
  bit override_pending = 1'b0;
  bit override_p3 = 1'b0;  // P3 override of predict - 2, else P2 of predict - 1
  block_t override_exit;  // taken exit written into the overriding entry
  block_t override_path[$];  // blocks predicted after the override
  longint written_cycle[FTQ_ENTRIES];
  block_t previous[FTQ_ENTRIES];  // the entry before an override rewrote it
  bit previous_valid[FTQ_ENTRIES];
  logic [PTR_W-1:0] override_entry = '0;  // entry k of the latest override
  int overrides = 0;
  int overrides_cut = 0;
  int overrides_dropped = 0;  // overrides that found no block in P2 or P3

  always @(posedge clk) begin
    logic [PTR_W-1:0] next_pf;
    logic [PTR_W-1:0] next_fetch;
    logic [PTR_W-1:0] next_predict;
    logic [PTR_W-1:0] k;
    bit flush;
    bit push;
    bit accepted;
    bit cut;
    bit override;
    ftq_flush_all <= 1'b0;
    ftq_partial_flush <= 1'b0;
    if (rst) begin
      ftq_pf_ptr <= '0;
      ftq_fetch_ptr <= '0;
      ftq_predict_ptr <= '0;
      commit_ptr <= '0;
      ftq_pf_flush <= 1'b0;
      pf_pushed <= 1'b0;
      ftq_f0_valid <= 1'b0;
      ftq_f0_redirect <= 1'b0;
      redirect_cycle = 1'b0;
      override_pending = 1'b0;
      foreach (previous_valid[i]) previous_valid[i] = 1'b0;
    end else begin
      next_pf = ftq_pf_ptr;
      next_fetch = ftq_fetch_ptr;
      next_predict = ftq_predict_ptr;
      flush = 1'b0;
      push = 1'b0;
      cut = 1'b0;
      override = 1'b0;
      accepted = ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect);

      // P2 or P3 override of a block written one or two cycles ago; a redirect wins
      if (override_pending && !redirect_cycle) begin
        override_pending = 1'b0;
        k = ftq_predict_ptr - (override_p3 ? 2'd2 : 2'd1);
        if (ptr_diff(ftq_predict_ptr, commit_ptr) >= (override_p3 ? 2 : 1)
            && written_cycle[k[FTQ_IDX_W-1:0]] == cycle - (override_p3 ? 2 : 1)
            && (!override_p3 || written_cycle[ftq_predict_ptr[FTQ_IDX_W-1:0] - 1'b1] == cycle - 1)) begin
          override = 1'b1;
          overrides++;
        end else begin
          overrides_dropped++;
        end
      end

      // fetch
      if (accepted) begin
        ftq_f0_valid <= 1'b0;
        ftq_f0_redirect <= 1'b0;
      end
      if (redirect_cycle) begin
        // the target took the entry at fetch, everything younger is dropped
        redirect_cycle = 1'b0;
        entries[ftq_fetch_ptr[FTQ_IDX_W-1:0]] = redirect_block;
        previous_valid[ftq_fetch_ptr[FTQ_IDX_W-1:0]] = 1'b0;
        next_fetch = ftq_fetch_ptr + 1'b1;
        next_predict = next_fetch;
        next_pf = next_fetch;
        flush = 1'b1;
      end else if (redirect_pending) begin
        redirect_pending = 1'b0;
        redirect_cycle = 1'b1;
        ftq_f0_valid <= 1'b1;
        ftq_f0_redirect <= 1'b1;
        ftq_f0_ptr <= ftq_fetch_ptr;
        ftq_f0_start <= redirect_block.start;
        ftq_flush_all <= 1'b1;
      end else if (override && ftq_f0_valid && !accepted && younger(ftq_f0_ptr, k)) begin
        // a request of a dropped block that the L1I did not take is withdrawn
        ftq_f0_valid <= 1'b0;
      end else if ((!ftq_f0_valid || accepted) && ptr_diff(ftq_predict_ptr, ftq_fetch_ptr) > 0 &&
                   fetch_limit > 0 && !(override && younger(ftq_fetch_ptr, k))) begin
        ftq_f0_valid <= 1'b1;
        ftq_f0_redirect <= 1'b0;
        ftq_f0_ptr <= ftq_fetch_ptr;
        ftq_f0_start <= entries[ftq_fetch_ptr[FTQ_IDX_W-1:0]].start;
        next_fetch = ftq_fetch_ptr + 1'b1;
        fetch_limit--;
      end

      // prediction writes the next planned block; the P1 write of an override cycle is lost
      if (!flush && !redirect_cycle && !override && plan.size() != 0 &&
          ptr_diff(ftq_predict_ptr, commit_ptr) < FTQ_ENTRIES - 1) begin
        entries[ftq_predict_ptr[FTQ_IDX_W-1:0]] = plan.pop_front();
        previous_valid[ftq_predict_ptr[FTQ_IDX_W-1:0]] = 1'b0;
        written_cycle[ftq_predict_ptr[FTQ_IDX_W-1:0]] = cycle;
        next_predict = ftq_predict_ptr + 1'b1;
      end

      // commit trails fetch
      if (ptr_diff(ftq_fetch_ptr, commit_ptr) > 8) commit_ptr <= commit_ptr + 1'b1;

      // prefetch pointer, in the priority order of the note
      if (!flush) begin
        if (!ftq_pf_flush) begin
          if (pf_stop_valid && younger(pf_stop_ptr, commit_ptr - 1'b1) &&
              !younger(pf_stop_ptr, ftq_predict_ptr - 1'b1))
            next_pf = pf_stop_ptr;
          else if (pf_advance && !pf_pushed) next_pf = ftq_pf_ptr + 1'b1;
        end
        if (override) begin
          // entry k keeps its start and takes the new exit, younger entries are dropped
          previous[k[FTQ_IDX_W-1:0]] = entries[k[FTQ_IDX_W-1:0]];
          previous_valid[k[FTQ_IDX_W-1:0]] = 1'b1;
          entries[k[FTQ_IDX_W-1:0]].taken = override_exit.taken;
          entries[k[FTQ_IDX_W-1:0]].offset = override_exit.offset;
          plan = override_path;
          override_entry = k;
          next_predict = k + 1'b1;
          if (younger(next_fetch, next_predict)) next_fetch = next_predict;
          if (younger(next_pf, k)) begin
            next_pf = next_fetch;
            cut = 1'b1;
            overrides_cut++;
          end
          ftq_partial_flush <= 1'b1;
          ftq_partial_flush_ptr <= k;
        end
        if (younger(next_fetch, next_pf)) begin
          next_pf = next_fetch;
          push = 1'b1;
        end
      end
      // an advance in the cycle after a push names the block that fetch took
      pf_pushed <= push;
      // a push by fetch moves the pointer without a flush
      ftq_pf_flush <= flush || cut;
      ftq_pf_ptr <= next_pf;
      ftq_fetch_ptr <= next_fetch;
      ftq_predict_ptr <= next_predict;
    end
  end

  // PACKETS
  // Delivery drops a packet of a fence's cycle, which was read before the fence
  int packets = 0;
  always @(posedge clk) begin
    if (!rst && ic_pkt_valid && dl_pkt_ready && !fn_fencei && !fn_sfence_valid) begin
      packets++;
      if (page_of(ic_pkt_start) >= 0 && kind_of(page_of(ic_pkt_start)) == KIND_GOOD &&
          ic_pkt_fault_lo == `DMI_FAULT_NONE) begin
        for (int h = 0; h < 16; h++) begin
          logic [63:0] va;
          va = ic_pkt_start + 64'(2 * h);
          if (va[63:6] == ic_pkt_start[63:6] && ic_pkt_data[h*16+:16] !== mem_hw(pa_of(va)))
            fail($sformatf("block %h halfword %0d is %h, expected %h", ic_pkt_start, h,
                           ic_pkt_data[h*16+:16], mem_hw(pa_of(va))));
        end
      end
    end
  end

  // ENGINE CHECKS
  // A model of the filter: the lines of the last 8 accepted prefetches since the last
  // fence.i, enable low or reset.
  logic [LINE_W-1:0] filter[$];
  int requests = 0;
  int accepts = 0;
  int match_count = 0;
  int stops = 0;
  int bad_line_requests = 0;
  int stop_seen_ptr = -1;
  int stop_kind_seen[page_kind_t];
  logic [PTR_W-1:0] stopped_at;
  bit stopped = 1'b0;
  longint tlb_missed[int];  // page to the cycle of its latest miss on the prefetch port

  // whether a live block (commit to predict) touches the line under the current mapping
  function automatic bit live_line(input logic [LINE_W-1:0] line, input logic [7:0] set,
                                   output page_kind_t kind);
    logic [63:0] va[2];
    int n;
    for (logic [PTR_W-1:0] p = commit_ptr; p != ftq_predict_ptr; p++)
      for (int version = 0; version < 2; version++) begin
        // the engine may have read an entry just before an override rewrote it
        if (version == 1 && !previous_valid[p[FTQ_IDX_W-1:0]]) continue;
        n = block_lines(version == 0 ? entries[p[FTQ_IDX_W-1:0]] : previous[p[FTQ_IDX_W-1:0]], va);
        for (int i = 0; i < n; i++)
          if (line_of(va[i]) == line && va[i][13:6] == set) begin
            kind = kind_of(page_of(va[i]));
            return 1'b1;
          end
      end
    return 1'b0;
  endfunction

  // The outputs come from registers, so they are low from the second reset cycle.
  bit rst_before = 1'b0;
  always @(posedge clk) rst_before <= rst;

  always @(posedge clk) begin
    if (rst) begin
      if (rst_before &&
          (pf_valid || pf_tlb_valid || pf_probe_en || m_hint_valid || pf_stop_valid || pf_advance))
        fail("an engine output is active after the first reset cycle");
      filter.delete();
      stopped = 1'b0;
    end else begin
      if (pf_valid) begin
        page_kind_t kind;
        requests++;
        if (cycle < reset_end + 3)
          fail($sformatf("prefetch request %0d cycles after reset", cycle - reset_end));
        if (!pf_enable) fail("prefetch request with the engine disabled");
        // a candidate of a dropped block may still be presented in the cycle of the flush
        if (!live_line(pf_line, pf_set, kind) && !ftq_pf_flush) begin
          fail($sformatf("prefetch request for line %h set %0d, which no live block touches",
                         {pf_line, 6'd0}, pf_set));
        end else if (kind != KIND_GOOD) begin
          bad_line_requests++;
          fail($sformatf("prefetch request for line %h on a page of kind %s", {pf_line, 6'd0},
                         kind.name()));
        end
        foreach (filter[i])
          if (filter[i] == pf_line)
            fail($sformatf("prefetch request for line %h, which the filter holds", {pf_line, 6'd0}));
        if (pf_accept && u_ic.u_refill.u_miss.lk_fire && u_ic.u_refill.u_miss.lk_alloc != 2'b00)
          fail("prefetch accepted in a cycle with a demand allocation");
        if (pf_accept && pf_match) fail("pf_accept and pf_match together");
        if (pf_accept) begin
          accepts++;
          filter.push_back(pf_line);
          if (filter.size() > FILTER_ENTRIES) void'(filter.pop_front());
        end
        if (pf_match) match_count++;
      end
      if (pf_tlb_valid && !pf_enable) fail("ITLB prefetch lookup with the engine disabled");
      if (pf_tlb_valid && !pf_tlb_hit) tlb_missed[page_of(pf_tlb_vaddr)] = cycle;
      if (pf_stop_valid) begin
        block_t b;
        logic [63:0] va[2];
        int n;
        page_kind_t worst;
        stops++;
        stop_seen_ptr = int'(pf_stop_ptr);
        stopped = 1'b1;
        stopped_at = pf_stop_ptr;
        b = entries[pf_stop_ptr[FTQ_IDX_W-1:0]];
        n = block_lines(b, va);
        worst = KIND_GOOD;
        for (int i = 0; i < n; i++) begin
          page_kind_t k;
          k = kind_of(page_of(va[i]));
          if (k == KIND_COLD && present[COLD_PAGE]) k = KIND_GOOD;
          if (page_of(va[i]) >= 0 && ppn_of(page_of(va[i])) == stop_barred_ppn) k = KIND_NC;
          if (k == KIND_GOOD && tlb_missed.exists(page_of(va[i])) &&
              tlb_missed[page_of(va[i])] + 8 >= cycle)
            k = KIND_COLD;
          if (k != KIND_GOOD) worst = k;
        end
        // the FTQ ignores a stop in a flush cycle, and it may name a dropped block
        if (worst == KIND_GOOD && younger(pf_stop_ptr, commit_ptr - 1'b1) && !ftq_pf_flush &&
            !previous_valid[pf_stop_ptr[FTQ_IDX_W-1:0]])
          fail($sformatf("engine stopped at block %0d (%h), whose pages are all allowed",
                         pf_stop_ptr, b.start));
        stop_kind_seen[worst] = 1'b1;
      end
      if (fn_fencei || !pf_enable) filter.delete();
      if (ftq_pf_flush || fn_sfence_valid || fn_fencei || !pf_enable) stopped = 1'b0;
      if (stopped && !pf_stop_valid && ftq_pf_ptr != stopped_at) stopped = 1'b0;
    end
  end

  // CLEARING EVENTS
  // fence.i, sfence.vma, satp and privilege changes empty the hint queue at the end of their
  // cycle. A PMP or PMA change is seen one cycle later, and that cycle presents nothing.
  logic [1:0] priv_before = `DMI_PRIV_S;
  logic [127:0] pmpcfg_before;
  logic [863:0] pmpaddr_before;
  logic [351:0] pma_base_before;
  logic [351:0] pma_limit_before;
  logic [23:0] pma_attr_before;
  longint clear_cycle = -10;
  longint fence_cycle = -10;
  longint prot_seen_cycle = -10;

  always @(posedge clk) begin
    bit prot_change;
    prot_change = csr_pmpcfg != pmpcfg_before || csr_pmpaddr != pmpaddr_before ||
        csr_pma_base != pma_base_before || csr_pma_limit != pma_limit_before ||
        csr_pma_attr != pma_attr_before;
    priv_before <= priv;
    pmpcfg_before <= csr_pmpcfg;
    pmpaddr_before <= csr_pmpaddr;
    pma_base_before <= csr_pma_base;
    pma_limit_before <= csr_pma_limit;
    pma_attr_before <= csr_pma_attr;
    if (!rst) begin
      if (fn_fencei || fn_sfence_valid || fn_satp_change || priv != priv_before) begin
        clear_cycle = cycle;
        fence_cycle = cycle;
      end
      if (prot_change && cycle > 1) begin
        clear_cycle = cycle;
        prot_seen_cycle = cycle + 1;
      end
      if (prot_seen_cycle == cycle) begin
        if (pf_valid) fail("prefetch request in the cycle that sees a PMP or PMA change");
        if (m_hint_valid) fail("hint presented in the cycle that sees a PMP or PMA change");
      end
      if (m_hint_valid && (fence_cycle == cycle - 1 || fence_cycle == cycle - 2))
        fail($sformatf("hint %h presented %0d cycles after a fence or context change", m_hint_addr,
                       cycle - fence_cycle));
      if (cycle >= prot_seen_cycle) begin
        if (pf_valid && pf_line[LINE_W-1:6] == barred_ppn)
          fail($sformatf("prefetch request for line %h after its page became uncacheable", {pf_line, 6'd0}));
        if (m_hint_valid && m_hint_addr[55:12] == barred_ppn)
          fail($sformatf("hint %h after its page became uncacheable", m_hint_addr));
      end
    end
  end

  // HINT PORT
  logic [55:0] hints[$];  // accepted hints in order
  bit hint_held = 1'b0;
  logic [55:0] hint_held_addr;
  int hint_wait = 0;
  int hint_wait_max = 0;

  function automatic bit good_ppn(input logic [43:0] ppn);
    for (int page = 0; page < PAGES; page++)
      if (kind_of(page) == KIND_GOOD && ppn == ppn_of(page)) return 1'b1;
    return ppn == ppn_of(COLD_PAGE) && present[COLD_PAGE];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      hint_held <= 1'b0;
      hint_wait <= 0;
    end else begin
      if (hint_held && !(m_hint_valid && m_hint_addr == hint_held_addr) &&
          !(m_hint_valid == 1'b0 && clear_cycle == cycle - 1))
        fail($sformatf("hint %h withdrawn or changed before m_hint_ready", hint_held_addr));
      if (m_hint_valid) begin
        if (VARIANT == 0) fail("hint presented in variant F");
        if (m_hint_addr[5:0] != 6'd0) fail($sformatf("hint %h is not line aligned", m_hint_addr));
        if (!good_ppn(m_hint_addr[55:12]))
          fail($sformatf("hint %h on a page that is not executable, cacheable and present", m_hint_addr));
        if (hint_ready) hints.push_back(m_hint_addr);
      end
      hint_held <= m_hint_valid && !hint_ready;
      hint_held_addr <= m_hint_addr;
      hint_wait <= (m_hint_valid && !hint_ready) ? hint_wait + 1 : 0;
      if (hint_wait > hint_wait_max) hint_wait_max <= hint_wait;
    end
  end

  // TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && !rst) begin
      if (pf_tlb_valid)
        $display("%0d T %h hit %0d fault %0d", cycle, pf_tlb_vaddr, pf_tlb_hit, pf_tlb_fault);
      if (pf_valid)
        $display("%0d Q1 line %h set %0d accept %0d match %0d", cycle, {pf_line, 6'd0}, pf_set,
                 pf_accept, pf_match);
      if (pf_stop_valid) $display("%0d STOP at %0d", cycle, pf_stop_ptr);
      if (ftq_pf_flush) $display("%0d PF FLUSH", cycle);
      if (m_hint_valid || !(pf_enable && hint_enable))
        $display("%0d HINT valid %0d ready %0d addr %h bit 0 %0d bit 1 %0d", cycle, m_hint_valid,
                 hint_ready, m_hint_addr, pf_enable, hint_enable);
      if (m_axi_arvalid && m_axi_arready) $display("%0d AR id %0d %h", cycle, m_axi_arid, m_axi_araddr);
      if (ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect))
        $display("%0d F0 ptr %0d start %h redirect %0d", cycle, ftq_f0_ptr, ftq_f0_start,
                 ftq_f0_redirect);
    end
  end

  // ARs so far for the lines of a list of blocks
  function automatic int ars_for(input logic [63:0] starts[$]);
    int count = 0;
    foreach (starts[i]) count += ars_of(line_of(starts[i]));
    return count;
  endfunction

  // HELPERS
  task automatic step(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet(input string phase, input int limit = 20000);
    int waited = 0;
    while (waited < limit && (bursts.size() != 0 || u_ic.u_refill.u_miss.mshr_live != 0 ||
                              ftq_f0_valid || redirect_pending || redirect_cycle || override_pending ||
                              ((plan.size() != 0 || ptr_diff(ftq_predict_ptr, ftq_fetch_ptr) > 0) &&
                               fetch_limit > 0))) begin
      step(1);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: no progress, %0d bursts left", phase, bursts.size()));
    step(4);
  endtask

  function automatic block_t seq_block(input logic [63:0] start);
    block_t b;
    b.start = start;
    b.taken = 1'b0;
    b.offset = 4'd15;
    return b;
  endfunction

  // Redirect to start and plan n sequential blocks, the first included.
  task automatic redirect_path(input logic [63:0] start, input int n);
    @(negedge clk);
    plan.delete();
    redirect_block = seq_block(start);
    for (int i = 1; i < n; i++) plan.push_back(seq_block({start[63:5], 5'd0} + 64'(32 * i)));
    redirect_pending = 1'b1;
  endtask

  task automatic add_blocks(input logic [63:0] start, input int n);
    for (int i = 0; i < n; i++) plan.push_back(seq_block(start + 64'(32 * i)));
  endtask

  // DIRECTED TESTS

  // A page that breaks a rule stops the engine at its first block until fetch passes it.
  task automatic test_page_rule(input int page);
    logic [63:0] early_va = va_at(2 + page - NC_PAGE, 8, 0);
    logic [63:0] bad = va_at(page, 40, 0);
    logic [63:0] late_va = va_at(8 + page - NC_PAGE, 20, 0);
    logic [63:0] late_lines[$];
    int ars_after;
    int ars_early;
    int ars_start;
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    present[page] = (page != COLD_PAGE);
    // fetch takes only the target, so the engine runs ahead alone
    fetch_limit = 0;
    redirect_path(early_va, 6);
    add_blocks(bad, 2);
    add_blocks(late_va, 6);
    for (int i = 2; i < 6; i++) late_lines.push_back(late_va + 64'(32 * i));
    ars_start = ars_for(late_lines);
    step(300);
    if (stop_seen_ptr < 0 || !stopped)
      fail($sformatf("page %0d: the engine did not stop at the block on the page", page));
    else if (entries[stopped_at[FTQ_IDX_W-1:0]].start[63:12] != bad[63:12])
      fail($sformatf("page %0d: the engine stopped at %h", page,
                     entries[stopped_at[FTQ_IDX_W-1:0]].start));
    ars_after = ars_for(late_lines) - ars_start;
    if (ars_after != 0) fail($sformatf("page %0d: %0d lines past the stop were requested", page, ars_after));
    ars_early = 0;
    for (int i = 1; i < 6; i++) if (ars_of(line_of(early_va + 64'(32 * i))) != 0) ars_early++;
    if (ars_early == 0) fail($sformatf("page %0d: nothing before the stop was prefetched", page));
    // fetch passes the stopped blocks, then the engine goes on past them
    fetch_limit = 8;
    step(300);
    if (ars_for(late_lines) == ars_start)
      fail($sformatf("page %0d: the engine did not resume once fetch passed the stop", page));
    fetch_limit = 1 << 30;
    wait_quiet($sformatf("page %0d", page));
    stop_seen_ptr = -1;
  endtask

  // Lines in flight for demand, lines already cached and lines in the filter are not requested.
  task automatic test_merges();
    logic [63:0] code = va_at(3, 30, 0);
    logic [LINE_W-1:0] first_line;
    int evict_pages[4] = '{2, 10, 14, 22};  // line 10 of these pages shares a set with page 6
    int match_mark;
    int request_mark;
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    // cached lines are skipped: warm four lines, then walk over them and four more
    fetch_limit = 1 << 30;
    redirect_path(code, 8);
    wait_quiet("merges warm");
    request_mark = requests;
    fetch_limit = 0;
    redirect_path(code, 16);
    step(300);
    for (int i = 1; i < 8; i++)
      if (ars_of(line_of(code + 64'(32 * i))) > 1)
        fail($sformatf("a cached line %h was requested again", code + 64'(32 * i)));
    fetch_limit = 1 << 30;
    wait_quiet("merges cached");
    // a demand miss in flight takes the line, the engine's request match_count it
    l2_latency_min = 60;
    l2_latency_max = 80;
    match_mark = match_count;
    fetch_limit = 1 << 30;
    redirect_path(va_at(5, 0, 0), 2);
    step(3);
    fetch_limit = 0;
    step(40);
    if (match_count == match_mark) fail("no prefetch request matched the demand miss in flight");
    fetch_limit = 1 << 30;
    wait_quiet("merges in flight");
    for (int i = 0; i < 4; i++)
      if (ars_of(line_of(va_at(5, 0, 0) + 64'(32 * i))) > 1)
        fail("a line in flight got a second AR");
    l2_latency_min = 14;
    l2_latency_max = 40;
    // a prefetched line that was evicted again is in the filter and is not requested
    first_line = line_of(va_at(6, 10, 0));
    fetch_limit = 0;
    redirect_path(va_at(6, 9, 0), 4);
    step(200);
    if (ars_of(first_line) == 0) fail("filter: the line was not prefetched");
    fetch_limit = 1 << 30;
    wait_quiet("filter fill");
    // four other lines of the set evict it
    foreach (evict_pages[i]) begin
      redirect_path(va_at(evict_pages[i], 10, 0), 1);
      wait_quiet("filter evict");
    end
    request_mark = ars_of(first_line);
    fetch_limit = 0;
    redirect_path(va_at(6, 9, 32), 3);
    step(200);
    if (ars_of(first_line) != request_mark) fail("a line in the filter was requested again");
    fetch_limit = 1 << 30;
    wait_quiet("filter");
  endtask

  // Demand misses keep their ARs within two cycles while prefetches fill the cap.
  int pending_alloc[MSHR_COUNT];
  int demand_ars = 0;
  int demand_late = 0;
  int cap_cycles = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (pending_alloc[i]) pending_alloc[i] = -1;
    end else begin
      int live_pf;
      live_pf = 0;
      // Abandoned demand misses join the prefetch class past the cap, so the
      // cap holds for the engine's own MSHRs that no demand has merged into
      for (int i = 0; i < MSHR_COUNT; i++)
        if (u_ic.u_refill.u_miss.mshr_live[i] && u_ic.u_refill.u_miss.mshr_prefetch[i] &&
            u_ic.u_refill.u_miss.untouched_reg[i])
          live_pf++;
      if (live_pf > PF_MSHR_CAP) fail($sformatf("%0d live prefetch MSHRs", live_pf));
      if (live_pf == PF_MSHR_CAP) cap_cycles++;
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (pending_alloc[i] >= 0) begin
          if (m_axi_arvalid && int'(m_axi_arid) == i) begin
            demand_ars++;
            if (int'(cycle) - pending_alloc[i] > 2) begin
              demand_late++;
              fail($sformatf("demand AR on ID %0d came %0d cycles after detection", i,
                             int'(cycle) - pending_alloc[i]));
            end
            pending_alloc[i] = -1;
          end else if (u_ic.u_refill.u_miss.mshr_prefetch[i]) begin
            pending_alloc[i] = -1;
          end else if (m_axi_arvalid && !m_axi_arready) begin
            pending_alloc[i]++;  // behind an AR that waits for ARREADY
          end
        end
      end
      // a denied line frees its MSHR without an AR
      if (u_ic.u_refill.u_miss.lk_fire)
        for (int k = 0; k < 2; k++) begin
          logic [LINE_W-1:0] line;
          line = u_ic.u_refill.u_miss.lk_line[k*LINE_W+:LINE_W];
          if (u_ic.u_refill.u_miss.lk_alloc[k] && line[LINE_W-1:6] != DENY_PPN && line[LINE_W-1:6] != NOEXEC_PPN)
            pending_alloc[u_ic.u_refill.u_miss.lk_idx[k*IDX_W+:IDX_W]] = int'(cycle);
        end
    end
  end

  task automatic test_cap();
    l2_latency_min = 60;
    l2_latency_max = 100;
    arready_pct = 100;
    lead_init = 6'd32;
    lead_max = 6'd32;
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    for (int round = 0; round < 6; round++) begin
      fetch_limit = 2;
      redirect_path(va_at(round % 12, 0, 0), 60);
      step(150);
      fetch_limit = 1 << 30;
      step(100);
    end
    wait_quiet("cap");
    if (cap_cycles == 0) fail("the prefetch MSHRs never reached the cap");
    lead_init = 6'd16;
    l2_latency_min = 14;
    l2_latency_max = 40;
    arready_pct = 80;
  endtask

  // Redirects while the engine walks: nothing of the old path is requested afterwards.
  task automatic test_redirect_mid_walk();
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    for (int r = 0; r < 20; r++) begin
      fetch_limit = r % 3;
      redirect_path(va_at(r % 14, (r * 7) % 60, 2 * (r % 16)), 40);
      step(3 + r % 9);
    end
    fetch_limit = 1 << 30;
    wait_quiet("redirect mid-walk");
  endtask

  // P2 and P3 overrides while the engine walks behind prediction, some cutting the prefetch
  // pointer and some beyond the lead. Fetch holds after the target, holds after two blocks, or
  // keeps pace with prediction and holds after the overriding entry, so that the first block of
  // the new path is at the fetch pointer. The engine must then look up every line of the new
  // path's blocks within the lead, and no line of a dropped block is requested.
  bit t_track = 1'b0;
  bit t_seen[logic [57:0]];  // virtual lines looked up on the prefetch port

  always @(posedge clk) if (t_track && pf_tlb_valid) t_seen[pf_tlb_vaddr[63:6]] = 1'b1;

  task automatic override_now(input bit p3, input int offset, input block_t path[$],
                              input bit then_redirect, input int fetch_after);
    @(negedge clk);
    if (fetch_after >= 0) fetch_limit = fetch_after;
    override_p3 = p3;
    override_exit = taken_block(64'd0, offset);
    override_path = path;
    override_pending = 1'b1;
    t_seen.delete();
    if (then_redirect) begin
      plan.delete();
      redirect_block = path[0];
      for (int i = 1; i < path.size(); i++) plan.push_back(path[i]);
      redirect_pending = 1'b1;
    end
  endtask

  task automatic test_override();
    block_t path[$];
    logic [63:0] va[2];
    int applied;
    int missing;
    int checked = 0;
    int n;
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    t_track = 1'b1;
    for (int r = 0; r < 48; r++) begin
      bit p3 = r % 4 >= 2;
      int mode = r % 3;
      fetch_limit = mode == 0 ? 0 : mode == 1 ? 2 : 1 << 30;
      redirect_path(va_at(r % 8, (r * 7) % 40, 2 * (r % 16)), 40);
      step(r % 2 == 0 ? 3 + r % 7 : 24 + r % 5);
      // the first block of the new path has a line of its own
      straight_path(va_at(8 + r % 8, (r * 11) % 48, 32), 20, path);
      applied = overrides;
      override_now(p3, 2 + r % 12, path, r % 8 == 5, mode == 2 ? (p3 ? 0 : 1) : -1);
      step(150);
      if (overrides == applied) continue;
      if (r % 8 == 5) continue;
      missing = 0;
      for (int i = 0; i < 8; i++) begin
        if (ptr_diff(override_entry + 7'(1 + i), ftq_fetch_ptr) >= int'(pf_lead)) break;
        n = block_lines(path[i], va);
        for (int j = 0; j < n; j++) begin
          checked++;
          if (!t_seen.exists(va[j][63:6])) missing++;
        end
      end
      if (missing != 0)
        fail($sformatf("override %0d: %0d lines of the new path within the lead were never looked up",
                       r, missing));
    end
    t_track = 1'b0;
    fetch_limit = 1 << 30;
    wait_quiet("overrides");
    $display("overrides %0d (cut the prefetch pointer %0d, not applied %0d), new path lines checked %0d",
             overrides, overrides_cut, overrides_dropped, checked);
    if (overrides_cut == 0 || overrides_cut == overrides)
      fail("the overrides did not both cut and keep the prefetch pointer");
    if (checked == 0) fail("no line of a path after an override was checked");
  endtask

  // fence.i with prefetches in flight: the fenced lines come back new.
  task automatic test_fence_i();
    logic [63:0] code = va_at(8, 20, 0);
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    l2_latency_min = 40;
    l2_latency_max = 60;
    fetch_limit = 0;
    redirect_path(code, 16);
    step(30);
    @(negedge clk);
    if ((u_ic.u_refill.u_miss.mshr_live & u_ic.u_refill.u_miss.mshr_prefetch) == 0) fail("fence.i: no prefetch in flight");
    fn_fencei = 1'b1;
    for (int i = 0; i < 16; i++) begin
      logic [LINE_W-1:0] line = line_of(code + 64'(32 * i));
      line_gen[line] = (line_gen.exists(line) ? line_gen[line] : 0) + 1;
    end
    @(negedge clk);
    fn_fencei = 1'b0;
    l2_latency_min = 14;
    l2_latency_max = 40;
    fetch_limit = 1 << 30;
    redirect_path(code, 16);
    wait_quiet("fence.i");
  endtask

  // sfence.vma with prefetches in flight: page 9 moves, and no request uses the old page.
  task automatic test_sfence();
    logic [63:0] code = va_at(9, 0, 0);
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    l2_latency_min = 40;
    l2_latency_max = 60;
    fetch_limit = 0;
    redirect_path(code, 40);
    step(20);
    @(negedge clk);
    if ((u_ic.u_refill.u_miss.mshr_live & u_ic.u_refill.u_miss.mshr_prefetch) == 0) fail("sfence.vma: no prefetch in flight");
    fn_sfence_valid = 1'b1;
    @(negedge clk);
    fn_sfence_valid = 1'b0;
    remap[9]++;
    for (int i = 0; i < PAGES; i++) present[i] = 1'b0;
    fetch_limit = 1 << 30;
    redirect_path(code, 40);
    wait_quiet("sfence.vma");
    l2_latency_min = 14;
    l2_latency_max = 40;
  endtask

  // The lead moves at the end of each epoch of 256 completions.
  task automatic lead_epoch(input int late, input int unused, inout int expected);
    lead_events_forced = 1'b1;
    for (int i = 0; i < late; i++) begin
      @(negedge clk) forced_late = 1'b1;
      @(negedge clk) forced_late = 1'b0;
    end
    for (int i = 0; i < unused; i++) begin
      @(negedge clk) forced_unused = 1'b1;
      @(negedge clk) forced_unused = 1'b0;
    end
    for (int i = 0; i < 256; i++) begin
      @(negedge clk) forced_done = 1'b1;
      @(negedge clk) forced_done = 1'b0;
    end
    late = late > 511 ? 511 : late;
    unused = unused > 511 ? 511 : unused;
    if (late > 32 && !(unused > 64)) expected += 2;
    else if (unused > 64 && !(late > 32)) expected -= 2;
    if (expected > int'(lead_max)) expected = int'(lead_max);
    if (expected < int'(lead_min)) expected = int'(lead_min);
    step(4);
    if (int'(pf_lead) != expected)
      fail($sformatf("lead %0d after an epoch with %0d late and %0d unused, expected %0d", pf_lead,
                     late, unused, expected));
  endtask

  // Events of part of an epoch, without its end
  task automatic lead_events(input int late, input int unused, input int done);
    lead_events_forced = 1'b1;
    for (int i = 0; i < late; i++) begin
      @(negedge clk) forced_late = 1'b1;
      @(negedge clk) forced_late = 1'b0;
    end
    for (int i = 0; i < unused; i++) begin
      @(negedge clk) forced_unused = 1'b1;
      @(negedge clk) forced_unused = 1'b0;
    end
    for (int i = 0; i < done; i++) begin
      @(negedge clk) forced_done = 1'b1;
      @(negedge clk) forced_done = 1'b0;
    end
  endtask

  task automatic check_lead(input int expected, input string what);
    step(4);
    if (int'(pf_lead) != expected) fail($sformatf("lead %0d %s, expected %0d", pf_lead, what, expected));
  endtask

  // A reload starts the epoch again, so counts and completions from before it are gone.
  task automatic test_lead_reload();
    int expected;
    lead_init = 6'd10;
    lead_min = 6'd6;
    lead_max = 6'd14;
    check_lead(10, "after a LEAD change");

    // saturated late count, then a field change
    lead_events(600, 0, 100);
    @(negedge clk) lead_min = 6'd4;
    check_lead(10, "after a LEAD change with late counts pending");
    expected = 10;
    lead_epoch(0, 0, expected);
    lead_epoch(10, 0, expected);

    // saturated late count, then the engine disabled
    lead_events(600, 0, 100);
    @(negedge clk) pf_enable = 1'b0;
    step(3);
    @(negedge clk) pf_enable = 1'b1;
    check_lead(10, "after the engine was disabled with late counts pending");
    expected = 10;
    lead_epoch(0, 0, expected);

    // late events from before the reload do not add to those after it
    lead_events(30, 0, 0);
    @(negedge clk) lead_min = 6'd6;
    expected = 10;
    lead_epoch(20, 0, expected);

    // saturated unused count, then a field change
    lead_events(0, 600, 100);
    @(negedge clk) lead_min = 6'd4;
    check_lead(10, "after a LEAD change with unused counts pending");
    expected = 10;
    lead_epoch(0, 0, expected);

    // completions from before the reload do not shorten the epoch
    lead_events(40, 0, 200);
    @(negedge clk) lead_min = 6'd6;
    lead_events(40, 0, 255);
    check_lead(10, "one completion before the end of an epoch that began at a reload");
    lead_events(0, 0, 1);
    check_lead(12, "at the end of an epoch that began at a reload");

    // disabled in mid-epoch with both counts saturated
    lead_events(600, 600, 200);
    @(negedge clk) pf_enable = 1'b0;
    step(3);
    @(negedge clk) pf_enable = 1'b1;
    expected = 10;
    lead_epoch(0, 0, expected);
    lead_epoch(0, 70, expected);

    lead_events_forced = 1'b0;
    lead_init = 6'd16;
    lead_min = 6'd4;
    lead_max = 6'd32;
    step(3);
  endtask

  task automatic test_lead();
    int expected;
    fetch_limit = 1 << 30;
    wait_quiet("lead start");
    lead_init = 6'd10;
    lead_min = 6'd6;
    lead_max = 6'd14;
    step(3);
    expected = 10;
    if (int'(pf_lead) != expected) fail($sformatf("lead %0d after a LEAD change, expected 10", pf_lead));
    lead_epoch(33, 0, expected);  // up
    lead_epoch(32, 0, expected);  // stays, late must be above 32
    lead_epoch(40, 2, expected);  // up
    lead_epoch(40, 0, expected);  // up to the maximum
    lead_epoch(40, 0, expected);  // held at the maximum
    lead_epoch(0, 65, expected);  // down
    lead_epoch(0, 64, expected);  // stays
    lead_epoch(40, 70, expected);  // both, stays
    lead_epoch(0, 100, expected);  // down
    lead_epoch(0, 100, expected);  // down
    lead_epoch(0, 100, expected);  // down to the minimum
    lead_epoch(0, 600, expected);  // saturated count, held at the minimum
    // disabling reloads the initial lead
    @(negedge clk) pf_enable = 1'b0;
    step(3);
    @(negedge clk) pf_enable = 1'b1;
    step(3);
    expected = 10;
    if (int'(pf_lead) != expected) fail($sformatf("lead %0d after the engine was disabled, expected 10", pf_lead));
    lead_epoch(50, 0, expected);
    // a field change reloads it too
    @(negedge clk) lead_max = 6'd20;
    step(3);
    expected = 10;
    if (int'(pf_lead) != expected) fail($sformatf("lead %0d after a LEAD change, expected 10", pf_lead));
    lead_events_forced = 1'b0;
    lead_init = 6'd16;
    lead_min = 6'd4;
    lead_max = 6'd32;
  endtask

  // The engine disabled requests nothing.
  task automatic test_disabled();
    int before_count;
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    before_count = ar_total;
    @(negedge clk) pf_enable = 1'b0;
    fetch_limit = 0;
    redirect_path(va_at(12, 0, 0), 30);
    step(200);
    if (ar_total > before_count + 1) fail($sformatf("%0d ARs with the engine disabled and fetch held", ar_total - before_count));
    @(negedge clk) pf_enable = 1'b1;
    fetch_limit = 1 << 30;
    wait_quiet("disabled");
  endtask

  // Reset in mid-traffic, and a walkable block in the first cycle after reset.
  task automatic test_reset();
    logic [63:0] code = va_at(13, 4, 0);
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    fetch_limit = 1 << 30;
    redirect_path(va_at(14, 0, 0), 40);
    do step(1); while (!(bursts.size() > 2 && m_axi_rvalid));
    rst <= 1'b1;
    step(3);
    @(negedge clk);
    plan.delete();
    redirect_pending = 1'b0;
    // In the first cycle after reset the FTQ holds four blocks and fetch offers the first.
    for (int i = 0; i < 4; i++) entries[i] = seq_block(code + 64'(64 * i));
    rst = 1'b0;
    ftq_predict_ptr = 7'd4;
    ftq_fetch_ptr = 7'd1;
    ftq_pf_ptr = 7'd1;
    ftq_f0_valid = 1'b1;
    ftq_f0_redirect = 1'b0;
    ftq_f0_ptr = '0;
    ftq_f0_start = code;
    fetch_limit = 0;
    @(posedge clk);
    if (!ic_f0_ready) fail("fetch not ready in the first cycle after reset");
    step(200);
    for (int i = 1; i < 4; i++)
      if (ars_of(line_of(code + 64'(64 * i))) == 0)
        fail($sformatf("block %0d written before the first cycle after reset was not prefetched", i));
    fetch_limit = 1 << 30;
    wait_quiet("after reset");
  endtask

  // HINT TESTS
  // The lead is held at 4, so with fetch held after the target the engine prefetches blocks 1
  // to 4 of a path and hints the lines of blocks 5 onwards.
  localparam int HINT_LEAD = 4;
  bit hint_random = 1'b0;
  int hint_ready_pct = 50;

  always @(posedge clk) if (hint_random) hint_ready <= ($urandom_range(99) < hint_ready_pct);

  function automatic block_t taken_block(input logic [63:0] start, input int offset);
    block_t b;
    b.start = start;
    b.taken = 1'b1;
    b.offset = 4'(offset);
    return b;
  endfunction

  function automatic bit hintable(input logic [63:0] va);
    int page = page_of(va);
    if (page < 0 || !present[page]) return 1'b0;
    return kind_of(page) == KIND_GOOD || kind_of(page) == KIND_COLD;
  endfunction

  // Hint lines of the blocks of a path from first on, with a line equal to the one before merged
  function automatic void path_hints(input block_t path[$], input int first,
                                     ref logic [55:0] lines[$]);
    logic [63:0] va[2];
    int n;
    lines.delete();
    for (int i = first; i < path.size(); i++) begin
      n = block_lines(path[i], va);
      for (int k = 0; k < n; k++) begin
        if (!hintable(va[k])) continue;
        if (lines.size() != 0 && lines[$] == pa_of(va[k])) continue;
        lines.push_back(pa_of(va[k]));
      end
    end
  endfunction

  // page p: five blocks within the lead, lines crossing and merging, every kind of bad page,
  // and a line hinted again after other lines
  function automatic void mixed_path(input int p, input int q, ref block_t path[$]);
    path.delete();
    for (int i = 0; i < 4; i++) path.push_back(seq_block(va_at(p, 0, 32 * i)));
    path.push_back(taken_block(va_at(p, 2, 0), 6));
    path.push_back(seq_block(va_at(q, 10, 48)));
    path.push_back(seq_block(va_at(q, 11, 16)));
    path.push_back(seq_block(va_at(q, 11, 48)));
    path.push_back(seq_block(va_at(q, 12, 16)));
    path.push_back(taken_block(va_at(q, 12, 48), 2));
    path.push_back(seq_block(va_at(NC_PAGE, 5, 0)));
    path.push_back(seq_block(va_at(NC_PAGE, 5, 32)));
    path.push_back(seq_block(va_at(DENY_PAGE, 7, 0)));
    path.push_back(seq_block(va_at(FAULT_PAGE, 7, 0)));
    path.push_back(seq_block(va_at(ACCESS_PAGE, 7, 0)));
    path.push_back(seq_block(va_at(NOEXEC_PAGE, 7, 0)));
    path.push_back(seq_block(va_at(COLD_PAGE, 7, 0)));
    for (int i = 0; i < 8; i++) path.push_back(seq_block(va_at(p, 40, 0) + 64'(32 * i)));
    path.push_back(seq_block(va_at(q, 12, 0)));
  endfunction

  function automatic void straight_path(input logic [63:0] start, input int n, ref block_t path[$]);
    path.delete();
    for (int i = 0; i < n; i++) path.push_back(seq_block(start + 64'(32 * i)));
  endfunction

  task automatic redirect_blocks(input block_t path[$]);
    @(negedge clk);
    plan.delete();
    redirect_block = path[0];
    for (int i = 1; i < path.size(); i++) plan.push_back(path[i]);
    redirect_pending = 1'b1;
  endtask

  function automatic string hint_list(input logic [55:0] lines[$], input int from = 0);
    string text = "";
    for (int i = from; i < lines.size(); i++) text = {text, $sformatf(" %h", lines[i])};
    return text;
  endfunction

  task automatic compare_hints(input string phase, input int mark, input logic [55:0] expected[$]);
    bit same = (hints.size() - mark == expected.size());
    for (int i = 0; same && i < expected.size(); i++) same = (hints[mark+i] == expected[i]);
    if (!same)
      fail($sformatf("%s: hints%s, expected%s", phase, hint_list(hints, mark), hint_list(expected)));
  endtask

  // whether seen[from:] is an ordered subsequence of expected
  function automatic bit subsequence(input logic [55:0] seen[$], input int from,
                                     input logic [55:0] expected[$]);
    int j = 0;
    for (int i = from; i < seen.size(); i++) begin
      while (j < expected.size() && expected[j] != seen[i]) j++;
      if (j == expected.size()) return 1'b0;
      j++;
    end
    return 1'b1;
  endfunction

  task automatic hint_setup();
    for (int i = 0; i < PAGES; i++) present[i] = (i != COLD_PAGE);
    lead_init = 6'(HINT_LEAD);
    lead_min = 6'(HINT_LEAD);
    lead_max = 6'(HINT_LEAD);
    hint_enable = 1'b1;
    hint_random = 1'b0;
    hint_ready = 1'b1;
    step(3);
    if (int'(pf_lead) != HINT_LEAD) fail($sformatf("lead %0d, expected %0d", pf_lead, HINT_LEAD));
  endtask

  // Lines beyond the lead are hinted in path order, and only they.
  task automatic test_hint_order();
    block_t path[$];
    logic [55:0] expected[$];
    int mark;
    int stop_mark;
    hint_setup();
    mixed_path(3, 4, path);
    path_hints(path, HINT_LEAD + 1, expected);
    mark = hints.size();
    stop_mark = stops;
    fetch_limit = 0;
    redirect_blocks(path);
    step(300);
    compare_hints("hint order", mark, expected);
    if (stops != stop_mark) fail("a hint candidate on a bad page stopped the engine");
    foreach (expected[i])
      if (ars_of(expected[i][55:6]) != 0) fail($sformatf("hinted line %h was prefetched", expected[i]));
    if (ars_of(line_of(path[2].start)) == 0 || ars_of(line_of(path[4].start)) == 0)
      fail("hint order: the lines within the lead were not prefetched");
    fetch_limit = 1 << 30;
    wait_quiet("hint order");
  endtask

  // With ready held low the first four hints wait in the queue, the rest are dropped, and the
  // prefetch walk goes on.
  task automatic test_hint_backpressure();
    block_t path[$];
    logic [55:0] expected[$];
    int mark;
    hint_setup();
    mixed_path(5, 7, path);
    path_hints(path, HINT_LEAD + 1, expected);
    mark = hints.size();
    hint_ready = 1'b0;
    fetch_limit = 0;
    redirect_blocks(path);
    step(400);
    if (!m_hint_valid || m_hint_addr != expected[0])
      fail($sformatf("hint backpressure: m_hint_valid %0d addr %h, expected %h held", m_hint_valid,
                     m_hint_addr, expected[0]));
    if (ars_of(line_of(path[2].start)) == 0 || ars_of(line_of(path[4].start)) == 0)
      fail("hint backpressure: the lines within the lead were not prefetched");
    @(negedge clk) hint_ready = 1'b1;
    step(50);
    expected = expected[0:3];
    compare_hints("hint backpressure", mark, expected);
    fetch_limit = 1 << 30;
    wait_quiet("hint backpressure");
  endtask

  // A redirect in mid-walk: at most the queue and one candidate of the old path are still
  // hinted, then exactly the lines of the new path.
  task automatic test_hint_truncate();
    block_t old_path[$];
    block_t new_path[$];
    logic [55:0] old_lines[$];
    logic [55:0] expected[$];
    int mark;
    int old_after;
    hint_setup();
    straight_path(va_at(8, 0, 0), 50, old_path);
    path_hints(old_path, HINT_LEAD + 1, old_lines);
    mixed_path(9, 10, new_path);
    for (int round = 0; round < 2; round++) begin
      // fetch in the round before can have put the cold page in the ITLB
      path_hints(new_path, HINT_LEAD + 1, expected);
      // the first round with ready high, the second with the queue full
      hint_ready = (round == 0);
      fetch_limit = 0;
      mark = hints.size();
      redirect_blocks(old_path);
      step(round == 0 ? 22 : 40);
      if (round == 0 && hints.size() == mark) fail("hint truncate: no hint before the redirect");
      if (round == 0 && hints.size() - mark >= old_lines.size())
        fail("hint truncate: the old path was hinted to its end before the redirect");
      redirect_blocks(new_path);
      mark = hints.size();
      @(negedge clk) hint_ready = 1'b1;
      step(300);
      old_after = 0;
      while (mark + old_after < hints.size() && hints[mark+old_after][55:12] == ppn_of(8))
        old_after++;
      if (old_after > 5) fail($sformatf("hint truncate: %0d old hints after the redirect", old_after));
      if (!subsequence(hints, mark, {old_lines, expected}))
        fail($sformatf("hint truncate: hints out of order:%s", hint_list(hints, mark)));
      compare_hints("hint truncate", mark + old_after, expected);
      fetch_limit = 1 << 30;
      wait_quiet("hint truncate");
    end
  endtask

  // Random ready and redirects while fetch moves: hints follow the paths beyond the lead in
  // order, and after a redirect at most the queue and one candidate of older paths remain.
  task automatic test_hint_random();
    block_t path[$];
    logic [55:0] lines[$];
    logic [55:0] all_lines[$];
    int first;
    int mark;
    int old_after;
    hint_setup();
    hint_random = 1'b1;
    first = hints.size();
    for (int round = 0; round < 16; round++) begin
      hint_ready_pct = 10 + (round * 37) % 90;
      if (round % 4 == 3) mixed_path(11 + round % 3, 14, path);
      else straight_path(va_at(11 + round % 4, (round * 13) % 40, 32 * (round % 2)), 45, path);
      mark = hints.size();
      fetch_limit = (round % 3 == 0) ? 0 : 4 * round;
      redirect_blocks(path);
      step(20 + (round * 29) % 60);
      path_hints(path, HINT_LEAD + 1, lines);
      all_lines = {all_lines, lines};
      old_after = 0;
      for (int i = mark; i < hints.size(); i++) begin
        bit found = 1'b0;
        foreach (lines[k]) if (lines[k] == hints[i]) found = 1'b1;
        if (!found) old_after++;
      end
      if (old_after > 5) fail($sformatf("hint random round %0d: %0d old hints", round, old_after));
    end
    hint_random = 1'b0;
    @(negedge clk) hint_ready = 1'b1;
    fetch_limit = 1 << 30;
    wait_quiet("hint random");
    if (!subsequence(hints, first, all_lines))
      fail($sformatf("hint random: hints out of path order:%s", hint_list(hints, first)));
  endtask

  // T lookups of the prefetch port, for timing checks
  bit tlb_logging = 1'b0;
  longint tlb_cycle[$];
  logic [63:0] tlb_va[$];

  always @(posedge clk) begin
    if (tlb_logging && pf_tlb_valid) begin
      tlb_cycle.push_back(cycle);
      tlb_va.push_back(pf_tlb_vaddr);
    end
  end

  // Cycles from each of four fetch moves to the T lookup of the block that enters the lead,
  // on a path of one line per block. The L2 answers late, so no tag write holds Q0.
  task automatic lead_entry_delays(input bit enable, input int page, ref int delays[$],
                                  output int others);
    block_t path[$];
    hint_setup();
    hint_enable = enable;
    l2_latency_min = 150;
    l2_latency_max = 150;
    for (int i = 0; i < 60; i++) path.push_back(seq_block(va_at(page, i, 0)));
    fetch_limit = 0;
    redirect_blocks(path);
    step(12);
    delays.delete();
    others = 0;
    for (int k = 0; k < 4; k++) begin
      longint moved;
      int delay = -1;
      logic [63:0] entering = path[HINT_LEAD+1+k].start;
      tlb_cycle.delete();
      tlb_va.delete();
      tlb_logging = 1'b1;
      @(negedge clk) fetch_limit = 1;
      @(posedge clk);
      moved = cycle;
      step(8);
      tlb_logging = 1'b0;
      foreach (tlb_va[i])
        if (delay < 0 && tlb_va[i][63:6] == entering[63:6]) delay = int'(tlb_cycle[i] - moved);
        else if (tlb_va[i][63:6] != entering[63:6]) others++;
      delays.push_back(delay);
    end
    hint_enable = 1'b1;
    l2_latency_min = 14;
    l2_latency_max = 40;
    fetch_limit = 1 << 30;
    wait_quiet("hint priority");
  endtask

  // Hints never slow the prefetch walk: a block entering the lead reaches T as early while the
  // hint walk runs as with hints off.
  task automatic test_hint_priority();
    int with_hints[$];
    int without_hints[$];
    int hint_lookups;
    int other_lookups;
    lead_entry_delays(1'b0, 13, without_hints, other_lookups);
    lead_entry_delays(1'b1, 15, with_hints, hint_lookups);
    $display("hint priority: block in the lead at T after %0d %0d %0d %0d cycles, %0d hint lookups beside them",
             with_hints[0], with_hints[1], with_hints[2], with_hints[3], hint_lookups);
    if (hint_lookups == 0) fail("hint priority: the hint walk was idle at the fetch moves");
    foreach (without_hints[k])
      if (without_hints[k] < 0 || with_hints[k] != without_hints[k])
        fail($sformatf("hint priority: fetch move %0d, block in the lead at T after %0d cycles with hints and %0d without",
                       k, with_hints[k], without_hints[k]));
  endtask

  // Nothing is hinted with either enable bit clear.
  task automatic test_hint_enable();
    block_t path[$];
    int mark;
    hint_setup();
    for (int round = 0; round < 2; round++) begin
      mixed_path(12, 13, path);
      mark = hints.size();
      @(negedge clk);
      if (round == 0) hint_enable = 1'b0;
      else pf_enable = 1'b0;
      fetch_limit = 0;
      redirect_blocks(path);
      step(300);
      if (hints.size() != mark || m_hint_valid)
        fail($sformatf("%0d hints with %s clear", hints.size() - mark, round == 0 ? "CTRL bit 1" : "CTRL bit 0"));
      fetch_limit = 1 << 30;
      wait_quiet("hint enable");
      @(negedge clk);
      hint_enable = 1'b1;
      pf_enable = 1'b1;
    end
  endtask

  // CTRL bit 1, then bit 0, cleared with four hints queued and ready low. The presented hint
  // stays valid until ready, nothing else is presented while the bit is clear, and the lines
  // queued behind it are dropped.
  bit hint_off_check = 1'b0;
  bit hint_off_prev = 1'b0;
  bit hint_valid_prev = 1'b0;
  int hint_off_rises = 0;

  always @(posedge clk) begin
    if (hint_off_check && !rst && hint_off_prev && !hint_valid_prev && m_hint_valid) begin
      hint_off_rises++;
      fail($sformatf("hint %h presented with a CTRL hint bit clear", m_hint_addr));
    end
    hint_off_prev <= !(pf_enable && hint_enable);
    hint_valid_prev <= m_hint_valid;
  end

  task automatic test_hint_disable_held();
    block_t path[$];
    logic [55:0] expected[$];
    logic [55:0] held;
    int mark;
    for (int round = 0; round < 2; round++) begin
      hint_setup();
      mixed_path(9 + round, 11 + round, path);
      path_hints(path, HINT_LEAD + 1, expected);
      hint_ready = 1'b0;
      fetch_limit = 0;
      redirect_blocks(path);
      step(400);
      held = m_hint_addr;
      if (!m_hint_valid || held != expected[0])
        fail($sformatf("hint disable %0d: m_hint_valid %0d addr %h, expected %h held", round,
                       m_hint_valid, m_hint_addr, expected[0]));
      mark = hints.size();
      hint_off_check = 1'b1;
      @(negedge clk);
      if (round == 0) hint_enable = 1'b0;
      else pf_enable = 1'b0;
      step(30);
      if (!m_hint_valid || m_hint_addr != held)
        fail($sformatf("hint disable %0d: presented hint %h not held with the bit clear", round, held));
      @(negedge clk) hint_ready = 1'b1;
      step(100);
      expected = expected[0:0];
      compare_hints($sformatf("hint disable %0d", round), mark, expected);
      if (m_hint_valid) fail($sformatf("hint disable %0d: hint %h presented with the bit clear", round,
                                      m_hint_addr));
      fetch_limit = 1 << 30;
      wait_quiet("hint disable");
      @(negedge clk);
      hint_enable = 1'b1;
      pf_enable = 1'b1;
      hint_off_check = 1'b0;
    end
  endtask

  // Random toggles of CTRL bit 1, and of bit 0 as well when both is set, under random ready,
  // with a redirect to a new path every 60 cycles.
  task automatic test_hint_toggle(input bit both);
    block_t path[$];
    int toggles = 0;
    int held_rises = hint_off_rises;
    hint_setup();
    hint_off_check = 1'b1;
    hint_random = 1'b1;
    hint_ready_pct = 30;
    for (int trip = 0; trip < 12; trip++) begin
      mixed_path(2 + trip % 10, 6 + trip % 8, path);
      redirect_blocks(path);
      repeat (40) begin
        @(negedge clk);
        if ($urandom_range(99) < 15) begin
          hint_enable = !hint_enable;
          toggles++;
        end
        if (both && $urandom_range(99) < 5) begin
          pf_enable = !pf_enable;
          toggles++;
        end
      end
      @(negedge clk);
      hint_enable = 1'b1;
      pf_enable = 1'b1;
      step(20);
    end
    hint_random = 1'b0;
    hint_ready = 1'b1;
    hint_ready_pct = 50;
    hint_off_check = 1'b0;
    wait_quiet("hint toggle");
    $display("hint toggle: %0d enable toggles (CTRL bit 0 %s), %0d hints presented with a bit clear",
             toggles, both ? "too" : "held", hint_off_rises - held_rises);
  endtask

  // Reset with hints queued and ready low, then a redirect and ready high in the first cycle
  // after reset.
  task automatic test_hint_reset();
    block_t path[$];
    logic [55:0] expected[$];
    int mark;
    hint_setup();
    mixed_path(14, 15, path);
    hint_ready = 1'b0;
    fetch_limit = 0;
    redirect_blocks(path);
    do step(1); while (!(m_hint_valid && bursts.size() != 0));
    step(5);
    rst <= 1'b1;
    step(3);
    @(negedge clk);
    mixed_path(2, 6, path);
    redirect_blocks(path);
    path_hints(path, HINT_LEAD + 1, expected);
    rst = 1'b0;
    hint_ready = 1'b1;
    mark = hints.size();
    @(posedge clk);
    if (m_hint_valid) fail("hint presented in the first cycle after reset");
    step(300);
    compare_hints("hint after reset", mark, expected);
    fetch_limit = 1 << 30;
    wait_quiet("hint after reset");
  endtask

  // CLEARING EVENT TESTS
  // Each event comes with the hint queue full and ready low. After a fence or a context change
  // the port is empty for two cycles; after sfence.vma or a satp change, with the ITLB emptied
  // and fetch held, nothing more is hinted.
  task automatic test_hint_fences();
    block_t path[$];
    logic [55:0] expected[$];
    int mark;
    for (int kind = 0; kind < 5; kind++) begin
      hint_setup();
      mixed_path(2 + kind, 6 + kind, path);
      path_hints(path, HINT_LEAD + 1, expected);
      hint_ready = 1'b0;
      fetch_limit = 0;
      redirect_blocks(path);
      step(60);
      if (!m_hint_valid) fail($sformatf("hint fences %0d: no hint waiting before the event", kind));
      mark = hints.size();
      @(negedge clk);
      case (kind)
        0: fn_fencei = 1'b1;
        1: fn_sfence_valid = 1'b1;
        2: fn_satp_change = 1'b1;
        3: priv = `DMI_PRIV_U;
        default: priv = `DMI_PRIV_S;
      endcase
      if (kind == 1 || kind == 2) for (int i = 0; i < PAGES; i++) present[i] = 1'b0;
      @(negedge clk);
      fn_fencei = 1'b0;
      fn_sfence_valid = 1'b0;
      fn_satp_change = 1'b0;
      hint_ready = 1'b1;
      step(100);
      if ((kind == 1 || kind == 2) && hints.size() != mark)
        fail($sformatf("hint fences %0d: %0d hints after the ITLB was emptied:%s", kind,
                       hints.size() - mark, hint_list(hints, mark)));
      for (int i = mark; i < hints.size(); i++) begin
        bit found = 1'b0;
        foreach (expected[k]) if (expected[k] == hints[i]) found = 1'b1;
        if (!found) fail($sformatf("hint fences %0d: hint %h is not on the path", kind, hints[i]));
      end
      fetch_limit = 1 << 30;
      wait_quiet("hint fences");
    end
  endtask

  // page q uncacheable in PMA, or denied by PMP
  task automatic bar_page(input int page, input bit by_pmp);
    @(negedge clk);
    barred_ppn = ppn_of(page);
    stop_barred_ppn = ppn_of(page);
    if (by_pmp) begin
      csr_pmpaddr[0*54+:54] = 54'({ppn_of(page), 12'd0} >> 2) | 54'h1ff;
    end else begin
      csr_pma_base[3*44+:44] = 44'h40000;
      csr_pma_limit[3*44+:44] = 44'h80000;
      csr_pma_attr[3*3+:3] = 3'b111;
      csr_pma_base[2*44+:44] = ppn_of(page);
      csr_pma_limit[2*44+:44] = ppn_of(page) + 1;
      csr_pma_attr[2*3+:3] = 3'b011;
    end
  endtask

  task automatic restore_protection();
    @(negedge clk);
    barred_ppn = '1;
    csr_pmpaddr[0*54+:54] = 54'({DENY_PPN, 12'd0} >> 2) | 54'h1ff;
    csr_pma_base[2*44+:44] = 44'h40000;
    csr_pma_limit[2*44+:44] = 44'h80000;
    csr_pma_attr[2*3+:3] = 3'b111;
    csr_pma_base[3*44+:44] = '0;
    csr_pma_limit[3*44+:44] = '0;
    csr_pma_attr[3*3+:3] = 3'b000;
  endtask

  // PMA makes page q uncacheable, or PMP denies it, while its candidates are in flight and
  // its hints wait in the queue; nothing of page q may be requested or hinted from the cycle
  // that sees the change.
  task automatic test_protection_change();
    block_t path[$];
    int waited;
    int pages[6] = '{11, 12, 13, 14, 15, 1};  // pages the fence test leaves uncached
    for (int round = 0; round < 6; round++) begin
      int page = pages[round];
      bit by_pmp = round % 2;
      hint_setup();
      path.delete();
      if (round < 4) begin
        // Requests: with a lead of 16, one line per block and a slow L2, the prefetch MSHRs
        // reach the cap and candidates of page q wait in the stages at the change.
        lead_init = 6'd16;
        lead_min = 6'd16;
        lead_max = 6'd16;
        l2_latency_min = 150;
        l2_latency_max = 150;
        path.push_back(seq_block(va_at(2, 60, 0)));
        for (int i = 0; i < 39; i++) path.push_back(seq_block(va_at(page, i, 0)));
        fetch_limit = 0;
        redirect_blocks(path);
        waited = 0;
        do begin
          step(1);
          waited++;
        end while (!(pf_valid && !pf_accept && !pf_match) && waited < 100);
        if (waited >= 100) fail($sformatf("protection change %0d: no request waiting at Q1", round));
        step(round / 2);
        bar_page(page, by_pmp);
        step(300);
      end else begin
        // Hints: fetch idle after the target, hints of page q waiting with ready low.
        for (int i = 0; i < 30; i++) path.push_back(seq_block(va_at(page, 0, 0) + 64'(32 * i)));
        hint_ready = 1'b0;
        fetch_limit = 0;
        redirect_blocks(path);
        step(100);
        if (!m_hint_valid) fail($sformatf("protection change %0d: no hint waiting at the change", round));
        bar_page(page, by_pmp);
        step(3);
        @(negedge clk) hint_ready = 1'b1;
        step(60);
      end
      restore_protection();
      l2_latency_min = 14;
      l2_latency_max = 40;
      fetch_limit = 1 << 30;
      wait_quiet("protection change");
    end
  endtask

  // MAIN
  int seed = 1;
  string test_name = VARIANT == 0 ? "prefetch_unit" :
      $test$plusargs("events") ? "prefetch_unit_b_events" :
      $test$plusargs("hint_toggle") ? "prefetch_unit_b_toggle" : "prefetch_unit_b";

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < PAGES; i++) remap[i] = 0;
    rst = 1'b1;
    step(4);
    rst <= 1'b0;
    step(2);
    if (VARIANT == 0) begin
      test_page_rule(COLD_PAGE);
      test_page_rule(FAULT_PAGE);
      test_page_rule(ACCESS_PAGE);
      test_page_rule(DENY_PAGE);
      test_page_rule(NOEXEC_PAGE);
      test_page_rule(NC_PAGE);
      test_merges();
      test_cap();
      test_redirect_mid_walk();
      test_fence_i();
      test_sfence();
      test_lead();
      test_lead_reload();
      test_disabled();
      test_reset();
      // last, because its paths cache lines that the tests above expect to miss
      test_override();
    end else if ($test$plusargs("events")) begin
      test_hint_fences();
      test_protection_change();
    end else if ($test$plusargs("hint_toggle")) begin
      test_hint_toggle(1'b0);
      test_hint_toggle(1'b1);
    end else begin
      test_hint_order();
      test_hint_backpressure();
      test_hint_truncate();
      test_hint_random();
      test_hint_priority();
      test_hint_enable();
      test_hint_disable_held();
      test_hint_reset();
    end
    $display("prefetch requests %0d, accepted %0d, matched %0d, stops %0d, ARs %0d, packets %0d",
             requests, accepts, match_count, stops, ar_total, packets);
    $display("demand ARs %0d (over 2 cycles %0d), cycles at the prefetch cap %0d", demand_ars,
             demand_late, cap_cycles);
    foreach (stop_kind_seen[k]) $display("stop on a page of kind %s", k.name());
    if (VARIANT != 0) $display("hints %0d, longest wait for m_hint_ready %0d cycles", hints.size(), hint_wait_max);
    if (accepts < 50) fail("too few prefetches accepted");
    if (test_name == "prefetch_unit_b" && hints.size() < 100) fail("too few hints");
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $display("FAIL %s: time-out", test_name);
    $fatal(1);
  end

endmodule
