// Standalone run of the L1I beside its reference model.
`include "dmi_defs.vh"

module tb_tlm_icache #(
    parameter int VARIANT = 0
);

  localparam int FtqEntries = 64;
  localparam int FtqIdxW = 6;
  localparam int MshrCount = 16;
  localparam logic [`DMI_VA_W-1:0] CodeBase = 64'h0000_0000_8000_0000;
  localparam logic [`DMI_VA_W-1:0] UncachedBase = 64'h0000_0000_8020_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                           ftq_f0_valid;
  wire                            ic_f0_ready;
  logic [FtqIdxW:0]               ftq_f0_ptr;
  logic [`DMI_VA_W-1:0]           ftq_f0_start;
  logic                           ftq_f0_redirect;
  logic                           ftq_flush_all;
  logic                           ftq_partial_flush;
  logic [FtqIdxW:0]               ftq_partial_flush_ptr;
  wire  [1:0]                     ic_tlb_valid;
  wire  [2*`DMI_VA_W-1:0]         ic_tlb_vaddr;
  logic [1:0]                     tlb_hit;
  logic [2*`DMI_PPN_W-1:0]        tlb_ppn;
  logic [2*`DMI_FAULT_W-1:0]      tlb_fault;
  logic                           tlb_walk_done;
  logic [`DMI_PRIV_W-1:0]         csr_priv;
  logic [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0]  csr_pmpcfg;
  logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr;
  wire                            ic_pkt_valid;
  logic                           dl_pkt_ready;
  wire  [FtqIdxW:0]               ic_pkt_ptr;
  wire  [`DMI_VA_W-1:0]           ic_pkt_start;
  wire  [`DMI_BLOCK_DATA_W-1:0]   ic_pkt_data;
  wire  [`DMI_FAULT_W-1:0]        ic_pkt_fault_lo;
  wire  [`DMI_FAULT_W-1:0]        ic_pkt_fault_hi;
  wire                            ic_pkt_whole;
  logic                           fn_fencei;
  wire                            m_axi_arvalid;
  logic                           m_axi_arready;
  wire  [`DMI_AXI_ID_W-1:0]       m_axi_arid;
  wire  [`DMI_AXI_ADDR_W-1:0]     m_axi_araddr;
  wire  [7:0]                     m_axi_arlen;
  wire  [2:0]                     m_axi_arsize;
  wire  [1:0]                     m_axi_arburst;
  wire  [3:0]                     m_axi_arcache;
  wire  [2:0]                     m_axi_arprot;
  logic                           m_axi_rvalid;
  wire                            m_axi_rready;
  logic [`DMI_AXI_ID_W-1:0]       m_axi_rid;
  logic [`DMI_AXI_DATA_W-1:0]     m_axi_rdata;
  logic [1:0]                     m_axi_rresp;
  logic                           m_axi_rlast;
  wire                            ic_demand_miss;
  wire                            ic_miss_parked;
  logic                           pf_valid;
  logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line;
  logic [`DMI_SET_W-1:0]          pf_set;
  wire                            pf_accept;
  wire                            pf_match;

  dmi_icache #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(FtqEntries),
      .FTQ_IDX_W  (FtqIdxW),
      .MSHR_COUNT (MshrCount),
      .PF_MSHR_CAP(12)
  ) u_icache (
      .clk            (clk),
      .rst            (rst),
      .ftq_f0_valid   (ftq_f0_valid),
      .ic_f0_ready    (ic_f0_ready),
      .ftq_f0_ptr     (ftq_f0_ptr),
      .ftq_f0_start   (ftq_f0_start),
      .ftq_f0_redirect(ftq_f0_redirect),
      // a backend redirect is the one with ftq_flush_all, and it always fires
      .ftq_f0_pdr       (ftq_f0_valid && ftq_f0_redirect && !ftq_flush_all),
      .ftq_f0_read_start(ftq_f0_start),
      .ftq_f0_offset(4'hf),
      .ftq_target_exit_valid(1'b0),
      .ftq_target_offset(4'hf),
      .ic_whole_valid(),
      .ic_whole_ptr(),
      .s_redirect_valid (ftq_f0_valid && ftq_f0_redirect && ftq_flush_all),
      .s_redirect_target(ftq_f0_start),
      .ftq_redirect_ready(1'b1),
      .ftq_flush_all  (ftq_flush_all),
      .ftq_partial_flush(ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .ic_tlb_valid   (ic_tlb_valid),
      .ic_tlb_vaddr   (ic_tlb_vaddr),
      .ic_tlb_cancel  (),
      .tlb_hit        (tlb_hit),
      .tlb_ppn        (tlb_ppn),
      .tlb_fault      (tlb_fault),
      .tlb_walk_done  (tlb_walk_done),
      .csr_priv       (csr_priv),
      .csr_pmpcfg     (csr_pmpcfg),
      .csr_pmpaddr    (csr_pmpaddr),
      .csr_pma_base   (csr_pma_base),
      .csr_pma_limit  (csr_pma_limit),
      .csr_pma_attr   (csr_pma_attr),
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
      .ic_demand_miss (ic_demand_miss),
      .ic_miss_parked (ic_miss_parked),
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
      .pf_accept         (pf_accept),
      .pf_match          (pf_match),
      .ic_pf_issued      (),
      .ic_pf_used        (),
      .ic_pf_late        (),
      .ic_pf_unused      (),
      .ic_pf_done        ()
  );

  int cycles = 20000;
  int seed = 1;
  int resets = 1;
  int hot_kib = 80;
  int conflict_regions = 0;  // regions 16 KiB apart, so their lines share sets
  int uncached_permille = 20;
  int fence_permille = 2;
  int error_permille = 5;
  int prefetch_permille = 0;  // forced prefetches of cacheable code lines
  int arready_pct = 70;
  int latency_min = 4;
  int latency_max = 23;
  int prefetch_latency_extra = 0;  // added to the bursts of forced prefetches
  int redirect_permille = 15;
  int reclaim_beat_min = 0;  // reclaims that must take a first beat of the lookup cycle as owed
  int pkt_ready_pct = 80;
  int cycle;
  int version;
  int harness_errors;
  int packets;
  bit trace;

  // TRANSLATION
  // Bit 12 of the page is flipped so that the set index bits above the page offset differ
  // between the virtual and the physical address.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      tlb_hit[i] = ic_tlb_valid[i];
      tlb_ppn[i*`DMI_PPN_W+:`DMI_PPN_W] =
          ic_tlb_vaddr[i*`DMI_VA_W+`DMI_PAGE_OFF_W+:`DMI_PPN_W] ^ `DMI_PPN_W'(1);
      tlb_fault[i*`DMI_FAULT_W+:`DMI_FAULT_W] = `DMI_FAULT_NONE;
    end
  end

  // MEMORY
  function automatic logic [31:0] mem_word(input logic [`DMI_PA_W-1:0] addr, input int ver);
    logic [63:0] x;
    x = 64'(addr) ^ (64'(ver) << 48) ^ 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 31)) * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 29);
    return x[31:0];
  endfunction

  function automatic logic [255:0] mem_half(input logic [`DMI_PA_W-1:0] addr, input int ver);
    logic [255:0] data;
    for (int i = 0; i < 8; i++) data[32*i+:32] = mem_word({addr[`DMI_PA_W-1:5], 5'(4 * i)}, ver);
    return data;
  endfunction

  function automatic logic [7:0] mem_byte(input logic [`DMI_VA_W-1:0] vaddr, input int ver);
    logic [`DMI_PA_W-1:0] paddr;
    logic [31:0] word;
    paddr = `DMI_PA_W'(vaddr ^ 64'h1000);
    word  = mem_word({paddr[`DMI_PA_W-1:2], 2'b00}, ver);
    return word[8*paddr[1:0]+:8];
  endfunction

  // L2 MODEL
  typedef struct {
    int                     id;
    logic [`DMI_PA_W-1:0]   addr;
    int                     due;
    int                     beat;
    bit                     error;
  } burst_t;
  burst_t bursts[$];
  int beat_index;
  bit prefetched[logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0]];  // lines of accepted forced prefetches

  task automatic l2_cycle();
    int ready[$];
    burst_t burst;
    if (m_axi_rvalid && m_axi_rready) begin
      bursts[beat_index].beat++;
      if (bursts[beat_index].beat == 2) bursts.delete(beat_index);
      m_axi_rvalid <= 1'b0;
    end else if (m_axi_rvalid) begin
      return;
    end
    if (m_axi_arvalid && m_axi_arready) begin
      burst.id    = int'(m_axi_arid);
      burst.addr  = m_axi_araddr;
      burst.due   = cycle + latency_min + int'($urandom % (latency_max - latency_min + 1));
      if (prefetched.exists(m_axi_araddr[`DMI_PA_W-1:`DMI_LINE_OFF_W])) begin
        burst.due += prefetch_latency_extra;
        prefetched.delete(m_axi_araddr[`DMI_PA_W-1:`DMI_LINE_OFF_W]);
      end
      burst.beat  = 0;
      burst.error = int'($urandom % 1000) < error_permille;
      bursts.push_back(burst);
    end
    m_axi_arready <= int'($urandom % 100) < arready_pct;
    // the bursts of one ID return in the order of their ARs
    for (int i = 0; i < bursts.size(); i++) begin
      bit older = 1'b0;
      for (int j = 0; j < i; j++) older |= bursts[j].id == bursts[i].id;
      if (bursts[i].due <= cycle && !older) ready.push_back(i);
    end
    if (ready.size() > 0 && !(m_axi_rvalid && !m_axi_rready) && ($urandom % 4 != 0)) begin
      beat_index = ready[$urandom % ready.size()];
      burst = bursts[beat_index];
      m_axi_rvalid <= 1'b1;
      m_axi_rid    <= `DMI_AXI_ID_W'(burst.id);
      m_axi_rdata  <= mem_half(burst.beat == 0 ? burst.addr : burst.addr ^ 56'h20, version);
      m_axi_rresp  <= burst.error ? `DMI_AXI_RESP_SLVERR : `DMI_AXI_RESP_OKAY;
      m_axi_rlast  <= burst.beat == 1;
    end
  endtask

  // FETCH REQUESTS
  typedef struct {
    int                   ptr;
    logic [`DMI_VA_W-1:0] start;
  } request_t;
  request_t expected[$];
  // A packet may still leave in the cycle of a flush of everything, so the requests
  // outstanding when that flush rose check the packet of its cycle.
  request_t flushed[$];
  bit flush_before;
  int flush_version;  // code of a packet in the cycle of a fence.i is the code before it
  int next_ptr;
  logic [`DMI_VA_W-1:0] next_start;
  bit waiting_redirect;
  int delivered_ptr;

  function automatic logic [`DMI_VA_W-1:0] random_start();
    if (int'($urandom % 1000) < uncached_permille)
      return UncachedBase + 64'(2 * ($urandom % 2048));
    if (conflict_regions > 0)
      return CodeBase + 64'(16384 * ($urandom % conflict_regions)) + 64'(2 * ($urandom % 128));
    return CodeBase + 64'(2 * ($urandom % (hot_kib * 512)));
  endfunction

  function automatic bit older_or_equal(input int a, input int b);
    int diff;
    diff = (b - a + 2 * FtqEntries) % (2 * FtqEntries);
    return diff < FtqEntries;
  endfunction

  task automatic drop_younger(input int ptr);
    request_t kept[$];
    foreach (expected[i]) if (older_or_equal(expected[i].ptr, ptr)) kept.push_back(expected[i]);
    expected = kept;
  endtask

  task automatic check_packet();
    request_t request;
    logic [7:0] byte_seen;
    int lo_bytes;
    if (expected.size() == 0) begin
      $display("ERROR packet ptr %0d start %h with no request outstanding", ic_pkt_ptr, ic_pkt_start);
      harness_errors++;
      return;
    end
    request = expected.pop_front();
    delivered_ptr = request.ptr;
    if (trace) $display("%0d PKT ptr %0d start %h", cycle, ic_pkt_ptr, ic_pkt_start);
    packets++;
    if (int'(ic_pkt_ptr) != request.ptr || ic_pkt_start != request.start) begin
      $display("ERROR packet ptr %0d start %h, expected ptr %0d start %h", ic_pkt_ptr, ic_pkt_start,
               request.ptr, request.start);
      harness_errors++;
      return;
    end
    lo_bytes = `DMI_LINE_BYTES - int'(ic_pkt_start[5:0]);
    for (int b = 0; b < `DMI_BLOCK_BYTES; b++) begin
      // second line undefined after a fault in the first
      if (ic_pkt_fault_lo != `DMI_FAULT_NONE) break;
      if (b >= lo_bytes && ic_pkt_fault_hi != `DMI_FAULT_NONE) continue;
      // a short packet's second line is undefined
      if (b >= lo_bytes && !ic_pkt_whole) break;
      byte_seen = ic_pkt_data[8*b+:8];
      if (byte_seen !== mem_byte(ic_pkt_start + 64'(b), version)) begin
        $display("ERROR packet start %h byte %0d: memory %h, delivered %h", ic_pkt_start, b,
                 mem_byte(ic_pkt_start + 64'(b), version), byte_seen);
        harness_errors++;
        return;
      end
    end
  endtask

  task automatic reset_harness();
    expected.delete();
    flushed.delete();
    flush_before = 1'b0;
    bursts.delete();
    next_ptr         = 0;
    next_start       = CodeBase;
    waiting_redirect = 1'b0;
    delivered_ptr    = -1;
    m_axi_rvalid    <= 1'b0;
    m_axi_arready   <= 1'b0;
    ftq_f0_valid    <= 1'b0;
    ftq_f0_redirect <= 1'b0;
    ftq_flush_all   <= 1'b0;
    ftq_partial_flush <= 1'b0;
    fn_fencei       <= 1'b0;
    pf_valid        <= 1'b0;
  endtask

  // MAIN LOOP
  initial begin
    int roll;
    int reset_left;
    int reset_at[$];
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("hot_kib=%d", hot_kib));
    void'($value$plusargs("conflict=%d", conflict_regions));
    void'($value$plusargs("fence_permille=%d", fence_permille));
    void'($value$plusargs("error_permille=%d", error_permille));
    void'($value$plusargs("prefetch_permille=%d", prefetch_permille));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("prefetch_latency_extra=%d", prefetch_latency_extra));
    void'($value$plusargs("redirect_permille=%d", redirect_permille));
    void'($value$plusargs("reclaim_beat_min=%d", reclaim_beat_min));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    for (int i = 0; i < resets; i++) reset_at.push_back(cycles / (resets + 1) * (i + 1));

    // M mode, no PMP entry, one cacheable and one uncached executable region
    csr_priv      = `DMI_PRIV_M;
    csr_pmpcfg    = '0;
    csr_pmpaddr   = '0;
    csr_pma_base  = '0;
    csr_pma_limit = '0;
    csr_pma_attr  = '0;
    csr_pma_base[0*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W]  = 44'h80000;
    csr_pma_limit[0*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = 44'h80200;
    csr_pma_attr[0*`DMI_PMA_ATTR_W+:`DMI_PMA_ATTR_W]  = 3'b111;
    csr_pma_base[1*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W]  = 44'h80200;
    csr_pma_limit[1*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = 44'h80208;
    csr_pma_attr[1*`DMI_PMA_ATTR_W+:`DMI_PMA_ATTR_W]  = 3'b011;
    tlb_walk_done = 1'b0;
    dl_pkt_ready  = 1'b0;
    reset_harness();
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    reset_left = 0;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (rst) begin
        if (reset_left > 0) reset_left--;
        else begin
          rst <= 1'b0;
          ftq_f0_valid    <= 1'b1;
          ftq_f0_ptr      <= '0;
          ftq_f0_start    <= next_start;
        end
        continue;
      end

      // HANDSHAKES OF THE CYCLE THAT ENDED
      if (ic_pkt_valid && dl_pkt_ready) begin
        if (flush_before) begin
          request_t kept[$];
          int kept_version;
          kept = expected;
          kept_version = version;
          expected = flushed;
          version = flush_version;
          check_packet();
          expected = kept;
          version = kept_version;
        end else begin
          check_packet();
        end
      end
      flush_before = 1'b0;
      if (ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect)) begin
        if (trace) $display("%0d F0 ptr %0d start %h redirect %0d flush_all %0d flush %0d/%0d", cycle,
                            ftq_f0_ptr, ftq_f0_start, ftq_f0_redirect, ftq_flush_all, ftq_partial_flush, ftq_partial_flush_ptr);
        expected.push_back('{int'(ftq_f0_ptr), ftq_f0_start});
        next_ptr   = (int'(ftq_f0_ptr) + 1) % (2 * FtqEntries);
        next_start = ($urandom % 4 == 0) ? random_start()
                   : {ftq_f0_start[`DMI_VA_W-1:5], 5'd0} + 64'd32 + 64'(2 * ($urandom % 2) * ($urandom % 16));
      end
      l2_cycle();
      dl_pkt_ready <= int'($urandom % 100) < pkt_ready_pct;

      // PREFETCHES
      // A request stays until it is accepted or matched. Its line is one that fetch may ask for,
      // one to four lines ahead of the next block or anywhere.
      if (pf_valid && (pf_accept || pf_match)) begin
        if (pf_accept) prefetched[pf_line] = 1'b1;
        pf_valid <= 1'b0;
      end else if (!pf_valid && int'($urandom % 1000) < prefetch_permille) begin
        logic [`DMI_VA_W-1:0] target;
        target = ($urandom % 2 == 0) ? next_start + 64'(64 * (1 + $urandom % 4)) : random_start();
        if (target >= CodeBase && target < UncachedBase) begin
          pf_line  <= `DMI_PA_W'(target ^ 64'h1000) >> `DMI_LINE_OFF_W;
          pf_set   <= target[`DMI_LINE_OFF_W+:`DMI_SET_W];
          pf_valid <= 1'b1;
        end
      end

      if (reset_at.size() > 0 && cycle == reset_at[0]) begin
        void'(reset_at.pop_front());
        rst <= 1'b1;
        reset_left = int'($urandom % 3);
        reset_harness();
        continue;
      end

      // NEXT REQUEST
      ftq_f0_redirect <= 1'b0;
      ftq_flush_all   <= 1'b0;
      ftq_partial_flush <= 1'b0;
      fn_fencei       <= 1'b0;
      roll = int'($urandom % 1000);
      if (waiting_redirect || roll < redirect_permille) begin
        // backend redirect
        if (waiting_redirect && $urandom % 4 != 0) begin
          ftq_f0_valid <= 1'b0;
          continue;
        end
        waiting_redirect = 1'b0;
        delivered_ptr    = -1;
        flushed = expected;
        flush_before = 1'b1;
        flush_version = version;
        expected.delete();
        next_start = random_start();
        ftq_flush_all   <= 1'b1;
        ftq_f0_valid    <= 1'b1;
        ftq_f0_redirect <= 1'b1;
        ftq_f0_ptr      <= (FtqIdxW + 1)'(next_ptr);
        ftq_f0_start    <= next_start;
      end else if (roll < redirect_permille + fence_permille) begin
        // fence.i, then fetch waits for the redirect
        flushed = expected;
        flush_before = 1'b1;
        flush_version = version;
        expected.delete();
        version++;
        fn_fencei     <= 1'b1;
        ftq_flush_all <= 1'b1;
        ftq_f0_valid  <= 1'b0;
        waiting_redirect = 1'b1;
      end else if (roll < redirect_permille + 8 + fence_permille && delivered_ptr >= 0) begin
        // predecode correction of the block last delivered
        expected.delete();
        next_ptr   = (delivered_ptr + 1) % (2 * FtqEntries);
        next_start = random_start();
        ftq_partial_flush     <= 1'b1;
        ftq_partial_flush_ptr <= (FtqIdxW + 1)'(delivered_ptr);
        ftq_f0_valid    <= 1'b1;
        ftq_f0_redirect <= 1'b1;
        ftq_f0_ptr      <= (FtqIdxW + 1)'(next_ptr);
        ftq_f0_start    <= next_start;
      end else if (roll < redirect_permille + 15 + fence_permille && expected.size() > 0) begin
        // prediction override of a block in flight, whose successor comes through F0 as usual
        request_t victim;
        victim = expected[$urandom % expected.size()];
        drop_younger(victim.ptr);
        next_ptr   = (victim.ptr + 1) % (2 * FtqEntries);
        next_start = random_start();
        ftq_partial_flush     <= 1'b1;
        ftq_partial_flush_ptr <= (FtqIdxW + 1)'(victim.ptr);
        ftq_f0_valid    <= 1'b1;
        ftq_f0_ptr      <= (FtqIdxW + 1)'(next_ptr);
        ftq_f0_start    <= next_start;
      end else if (!(ftq_f0_valid && !ic_f0_ready && !ftq_f0_redirect)) begin
        ftq_f0_valid <= $urandom % 8 != 0;
        ftq_f0_ptr   <= (FtqIdxW + 1)'(next_ptr);
        ftq_f0_start <= next_start;
      end
    end

    $display("tb_tlm_icache: %0d cycles, %0d packets checked against memory, %0d harness errors",
             cycles, packets, harness_errors);
    // With replacement checked, a run must also have compared hits and matched allocations.
    if (harness_errors == 0 && u_icache.u_tlm_icache.mismatches == 0
        && u_icache.u_tlm_icache.packets_compared > 100 && u_icache.u_tlm_icache.requests_compared > 0
        && (u_icache.u_tlm_icache.check_replacement == 0
            || (u_icache.u_tlm_icache.hits_checked > 0 && u_icache.u_tlm_icache.allocations_matched > 0))
        && (VARIANT == 0 || prefetch_permille == 0
            || (u_icache.u_tlm_icache.buffer_hits > 0 && u_icache.u_tlm_icache.moves_started > 0))
        && u_icache.u_tlm_icache.reclaims_with_beat >= reclaim_beat_min)
      $display("PASS tlm_icache: %0d packets compared, %0d hits, %0d allocations matched, 0 mismatches",
               u_icache.u_tlm_icache.packets_compared, u_icache.u_tlm_icache.hits_checked,
               u_icache.u_tlm_icache.allocations_matched);
    else
      $display("FAIL tlm_icache: %0d packets compared, %0d model mismatches, %0d harness errors, %0d reclaims with a beat in the lookup cycle (at least %0d)",
               u_icache.u_tlm_icache.packets_compared, u_icache.u_tlm_icache.mismatches,
               harness_errors, u_icache.u_tlm_icache.reclaims_with_beat, reclaim_beat_min);
    $finish;
  end

endmodule
