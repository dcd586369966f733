`include "dmi_defs.vh"

module tb_icache #(
    parameter int VARIANT = 0
);

  localparam int FTQ_ENTRIES = 64;
  localparam int FTQ_IDX_W = 6;
  localparam int PTR_W = FTQ_IDX_W + 1;
  localparam int MSHR_COUNT = 16;
  localparam int PF_MSHR_CAP = 12;
  localparam int IDX_W = 4;

  // ADDRESS MAP
  // Pages 0 to 15 are ordinary code, then one uncached, one PMP-denied and
  // one faulting page, a page aliasing page 2 in another set, and four more
  // ordinary pages that only directed tests use.
  localparam logic [51:0] VPAGE_BASE = 52'h10000;
  localparam int PAGES = 24;
  localparam int UNCACHED_PAGE = 16;
  localparam int DENY_PAGE = 17;
  localparam int FAULT_PAGE = 18;
  localparam int ALIAS_PAGE = 19;
  localparam logic [43:0] DENY_PPN = 44'h50000;
  localparam logic [43:0] UNCACHED_PPN = 44'h60000;
  localparam logic [43:0] PREFETCH_PPN = 44'h70000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic ftq_f0_valid = 1'b0;
  wire ic_f0_ready;
  logic [PTR_W-1:0] ftq_f0_ptr = '0;
  logic [63:0] ftq_f0_start = '0;
  logic ftq_f0_redirect = 1'b0;
  logic [3:0] ftq_f0_offset = 4'hf;
  logic ftq_target_exit_valid = 1'b0;
  logic [3:0] ftq_target_offset = 4'hf;
  logic ftq_flush_all = 1'b0;
  logic ftq_partial_flush = 1'b0;
  logic [PTR_W-1:0] ftq_partial_flush_ptr = '0;
  wire ftq_f0_pdr;
  wire s_redirect_valid;
  wire [63:0] s_redirect_target;
  wire ftq_redirect_ready;
  wire [1:0] ic_tlb_valid;
  wire ic_pf_done;
  wire [127:0] ic_tlb_vaddr;
  wire ic_tlb_cancel;
  logic [1:0] tlb_hit;
  logic [87:0] tlb_ppn;
  logic [3:0] tlb_fault;
  logic tlb_walk_done = 1'b0;
  wire ic_pkt_valid;
  logic dl_pkt_ready = 1'b1;
  wire [PTR_W-1:0] ic_pkt_ptr;
  wire [63:0] ic_pkt_start;
  wire [255:0] ic_pkt_data;
  wire [1:0] ic_pkt_fault_lo;
  wire [1:0] ic_pkt_fault_hi;
  wire ic_pkt_whole;
  logic fn_fencei = 1'b0;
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
  wire ic_demand_miss;
  wire ic_miss_parked;
  logic pf_valid = 1'b0;
  logic [49:0] pf_line = '0;
  logic [7:0] pf_set = '0;

  // PMA MAP OF THE STUBS
  // The stubs ignore these registers. They describe the stubs' map to the bound reference model,
  // which reads the PMP-denied page as a page in no executable region (no AR, access fault).
  logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] pma_base;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] pma_limit;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] pma_attr;

  initial begin
    pma_base  = '0;
    pma_limit = '0;
    pma_attr  = '0;
    pma_base[0+:`DMI_PMA_PAGE_W] = DENY_PPN;
    pma_limit[0+:`DMI_PMA_PAGE_W] = DENY_PPN + 44'd1;
    pma_attr[0+:`DMI_PMA_ATTR_W] = 3'b001;
    pma_base[`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = UNCACHED_PPN;
    pma_limit[`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = UNCACHED_PPN + 44'd1;
    pma_attr[`DMI_PMA_ATTR_W+:`DMI_PMA_ATTR_W] = 3'b011;
    pma_base[2*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = '0;
    pma_limit[2*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = '1;
    pma_attr[2*`DMI_PMA_ATTR_W+:`DMI_PMA_ATTR_W] = 3'b111;
  end

  dmi_icache #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .ftq_f0_valid   (ftq_f0_valid),
      .ic_f0_ready    (ic_f0_ready),
      .ftq_f0_ptr     (ftq_f0_ptr),
      .ftq_f0_start   (ftq_f0_start),
      .ftq_f0_redirect(ftq_f0_redirect),
      .ftq_f0_pdr     (ftq_f0_pdr),
      .ftq_f0_read_start(ftq_f0_start),
      .ftq_f0_offset(ftq_f0_offset),
      .ftq_target_exit_valid(ftq_target_exit_valid),
      .ftq_target_offset(ftq_target_offset),
      .ic_whole_valid(),
      .ic_whole_ptr(),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_target(s_redirect_target),
      .ftq_redirect_ready(ftq_redirect_ready),
      .ftq_flush_all  (ftq_flush_all),
      .ftq_partial_flush(ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .ftq_ovr_valid  (1'b0),
      .ftq_ovr_ptr    ('0),
      .ftq_ovr_offset ('0),
      .ic_tlb_valid   (ic_tlb_valid),
      .ic_tlb_vaddr   (ic_tlb_vaddr),
      .ic_tlb_cancel  (ic_tlb_cancel),
      .tlb_hit        (tlb_hit),
      .tlb_ppn        (tlb_ppn),
      .tlb_fault      (tlb_fault),
      .tlb_walk_done  (tlb_walk_done),
      .csr_priv       (`DMI_PRIV_S),
      .csr_pmpcfg     ('0),
      .csr_pmpaddr    ('0),
      .csr_pma_base   (pma_base),
      .csr_pma_limit  (pma_limit),
      .csr_pma_attr   (pma_attr),
      .ic_pkt_valid   (ic_pkt_valid),
      .dl_pkt_ready   (dl_pkt_ready),
      .ic_pkt_ptr     (ic_pkt_ptr),
      .ic_pkt_start   (ic_pkt_start),
      .ic_pkt_data    (ic_pkt_data),
      .ic_pkt_fault_lo(ic_pkt_fault_lo),
      .ic_pkt_fault_hi(ic_pkt_fault_hi),
      .ic_pkt_whole   (ic_pkt_whole),
      .fn_fencei      (fn_fencei),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .pf_probe_en       (1'b0),
      .pf_probe_set      ('0),
      .ic_probe_even_tags(),
      .ic_probe_odd_tags (),
      .ic_probe_valid    (),
      .ic_probe_done     (),
      .pf_valid          (pf_valid),
      .pf_line           (pf_line),
      .pf_set            (pf_set),
      .pf_crit           (1'b0),
      .pf_accept         (),
      .pf_match          (),
      .ic_demand_miss (ic_demand_miss),
      .ic_miss_parked (ic_miss_parked),
      .ic_pf_issued      (),
      .ic_pf_used        (),
      .ic_pf_late        (),
      .ic_pf_unused      (),
      .ic_pf_done        (ic_pf_done)
  );

  // Prefetch completions, counted for the directed cases
  int pf_done_count = 0;
  always @(posedge clk) if (!rst && ic_pf_done) pf_done_count++;

  // ERRORS
  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // MEMORY MODEL
  // Every line has a generation that a code change bumps.
  int unsigned line_gen[logic [49:0]];
  logic [15:0] fixed_hw[logic [55:0]];  // halfwords a case sets, such as an instruction's length

  function automatic logic [15:0] mem_hw(input logic [55:0] pa);
    logic [31:0] x;
    int unsigned gen;
    if (fixed_hw.exists(pa)) return fixed_hw[pa];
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

  function automatic int page_of(input logic [63:0] va);
    if (va[63:12] >= VPAGE_BASE && va[63:12] < VPAGE_BASE + PAGES)
      return int'(va[63:12] - VPAGE_BASE);
    return -1;
  endfunction

  function automatic logic [43:0] ppn_of(input int page);
    if (page == UNCACHED_PAGE) return UNCACHED_PPN;
    if (page == DENY_PAGE) return DENY_PPN;
    if (page == ALIAS_PAGE) return ppn_of(2);
    if (page > ALIAS_PAGE) return 44'h40100 + 44'(page);
    return 44'h40000 + 44'(((page * 7) % 16) * 3 + 1);
  endfunction

  function automatic logic [55:0] pa_of(input logic [63:0] va);
    return {ppn_of(page_of(va)), va[11:0]};
  endfunction

  function automatic logic [1:0] line_fault(input logic [63:0] va);
    int page = page_of(va);
    if (page < 0 || page == FAULT_PAGE) return `DMI_FAULT_PAGE;
    if (page == DENY_PAGE) return `DMI_FAULT_ACCESS;
    return `DMI_FAULT_NONE;
  endfunction

  function automatic logic [63:0] va_at(input int page, input int line, input int offset);
    return {VPAGE_BASE + 52'(page), 12'(line * 64 + offset)};
  endfunction

  // ITLB STAND-IN
  // Pages start untranslated. A miss starts one walk at a time, port 0 first
  // and port 1 only when port 0 hits.
  // A walk of a faulting or unmapped page loads the one-entry fault register,
  // which answers that page until the next walk starts. An eviction stands for
  // an sfence.vma, which also makes a walk in flight stale, so that its page is
  // not installed. A walk whose block a registered flush drops is withdrawn in
  // its first cycle, and a lookup of that cycle may start the next walk. Reset
  // empties the stand-in.
  bit present[PAGES];
  bit walk_busy = 1'b0;
  int walk_page = -1;
  logic [51:0] walk_vpn;
  int walk_timer = 0;
  bit walk_stale = 1'b0;
  bit walk_first = 1'b0;
  int walks_withdrawn = 0;
  bit fault_held = 1'b0;
  logic [51:0] fault_vpn;
  bit tlb_random_evict = 1'b0;
  int walks_of[PAGES];  // walks started, by page
  int walk_length = 0;  // a directed test's walk length in cycles, random when 0

  function automatic bit faulting_page(input int page);
    return page < 0 || page == FAULT_PAGE;
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      int page;
      page = page_of(ic_tlb_vaddr[k*64+:64]);
      tlb_hit[k] = 1'b0;
      tlb_ppn[k*44+:44] = '0;
      tlb_fault[k*2+:2] = `DMI_FAULT_NONE;
      if (ic_tlb_valid[k]) begin
        if (faulting_page(page)) begin
          if (fault_held && fault_vpn == ic_tlb_vaddr[k*64+12+:52])
            tlb_fault[k*2+:2] = `DMI_FAULT_PAGE;
        end else if (present[page]) begin
          tlb_hit[k] = 1'b1;
          tlb_ppn[k*44+:44] = ppn_of(page);
        end
      end
    end
  end

  always @(posedge clk) begin
    tlb_walk_done <= 1'b0;
    if (rst) begin
      walk_busy  <= 1'b0;
      walk_stale <= 1'b0;
      fault_held <= 1'b0;
      foreach (present[i]) present[i] <= 1'b0;
    end else if (walk_busy && !(walk_first && ic_tlb_cancel)) begin
      walk_first <= 1'b0;
      if (walk_timer <= 1) begin
        if (!walk_stale && faulting_page(walk_page)) begin
          fault_held <= 1'b1;
          fault_vpn  <= walk_vpn;
        end else if (!walk_stale) begin
          present[walk_page] <= 1'b1;
        end
        tlb_walk_done <= 1'b1;
        walk_busy <= 1'b0;
      end else begin
        walk_timer <= walk_timer - 1;
      end
    end else begin
      // a walk withdrawn in its first cycle frees the walker for this cycle's lookup
      walk_first <= 1'b0;
      if (walk_busy) begin
        walk_busy <= 1'b0;
        walks_withdrawn++;
      end
      for (int k = 0; k < 2; k++) begin
        if (ic_tlb_valid[k] && !tlb_hit[k] && tlb_fault[k*2+:2] == `DMI_FAULT_NONE &&
            (k == 0 || tlb_hit[0])) begin
          walk_busy  <= 1'b1;
          walks_of[page_of(ic_tlb_vaddr[k*64+:64])]++;
          walk_page  <= page_of(ic_tlb_vaddr[k*64+:64]);
          walk_vpn   <= ic_tlb_vaddr[k*64+12+:52];
          walk_timer <= (walk_length != 0) ? walk_length : 3 + int'($urandom_range(12));
          walk_stale <= 1'b0;
          walk_first <= 1'b1;
          fault_held <= 1'b0;
          break;
        end
      end
    end
    if (tlb_random_evict && $urandom_range(999) < 3) begin
      present[$urandom_range(PAGES-1)] <= 1'b0;
      if (walk_busy) walk_stale <= 1'b1;
    end
  end

  // AXI L2 MODEL
  typedef struct {
    int id;
    logic [55:0] addr;
    logic [255:0] data[2];
    logic [1:0] resp[2];
    longint ready_at;
    int sent;
    bit reclaimed;  // a later AR reused the ID, so the L1I discards this burst
  } burst_t;

  burst_t bursts[$];
  int l2_latency_min = 14;
  int l2_latency_max = 40;
  int arready_pct = 80;
  int rvalid_pct = 80;
  int error_pct = 0;
  bit l2_hold = 1'b0;
  bit l2_first = 1'b0;  // present the burst of l2_first_line ahead of the others ready
  logic [49:0] l2_first_line;
  int presenting = -1;  // index into bursts of the beat on the R channel
  bit force_error = 1'b0;  // SLVERR on the first beat of every burst for force_error_line
  logic [49:0] force_error_line;
  int unsigned error_marks[logic [49:0]];
  int unsigned ar_count[logic [49:0]];
  int ar_total = 0;
  int beats_total = 0;

  always @(posedge clk) begin
    if (rst) begin
      bursts.delete();
      presenting = -1;
      m_axi_rvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
    end else begin
      // AR
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        logic [3:0] cache_expected;
        if (m_axi_arlen != 8'd1 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b10 ||
            m_axi_arprot != 3'b100 || m_axi_araddr[4:0] != 5'd0)
          fail($sformatf(
               "bad AR fields len %0d size %0d burst %0d prot %0d addr %h",
               m_axi_arlen,
               m_axi_arsize,
               m_axi_arburst,
               m_axi_arprot,
               m_axi_araddr
               ));
        cache_expected = (m_axi_araddr[55:12] == UNCACHED_PPN) ? 4'b0010 : 4'b1111;
        if (m_axi_araddr[55:12] != PREFETCH_PPN && m_axi_arcache != cache_expected)
          fail($sformatf("ARCACHE %b for %h", m_axi_arcache, m_axi_araddr));
        if (m_axi_araddr[55:12] == DENY_PPN)
          fail($sformatf("AR to a PMP-denied line %h", m_axi_araddr));
        // an ID reused while outstanding belongs to a reclaimed request
        foreach (bursts[i]) if (bursts[i].id == int'(m_axi_arid)) bursts[i].reclaimed = 1'b1;
        foreach (bursts[i])
          if (bursts[i].addr[55:6] == m_axi_araddr[55:6] && !bursts[i].reclaimed)
            fail($sformatf("second AR for line %h", m_axi_araddr));
        b.id = int'(m_axi_arid);
        b.addr = m_axi_araddr;
        b.data[0] = mem_half(m_axi_araddr);
        b.data[1] = mem_half(m_axi_araddr ^ 56'h20);
        b.resp[0] = `DMI_AXI_RESP_OKAY;
        b.resp[1] = `DMI_AXI_RESP_OKAY;
        if ($urandom_range(99) < error_pct) begin
          int beat;
          beat = $urandom_range(1);
          b.resp[beat] = $urandom_range(1) ? `DMI_AXI_RESP_SLVERR : `DMI_AXI_RESP_DECERR;
          b.data[beat] = ~b.data[beat];
        end
        if (force_error && m_axi_araddr[55:6] == force_error_line) begin
          b.resp[0] = `DMI_AXI_RESP_SLVERR;
          b.data[0] = ~b.data[0];
        end
        b.ready_at = cycle +
            longint'($urandom_range(l2_latency_max - l2_latency_min) + l2_latency_min);
        b.sent = 0;
        b.reclaimed = 1'b0;
        bursts.push_back(b);
        ar_total++;
        ar_count[m_axi_araddr[55:6]] = (ar_count.exists(m_axi_araddr[55:6]) ?
                                        ar_count[m_axi_araddr[55:6]] : 0) + 1;
      end
      m_axi_arready <= ($urandom_range(99) < arready_pct);

      // R
      if (m_axi_rvalid && m_axi_rready) begin
        beats_total++;
        bursts[presenting].sent++;
        if (bursts[presenting].sent == 2) begin
          if ((bursts[presenting].resp[0][1] || bursts[presenting].resp[1][1]) &&
              !bursts[presenting].reclaimed) begin
            logic [49:0] line;
            line = bursts[presenting].addr[55:6];
            error_marks[line] = (error_marks.exists(line) ? error_marks[line] : 0) + 1;
          end
          bursts.delete(presenting);
        end
        presenting = -1;
      end
      if (presenting < 0) begin
        int ready[$];
        ready.delete();
        // AXI4 returns the bursts of one ID in order
        foreach (bursts[i]) begin
          bit oldest;
          oldest = 1'b1;
          for (int j = 0; j < i; j++) if (bursts[j].id == bursts[i].id) oldest = 1'b0;
          if (bursts[i].ready_at <= cycle && oldest) ready.push_back(i);
        end
        if (!l2_hold && ready.size() != 0 && $urandom_range(99) < rvalid_pct) begin
          presenting = ready[$urandom_range(ready.size()-1)];
          if (l2_first)
            foreach (ready[k]) if (bursts[ready[k]].addr[55:6] == l2_first_line) presenting = ready[k];
        end
      end
      if (presenting >= 0) begin
        burst_t b;
        b = bursts[presenting];
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= 4'(b.id);
        m_axi_rdata <= b.data[b.sent];
        m_axi_rresp <= b.resp[b.sent];
        m_axi_rlast <= (b.sent == 1);
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  // FTQ DRIVER
  // The driver does only what the FTQ can do. A predecode correction names
  // the block whose packet was taken three cycles before (D1, D2, then the
  // registered correction) and restarts F0 after it. An override reaches the
  // L1I as the registered flush of the next cycle, which names a block not
  // older than any block handed over three or more cycles before, because F0
  // never runs ahead of P1. Only a P3 override of the block that P2 overrode
  // can follow in the next cycle, and later overrides name younger blocks.
  typedef enum int {
    CMD_REQ,
    CMD_REDIRECT,
    CMD_PD_REDIRECT,
    CMD_OVERRIDE,
    CMD_FENCE,
    CMD_IDLE
  } cmd_kind_t;
  typedef struct {
    cmd_kind_t kind;
    logic [63:0] start;
    bit check_latency;
    logic [3:0] offset;  // exit offset, given to a redirect one cycle late as P1 does
  } cmd_t;

  cmd_t cmds[$];
  bit target_exit_due = 1'b0;
  logic [3:0] target_exit_offset = 4'hf;
  bit random_mode = 1'b0;
  int redirect_pct = 2;
  int pd_redirect_pct = 4;  // of packets taken in random traffic
  int override_pct = 4;
  int fence_pct = 0;
  int ready_pct = 85;
  logic [PTR_W-1:0] next_ptr = '0;
  logic [63:0] seq_start = '0;
  bit fenced = 1'b0;
  bit latency_flag = 1'b0;

  // backend redirects held with the FTQ's ready low
  int wait_pct = 0;
  int wait_left = 0;
  cmd_t wait_cmd;
  logic [PTR_W-1:0] wait_ptr = '0;
  logic redirect_waiting = 1'b0;
  logic [63:0] wait_target = '0;

  typedef struct {
    logic [PTR_W-1:0] ptr;
    logic [63:0] start;
    logic [3:0] offset;
    bit target;  // redirect target before any park
  } block_t;
  block_t expected[$];

  function automatic bit younger(input logic [PTR_W-1:0] a, input logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] diff = a - b;
    return diff != 0 && int'(diff) <= FTQ_ENTRIES;
  endfunction

  function automatic logic [63:0] random_target();
    int roll = $urandom_range(99);
    int page;
    if (roll < 80) page = $urandom_range(15);
    else if (roll < 84) page = UNCACHED_PAGE;
    else if (roll < 87) page = DENY_PAGE;
    else if (roll < 89) page = FAULT_PAGE;
    else page = ALIAS_PAGE;
    return va_at(page, $urandom_range(63), 2 * $urandom_range(31));
  endfunction

  // HAND-OVER HISTORY OF THE CURRENT PATH
  logic [PTR_W-1:0] handed_ptr[$];
  longint handed_cycle[$];
  logic [PTR_W-1:0] override_floor = '0;
  longint override_cycle = -10;
  logic [PTR_W-1:0] override_ptr = '0;
  int override_flushes = 0;
  int override_repeats = 0;
  int override_f1_drops = 0;
  int override_f2_drops = 0;
  int corrections = 0;
  bit override_oldest = 1'b0;
  bit override_from_p2 = 1'b0;

  // PREDECODE CORRECTION
  // A directed test arms a correction of the next packet taken. Random traffic
  // corrects a share of the packets.
  bit pdr_armed = 1'b0;
  logic [63:0] pdr_arm_target;
  bit pdr_arm_check;
  bit pdr_due = 1'b0;
  longint pdr_cycle;
  logic [PTR_W-1:0] pdr_ptr;
  logic [63:0] pdr_target;
  bit pdr_check;

  function automatic bit pick_override(input bit oldest, output logic [PTR_W-1:0] ptr);
    int first;
    int picks[$];
    // override_cycle is the cycle of the last registered flush. Only a P2
    // override leaves its block in P3 for the next cycle.
    if (cycle == override_cycle) begin
      ptr = override_ptr;
      return override_from_p2;
    end
    first = -1;
    foreach (handed_cycle[i]) if (handed_cycle[i] + 2 <= cycle) first = i;
    if (first < 0) return 1'b0;
    // the overriding block was written two or more cycles before its flush,
    // which holds at least for every block handed over by then
    for (int i = first; i < handed_ptr.size(); i++)
    if (handed_cycle[i] + 1 <= cycle && !younger(override_floor, handed_ptr[i])) picks.push_back(i);
    if (picks.size() == 0) return 1'b0;
    // the oldest allowed block drops the most blocks in F1 and F2
    ptr = handed_ptr[(oldest || $urandom_range(99) < 70) ? picks[0] :
                     picks[$urandom_range(picks.size()-1)]];
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit   accepted;
    cmd_t cmd;
    accepted = ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect);

    // P1's exit of a redirect target, in the cycle after the redirect
    ftq_target_exit_valid <= !rst && accepted && ftq_f0_redirect && target_exit_due;
    ftq_target_offset <= target_exit_offset;
    if (accepted && ftq_f0_redirect) target_exit_due = 1'b0;

    // history: the flushes of this cycle, then the block it handed over
    if (rst || ftq_flush_all) begin
      handed_ptr.delete();
      handed_cycle.delete();
    end else if (ftq_partial_flush) begin
      while (handed_ptr.size() != 0 && younger(handed_ptr[$], ftq_partial_flush_ptr)) begin
        void'(handed_ptr.pop_back());
        void'(handed_cycle.pop_back());
      end
    end
    if (!rst && accepted) begin
      if (ftq_f0_redirect) begin
        handed_ptr.delete();
        handed_cycle.delete();
        override_floor = ftq_f0_ptr;
      end
      handed_ptr.push_back(ftq_f0_ptr);
      handed_cycle.push_back(cycle);
    end
    if (rst || ftq_flush_all || (ftq_partial_flush && pdr_due && younger(pdr_ptr, ftq_partial_flush_ptr)))
      pdr_due = 1'b0;
    if (!rst && ftq_partial_flush && cycle == override_cycle) begin
      override_f1_drops += int'(dut.f1_valid_reg && younger(dut.f1_ptr_reg, ftq_partial_flush_ptr));
      override_f2_drops += int'(dut.f2_valid_reg && younger(dut.f2_ptr_reg, ftq_partial_flush_ptr));
    end

    ftq_flush_all <= 1'b0;
    ftq_partial_flush <= 1'b0;
    fn_fencei <= 1'b0;
    if (rst) begin
      ftq_f0_valid <= 1'b0;
      ftq_f0_redirect <= 1'b0;
      fenced = 1'b0;
      next_ptr = '0;
      pdr_armed = 1'b0;
      override_floor = '0;
      override_cycle = -10;
      wait_left = 0;
    end else if (pdr_due && cycle + 1 == pdr_cycle) begin
      // the correction takes F0 whatever request is waiting
      if (accepted) seq_start = ftq_f0_start + 64'd32;
      ftq_f0_valid <= 1'b1;
      ftq_f0_redirect <= 1'b1;
      ftq_f0_ptr <= pdr_ptr + 1'b1;
      ftq_f0_start <= pdr_target;
      ftq_f0_offset <= 4'hf;
      ftq_partial_flush <= 1'b1;
      ftq_partial_flush_ptr <= pdr_ptr;
      latency_flag <= pdr_check;
      next_ptr = pdr_ptr + 2'd2;
      pdr_due = 1'b0;
      corrections++;
    end else if (!ftq_f0_valid || accepted) begin
      if (accepted) seq_start = ftq_f0_start + 64'd32;
      ftq_f0_valid <= 1'b0;
      ftq_f0_redirect <= 1'b0;
      latency_flag <= 1'b0;
      cmd.kind = CMD_IDLE;
      cmd.check_latency = 1'b0;
      cmd.offset = 4'hf;
      ftq_f0_offset <= 4'hf;
      override_oldest = 1'b0;
      if (wait_left != 0) begin
        wait_left--;
        if (wait_left == 0) cmd = wait_cmd;
      end else if (cmds.size() != 0) begin
        cmd = cmds.pop_front();
        if (cmd.kind == CMD_REDIRECT && wait_pct != 0 && $urandom_range(99) < wait_pct) begin
          // the FTQ offers F0 nothing while the redirect waits
          wait_cmd = cmd;
          wait_left = $urandom_range(8, 1);
          wait_ptr <= next_ptr;
          cmd.kind = CMD_IDLE;
        end
      end else if (random_mode) begin
        int roll;
        logic [PTR_W-1:0] oldest_ptr;
        roll = $urandom_range(999);
        cmd.start = random_target();
        // an override now finds the block in F1 in F2, or the block read in this cycle in F1
        override_oldest = pick_override(1'b1, oldest_ptr) &&
            ((dut.f1_valid_reg && younger(dut.f1_ptr_reg, oldest_ptr)) ||
             (accepted && dut.read_en && younger(ftq_f0_ptr, oldest_ptr) &&
              $urandom_range(99) < 40));
        if (fenced || roll < redirect_pct * 10) cmd.kind = CMD_REDIRECT;
        else if (override_oldest) cmd.kind = CMD_OVERRIDE;
        else if (cycle == override_cycle && roll < 300) cmd.kind = CMD_OVERRIDE;
        else if (roll < (redirect_pct + override_pct) * 10) cmd.kind = CMD_OVERRIDE;
        else if (roll < (redirect_pct + override_pct) * 10 + fence_pct) cmd.kind = CMD_FENCE;
        else if ($urandom_range(99) < 70) begin
          cmd.kind  = CMD_REQ;
          cmd.start = seq_start;
        end
      end
      if (fenced && cmd.kind != CMD_REDIRECT && cmd.kind != CMD_IDLE && cmd.kind != CMD_FENCE)
        cmd.kind = CMD_REDIRECT;
      case (cmd.kind)
        CMD_REQ: begin
          ftq_f0_valid <= 1'b1;
          ftq_f0_ptr   <= next_ptr;
          ftq_f0_start <= cmd.start;
          ftq_f0_offset <= cmd.offset;
          next_ptr = next_ptr + 1'b1;
        end
        CMD_REDIRECT: begin
          ftq_f0_valid <= 1'b1;
          ftq_f0_redirect <= 1'b1;
          ftq_f0_ptr <= next_ptr;
          ftq_f0_start <= cmd.start;
          ftq_flush_all <= 1'b1;
          latency_flag <= cmd.check_latency;
          target_exit_due = cmd.offset != 4'hf;
          target_exit_offset = cmd.offset;
          next_ptr = next_ptr + 1'b1;
          fenced   = 1'b0;
          pdr_due  = 1'b0;
        end
        CMD_PD_REDIRECT: begin
          pdr_armed = 1'b1;
          pdr_arm_target = cmd.start;
          pdr_arm_check = cmd.check_latency;
        end
        CMD_OVERRIDE: begin
          // the blocks after the overridden one restart at the new target
          logic [PTR_W-1:0] keep_ptr;
          if (pick_override(override_oldest, keep_ptr)) begin
            ftq_partial_flush <= 1'b1;
            ftq_partial_flush_ptr <= keep_ptr;
            ftq_f0_valid <= 1'b1;
            ftq_f0_ptr <= keep_ptr + 1'b1;
            ftq_f0_start <= cmd.start;
            ftq_f0_offset <= 4'hf;
            next_ptr = keep_ptr + 2'd2;
            override_flushes++;
            if (cycle == override_cycle) override_repeats++;
            override_from_p2 = cycle != override_cycle && $urandom_range(1) == 1;
            override_cycle = cycle + 1;
            override_ptr = keep_ptr;
            override_floor = keep_ptr + 1'b1;
          end
        end
        CMD_FENCE: begin
          fn_fencei <= 1'b1;
          ftq_flush_all <= 1'b1;
          fenced  = 1'b1;
          pdr_due = 1'b0;
        end
        default: ;
      endcase
    end
    redirect_waiting <= !rst && wait_left != 0;
    wait_target <= wait_cmd.start;
  end

  // BACKEND PORT
  // A backend redirect is a redirect with ftq_flush_all. The port's valid is
  // also high while a redirect waits with the FTQ's ready low, and the
  // transfer cycle is the cycle of the redirect's F0 request.
  int dropped_lookups = 0;  // F2 lookups in the cycle of a backend redirect
  int dropped_allocs = 0;  // MSHRs that such a lookup allocated
  wire backend_redirect = ftq_f0_valid && ftq_f0_redirect && ftq_flush_all;
  assign ftq_f0_pdr = ftq_f0_valid && ftq_f0_redirect && !ftq_flush_all;
  assign s_redirect_valid = backend_redirect || redirect_waiting;
  assign s_redirect_target = redirect_waiting ? wait_target : ftq_f0_start;
  assign ftq_redirect_ready = !redirect_waiting;

  always @(posedge clk) begin
    if (!rst && backend_redirect && dut.lk_fire) dropped_lookups++;
    if (!rst && backend_redirect && dut.lk_fire) dropped_allocs += $countones(dut.lk_alloc);
  end

  // WAITING REDIRECT
  int wait_cycles = 0;
  int wait_redirects = 0;
  int wait_beats = 0;  // R beats accepted while a redirect waits
  int wait_writes = 0;  // refill and move writes while a redirect waits
  logic wait_seen = 1'b0;

  always @(posedge clk) begin
    wait_seen <= !rst && redirect_waiting;
    if (!rst && redirect_waiting) begin
      wait_cycles++;
      if (!wait_seen) wait_redirects++;
      if (m_axi_rvalid && m_axi_rready) wait_beats++;
      if (dut.fill_busy) wait_writes++;
      if (ftq_f0_valid || ftq_f0_pdr) fail("the FTQ offered F0 a request while a redirect waited");
      if (dut.redirect_read) fail($sformatf("redirect read while the redirect to %h waited", wait_target));
      if (ic_pkt_valid && ic_pkt_ptr == wait_ptr && ic_pkt_start == wait_target)
        fail($sformatf("packet of the redirect to %h before its transfer", wait_target));
    end
    // F1 is loaded in the cycle after a read
    if (!rst && wait_seen && dut.f1_valid_reg && dut.f1_ptr_reg == wait_ptr &&
        dut.f1_start_reg == wait_target)
      fail($sformatf("F1 loaded the redirect to %h while it waited", wait_target));
  end

  bit force_ready = 1'b1;

  always @(posedge clk) begin
    if (random_mode) dl_pkt_ready <= ($urandom_range(99) < ready_pct);
    else dl_pkt_ready <= force_ready;
  end

  // SCOREBOARD
  logic [49:0] fence_lines[$];  // lines rewritten by the next fence.i
  int packets = 0;
  int short_targets = 0;  // redirect targets handed over without their second line

  // VARIANT B ACTIVITY
  int buffer_uses = 0;
  int buffer_unused = 0;
  int moves = 0;
  int stale_moves = 0;

  always @(posedge clk) begin
    if (!rst) begin
      buffer_uses += int'(dut.u_refill.pb_first_use[0]) + int'(dut.u_refill.pb_first_use[1]);
      buffer_unused += int'(dut.u_refill.pb_unused_count);
      if (dut.u_refill.mv_start) moves++;
      if (fn_fencei && dut.move_live) stale_moves++;
    end
  end
  int fault_packets = 0;
  int error_faults = 0;
  int uncached_packets = 0;
  int redirects_checked = 0;
  int redirects_on_time = 0;
  int beats_at_redirect = 0;
  longint latency_cycle = -1;
  logic [PTR_W-1:0] latency_ptr;

  task automatic check_line(input logic [63:0] start, input bit high, input logic [1:0] fault);
    logic [63:0] line_va;
    logic [ 1:0] want;
    logic [55:0] pa;
    line_va = high ? {start[63:6] + 58'd1, 6'd0} : {start[63:6], 6'd0};
    want = line_fault(line_va);
    pa = pa_of(line_va);
    if (want != `DMI_FAULT_NONE) begin
      if (fault != want)
        fail($sformatf("block %h line %0d fault %0d, expected %0d", start, high, fault, want));
      return;
    end
    if (fault == `DMI_FAULT_ACCESS && error_marks.exists(
            pa[55:6]
        ) && error_marks[pa[55:6]] != 0) begin
      error_marks[pa[55:6]]--;
      error_faults++;
      return;
    end
    if (fault != `DMI_FAULT_NONE) begin
      fail($sformatf("block %h line %0d unexpected fault %0d", start, high, fault));
      return;
    end
    if (page_of(line_va) == UNCACHED_PAGE) uncached_packets++;
    for (int h = 0; h < 16; h++) begin
      logic [63:0] va = start + 64'(2 * h);
      if ((va[63:6] != start[63:6]) == high) begin
        logic [15:0] want_hw = mem_hw(pa_of(va));
        if (ic_pkt_data[h*16+:16] !== want_hw)
          fail($sformatf(
               "block %h halfword %0d is %h, expected %h", start, h, ic_pkt_data[h*16+:16], want_hw
               ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      if (ic_pkt_valid || m_axi_arvalid || m_axi_rready || ic_f0_ready || (|ic_tlb_valid))
        fail("a valid or ready output is high during reset");
      expected.delete();
      latency_cycle = -1;
    end else begin
      // packet
      if (ic_pkt_valid && dl_pkt_ready) begin
        block_t block;
        packets++;
        if (expected.size() == 0) begin
          fail($sformatf("packet %h with no block expected", ic_pkt_start));
        end else begin
          block = expected.pop_front();
          if (block.ptr != ic_pkt_ptr || block.start != ic_pkt_start)
            fail($sformatf(
                 "packet ptr %0d start %h, expected ptr %0d start %h",
                 ic_pkt_ptr,
                 ic_pkt_start,
                 block.ptr,
                 block.start
                 ));
          else begin
            bit crossing;
            bit window_crossing;
            bit long_last;
            // the block ends at its exit, and only bytes up to there are checked, or the second
            // line's too for a 32-bit instruction in the first line's last halfword
            long_last = ic_pkt_start[5:1] == 5'd31 && mem_hw(pa_of(ic_pkt_start))[1:0] == 2'b11;
            crossing = int'(ic_pkt_start[5:0]) + 2 * (int'(block.offset) + 1) > 64 || long_last;
            window_crossing = ic_pkt_start[5] && (ic_pkt_start[4:1] != 0);
            if (ic_pkt_fault_lo != 0) fault_packets++;
            check_line(ic_pkt_start, 1'b0, ic_pkt_fault_lo);
            // a redirect target may leave without a missing second line
            if (!ic_pkt_whole && crossing && ic_pkt_fault_hi == `DMI_FAULT_NONE) begin
              if (!block.target || long_last)
                fail($sformatf("block %h ptr %0d left without its second line", ic_pkt_start, ic_pkt_ptr));
              short_targets++;
            end else if (crossing && ic_pkt_fault_lo == `DMI_FAULT_NONE)
              check_line(ic_pkt_start, 1'b1, ic_pkt_fault_hi);
            if (window_crossing && !crossing && ic_pkt_fault_hi != `DMI_FAULT_NONE)
              fail($sformatf("block %h ends in its first line but reports fault %0d for the second",
                             ic_pkt_start, ic_pkt_fault_hi));
          end
        end
        // the block reaches D2 two cycles later, and its correction the cycle after,
        // unless a backend redirect drops the packet in its own cycle
        if (!ftq_flush_all && !pdr_due && (pdr_armed || (random_mode && $urandom_range(99) < pd_redirect_pct))) begin
          pdr_due = 1'b1;
          pdr_cycle = cycle + 3;
          pdr_ptr = ic_pkt_ptr;
          pdr_target = pdr_armed ? pdr_arm_target : random_target();
          pdr_check = pdr_armed && pdr_arm_check;
          pdr_armed = 1'b0;
        end
      end

      // redirect to packet in cycle 2
      if (latency_cycle >= 0 && cycle == latency_cycle + 2) begin
        redirects_checked++;
        if (ic_pkt_valid && ic_pkt_ptr == latency_ptr) redirects_on_time++;
        else fail($sformatf("redirect of cycle %0d has no packet in F2 in cycle 2", latency_cycle));
        latency_cycle = -1;
      end

      // flushes
      if (ftq_flush_all) begin
        expected.delete();
      end else if (ftq_partial_flush) begin
        while (expected.size() != 0 &&
               younger(expected[$].ptr, ftq_partial_flush_ptr)) void'(expected.pop_back());
      end
      if (fn_fencei) begin
        // the fenced code is rewritten now, so every later packet must hold the new data
        foreach (fence_lines[i])
        line_gen[fence_lines[i]] = (line_gen.exists(fence_lines[i]) ? line_gen[fence_lines[i]] :
                                    0) + 1;
        fence_lines.delete();
      end

      // a redirect target's exit arrives in the cycle after it
      if (ftq_target_exit_valid && expected.size() != 0) expected[0].offset = ftq_target_offset;
      if (ic_miss_parked && expected.size() != 0) expected[0].target = 1'b0;

      // accepted request
      if (ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect)) begin
        block_t block;
        block.ptr   = ftq_f0_ptr;
        block.start = ftq_f0_start;
        block.offset = ftq_f0_redirect ? 4'hf : ftq_f0_offset;
        block.target = ftq_f0_redirect;
        expected.push_back(block);
        if (ftq_f0_redirect && latency_flag) begin
          latency_cycle = cycle;
          latency_ptr   = ftq_f0_ptr;
          if (m_axi_rvalid && m_axi_rready) beats_at_redirect++;
        end
      end
    end
  end

  // TARGET 4: DEMAND MISS TO ARVALID
  typedef struct {
    bit active;
    longint alloc_cycle;
    logic [49:0] line;
    int blocked;
  } pending_t;
  pending_t pending[MSHR_COUNT];
  int demand_ars = 0;
  int abandoned_ars = 0;
  int reclaims_before_ar = 0;
  int reclaims_after_ar = 0;
  int max_latency = 0;
  int max_adjusted = 0;
  int blocked_cycles = 0;
  int late_ars = 0;
  bit arready_high_phase = 1'b0;
  int high_ars = 0;
  int max_latency_high = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (pending[i]) pending[i].active = 1'b0;
    end else begin
      for (int i = 0; i < MSHR_COUNT; i++)
        if (dut.u_refill.u_miss.reclaim_now[i]) begin
          if (dut.u_refill.u_miss.data_st[i]) reclaims_after_ar++;
          else reclaims_before_ar++;
        end
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (pending[i].active) begin
          if (m_axi_arvalid && int'(m_axi_arid) == i && m_axi_araddr[55:6] == pending[i].line) begin
            int latency;
            int adjusted;
            latency  = int'(cycle - pending[i].alloc_cycle);
            adjusted = latency - pending[i].blocked;
            demand_ars++;
            if (latency > max_latency) max_latency = latency;
            if (adjusted > max_adjusted) max_adjusted = adjusted;
            blocked_cycles += pending[i].blocked;
            if (arready_high_phase) begin
              high_ars++;
              if (latency > max_latency_high) max_latency_high = latency;
            end
            if (adjusted > 2) begin
              late_ars++;
              fail($sformatf("demand AR on ID %0d came %0d cycles after detection", i, adjusted));
            end
            pending[i].active = 1'b0;
          end else if (!dut.u_refill.u_miss.demand_reg[i]) begin
            // abandoned by a redirect, so the MSHR is a prefetch now
            abandoned_ars++;
            pending[i].active = 1'b0;
          end else if (m_axi_arvalid && int'(m_axi_arid) != i &&
                       (!m_axi_arready || dut.u_refill.u_miss.demand_reg[m_axi_arid])) begin
            // an earlier AR holds the channel, or an older demand AR goes first
            pending[i].blocked++;
          end
        end
      end
      if (dut.lk_fire) begin
        for (int k = 0; k < 2; k++) begin
          if (dut.lk_alloc[k]) begin
            logic [49:0] line;
            int idx;
            line = k ? dut.line_hi : dut.line_lo;
            idx  = int'(dut.lk_idx[k*IDX_W+:IDX_W]);
            if (line[49:6] != DENY_PPN) begin
              pending[idx].active = 1'b1;
              pending[idx].alloc_cycle = cycle;
              pending[idx].line = line;
              pending[idx].blocked = 0;
            end
          end
        end
      end
    end
  end

  // TRACE
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && !rst) begin
      if (m_axi_arvalid && m_axi_arready)
        $display("%0d AR id %0d addr %h cache %b", cycle, m_axi_arid, m_axi_araddr, m_axi_arcache);
      if (m_axi_rvalid && m_axi_rready)
        $display("%0d R id %0d last %0d resp %0d", cycle, m_axi_rid, m_axi_rlast, m_axi_rresp);
      if (ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect))
        $display(
            "%0d F0 ptr %0d start %h redirect %0d", cycle, ftq_f0_ptr, ftq_f0_start, ftq_f0_redirect
        );
      if (ic_pkt_valid && dl_pkt_ready)
        $display(
            "%0d PKT ptr %0d start %h faults %0d %0d",
            cycle,
            ic_pkt_ptr,
            ic_pkt_start,
            ic_pkt_fault_lo,
            ic_pkt_fault_hi
        );
      if (ftq_flush_all || ftq_partial_flush || fn_fencei)
        $display(
            "%0d FLUSH all %0d valid %0d ptr %0d fence %0d",
            cycle,
            ftq_flush_all,
            ftq_partial_flush,
            ftq_partial_flush_ptr,
            fn_fencei
        );
    end
  end

  // a demand parked because every way of its set was held
  bit waited_for_way = 1'b0;
  always @(posedge clk) if (!rst && dut.park_active_reg && dut.park_any_reg) waited_for_way <= 1'b1;

  // HELPERS
  task automatic step(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic push_cmd(input cmd_kind_t kind, input logic [63:0] start, input bit check = 1'b0);
    cmd_t cmd;
    cmd.kind = kind;
    cmd.start = start;
    cmd.check_latency = check;
    cmd.offset = 4'hf;
    cmds.push_back(cmd);
  endtask

  task automatic push_exit(input cmd_kind_t kind, input logic [63:0] start, input logic [3:0] offset,
                           input bit check = 1'b0);
    cmd_t cmd;
    cmd.kind = kind;
    cmd.start = start;
    cmd.check_latency = check;
    cmd.offset = offset;
    cmds.push_back(cmd);
  endtask

  task automatic run_block(input logic [63:0] start, input int blocks);
    push_cmd(CMD_REDIRECT, start);
    for (int i = 1; i < blocks; i++) push_cmd(CMD_REQ, start + 64'(32 * i));
  endtask

  task automatic wait_idle(input string phase, input int limit = 20000);
    int waited = 0;
    while (waited < limit && (cmds.size() != 0 || ftq_f0_valid || expected.size() != 0 ||
                              dut.mshr_live != 0 || bursts.size() != 0 || pf_valid || pdr_due ||
                              wait_left != 0)) begin
      step(1);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf(
           "%s: no progress, %0d blocks and %0d bursts left", phase, expected.size(), bursts.size()
           ));
    pdr_armed = 1'b0;
    step(4);
  endtask

  int pf_waited = 0;  // cycles the latest prefetch request waited for acceptance

  task automatic prefetch(input logic [49:0] line, input logic [7:0] set);
    int waited = 0;
    @(negedge clk);
    pf_line  = line;
    pf_set   = set;
    pf_valid = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!dut.u_refill.pf_req_accept && waited < 2000);
    if (trace) $display("%0d PF line %h set %0d accepted after %0d", cycle, line, set, waited);
    pf_waited = waited;
    @(negedge clk);
    pf_valid = 1'b0;
    if (waited >= 2000) fail("prefetch request never accepted");
  endtask

  // Fill the prefetch buffer with lines 0 to 15 of a page, one at a time
  task automatic fill_buffer(input int page, input string name);
    for (int i = 0; i < 16; i++) begin
      prefetch(50'(pa_of(va_at(page, i, 0)) >> 6), set_of(va_at(page, i, 0)));
      wait_idle(name);
    end
  endtask

  task automatic reset_dut(input int cycles);
    rst <= 1'b1;
    step(cycles);
    rst <= 1'b0;
  endtask

  function automatic logic [7:0] set_of(input logic [63:0] va);
    return va[13:6];
  endfunction

  // DIRECTED TESTS
  task automatic test_basic();
    run_block(va_at(0, 0, 0), 8);
    wait_idle("basic cold");
    run_block(va_at(0, 0, 0), 8);
    run_block(va_at(0, 1, 62), 2);
    wait_idle("basic warm");
  endtask

  // Review row 1: redirect to a hitting block while R beats arrive
  task automatic test_redirect_beats();
    int offsets[8] = '{0, 2, 30, 32, 34, 58, 60, 62};
    force_ready = 1'b1;
    rvalid_pct  = 100;
    // warm the two lines of the target and the page-crossing pair
    run_block(va_at(3, 5, 0), 4);
    wait_idle("row 1 warm");
    run_block(va_at(3, 63, 0), 4);
    wait_idle("row 1 warm");
    foreach (offsets[i]) begin
      for (int pair = 0; pair < 2; pair++) begin
        logic [63:0] target = pair ? va_at(3, 63, offsets[i]) : va_at(3, 5, offsets[i]);
        int waited = 0;
        l2_hold = 1'b1;
        push_cmd(CMD_REDIRECT, va_at(5, 10 + 4 * i + 2 * pair, 10));
        do begin
          @(negedge clk);
          waited++;
        end while (!(bursts.size() != 0 && bursts[0].ready_at < cycle) && waited < 500);
        if (waited >= 500) fail("row 1: the cold miss sent no AR");
        if (i % 2) begin
          // A predecode correction restarts F0 three cycles after its block's
          // packet, so a hitting block is fetched and the hold is released for
          // the beat to meet the correction's read.
          push_cmd(CMD_PD_REDIRECT, target, 1'b1);
          push_cmd(CMD_REDIRECT, va_at(3, 6, 0));
          waited = 0;
          while (!pdr_due && waited < 500) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 500) fail("row 1: the corrected block was not delivered");
          while (cycle + 1 < pdr_cycle) @(negedge clk);
          l2_hold = 1'b0;
        end else begin
          // beats and the redirect reach the block in the same cycle
          l2_hold = 1'b0;
          push_cmd(CMD_REDIRECT, target, 1'b1);
        end
        step(6);
        wait_idle("row 1");
      end
    end
    rvalid_pct = 80;
    if (beats_at_redirect == 0) fail("no R beat coincided with a checked redirect");
  endtask

  // Variant B: redirects to a block held in the prefetch buffer are in F2 in
  // cycle 2, and both lines move into the L1I
  task automatic test_buffer_hit();
    logic [63:0] target = va_at(23, 7, 40);
    logic [63:0] second = va_at(23, 8, 0);
    int moves_before;
    int uses_before;
    int ars_before;
    force_ready = 1'b1;
    present[23] = 1'b1;
    prefetch(50'(pa_of(target) >> 6), set_of(target));
    prefetch(50'(pa_of(second) >> 6), set_of(second));
    wait_idle("buffer fill");
    moves_before = moves;
    uses_before  = buffer_uses;
    ars_before   = ar_total;
    for (int i = 0; i < 3; i++) begin
      push_cmd(CMD_REDIRECT, target, 1'b1);
      step(6);
      wait_idle("buffer hit");
    end
    if (buffer_uses - uses_before != 2) fail("a buffered line was not counted once on first use");
    if (moves - moves_before != 2) fail("the two buffered lines did not move");
    if (ar_total != ars_before) fail("a buffered line was requested again");
  endtask

  // Review row 2: five or more misses to one set, bursts interleaved
  task automatic test_one_set();
    logic [63:0] lines[4];
    l2_latency_min = 30;
    l2_latency_max = 40;
    for (int i = 0; i < 4; i++) lines[i] = va_at(4 * i + 1, 9, 6);
    // two prefetches and then demand misses abandoned by redirects, all in one set
    prefetch({PREFETCH_PPN, 6'd1}, set_of(lines[0]));
    prefetch({PREFETCH_PPN, 6'd2}, set_of(lines[0]));
    for (int i = 0; i < 4; i++) present[4*i+1] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      int waited = 0;
      push_cmd(CMD_REDIRECT, lines[i]);
      step(2);
      while (!ic_miss_parked && waited < 100) begin
        step(1);
        waited++;
      end
      step(1);
    end
    push_cmd(CMD_REDIRECT, va_at(1, 9, 0));
    wait_idle("row 2 misses");
    // In variant B the prefetches fill the buffer and hold no way
    if (VARIANT == 0 && !waited_for_way) fail("row 2: no demand waited for a free way");
    l2_latency_min = 14;
    for (int i = 0; i < 4; i++) run_block(lines[i] - 64'd6, 2);
    wait_idle("row 2 check");
  endtask

  // Review row 6: fence.i with misses in flight to the fenced lines
  task automatic test_fence_in_flight();
    logic [63:0] code = va_at(6, 10, 0);
    int ars_x;
    int ars_y;
    l2_latency_min = 25;
    l2_latency_max = 40;
    run_block(code, 1);
    step(3);
    prefetch(pa_of(code + 64'd64) >> 6, set_of(code + 64'd64));
    step(4);
    fence_lines.push_back(pa_of(code) >> 6);
    fence_lines.push_back(pa_of(code + 64'd64) >> 6);
    ars_x = ar_count.exists(pa_of(code) >> 6) ? ar_count[pa_of(code)>>6] : 0;
    ars_y = ar_count.exists(pa_of(code + 64'd64) >> 6) ? ar_count[pa_of(code+64'd64)>>6] : 0;
    push_cmd(CMD_FENCE, '0);
    step(3);
    // wake_on_free and stale_then_demand: both lines wait for their stale MSHR
    run_block(code, 4);
    wait_idle("row 6 fenced fetch");
    if (ar_count[pa_of(code)>>6] != ars_x + 1 || ar_count[pa_of(code+64'd64)>>6] != ars_y + 1)
      fail("a line fenced in flight was not fetched again exactly once");
    run_block(code, 4);
    wait_idle("row 6 refetch");
    l2_latency_min = 14;
  endtask

  // Review row 9 and protection corners: denied, faulting and uncached lines
  task automatic test_protection();
    int ar_before;
    run_block(va_at(DENY_PAGE, 4, 0), 2);
    wait_idle("row 9 denied");
    run_block(va_at(DENY_PAGE - 1, 63, 40), 1);  // uncached then denied
    run_block(va_at(UNCACHED_PAGE - 1, 63, 40), 1);  // cached then uncached
    run_block(va_at(FAULT_PAGE - 1, 63, 40), 1);  // denied then faulting
    run_block(va_at(FAULT_PAGE, 63, 40), 1);
    run_block(va_at(ALIAS_PAGE, 63, 40), 1);  // alias then ordinary
    run_block(va_at(PAGES - 1, 63, 40), 1);  // ordinary then unmapped
    wait_idle("page crossings");
    ar_before = ar_count.exists(pa_of(va_at(UNCACHED_PAGE, 7, 0)) >> 6) ?
        ar_count[pa_of(va_at(UNCACHED_PAGE, 7, 0))>>6] : 0;
    for (int i = 0; i < 3; i++) begin
      run_block(va_at(UNCACHED_PAGE, 7, 4), 1);
      wait_idle("uncached");
    end
    if (ar_count[pa_of(va_at(UNCACHED_PAGE, 7, 0))>>6] != ar_before + 3)
      fail("an uncached line was fetched from the cache instead of memory");
  endtask

  // A block whose first line faults leaves its second line unused, and a later
  // block in that uncached line must fetch it again rather than take that copy.
  task automatic test_uncached_after_fault();
    logic [49:0] second;
    int ar_before;
    second = pa_of(va_at(UNCACHED_PAGE, 10, 0)) >> 6;
    force_error_line = pa_of(va_at(UNCACHED_PAGE, 9, 0)) >> 6;
    force_error = 1'b1;
    ar_before = ar_count.exists(second) ? ar_count[second] : 0;
    run_block(va_at(UNCACHED_PAGE, 9, 40), 2);
    wait_idle("uncached first line error");
    force_error = 1'b0;
    if (!ar_count.exists(second) || ar_count[second] != ar_before + 2)
      fail("an uncached line fetched for a faulting block was delivered to the next block");
  endtask

  // Review row 10: back-to-back redirects during misses with every prefetch MSHR busy
  task automatic test_redirect_storm(input bit high);
    l2_latency_min = 30;
    l2_latency_max = 40;
    if (high) begin
      arready_pct = 100;
      arready_high_phase = 1'b1;
    end
    run_block(va_at(3, 6, 0), 1);
    wait_idle("row 10 warm");
    for (int k = 0; k < 3; k++) present[20+k] = 1'b1;
    l2_latency_min = 40;
    for (int i = 0; i < PF_MSHR_CAP; i++) prefetch({PREFETCH_PPN + 44'(1 + high), 6'(i)}, 8'(i));
    // two abandoned blocks that miss on both lines take the demand reserve, so
    // the third block finds no free MSHR
    for (int k = 0; k < 3; k++) begin
      push_cmd(CMD_REDIRECT, va_at(20 + k, 50 + 2 * high, 40));
      step(3);
    end
    l2_latency_min = 30;
    for (int i = 0; i < 24; i++) begin
      logic [63:0] line = va_at(8 + i % 8, 30 + i + 2 * high, 2 * i);
      if (i % 3 == 2) begin
        // a predecode correction of a hitting block drops the miss behind it
        push_cmd(CMD_PD_REDIRECT, line);
        push_cmd(CMD_REDIRECT, va_at(3, 6, 0));
        push_cmd(CMD_REQ, va_at(8 + i % 8, 31 + i + 2 * high, 2 * i));
        step(6);
      end else begin
        push_cmd(CMD_REDIRECT, line);
        step(1 + i % 3);
      end
    end
    wait_idle("row 10 storm");
    arready_pct = 80;
    arready_high_phase = 1'b0;
    l2_latency_min = 14;
    for (int i = 0; i < 24; i++) run_block(va_at(8 + i % 8, 30 + i + 2 * high, 2 * i), 1);
    wait_idle("row 10 check");
  endtask

  // Every MSHR in flight: prefetches at the cap and abandoned demand misses,
  // first with no AR accepted and then with every AR out, and a redirect to a
  // missing line after each abandon
  task automatic test_reclaim();
    int before_ar = reclaims_before_ar;
    int after_ar = reclaims_after_ar;
    // translate the pages first, so that every redirect below misses at once
    for (int page = 20; page < 24; page++) run_block(va_at(page, 63, 0), 1);
    wait_idle("reclaim pages");
    l2_latency_min = 150;
    l2_latency_max = 160;
    for (int round = 0; round < 2; round++) begin
      arready_pct = round == 0 ? 0 : 100;
      step(2);
      for (int i = 0; i < PF_MSHR_CAP; i++) prefetch({PREFETCH_PPN + 44'(6 + round), 6'(i)}, 8'(40 + i));
      for (int i = 0; i < 10; i++) begin
        push_cmd(CMD_REDIRECT, va_at(20 + i % 4, 16 * round + i, 0));
        step(4);
      end
      arready_pct = 100;
      wait_idle("reclaim");
      for (int i = 0; i < 10; i++) run_block(va_at(20 + i % 4, 16 * round + i, 0), 1);
      wait_idle("reclaim check");
    end
    $display("reclaim: %0d MSHRs reclaimed before their AR, %0d after", reclaims_before_ar - before_ar,
             reclaims_after_ar - after_ar);
    if (reclaims_before_ar == before_ar) fail("reclaim: no MSHR was reclaimed before its AR");
    if (reclaims_after_ar == after_ar) fail("reclaim: no MSHR was reclaimed after its AR");
    arready_pct = 80;
    l2_latency_min = 14;
    l2_latency_max = 40;
  endtask

  // A demand that finds a prefetch in flight merges into it
  task automatic test_merge();
    logic [63:0] code = va_at(7, 40, 0);
    int ar_before;
    l2_latency_min = 30;
    prefetch(pa_of(code) >> 6, set_of(code));
    ar_before = ar_count.exists(pa_of(code) >> 6) ? ar_count[pa_of(code)>>6] : 0;
    step(2);
    run_block(code, 2);
    wait_idle("merge");
    if (ar_count[pa_of(code)>>6] != ar_before + 1)
      fail("a demand for a prefetched line sent a second AR");
    l2_latency_min = 14;
  endtask

  // A demand that merges into an abandoned demand miss is neither late nor a
  // prefetch completion, even after a prefetch has started on another MSHR
  task automatic test_abandoned_merge();
    logic [63:0] code = va_at(9, 52, 0);
    logic [49:0] line = pa_of(code) >> 6;
    int idx = -1;
    int ars;
    int waited = 0;
    int done_before = pf_done_count;
    bit merged = 1'b0;
    l2_latency_min = 150;
    l2_latency_max = 160;
    present[9] = 1'b1;
    ars = ar_count.exists(line) ? ar_count[line] : 0;
    run_block(code, 1);
    do begin
      @(negedge clk);
      waited++;
    end while (!(dut.lk_fire && dut.lk_alloc[0] && dut.line_lo == line) && waited < 500);
    if (waited >= 500) fail("abandoned_merge: the demand never allocated");
    idx = int'(dut.lk_idx[0+:IDX_W]);

    // abandon the parked block with a redirect to a warm block
    step(2);
    push_cmd(CMD_REDIRECT, va_at(0, 0, 0));
    waited = 0;
    while (dut.u_refill.u_miss.demand_reg[idx] && waited < 200) begin
      step(1);
      waited++;
    end
    if (waited >= 200 || !dut.mshr_live[idx])
      fail("abandoned_merge: the demand miss did not become a prefetch");
    prefetch({PREFETCH_PPN + 44'd9, 6'd3}, 8'd77);

    // the same line again, while its MSHR still waits for data
    run_block(code, 1);
    waited = 0;
    while (!merged && waited < 500) begin
      @(negedge clk);
      merged = dut.lk_fire && dut.lk_need[0] && dut.line_lo == line && dut.mshr_live[idx];
      waited++;
    end
    if (!merged) fail("abandoned_merge: the second demand did not meet the abandoned MSHR");
    wait_idle("abandoned_merge");
    if (ar_count[line] != ars + 1) fail("abandoned_merge: the line got more than one AR");
    // only the prefetch that the testbench started completes as one
    if (pf_done_count != done_before + 1)
      fail($sformatf("abandoned_merge: %0d prefetch completions, expected 1",
                     pf_done_count - done_before));
    l2_latency_min = 14;
    l2_latency_max = 40;
  endtask

  // An idle fetch pipeline translates nothing, also after a block that
  // crossed a page left F1
  task automatic test_idle_lookup();
    int lookups = 0;
    run_block(va_at(3, 63, 62), 1);
    wait_idle("idle lookup");
    run_block(va_at(3, 63, 62), 1);
    wait_idle("idle lookup warm");
    repeat (20) begin
      @(negedge clk);
      if (ic_tlb_valid != 2'b00) lookups++;
    end
    if (lookups != 0)
      fail($sformatf("idle lookup: %0d cycles of ITLB lookups with no block to fetch", lookups));
  endtask

  // A block whose exit lies in its first line, the last line of a page. The
  // second line is missing and the next page is out of the ITLB, so the block
  // must hit with no AR for the second line and no walk of the second page,
  // both when read from the queue and as a redirect target whose exit comes a
  // cycle late.
  int exit_watch_ars = 0;
  logic [43:0] exit_watch_ppn = '1;

  always @(posedge clk)
    if (!rst && m_axi_arvalid && m_axi_arready && m_axi_araddr[55:12] == exit_watch_ppn)
      exit_watch_ars++;

  task automatic test_exit_first_line();
    logic [63:0] code = va_at(22, 63, 48);
    int packets_before;
    int checked_before;
    int on_time_before;
    int withdrawn_before;
    reset_dut(4);
    step(2);
    exit_watch_ppn = ppn_of(23);
    exit_watch_ars = 0;
    walks_of[23] = 0;
    withdrawn_before = walks_withdrawn;
    // cold: the first line misses and fills, from the queue with the jump at offset 1
    run_block(va_at(22, 0, 0), 1);
    wait_idle("exit in first line, page walk");
    push_exit(CMD_REQ, code, 4'd1);
    wait_idle("exit in first line, cold");
    // warm: from the queue, then as a redirect target checked for cycle 2
    packets_before = packets;
    checked_before = redirects_checked;
    on_time_before = redirects_on_time;
    push_exit(CMD_REQ, code, 4'd1);
    wait_idle("exit in first line, warm");
    push_exit(CMD_REDIRECT, code, 4'd7, 1'b1);
    wait_idle("exit in first line, redirect");
    if (packets - packets_before != 2)
      fail($sformatf("exit in first line: %0d packets, expected 2", packets - packets_before));
    if (redirects_checked - checked_before != 1 || redirects_on_time - on_time_before != 1)
      fail("exit in first line: the redirect target had no packet in cycle 2");
    if (exit_watch_ars != 0)
      fail($sformatf("exit in first line: %0d ARs for the unneeded second line", exit_watch_ars));
    if (present[23] || walks_of[23] > walks_withdrawn - withdrawn_before)
      fail($sformatf("exit in first line: %0d walks of the unneeded second page, %0d withdrawn",
                     walks_of[23], walks_withdrawn - withdrawn_before));
    $display("exit in first line: %0d walks of the second page started, %0d withdrawn",
             walks_of[23], walks_withdrawn - withdrawn_before);
    // a block that ends one halfword later reaches the second line and fetches it
    push_exit(CMD_REQ, code, 4'd8);
    wait_idle("exit in second line");
    if (exit_watch_ars != 1 || !present[23])
      fail($sformatf("exit in second line: %0d ARs and page present %0d, expected 1 and 1",
                     exit_watch_ars, present[23]));
  endtask

  // A block that starts in the last halfword of a page's last line, with its
  // exit at offset 0. A 32-bit instruction there ends in the next line, so the
  // block must wait for the second line and the second page, both when read
  // from the queue and as a redirect target.
  // A block at a page's last halfword with its exit there reads the next line only for a 32-bit
  // instruction, and looks up and walks the next page either way
  task automatic test_last_halfword_start();
    logic [63:0] code = va_at(22, 63, 62);
    int packets_before;
    for (int run = 0; run < 4; run++) begin
      bit redirect = run[0];
      bit long_last = !run[1];
      reset_dut(4);
      step(2);
      fixed_hw[pa_of(code)] = long_last ? 16'h0003 : 16'h0001;
      exit_watch_ppn = ppn_of(23);
      exit_watch_ars = 0;
      run_block(va_at(22, 63, 0), 1);
      wait_idle("last halfword start, first line");
      packets_before = packets;
      push_exit(redirect ? CMD_REDIRECT : CMD_REQ, code, 4'd0);
      wait_idle("last halfword start");
      // only the 32-bit instruction waits for the walk
      if (packets - packets_before != 1 || exit_watch_ars != int'(long_last) || (long_last && !present[23]))
        fail($sformatf(
             "last halfword start (redirect %0d, 32-bit %0d): %0d packets, %0d ARs, page present %0d, expected 1, %0d and %0d",
             redirect,
             long_last,
             packets - packets_before,
             exit_watch_ars,
             present[23],
             long_last,
             long_last
             ));
      fixed_hw.delete(pa_of(code));
    end
  endtask

  // probe_beside_demand: a prefetch of the line that F2 allocates in the same cycle
  task automatic test_probe_beside_demand();
    logic [63:0] code = va_at(10, 50, 8);
    logic [49:0] line = pa_of(code) >> 6;
    int ars;
    int waited = 0;
    ars = ar_count.exists(line) ? ar_count[line] : 0;
    run_block(code, 1);
    do begin
      @(negedge clk);
      waited++;
    end while (!(dut.lk_fire && dut.lk_need[0] && dut.line_lo == line) && waited < 500);
    if (waited >= 500) fail("probe_beside_demand: the demand never missed");
    pf_line  = line;
    pf_set   = set_of(code);
    pf_valid = 1'b1;
    @(posedge clk);
    if (dut.u_refill.pf_req_accept)
      fail("probe_beside_demand: prefetch allocated beside a demand allocation");
    @(negedge clk);
    pf_valid = 1'b0;
    wait_idle("probe_beside_demand");
    if (ar_count[line] != ars + 1) fail("probe_beside_demand: the line got more than one AR");
  endtask

  // A demand AR goes ahead of prefetch ARs that are not yet on the channel
  task automatic test_demand_first();
    int waited = 0;
    arready_pct = 0;
    l2_latency_min = 30;
    step(2);
    for (int i = 0; i < 4; i++) prefetch({PREFETCH_PPN + 44'd5, 6'(i)}, 8'(100 + i));
    present[11] = 1'b1;
    push_cmd(CMD_REDIRECT, va_at(11, 33, 4));
    while (!(dut.lk_fire && dut.lk_alloc != 2'b00) && waited < 200) begin
      step(1);
      waited++;
    end
    if (waited >= 200) fail("demand first: the demand never allocated");
    step(5);
    arready_pct = 100;
    wait_idle("demand first");
    arready_pct = 80;
    l2_latency_min = 14;
  endtask

  // A victim is never a way that a live MSHR of the set holds, even after
  // hits have turned the PLRU back towards it
  task automatic test_victim_after_hits();
    logic [63:0] resident[3];
    logic [63:0] abandoned = va_at(2, 20, 0);
    logic [63:0] demand = va_at(22, 20, 0);
    int waited = 0;
    for (int i = 0; i < 3; i++) resident[i] = va_at(4 * i + 6, 20, 0);
    foreach (present[i]) present[i] = (i != FAULT_PAGE);
    l2_latency_min = 35;
    // three lines fill three ways, so PLRU points at the fourth
    for (int i = 0; i < 3; i++) begin
      run_block(resident[i], 1);
      wait_idle("victim warm");
    end
    // a demand miss takes the fourth way and is abandoned in flight
    push_cmd(CMD_REDIRECT, abandoned);
    while (!(dut.lk_fire && dut.lk_alloc != 2'b00) && waited < 200) begin
      step(1);
      waited++;
    end
    // hits on the other three ways turn PLRU back to the held way
    for (int i = 0; i < 3; i++) push_cmd(i == 0 ? CMD_REDIRECT : CMD_REQ, resident[i]);
    push_cmd(CMD_REQ, demand);
    wait_idle("victim after hits");
    for (int i = 0; i < 3; i++) run_block(resident[i], 1);
    run_block(abandoned, 1);
    run_block(demand, 1);
    wait_idle("victim check");
    l2_latency_min = 14;
  endtask

  // A lookup held in F1 by backpressure while its line fills must not
  // allocate a second MSHR for that line
  task automatic test_stalled_lookup();
    logic [63:0] warm = va_at(12, 40, 0);
    logic [63:0] code = va_at(12, 41, 0);
    logic [49:0] line = pa_of(code) >> 6;
    int ars;
    int waited = 0;
    present[12] = 1'b1;
    run_block(warm, 1);
    wait_idle("stall warm");
    ars = ar_count.exists(line) ? ar_count[line] : 0;
    rvalid_pct = 100;
    l2_hold = 1'b1;
    prefetch(line, set_of(code));
    while (!(bursts.size() != 0 && bursts[0].ready_at < cycle) && waited < 500) begin
      step(1);
      waited++;
    end
    force_ready = 1'b0;
    push_cmd(CMD_REDIRECT, warm);
    push_cmd(CMD_REQ, code);
    step(4);
    l2_hold = 1'b0;
    step(12);
    force_ready = 1'b1;
    wait_idle("stalled lookup");
    if (ar_count[line] != ars + 1) fail("a lookup held across a fill allocated a second MSHR");
    rvalid_pct = 80;
  endtask

  // Target 4 beside a refill's last write: a backend redirect in cycle 0 holds back the last
  // write of a refill of line A, which then sets A's valid bit in cycle 1. The block of A is
  // abandoned by the redirect and its MSHR still fills the way. With own = 0 the target is line
  // B of A's set, which must allocate in its first F2 lookup (cycle 2) and show ARVALID by cycle
  // 4. With own = 1 the target starts in line A and crosses into line C: A is marked for replay
  // and must get no second AR, while C must allocate in cycle 2 and show ARVALID by cycle 4.
  int replayed_lines = 0;
  always @(posedge clk) if (!rst && dut.f2_valid_reg) replayed_lines += $countones(dut.lk_replay);

  task automatic test_line_fill(input bit own);
    logic [63:0] fill_va = own ? va_at(13, 46, 0) : va_at(13, 44, 0);
    logic [63:0] target = own ? va_at(13, 46, 40) : va_at(1, 44, 0);
    logic [49:0] fill_line = pa_of(fill_va) >> 6;
    logic [49:0] target_line = own ? pa_of(target + 64'd64) >> 6 : pa_of(target) >> 6;
    logic [7:0] set = set_of(fill_va);
    string name = own ? "own line fill" : "other line fill";
    longint redirect_cycle;
    longint ar_cycle;
    int waited = 0;
    bit allocated;
    bit window_write;
    present[13] = 1'b1;
    present[1] = 1'b1;
    force_ready = 1'b1;
    rvalid_pct = 100;
    l2_hold = 1'b1;
    run_block(fill_va, 1);
    while (!(bursts.size() != 0 && bursts[0].ready_at < cycle) && waited < 500) begin
      step(1);
      waited++;
    end
    if (waited >= 500) fail($sformatf("%s: the miss of line A sent no AR", name));
    // Release the burst and redirect in the cycle after A's first write, so that the redirect
    // read holds back the second write for one cycle.
    @(negedge clk);
    l2_hold = 1'b0;
    waited = 0;
    while (!(dut.fill_valid_clr && dut.fill_set == set) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 200) fail($sformatf("%s: line A was never written", name));
    push_cmd(CMD_REDIRECT, target);
    @(posedge clk);
    @(negedge clk);
    redirect_cycle = cycle;
    if (!(ftq_f0_valid && ftq_f0_redirect && ftq_flush_all))
      fail($sformatf("%s: the redirect did not transfer in the cycle planned", name));
    @(negedge clk);
    window_write = dut.fill_valid_set && dut.fill_set == set;
    @(negedge clk);
    if (own)
      allocated = dut.f2_valid_reg && dut.lk_fire && dut.lk_alloc == 2'b10 &&
          dut.lk_replay == 2'b01 && dut.line_hi == target_line;
    else
      allocated = dut.f2_valid_reg && dut.lk_fire && dut.lk_alloc[0] &&
          dut.lk_replay == 2'b00 && dut.line_lo == target_line;
    ar_cycle = -1;
    for (int k = 0; k < 3 && ar_cycle < 0; k++) begin
      if (m_axi_arvalid && m_axi_araddr[55:6] == target_line) ar_cycle = cycle;
      else @(negedge clk);
    end
    $display("%s: window write %0d, allocation in cycle 2 %0d, ARVALID in cycle %0d", name,
             window_write, allocated, ar_cycle < 0 ? -1 : int'(ar_cycle - redirect_cycle));
    if (!window_write) fail($sformatf("%s: line A's last write did not land in cycle 1", name));
    if (!allocated) fail($sformatf("%s: the target's miss did not allocate in its first F2 lookup", name));
    if (ar_cycle < 0 || ar_cycle - redirect_cycle > 4)
      fail($sformatf("%s: no ARVALID for the target by cycle 4", name));
    wait_idle(name);
    if (ar_count[fill_line] != 1) fail($sformatf("%s: line A was requested again", name));
    rvalid_pct = 80;
  endtask

  // A replay beside a stream of prefetch refill beats: the redirect target is line A alone, whose
  // last write lands in cycle 1, so the target is marked and replays. Six prefetch bursts follow
  // A's back to back, so a refill write is due in every cycle from cycle 1 to past cycle 10. The
  // replay's read must still take the macro port in cycle 4 and the packet be in F2 in cycle 6.
  task automatic test_replay_beside_prefetch();
    logic [63:0] target = va_at(13, 48, 0);
    logic [49:0] target_line = pa_of(target) >> 6;
    logic [7:0] set = set_of(target);
    logic [PTR_W-1:0] target_ptr;
    longint redirect_cycle;
    longint packet_cycle;
    int waited = 0;
    bit window_write;
    present[13] = 1'b1;
    force_ready = 1'b1;
    rvalid_pct = 100;
    arready_pct = 100;
    l2_hold = 1'b1;
    l2_first = 1'b1;
    l2_first_line = target_line;
    run_block(target, 1);
    while (ar_count.exists(target_line) == 0 && waited < 500) begin
      step(1);
      waited++;
    end
    for (int i = 0; i < 6; i++) prefetch({PREFETCH_PPN + 44'd6, 6'(8 + i)}, 8'(200 + i));
    waited = 0;
    while (bursts.size() < 7 && waited < 500) begin
      step(1);
      waited++;
    end
    foreach (bursts[i]) while (bursts[i].ready_at >= cycle) step(1);
    @(negedge clk);
    l2_hold = 1'b0;
    waited = 0;
    while (!(dut.fill_valid_clr && dut.fill_set == set) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 200) fail("replay beside prefetch: line A was never written");
    push_cmd(CMD_REDIRECT, target);
    @(posedge clk);
    @(negedge clk);
    redirect_cycle = cycle;
    target_ptr = ftq_f0_ptr;
    if (!(ftq_f0_valid && ftq_f0_redirect && ftq_flush_all))
      fail("replay beside prefetch: the redirect did not transfer in the cycle planned");
    @(negedge clk);
    window_write = dut.fill_valid_set && dut.fill_set == set;
    packet_cycle = -1;
    for (int k = 0; k < 12 && packet_cycle < 0; k++) begin
      @(negedge clk);
      if (ic_pkt_valid && ic_pkt_ptr == target_ptr) packet_cycle = cycle;
    end
    $display("replay beside prefetch: window write %0d, packet in F2 in cycle %0d", window_write,
             packet_cycle < 0 ? -1 : int'(packet_cycle - redirect_cycle));
    if (!window_write) fail("replay beside prefetch: line A's last write did not land in cycle 1");
    if (packet_cycle < 0 || packet_cycle - redirect_cycle > 6)
      fail("replay beside prefetch: the replayed target was not in F2 by cycle 6");
    l2_first = 1'b0;
    wait_idle("replay beside prefetch");
    if (ar_count[target_line] != 1) fail("replay beside prefetch: line A was requested again");
    rvalid_pct = 80;
    arready_pct = 80;
  endtask

  // Reset with bursts in flight and an access in the first cycle after reset
  task automatic test_reset();
    random_mode = 1'b1;
    do step(1); while (!(bursts.size() != 0 && m_axi_rvalid));
    random_mode = 1'b0;
    cmds.delete();
    pf_valid <= 1'b0;
    rst <= 1'b1;
    step(3);
    // the request is on the port in the first cycle after reset
    @(negedge clk);
    rst = 1'b0;
    ftq_f0_valid = 1'b1;
    ftq_f0_redirect = 1'b0;
    ftq_f0_ptr = next_ptr;
    ftq_f0_start = va_at(2, 3, 6);
    next_ptr = next_ptr + 1'b1;
    @(posedge clk);
    if (!ic_f0_ready) fail("fetch not ready in the first cycle after reset");
    push_cmd(CMD_REQ, va_at(2, 3, 38));
    wait_idle("after reset");
  endtask

  // VARIANT B: FENCE.I BETWEEN THE WRITES OF A MOVE
  // Armed by the test, the watcher raises fence.i a set number of cycles after the first move
  // write, so that it meets the first write (0), the second (1) or falls after both (2).
  logic [49:0] move_fence_line;
  bit move_fence_armed = 1'b0;
  int move_fence_offset = 0;
  int move_fence_countdown = -1;
  int move_writes_seen = 0;
  int move_fence_writes = 0;  // move writes in the cycles up to and including the fence

  always @(negedge clk) begin
    if (rst) begin
      move_fence_armed <= 1'b0;
      move_fence_countdown = -1;
    end else if (move_fence_armed) begin
      if (move_fence_countdown < 0 && dut.u_refill.u_miss.fill_move && dut.u_refill.u_miss.fill_data_we)
        move_fence_countdown = move_fence_offset;
      if (dut.u_refill.u_miss.fill_move && dut.u_refill.u_miss.fill_data_we) move_writes_seen++;
      if (move_fence_countdown == 0) begin
        // the code is rewritten before the fence, as the backend's store would be
        // Driven at the falling edge, so that the cache samples it in this cycle. The FTQ
        // driver clears both at the rising edge.
        fence_lines.push_back(move_fence_line);
        fn_fencei = 1'b1;
        ftq_flush_all = 1'b1;
        fenced = 1'b1;
        move_fence_writes = move_writes_seen;
        move_fence_armed <= 1'b0;
        move_fence_countdown = -1;
      end else if (move_fence_countdown > 0) begin
        move_fence_countdown--;
      end
    end
  end


  task automatic test_move_fence(input int offset);
    logic [63:0] code = va_at(13 + offset % 2, 20 + 4 * offset, 0);
    logic [49:0] line = pa_of(code) >> 6;
    int ars;
    int waited = 0;
    present[13 + offset % 2] = 1'b1;
    prefetch(line, set_of(code));
    wait_idle("move fence prefetch");
    ars = ar_count.exists(line) ? ar_count[line] : 0;
    move_fence_line = line;
    move_writes_seen = 0;
    move_fence_offset = offset;
    move_fence_armed = 1'b1;
    run_block(code, 1);
    while (move_fence_armed && waited < 500) begin
      step(1);
      waited++;
    end
    if (waited >= 500) begin
      fail($sformatf("move fence %0d: the buffer hit started no move", offset));
      move_fence_armed = 1'b0;
    end
    wait_idle("move fence");
    push_cmd(CMD_REDIRECT, code);
    wait_idle("move fence refetch");
    $display("move fence %0d: fence.i after %0d move writes", offset, move_fence_writes);
    if (move_fence_writes == 0) fail($sformatf("move fence %0d: no move write seen", offset));
    if (offset < 2 && move_fence_writes > offset + 1)
      fail($sformatf("move fence %0d: %0d move writes before the fence", offset, move_fence_writes));
    if (!ar_count.exists(line) || ar_count[line] != ars + 1)
      fail($sformatf("move fence %0d: the fenced line was not fetched again from the L2 exactly once",
                     offset));
  endtask

  // STALE RECORDS AFTER FENCE.I
  // Armed by a test, the watcher raises fence.i at the falling edge of the cycle in which F2
  // allocates an MSHR for the armed line (kind 0), starts a move (kind 1) or the miss unit
  // accepts a prefetch of the line (kind 2), so that the fence meets the record in its first
  // cycle. The L1I may then drop the start, which the counts of starts show. Kinds 3 (demand)
  // and 4 (prefetch) raise it in the cycle in which the line's last R beat is accepted, so that
  // the beat's write falls in the cycle after the fence.
  logic [49:0] same_fence_line;
  bit same_fence_armed = 1'b0;
  int same_fence_kind = 0;
  int same_fence_tries[5] = '{0, 0, 0, 0, 0};  // fence.i raised on a start of each kind
  int same_fence_starts[5] = '{0, 0, 0, 0, 0};  // starts that stood in the fence's cycle
  int after_fence_writes[5] = '{0, 0, 0, 0, 0};  // last beats of the line written after it

  wire [49:0] r_line = dut.u_refill.u_miss.line_reg[m_axi_rid[3:0]*50+:50];
  wire [49:0] head_line = dut.u_refill.u_miss.line_reg[dut.u_refill.u_miss.head_id*50+:50];
  wire last_beat_now = m_axi_rvalid && m_axi_rready && m_axi_rlast && r_line == same_fence_line;

  always @(negedge clk) begin
    if (rst) begin
      same_fence_armed <= 1'b0;
    end else if (same_fence_armed && !fn_fencei) begin
      if (same_fence_kind == 0 ? (dut.lk_fire && dut.lk_alloc[0] && dut.line_lo == same_fence_line)
        : same_fence_kind == 1 ? (dut.u_refill.mv_start != 1'b0)
        : same_fence_kind == 2 ? (pf_valid && pf_line == same_fence_line && dut.u_refill.pf_req_accept)
        : last_beat_now) begin
        // the code is rewritten before the fence, as the backend's store would be
        fence_lines.push_back(same_fence_line);
        fn_fencei = 1'b1;
        ftq_flush_all = 1'b1;
        fenced = 1'b1;
        same_fence_tries[same_fence_kind]++;
        same_fence_armed <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && fn_fencei) begin
      if (dut.lk_fire && dut.lk_alloc[0] && dut.line_lo == same_fence_line) same_fence_starts[0]++;
      if (dut.u_refill.mv_start) same_fence_starts[1]++;
      if (pf_valid && pf_line == same_fence_line && dut.u_refill.pf_req_accept) same_fence_starts[2]++;
      if (last_beat_now) same_fence_starts[same_fence_kind]++;
    end
    if (!rst && $past(fn_fencei) && dut.u_refill.u_miss.wr_fire && !dut.u_refill.u_miss.wr_first &&
        head_line == same_fence_line)
      after_fence_writes[same_fence_kind]++;
  end

  // Target 4 after a fence.i: from F2's detection of a miss of the watched line to ARVALID with
  // that line, with ARREADY held high so that no earlier AR waits.
  logic [49:0] t4_watch_line;
  bit t4_watch_armed = 1'b0;
  longint t4_detect_cycle = -1;
  int t4_watch_latency = -1;
  int stale_t4_count = 0;
  int stale_t4_worst = 0;

  always @(posedge clk) begin
    if (!rst && t4_watch_armed) begin
      if (t4_detect_cycle < 0 && dut.lk_fire &&
          ((dut.lk_need[0] && dut.line_lo == t4_watch_line) ||
           (dut.lk_need[1] && dut.line_hi == t4_watch_line)))
        t4_detect_cycle = cycle;
      if (t4_detect_cycle >= 0 && m_axi_arvalid && m_axi_araddr[55:6] == t4_watch_line) begin
        t4_watch_latency = int'(cycle - t4_detect_cycle);
        t4_watch_armed = 1'b0;
      end
    end
  end

  // Redirects to a line and checks that its AR follows F2's detection within target 4's bound
  task automatic stale_t4(input logic [63:0] target, input string label);
    int waited = 0;
    t4_watch_line = pa_of(target) >> 6;
    t4_detect_cycle = -1;
    t4_watch_latency = -1;
    t4_watch_armed = 1'b1;
    push_cmd(CMD_REDIRECT, target);
    while (t4_watch_armed && waited < 300) begin
      step(1);
      waited++;
    end
    if (t4_watch_armed) begin
      t4_watch_armed = 1'b0;
      fail($sformatf("%s: no AR for line %h within 300 cycles (detected in cycle %0d)", label,
                     t4_watch_line << 6, t4_detect_cycle));
      return;
    end
    stale_t4_count++;
    if (t4_watch_latency > stale_t4_worst) stale_t4_worst = t4_watch_latency;
    $display("%s: AR for line %h %0d cycles after detection", label, t4_watch_line << 6,
             t4_watch_latency);
    if (t4_watch_latency > 2)
      fail($sformatf("%s: demand AR came %0d cycles after detection", label, t4_watch_latency));
  endtask

  // Review row 14, fence_same_cycle: a demand refill (kind 0), a move (kind 1) or a prefetch
  // refill (kind 2) starts in the cycle of the fence.i. The line must come back from the L2 with
  // the new code, its AR within target 4's bound.
  task automatic test_fence_same_cycle(input int kind);
    string name = kind == 0 ? "refill" : kind == 1 ? "move" : kind == 2 ? "prefetch" :
        kind == 3 ? "last demand beat" : "last prefetch beat";
    logic [63:0] code = va_at(13 + kind % 3, 30 + 4 * (kind / 3), 0);
    logic [49:0] line = pa_of(code) >> 6;
    int ars;
    int waited = 0;
    int tries = same_fence_tries[kind];
    int starts = same_fence_starts[kind];
    present[13 + kind % 3] = 1'b1;
    arready_pct = 100;
    l2_latency_min = 30;
    l2_latency_max = 40;
    if (kind == 1) begin
      prefetch(line, set_of(code));
      wait_idle("row 14 prefetch");
    end
    ars = ar_count.exists(line) ? ar_count[line] : 0;
    same_fence_line = line;
    same_fence_kind = kind;
    same_fence_armed = 1'b1;
    if (kind == 2 || kind == 4) prefetch(line, set_of(code));
    else run_block(code, 1);
    while (same_fence_armed && waited < 500) begin
      step(1);
      waited++;
    end
    if (same_fence_armed) begin
      same_fence_armed = 1'b0;
      fail($sformatf("row 14 %s: the fence.i never met its start", name));
    end
    step(1);
    // a prefetch that the fence turned away is accepted later and fills the line
    if (kind == 2 || kind == 4) wait_idle("row 14 prefetch drain");
    // a demand that meets the finished stale MSHR waits for it, so target 4 is not measured
    if (kind < 3 && (kind != 2 || same_fence_starts[kind] != starts)) stale_t4(code, {"row 14 ", name});
    wait_idle("row 14 refetch");
    run_block(code, 2);
    wait_idle("row 14 check");
    // a stale refill may still send the AR it allocated, and the redirect sends one more
    if (!ar_count.exists(line) || ar_count[line] < ars + 1 || ar_count[line] > ars + 2)
      fail($sformatf("row 14 %s: %0d ARs for the line after the fence", name,
                     ar_count.exists(line) ? ar_count[line] - ars : 0));
    if (same_fence_tries[kind] == tries) fail("row 14: no fence.i was raised");
    if (kind >= 3 && after_fence_writes[kind] == 0)
      fail($sformatf("row 19 %s: the last beat was not written in the cycle after the fence", name));
    arready_pct = 80;
    l2_latency_min = 14;
    l2_latency_max = 40;
  endtask

  // Review row 16: four records hold the four ways of one set when fence.i makes them stale.
  // In variant F three prefetches and a parked demand hold them, in variant B (where prefetches
  // fill the buffer) three abandoned demand misses and a parked one. A demand to a fifth line of
  // the set and a demand to the parked line must each reach the AR channel within the bound.
  task automatic test_four_stale_one_set();
    logic [63:0] lines[5];
    logic [7:0] set;
    int waited;
    for (int i = 0; i < 5; i++) lines[i] = va_at(4 * i + 1 + (i == 4 ? 4 : 0), 11, 0);
    set = set_of(lines[0]);
    for (int i = 0; i < 5; i++) begin
      present[4 * i + 1 + (i == 4 ? 4 : 0)] = 1'b1;
      if (set_of(lines[i]) != set) fail("row 16: the lines are not in one set");
    end
    // translate the pages first, so that each redirect below misses at once
    for (int i = 0; i < 5; i++) run_block(lines[i] + 64'd64, 1);
    wait_idle("row 16 pages");
    arready_pct = 100;
    l2_latency_min = 80;
    l2_latency_max = 90;
    if (VARIANT == 0) begin
      for (int i = 0; i < 3; i++) prefetch({PREFETCH_PPN + 44'd8, 6'(i)}, set);
    end else begin
      for (int i = 1; i < 4; i++) begin
        waited = 0;
        push_cmd(CMD_REDIRECT, lines[i]);
        step(2);
        while (!ic_miss_parked && waited < 100) begin
          step(1);
          waited++;
        end
        step(1);
      end
    end
    waited = 0;
    push_cmd(CMD_REDIRECT, lines[0]);
    step(2);
    while (!ic_miss_parked && waited < 100) begin
      step(1);
      waited++;
    end
    if (!ic_miss_parked) fail("row 16: the demand never parked");
    step(2);
    if (dut.mshr_live == '0) fail("row 16: no MSHR live at the fence");
    $display("row 16: %0d MSHRs live at the fence", $countones(dut.mshr_live));
    for (int i = 0; i < 5; i++) fence_lines.push_back(pa_of(lines[i]) >> 6);
    push_cmd(CMD_FENCE, '0);
    step(3);
    stale_t4(lines[4], "row 16 fifth line");
    stale_t4(lines[0], "row 16 parked line");
    l2_latency_min = 14;
    l2_latency_max = 40;
    wait_idle("row 16 drain");
    for (int i = 0; i < 5; i++) run_block(lines[i], 1);
    wait_idle("row 16 check");
    arready_pct = 80;
  endtask

  // VARIANT B: FULL PREFETCH BUFFER
  // Run after a reset, so that the buffer and the L1I start empty. Sixteen prefetches fill every
  // buffer line, and twelve more replace lines by the tree PLRU, three in flight at a time so that
  // the walk also steps around held lines. The bound reference model then checks every line as
  // demand fetches it, a buffer hit where it expects one and a miss where it expects the line gone.
  task automatic test_buffer_replace();
    int uses_before;
    int ars_before;
    int full_before;
    full_before = dut.u_tlm_icache.full_buffer_allocations;
    force_ready = 1'b1;
    present[21] = 1'b1;

    // fill
    fill_buffer(21, "full buffer fill");

    // replace
    for (int i = 16; i < 28; i += 3) begin
      for (int k = i; k < i + 3 && k < 28; k++)
        prefetch(50'(pa_of(va_at(21, k, 0)) >> 6), set_of(va_at(21, k, 0)));
      wait_idle("full buffer replace");
    end

    // use
    uses_before = buffer_uses;
    ars_before  = ar_total;
    for (int i = 0; i < 28; i++) begin
      run_block(va_at(21, i, 0), 1);
      wait_idle("full buffer use");
    end
    if (buffer_uses - uses_before != 16)
      fail($sformatf("full buffer: %0d lines used from the buffer, expected 16", buffer_uses - uses_before));
    if (ar_total - ars_before != 12)
      fail($sformatf("full buffer: %0d lines fetched again, expected 12", ar_total - ars_before));
    if (dut.u_tlm_icache.full_buffer_allocations - full_before != 12)
      fail($sformatf("full buffer: %0d prefetches found every buffer line valid, expected 12",
                     dut.u_tlm_icache.full_buffer_allocations - full_before));
  endtask

  // PACKET HELD WHILE ITS WAY IS RETAGGED
  // Run after a reset, so that set 30 starts with every way invalid and its tree at zero. Lines
  // A to D fill ways 0, 2, 1 and 3, which leaves the tree pointing at way 0 (line A). A packet of
  // line A is then read while way 0 still holds A and waits for predecode while a refill (variant
  // F, a prefetch) or a move (variant B, the buffer line used by the block ahead) retags way 0.
  // By the L1I note the packet delivers the old copy of A but neither touches way 0 nor clears
  // the mark of the line now there. The counts must equal the bound reference model's.
  int retagged_uses = 0;
  longint pf_used_pulses = 0;
  longint pf_unused_pulses = 0;
  bit hold_after_move = 1'b0;

  always @(posedge clk) begin
    if (!rst) begin
      retagged_uses += int'(dut.pkt_fire && (dut.u_f2.retag_lo || dut.u_f2.retag_hi));
      pf_used_pulses += longint'(dut.ic_pf_used);
      pf_unused_pulses += longint'(dut.ic_pf_unused);
    end
  end

  always @(negedge clk) begin
    if (hold_after_move && dut.u_refill.mv_start) begin
      force_ready = 1'b0;
      hold_after_move = 1'b0;
    end
  end

  task automatic test_held_retag();
    logic [63:0] resident[4];
    logic [63:0] late_line = va_at(20, 30, 0);
    logic [49:0] prefetched;
    longint used_model;
    longint unused_model;
    longint used_seen;
    longint unused_seen;
    int uses_before;
    int waited = 0;
    resident[0] = va_at(0, 30, 0);
    resident[1] = va_at(4, 30, 0);
    resident[2] = va_at(8, 30, 0);
    resident[3] = va_at(12, 30, 0);
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    foreach (present[i]) present[i] = (i != FAULT_PAGE);
    for (int i = 0; i < 4; i++) begin
      run_block(resident[i], 1);
      wait_idle("held retag warm");
    end
    used_model   = dut.u_tlm_icache.model_used;
    unused_model = dut.u_tlm_icache.model_unused;
    used_seen    = pf_used_pulses;
    unused_seen  = pf_unused_pulses;
    uses_before  = retagged_uses;
    l2_latency_min = 60;
    l2_latency_max = 60;

    if (VARIANT == 0) begin
      // the prefetch takes way 0, then a hit on way 2 turns the tree to way 1
      prefetched = {PREFETCH_PPN + 44'd9, 6'd30};
      prefetch(prefetched, set_of(resident[0]));
      run_block(resident[1], 1);
      while (expected.size() != 0 || cmds.size() != 0) step(1);
      @(negedge clk);
      force_ready = 1'b0;
      run_block(resident[0], 1);
      while (dut.mshr_live != 0 && waited < 500) begin
        step(1);
        waited++;
      end
      step(4);
      if (!dut.f2_valid_reg) fail("held retag: no packet waited in F2 across the refill");
      force_ready = 1'b1;
      wait_idle("held retag take");
      // a miss in the set takes the victim of the tree left by the rule, which the model checks
      run_block(late_line, 1);
      wait_idle("held retag victim");
      // the prefetched line is still marked and counts as unused at the fence
      push_cmd(CMD_FENCE, '0);
      run_block(resident[1], 1);
      wait_idle("held retag fence");
    end else begin
      // the block of a buffered line moves it into way 0 while the packet of A behind it waits
      prefetched = 50'(pa_of(late_line) >> 6);
      prefetch(prefetched, set_of(late_line));
      wait_idle("held retag prefetch");
      hold_after_move = 1'b1;
      run_block(late_line, 1);
      push_cmd(CMD_REQ, resident[0]);
      while (hold_after_move && waited < 500) begin
        step(1);
        waited++;
      end
      step(12);
      if (!dut.f2_valid_reg) fail("held retag: no packet waited in F2 across the move");
      force_ready = 1'b1;
      wait_idle("held retag take");
      hold_after_move = 1'b0;
    end
    step(64);

    used_model   = dut.u_tlm_icache.model_used - used_model;
    unused_model = dut.u_tlm_icache.model_unused - unused_model;
    used_seen    = pf_used_pulses - used_seen;
    unused_seen  = pf_unused_pulses - unused_seen;
    $display("held retag: %0d packets taken after a retag of their way, PF_USED %0d (model %0d), PF_UNUSED %0d (model %0d)",
             retagged_uses - uses_before, used_seen, used_model, unused_seen, unused_model);
    if (retagged_uses == uses_before) fail("held retag: no packet was taken after a retag of its way");
    if (used_seen != used_model || unused_seen != unused_model)
      fail("held retag: prefetch events differ from the reference model");
    l2_latency_min = 14;
    l2_latency_max = 40;
  endtask

  // A WRITE IN THE BLOCK'S SET WHILE ITS PAGE IS WALKED IN F1
  // Block A hits and waits in F2 for decode, so block B waits in F1 behind it while B's page is
  // walked. A refill, whose block a redirect to A abandoned, retags a way of B's set and makes it
  // valid during the walk, after B's read. With own = 0 the refill is of another line of B's set,
  // and B's missing line must allocate in its first F2 lookup and show ARVALID two cycles later.
  // With own = 1 the refill is of B's own line, which must be marked, replay and hit, with no
  // second AR.
  task automatic test_walk_fill(input bit own);
    logic [63:0] warm = va_at(21, 10, 0);
    logic [63:0] code = va_at(20, 30, 0);
    logic [63:0] fill_va = own ? code : va_at(4, 30, 0);
    logic [49:0] code_line = pa_of(code) >> 6;
    logic [49:0] fill_line = pa_of(fill_va) >> 6;
    logic [7:0] set = set_of(code);
    string name = own ? "own line walk fill" : "other line walk fill";
    logic [PTR_W-1:0] code_ptr;
    bit code_read = 1'b0;
    bit retag_after_read = 1'b0;
    bit fill_in_walk = 1'b0;
    bit looked_up = 1'b0;
    bit allocated = 1'b0;
    bit replayed = 1'b0;
    longint lookup_cycle = -1;
    longint ar_cycle = -1;
    int waited = 0;
    int code_ars = ar_count.exists(code_line) ? ar_count[code_line] : 0;
    int fill_ars = ar_count.exists(fill_line) ? ar_count[fill_line] : 0;
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    rvalid_pct = 100;
    arready_pct = 100;
    present[21] = 1'b1;
    present[20] = 1'b1;
    present[4] = 1'b1;
    run_block(warm, 1);
    wait_idle({name, " warm"});
    // the refill's block misses and parks while the L2 holds the burst
    l2_hold = 1'b1;
    run_block(fill_va, 1);
    while (!(bursts.size() != 0 && bursts[0].ready_at < cycle) && waited < 500) begin
      step(1);
      waited++;
    end
    if (waited >= 500) fail($sformatf("%s: the refill sent no AR", name));
    // an sfence.vma leaves B's page untranslated
    present[20] = 1'b0;
    walk_length = 24;
    force_ready = 1'b0;
    push_cmd(CMD_REDIRECT, warm);
    push_cmd(CMD_REQ, code);
    waited = 0;
    while (waited < 200 && !fill_in_walk) begin
      @(negedge clk);
      waited++;
      if (ftq_f0_valid && ic_f0_ready && !ftq_f0_redirect && ftq_f0_start == code) begin
        code_ptr = ftq_f0_ptr;
        code_read = 1'b1;
      end
      if (code_read && dut.f1_valid_reg && dut.f1_ptr_reg == code_ptr && walk_busy) begin
        l2_hold = 1'b0;
        if (dut.fill_valid_clr && dut.fill_set == set) retag_after_read = 1'b1;
        if (dut.fill_valid_set && dut.fill_set == set && retag_after_read) fill_in_walk = 1'b1;
      end
    end
    waited = 0;
    while (waited < 200 && !tlb_walk_done) begin
      @(negedge clk);
      waited++;
    end
    step(3);
    if (!(dut.f1_valid_reg && dut.f1_ptr_reg == code_ptr))
      fail($sformatf("%s: block B did not wait in F1 across the walk", name));
    @(negedge clk);
    force_ready = 1'b1;
    waited = 0;
    while (waited < 20 && !looked_up) begin
      @(negedge clk);
      waited++;
      if (dut.f2_valid_reg && dut.f2_ptr_reg == code_ptr) begin
        looked_up = 1'b1;
        lookup_cycle = cycle;
        allocated = dut.lk_fire && dut.lk_alloc[0] && dut.line_lo == code_line;
        replayed = dut.lk_replay[0];
      end
    end
    for (int k = 0; k < 3 && ar_cycle < 0 && looked_up; k++) begin
      if (m_axi_arvalid && m_axi_araddr[55:6] == code_line) ar_cycle = cycle;
      else @(negedge clk);
    end
    $display("%s: fill in the walk %0d, first F2 lookup allocated %0d, replayed %0d, ARVALID %0d cycles after it",
             name, fill_in_walk, allocated, replayed, ar_cycle < 0 ? -1 : int'(ar_cycle - lookup_cycle));
    if (!fill_in_walk)
      fail($sformatf("%s: no refill retagged and set a way of B's set during the walk", name));
    if (!looked_up) fail($sformatf("%s: block B never reached F2", name));
    if (own) begin
      if (!replayed || allocated) fail($sformatf("%s: B's line written in the walk was not marked", name));
    end else begin
      if (replayed) fail($sformatf("%s: B's line was marked for a write of another line", name));
      if (!allocated) fail($sformatf("%s: B's miss did not allocate in its first F2 lookup", name));
      if (ar_cycle < 0 || ar_cycle - lookup_cycle > 2)
        fail($sformatf("%s: no ARVALID for B's line two cycles after its first F2 lookup", name));
    end
    walk_length = 0;
    wait_idle(name);
    if (ar_count[code_line] != code_ars + 1)
      fail($sformatf("%s: B's line was requested %0d times", name, ar_count[code_line] - code_ars));
    if (!own && ar_count[fill_line] != fill_ars + 1)
      fail($sformatf("%s: the refill's line was requested again", name));
    rvalid_pct = 80;
    arready_pct = 80;
  endtask

  int prefetch_serial = 0;

  task automatic test_random(input int cycles, input int errors_in);
    error_pct = errors_in;
    fence_pct = 2;
    tlb_random_evict = 1'b1;
    random_mode = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      step(1);
      // the last quarter runs with ARREADY held high
      if (i == cycles - cycles / 4) begin
        arready_pct = 100;
        arready_high_phase = 1'b1;
      end
      if ($urandom_range(999) < 5 && !pf_valid) begin
        // A forced prefetch must skip resident lines as the engine's probe
        // would, so it targets lines that demand never fetches.
        pf_line <= {PREFETCH_PPN + 44'd8, 6'd0} + 50'(prefetch_serial);
        prefetch_serial++;
        pf_set   <= 8'($urandom_range(255));
        pf_valid <= 1'b1;
        // Variant B may prefetch code that demand fetches, so that lines move
        if (VARIANT != 0 && $urandom_range(1) == 0) begin
          logic [63:0] va = va_at($urandom_range(15), $urandom_range(63), 0);
          pf_line <= 50'(pa_of(va) >> 6);
          pf_set  <= set_of(va);
        end
      end
      if (pf_valid && (dut.u_refill.pf_req_accept || dut.pf_match)) pf_valid <= 1'b0;
      if (fn_fencei == 1'b0 && $urandom_range(999) < 1) begin
        logic [63:0] va = random_target();
        if (page_of(va) >= 0 && page_of(va) < 16) fence_lines.push_back(pa_of(va) >> 6);
      end
    end
    random_mode = 1'b0;
    arready_pct = 80;
    arready_high_phase = 1'b0;
    pf_valid <= 1'b0;
    force_ready = 1'b1;
    tlb_random_evict = 1'b0;
    fence_pct = 0;
    error_pct = 0;
    wait_idle("random drain");
  endtask

  // MAIN
  int seed = 1;
  // VARIANT B: USE OF A BUFFER LINE THAT A PREFETCH REFILL HOLDS
  // Run after a reset. Sixteen prefetches fill the buffer, and a seventeenth takes a valid unused
  // line as its victim while the L2 holds its beats. A demand block then uses that line before the
  // refill's first beat. The line must end in the L1I and hit there later with no second AR. A
  // block whose two lines both come from the buffer must then move both on its one use.
  int pf_victim_entry = -1;

  always @(posedge clk) if (!rst && dut.u_refill.pf_req_accept) pf_victim_entry <= int'(dut.u_refill.pb_victim);

  task automatic test_victim_use();
    logic [49:0] line;
    logic [49:0] lines[2];
    logic [63:0] code;
    int victim_index;
    int ars;
    int ars_pair[2];
    int moves_before;
    int waited;
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    present[12] = 1'b1;
    fill_buffer(12, "victim use fill");

    // the refill that holds a valid unused line
    l2_hold = 1'b1;
    prefetch(50'(pa_of(va_at(12, 16, 0)) >> 6), set_of(va_at(12, 16, 0)));
    step(1);
    // an empty buffer takes its lowest invalid line first, so buffer line i holds page line i
    victim_index = pf_victim_entry;
    if (victim_index < 0 || victim_index > 15) begin
      fail("victim use: the seventeenth prefetch took no valid buffer line");
      l2_hold = 1'b0;
      return;
    end
    line = 50'(pa_of(va_at(12, victim_index, 0)) >> 6);
    code = va_at(12, victim_index, 0);
    ars = ar_count.exists(line) ? ar_count[line] : 0;
    moves_before = moves;

    // the use before the first beat
    run_block(code, 1);
    waited = 0;
    while ((cmds.size() != 0 || expected.size() != 0) && waited < 500) begin
      step(1);
      waited++;
    end
    if (waited >= 500) fail("victim use: the buffered block was not delivered");
    step(4);
    l2_hold = 1'b0;
    wait_idle("victim use");
    step(30);
    run_block(code, 1);
    wait_idle("victim use again");
    $display("victim use: buffer line %0d (line %0d of the page) used, %0d moves, %0d more ARs",
             pf_victim_entry, victim_index, moves - moves_before, ar_count[line] - ars);
    if (moves - moves_before != 1) fail("victim use: the used line did not move");
    if (ar_count[line] != ars) fail("victim use: the used line was requested again");

    // both lines of one block from the buffer
    lines[0] = 50'(pa_of(va_at(12, 20, 0)) >> 6);
    lines[1] = 50'(pa_of(va_at(12, 21, 0)) >> 6);
    foreach (lines[k]) begin
      prefetch(lines[k], set_of(va_at(12, 20 + k, 0)));
      wait_idle("two line fill");
      ars_pair[k] = ar_count[lines[k]];
    end
    moves_before = moves;
    run_block(va_at(12, 20, 40), 1);
    wait_idle("two line use");
    // the second line may move a few cycles after the first has left the buffer
    step(30);
    $display("two line use: %0d moves", moves - moves_before);
    if (moves - moves_before != 2) fail("two line use: a block from two buffer lines did not move both");
    run_block(va_at(12, 20, 40), 1);
    wait_idle("two line use again");
    foreach (lines[k])
      if (ar_count[lines[k]] != ars_pair[k]) fail("two line use: a moved line was requested again");
    if (moves - moves_before != 2) fail("two line use: a line moved twice");
  endtask

  // VARIANT B: RE-ARM OF A REFILL THAT A BUFFER USE MADE STALE
  // Run after a reset. Sixteen prefetches fill the buffer, and two more take valid unused lines
  // as their victims while the L2 holds every burst. Demand blocks use both victim lines before
  // the refills' first beats, which makes both refills stale. With the L2 still holding the stale
  // bursts, a demand redirect to the first refill's line must re-arm it and present its AR within
  // target 4's bound, and a prefetch of the second refill's line must re-arm that one at once.
  int use_stale_refills = 0;

  always @(posedge clk) if (!rst) use_stale_refills += $countones(dut.u_refill.u_miss.pb_cancel);

  task automatic test_use_stale_rearm();
    logic [63:0] stale_code[2];
    logic [49:0] stale_line[2];
    int victim_index[2];
    int stale_before;
    int waited;
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    present[14] = 1'b1;
    fill_buffer(14, "use stale fill");

    // two refills that hold valid unused lines, with their bursts held
    l2_hold = 1'b1;
    arready_pct = 100;
    for (int k = 0; k < 2; k++) begin
      stale_code[k] = va_at(14, 16 + 8 * k, 0);
      stale_line[k] = 50'(pa_of(stale_code[k]) >> 6);
      prefetch(stale_line[k], set_of(stale_code[k]));
      step(1);
      victim_index[k] = pf_victim_entry;
    end
    if (victim_index[0] < 0 || victim_index[0] > 15 || victim_index[1] < 0 || victim_index[1] > 15 ||
        victim_index[0] == victim_index[1]) begin
      fail("use stale: the two refills took no two valid buffer lines");
      l2_hold = 1'b0;
      arready_pct = 80;
      return;
    end

    // the uses before the first beats
    stale_before = use_stale_refills;
    for (int k = 0; k < 2; k++) begin
      int packets_before = packets;
      run_block(va_at(14, victim_index[k], 0), 1);
      waited = 0;
      while (packets == packets_before && waited < 500) begin
        step(1);
        waited++;
      end
      if (waited >= 500) fail("use stale: the buffered block was not delivered");
    end
    step(4);
    if (use_stale_refills - stale_before != 2)
      fail($sformatf("use stale: %0d refills made stale by the uses, expected 2",
                     use_stale_refills - stale_before));

    // a demand for the first line and a prefetch of the second while the stale bursts are held
    stale_t4(stale_code[0], "use stale demand");
    wait_idle_lookups(50);
    prefetch(stale_line[1], set_of(stale_code[1]));
    $display("use stale: prefetch of the second line accepted after %0d cycles", pf_waited);
    if (pf_waited > 2)
      fail($sformatf("use stale: the prefetch waited %0d cycles for the stale refill", pf_waited));
    l2_hold = 1'b0;
    arready_pct = 80;
    wait_idle("use stale drain");
    for (int k = 0; k < 2; k++) begin
      run_block(stale_code[k], 1);
      wait_idle("use stale check");
    end
  endtask

  // Steps until F2 has made no lookup for the given number of cycles
  task automatic wait_idle_lookups(input int quiet);
    int calm = 0;
    int waited = 0;
    while (calm < quiet && waited < 2000) begin
      step(1);
      waited++;
      calm = dut.lk_fire ? 0 : calm + 1;
    end
  endtask

  // SHORT REDIRECT TARGETS
  // Run after a reset. A redirect target whose P1 exit lies past its present first line and whose
  // second line misses in the same page leaves F2 in cycle 2 without that line, with ic_pkt_whole
  // low, no allocation for the line and no park. The same block read from the queue, a target
  // that starts in its line's last halfword and a target whose second page needs a walk wait for
  // the second line. A target whose exit lies in its first line leaves short as any such block.
  bit short_armed = 1'b0;
  logic [63:0] short_start;
  logic [49:0] short_line;  // second line of the watched block
  logic [PTR_W-1:0] short_ptr;
  longint short_read_cycle;
  longint short_f2_cycle;
  longint short_pkt_cycle;
  bit short_whole;
  int short_parks;
  int short_allocs;
  longint short_alloc_cycle;
  longint short_ar_cycle;

  always @(posedge clk) begin
    if (!rst && short_armed) begin
      if (short_read_cycle < 0 && ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect) &&
          ftq_f0_start == short_start) begin
        short_read_cycle = cycle;
        short_ptr = ftq_f0_ptr;
      end else if (short_read_cycle >= 0) begin
        if (short_f2_cycle < 0 && dut.f2_valid_reg && dut.f2_ptr_reg == short_ptr) short_f2_cycle = cycle;
        if (short_pkt_cycle < 0 && ic_pkt_valid && dl_pkt_ready && ic_pkt_ptr == short_ptr) begin
          short_pkt_cycle = cycle;
          short_whole = ic_pkt_whole;
        end
        if (ic_miss_parked) short_parks++;
        if (dut.lk_fire && dut.lk_alloc[1] && dut.line_hi == short_line) begin
          short_allocs++;
          if (short_alloc_cycle < 0) short_alloc_cycle = cycle;
        end
      end
      if (short_ar_cycle < 0 && m_axi_arvalid && m_axi_araddr[55:6] == short_line) short_ar_cycle = cycle;
    end
  end

  function automatic int cycles_after(input longint event_cycle, input longint base);
    return event_cycle < 0 ? -1 : int'(event_cycle - base);
  endfunction

  // Outcome a case expects
  typedef enum int {
    SHORT_PACKET,  // leaves in cycle 2, and a missing second line allocates in that lookup
    SHORT_NO_PAGE,  // leaves in cycle 2, and the second page's walk is withdrawn
    WAIT_FIRST_LOOKUP,  // parks, and the second line allocates in the first F2 lookup
    WAIT_WALK  // walks the second page, parks, and the second line allocates on a replay
  } short_expect_t;

  task automatic short_case(input string name, input cmd_kind_t kind, input logic [63:0] start,
                            input logic [3:0] offset, input short_expect_t expect_kind);
    logic [63:0] second_va = {start[63:6] + 58'd1, 6'd0};
    logic [49:0] second = pa_of(second_va) >> 6;
    int second_page = page_of(second_va);
    int ars = ar_count.exists(second) ? ar_count[second] : 0;
    int walks = walks_of[second_page];
    int tb_shorts = short_targets;
    int withdrawn = walks_withdrawn;
    int model_shorts = dut.u_tlm_icache.short_targets;
    bit past_first = int'(start[5:0]) + 2 * (int'(offset) + 1) > 64;
    short_start = start;
    short_line = second;
    short_read_cycle = -1;
    short_f2_cycle = -1;
    short_pkt_cycle = -1;
    short_whole = 1'b1;
    short_parks = 0;
    short_allocs = 0;
    short_alloc_cycle = -1;
    short_ar_cycle = -1;
    short_armed = 1'b1;
    push_exit(kind, start, offset);
    wait_idle(name);
    short_armed = 1'b0;
    ars = (ar_count.exists(second) ? ar_count[second] : 0) - ars;
    walks = walks_of[second_page] - walks;
    withdrawn = walks_withdrawn - withdrawn;
    $display("%s: packet in F2 in cycle %0d, whole %0d, parked %0d cycles, second line allocated in cycle %0d (first F2 cycle %0d), ARVALID in cycle %0d, %0d ARs, %0d walks",
             name, cycles_after(short_pkt_cycle, short_read_cycle), short_whole, short_parks,
             cycles_after(short_alloc_cycle, short_read_cycle),
             cycles_after(short_f2_cycle, short_read_cycle),
             cycles_after(short_ar_cycle, short_read_cycle), ars, walks);
    if (short_read_cycle < 0 || short_pkt_cycle < 0) begin
      fail($sformatf("%s: the block was not read or not delivered", name));
      return;
    end
    case (expect_kind)
      SHORT_PACKET, SHORT_NO_PAGE: begin
        if (short_pkt_cycle != short_read_cycle + 2)
          fail($sformatf("%s: the packet was not in F2 in cycle 2", name));
        if (short_whole) fail($sformatf("%s: the packet was handed over whole", name));
        if (short_parks != 0) fail($sformatf("%s: the block parked", name));
        if (expect_kind == SHORT_PACKET && past_first) begin
          // target 4 for the second line, looked up with the packet
          if (short_allocs != 1 || ars != 1)
            fail($sformatf("%s: %0d allocations and %0d ARs for the second line, expected 1 and 1", name,
                           short_allocs, ars));
          if (short_alloc_cycle != short_f2_cycle)
            fail($sformatf("%s: the second line was not allocated in the block's first F2 lookup", name));
          if (short_ar_cycle < 0 || short_ar_cycle > short_read_cycle + 4)
            fail($sformatf("%s: no ARVALID for the second line by cycle 4", name));
        end else if (short_allocs != 0 || ars != 0 || short_ar_cycle >= 0) begin
          fail($sformatf("%s: the second line was allocated or requested", name));
        end
        if (expect_kind == SHORT_NO_PAGE && (walks != withdrawn || present[second_page]))
          fail($sformatf("%s: %0d walks of the second page started, %0d withdrawn, page present %0d", name,
                         walks, withdrawn, present[second_page]));
        if (past_first && (short_targets != tb_shorts + 1 ||
                           dut.u_tlm_icache.short_targets != model_shorts + 1))
          fail($sformatf("%s: the packet was not counted as a short redirect target", name));
      end
      WAIT_FIRST_LOOKUP, WAIT_WALK: begin
        if (short_parks == 0) fail($sformatf("%s: the block did not park", name));
        if (!short_whole) fail($sformatf("%s: the packet left without its second line", name));
        if (short_allocs != 1 || ars != 1)
          fail($sformatf("%s: %0d allocations and %0d ARs for the second line, expected 1 and 1", name,
                         short_allocs, ars));
        if (short_ar_cycle < 0 || short_alloc_cycle < 0 || short_ar_cycle > short_alloc_cycle + 2)
          fail($sformatf("%s: no ARVALID for the second line by its lookup cycle + 2", name));
        if (expect_kind == WAIT_FIRST_LOOKUP && short_alloc_cycle != short_f2_cycle)
          fail($sformatf("%s: the second line was not allocated in the block's first F2 lookup", name));
        if (expect_kind == WAIT_WALK && walks != 1)
          fail($sformatf("%s: %0d walks of the second page, expected 1", name, walks));
      end
      default: ;
    endcase
  endtask

  task automatic test_short_targets();
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    arready_pct = 100;
    present[20] = 1'b1;
    present[21] = 1'b1;
    fixed_hw[pa_of(va_at(20, 20, 62))] = 16'h0003;
    fixed_hw[pa_of(va_at(20, 24, 62))] = 16'h0001;
    // first lines of the cases, each block within its line
    run_block(va_at(20, 10, 0), 1);
    wait_idle("short target warm");
    run_block(va_at(20, 12, 0), 1);
    wait_idle("short target warm");
    run_block(va_at(20, 20, 0), 1);
    wait_idle("short target warm");
    run_block(va_at(20, 24, 0), 1);
    wait_idle("short target warm");
    run_block(va_at(20, 30, 0), 1);
    wait_idle("short target warm");
    run_block(va_at(21, 63, 0), 1);
    wait_idle("short target warm");
    if (present[22]) fail("short target: the page after page 21 was walked while warming");

    short_case("short_target", CMD_REDIRECT, va_at(20, 10, 40), 4'd13, SHORT_PACKET);
    short_case("ftq_block_waits", CMD_REQ, va_at(20, 12, 40), 4'd13, WAIT_FIRST_LOOKUP);
    short_case("last_halfword_waits", CMD_REDIRECT, va_at(20, 20, 62), 4'd3, WAIT_FIRST_LOOKUP);
    short_case("last_halfword_short", CMD_REDIRECT, va_at(20, 24, 62), 4'd3, SHORT_PACKET);
    short_case("exit_in_first_line", CMD_REDIRECT, va_at(20, 30, 40), 4'd4, SHORT_PACKET);
    short_case("second_page_short", CMD_REDIRECT, va_at(21, 63, 40), 4'd13, SHORT_NO_PAGE);
    short_case("ftq_block_walks", CMD_REQ, va_at(21, 63, 40), 4'd13, WAIT_WALK);
    fixed_hw.delete();
    if (VARIANT != 0) begin
      // the first line from the prefetch buffer
      prefetch(50'(pa_of(va_at(20, 40, 0)) >> 6), set_of(va_at(20, 40, 0)));
      wait_idle("short target prefetch");
      short_case("short_target_buffer", CMD_REDIRECT, va_at(20, 40, 40), 4'd13, SHORT_PACKET);
    end
    arready_pct = 80;
  endtask

  // A block that ends in its first line, taken from the prefetch buffer without its second
  // line, waits for predecode while the prefetch refill of that second line completes. The
  // packet may take the line and become whole while it waits, and must be taken once.
  bit wait_armed = 1'b0;
  logic [63:0] wait_start;
  int wait_short_cycles;
  int wait_takes;
  bit wait_taken_whole;

  always @(posedge clk) begin
    if (!rst && wait_armed && ic_pkt_valid && ic_pkt_start == wait_start) begin
      if (!dl_pkt_ready && !ic_pkt_whole) wait_short_cycles++;
      if (dl_pkt_ready) begin
        wait_takes++;
        wait_taken_whole = ic_pkt_whole;
      end
    end
  end

  task automatic test_short_whole_wait();
    logic [63:0] first_va = va_at(20, 50, 0);
    logic [63:0] second_va = va_at(20, 51, 0);
    force_ready = 1'b1;
    arready_pct = 100;
    prefetch(50'(pa_of(first_va) >> 6), set_of(first_va));
    wait_idle("short whole wait prefetch");
    l2_latency_min = 30;
    l2_latency_max = 30;
    wait_start = first_va + 64'd40;
    wait_short_cycles = 0;
    wait_takes = 0;
    wait_taken_whole = 1'b0;
    wait_armed = 1'b1;
    force_ready = 1'b0;
    prefetch(50'(pa_of(second_va) >> 6), set_of(second_va));
    push_exit(CMD_REDIRECT, wait_start, 4'd4);
    step(60);
    force_ready = 1'b1;
    wait_idle("short whole wait");
    wait_armed = 1'b0;
    $display("short_whole_wait: %0d cycles waiting short, taken %0d times, whole when taken %0d",
             wait_short_cycles, wait_takes, wait_taken_whole);
    if (wait_short_cycles == 0) fail("short_whole_wait: the packet never waited without its second line");
    if (wait_takes != 1) fail("short_whole_wait: the packet was not taken exactly once");
    if (!wait_taken_whole) fail("short_whole_wait: the packet did not take its second line while it waited");
    l2_latency_min = 14;
    l2_latency_max = 40;
    arready_pct = 80;
  endtask

  // OWNER REUSED FOR ANOTHER LINE'S ERROR
  // Run after a reset. A block crossing two lines parks with one line allocated to a slow burst
  // and the other merged into a prefetch in flight on MSHR P, whose burst is fast and without
  // error. P finishes and frees while the block still waits, a forced prefetch of another line
  // takes P, and that line's burst returns SLVERR. The error belongs to the other line only, so
  // the block's packet must carry its two lines' bytes with no fault. merged_hi picks which of
  // the block's lines merges into P.
  bit owner_armed = 1'b0;
  logic [63:0] owner_start;
  logic [49:0] owner_merge_line;
  logic [49:0] owner_new_line;
  logic [49:0] owner_error_line;
  int owner_idx = -1;  // P, the MSHR of the prefetch of the merged line
  bit owner_merged = 1'b0;  // the block's lookup merged that line into P and allocated the other
  bit owner_parked = 1'b0;
  bit owner_freed = 1'b0;  // P freed while the block was parked
  bit owner_reused = 1'b0;  // the erroring line's AR came on P's ID while the block was parked
  bit owner_error = 1'b0;  // and its error beat came while the block was still parked
  bit owner_new_done = 1'b0;  // the slow line's last beat
  int owner_new_id = -1;  // the ID of the slow line's burst
  bit owner_packet = 1'b0;
  logic [1:0] owner_fault_lo;
  logic [1:0] owner_fault_hi;

  always @(posedge clk) begin
    if (!rst && owner_armed) begin
      if (m_axi_arvalid && m_axi_arready && m_axi_araddr[55:6] == owner_merge_line && owner_idx < 0)
        owner_idx = int'(m_axi_arid);
      if (dut.lk_fire && !owner_merged && owner_idx >= 0) begin
        // the line at k = merged_hi merges, the other allocates
        for (int k = 0; k < 2; k++) begin
          logic [49:0] line;
          line = k ? dut.line_hi : dut.line_lo;
          if (line == owner_merge_line && dut.lk_need[k] && dut.u_refill.lk_merge[k] &&
              int'(dut.lk_idx[k*IDX_W+:IDX_W]) == owner_idx) begin
            logic [49:0] other;
            other = k ? dut.line_lo : dut.line_hi;
            owner_merged = other == owner_new_line && dut.lk_alloc[1-k];
          end
        end
      end
      if (owner_merged && dut.park_active_reg) owner_parked = 1'b1;
      if (owner_parked && dut.park_active_reg && !owner_new_done && owner_idx >= 0 &&
          !dut.mshr_live[owner_idx])
        owner_freed = 1'b1;
      if (owner_freed && dut.park_active_reg && !owner_new_done && m_axi_arvalid && m_axi_arready &&
          int'(m_axi_arid) == owner_idx && m_axi_araddr[55:6] == owner_error_line)
        owner_reused = 1'b1;
      if (owner_reused && dut.park_active_reg && !owner_new_done && m_axi_rvalid && m_axi_rready &&
          int'(m_axi_rid) == owner_idx && m_axi_rresp[1])
        owner_error = 1'b1;
      if (m_axi_arvalid && m_axi_arready && m_axi_araddr[55:6] == owner_new_line)
        owner_new_id = int'(m_axi_arid);
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && int'(m_axi_rid) == owner_new_id)
        owner_new_done = 1'b1;
      if (ic_pkt_valid && dl_pkt_ready && ic_pkt_start == owner_start && !owner_packet) begin
        owner_packet = 1'b1;
        owner_fault_lo = ic_pkt_fault_lo;
        owner_fault_hi = ic_pkt_fault_hi;
      end
    end
  end

  task automatic test_owner_reused_error(input bit merged_hi);
    logic [63:0] code = va_at(21, merged_hi ? 40 : 44, 40);
    logic [49:0] lines[2];
    string name = merged_hi ? "owner_reused_error" : "owner_reused_error_lo";
    int waited;
    lines[0] = 50'(pa_of(code) >> 6);
    lines[1] = 50'(pa_of(code + 64'd64) >> 6);
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    arready_pct = 100;
    rvalid_pct = 100;
    present[21] = 1'b1;
    owner_start = code;
    owner_merge_line = lines[merged_hi];
    owner_new_line = lines[!merged_hi];
    owner_error_line = '1;
    owner_idx = -1;
    owner_merged = 1'b0;
    owner_parked = 1'b0;
    owner_freed = 1'b0;
    owner_reused = 1'b0;
    owner_error = 1'b0;
    owner_new_done = 1'b0;
    owner_new_id = -1;
    owner_packet = 1'b0;
    owner_armed = 1'b1;

    // the merged line's prefetch, with a fast burst
    l2_latency_min = 60;
    l2_latency_max = 60;
    prefetch(owner_merge_line, set_of(merged_hi ? code + 64'd64 : code));
    waited = 0;
    while (owner_idx < 0 && waited < 100) begin
      step(1);
      waited++;
    end
    // the block, whose other line's burst is slow
    l2_latency_min = 700;
    l2_latency_max = 700;
    run_block(code, 1);
    waited = 0;
    while (!owner_merged && waited < 100) begin
      step(1);
      waited++;
    end
    step(4);
    l2_latency_min = 10;
    l2_latency_max = 10;
    waited = 0;
    while (!owner_freed && waited < 200) begin
      step(1);
      waited++;
    end
    // forced prefetches of failing lines until one takes P
    for (int k = 0; k < 4 && owner_freed && !owner_reused; k++) begin
      int ars;
      owner_error_line = {PREFETCH_PPN + 44'd12, 6'(k)};
      force_error_line = owner_error_line;
      force_error = 1'b1;
      ars = ar_count.exists(owner_error_line) ? ar_count[owner_error_line] : 0;
      prefetch(owner_error_line, 8'(150 + k));
      waited = 0;
      while ((ar_count.exists(owner_error_line) ? ar_count[owner_error_line] : 0) == ars &&
             waited < 100) begin
        step(1);
        waited++;
      end
      step(1);
    end
    waited = 0;
    while (owner_reused && !owner_error && waited < 100) begin
      step(1);
      waited++;
    end
    wait_idle(name);
    force_error = 1'b0;
    owner_armed = 1'b0;
    $display("%s: P %0d, merged %0d, parked %0d, P freed %0d, reused %0d, error while parked %0d, packet faults %0d %0d",
             name, owner_idx, owner_merged, owner_parked, owner_freed, owner_reused, owner_error,
             owner_fault_lo, owner_fault_hi);
    if (owner_idx < 0) fail($sformatf("%s: the merged line's prefetch sent no AR", name));
    if (!owner_merged)
      fail($sformatf("%s: the block did not merge one line into P and allocate the other", name));
    if (!owner_parked) fail($sformatf("%s: the block did not park", name));
    if (!owner_freed) fail($sformatf("%s: P did not free while the block was parked", name));
    if (!owner_reused)
      fail($sformatf("%s: no prefetch of a failing line took P while the block was parked", name));
    if (!owner_error)
      fail($sformatf("%s: the failing line's error did not come while the block was parked", name));
    if (!owner_packet) fail($sformatf("%s: the block was not delivered", name));
    else if (owner_fault_lo != `DMI_FAULT_NONE || owner_fault_hi != `DMI_FAULT_NONE)
      fail($sformatf("%s: the block got faults %0d %0d from another line's error", name,
                     owner_fault_lo, owner_fault_hi));
    l2_latency_min = 14;
    l2_latency_max = 40;
    arready_pct = 80;
    rvalid_pct = 80;
  endtask

  // BACKEND REDIRECTS THAT WAIT
  // Run after a reset. Every backend redirect waits 1 to 8 cycles with the port's valid and target
  // high and the FTQ's ready low, then transfers. The L2 holds the bursts of cold blocks until a
  // redirect to a warm block is queued, so beats arrive while it waits. At least one refill or move
  // write must happen in a wait, nothing of the redirect may be read, enter F1 or leave as a packet
  // before the transfer, and every target must be in F2 in cycle 2 after it.
  task automatic test_redirect_wait();
    int checked_before;
    int on_time_before;
    reset_dut(4);
    step(2);
    force_ready = 1'b1;
    rvalid_pct = 100;
    wait_pct = 100;
    run_block(va_at(4, 0, 0), 34);
    wait_idle("redirect wait warm");
    checked_before = redirects_checked;
    on_time_before = redirects_on_time;
    for (int i = 0; i < 16; i++) begin
      int waited = 0;
      l2_hold = 1'b1;
      run_block(va_at(6, 4 * i, 0), 4);
      do begin
        @(negedge clk);
        waited++;
      end while (!(cmds.size() == 0 && bursts.size() != 0 && bursts[0].ready_at < cycle) && waited < 500);
      if (waited >= 500) fail("redirect wait: the cold blocks sent no AR");
      l2_hold = 1'b0;
      step($urandom_range(3));
      push_cmd(CMD_REDIRECT, va_at(4, i, 2 * $urandom_range(31)), 1'b1);
      wait_idle("redirect wait");
    end
    wait_pct = 0;
    rvalid_pct = 80;
    $display("redirect wait: %0d redirects waited %0d cycles, with %0d R beats and %0d refill or move writes; %0d checked for cycle 2, %0d on time",
             wait_redirects, wait_cycles, wait_beats, wait_writes, redirects_checked - checked_before,
             redirects_on_time - on_time_before);
    if (wait_writes == 0) fail("redirect wait: no refill or move write while a redirect waited");
    if (redirects_checked - checked_before != 16) fail("redirect wait: a waiting redirect was not checked for cycle 2");
  endtask

  int random_cycles = 20000;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    void'($urandom(seed));
    reset_dut(4);
    step(2);
    test_basic();
    test_redirect_beats();
    if (VARIANT != 0) test_buffer_hit();
    test_one_set();
    test_fence_in_flight();
    test_protection();
    test_uncached_after_fault();
    test_merge();
    test_abandoned_merge();
    test_idle_lookup();
    test_exit_first_line();
    test_last_halfword_start();
    test_probe_beside_demand();
    test_demand_first();
    test_victim_after_hits();
    test_stalled_lookup();
    test_line_fill(1'b0);
    test_line_fill(1'b1);
    test_replay_beside_prefetch();
    test_redirect_storm(1'b0);
    test_redirect_storm(1'b1);
    test_reclaim();
    if (VARIANT != 0) for (int offset = 0; offset < 3; offset++) test_move_fence(offset);
    test_fence_same_cycle(0);
    if (VARIANT != 0) test_fence_same_cycle(1);
    test_fence_same_cycle(2);
    test_fence_same_cycle(3);
    test_fence_same_cycle(4);
    test_four_stale_one_set();
    test_reset();
    if (VARIANT != 0) test_buffer_replace();
    test_random(random_cycles, 3);
    test_held_retag();
    if (VARIANT != 0) test_victim_use();
    if (VARIANT != 0) test_use_stale_rearm();
    test_short_targets();
    if (VARIANT != 0) test_short_whole_wait();
    test_walk_fill(1'b0);
    test_walk_fill(1'b1);
    test_owner_reused_error(1'b1);
    test_owner_reused_error(1'b0);
    test_redirect_wait();
    $display("packets %0d (faulting %0d, error faults %0d, uncached lines %0d), ARs %0d, beats %0d",
             packets, fault_packets, error_faults, uncached_packets, ar_total, beats_total);
    $display("redirect targets handed over without their second line: %0d", short_targets);
    $display("redirects checked for cycle 2: %0d, on time %0d, with an R beat in cycle 0: %0d",
             redirects_checked, redirects_on_time, beats_at_redirect);
    $display(
        "target 4: %0d demand ARs, worst %0d cycles (%0d after removing %0d cycles behind a waiting AR)",
        demand_ars, max_latency, max_adjusted, blocked_cycles);
    $display("target 4 with ARREADY held high: %0d demand ARs, worst %0d cycles", high_ars,
             max_latency_high);
    $display("target 4: %0d demand misses abandoned to the prefetch class before their AR",
             abandoned_ars);
    $display("reclaims: %0d before the AR, %0d after", reclaims_before_ar, reclaims_after_ar);
    $display("lines replayed for a write of the line after their read: %0d", replayed_lines);
    $display("F2 lookups of blocks that a backend redirect drops: %0d, with %0d MSHRs allocated",
             dropped_lookups, dropped_allocs);
    $display("overrides %0d (%0d of the block overridden the cycle before), blocks they dropped in F1 %0d and in F2 %0d, predecode corrections %0d",
             override_flushes, override_repeats, override_f1_drops, override_f2_drops, corrections);
    if (packets < 500) fail("too few packets checked");
    if (override_f1_drops == 0 || override_f2_drops == 0 || override_repeats == 0 || corrections == 0)
      fail("an override or correction case was not reached");
    if (VARIANT != 0) begin
      $display("variant B: %0d first uses of buffer lines, %0d unused lines cleared, %0d moves (%0d made stale)",
               buffer_uses, buffer_unused, moves, stale_moves);
      if (moves == 0) fail("no line moved from the prefetch buffer");
    end
    if (high_ars == 0) fail("no demand AR measured with ARREADY held high");
    $display("stale records: fence.i raised on %0d demand refill, %0d move and %0d prefetch starts, of which %0d, %0d and %0d stood in its cycle; %0d demand ARs after a fence.i measured, worst %0d cycles",
             same_fence_tries[0], same_fence_tries[1], same_fence_tries[2], same_fence_starts[0],
             same_fence_starts[1], same_fence_starts[2], stale_t4_count, stale_t4_worst);
    $display("stale window: last beats written in the cycle after the fence, demand %0d, prefetch %0d",
             after_fence_writes[3], after_fence_writes[4]);
    if (same_fence_tries[0] == 0 || same_fence_tries[2] == 0) fail("no fence.i met a refill start");
    if (VARIANT != 0 && same_fence_tries[1] == 0) fail("no fence.i met a move start");
    if (stale_t4_count < (VARIANT != 0 ? 4 : 3)) fail("a demand AR after a fence.i was not measured");
    if (dut.u_tlm_icache.packets_compared == 0) fail("the bound reference model compared no packet");
    if (errors == 0) $display("PASS icache_unit seed %0d", seed);
    else $display("FAIL icache_unit seed %0d: %0d errors", seed, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("timeout=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    $display("FAIL icache_unit: time-out");
    $fatal(1);
  end

endmodule
