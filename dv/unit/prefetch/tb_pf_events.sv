`include "dmi_defs.vh"

module tb_pf_events;

  localparam int FTQ_ENTRIES = 64;
  localparam int FTQ_IDX_W = 6;
  localparam int PTR_W = FTQ_IDX_W + 1;
  localparam int LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam logic [63:0] CODE_BASE = 64'h8000_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  int cycle = 0;
  int errors = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // STIMULUS
  logic ctrl_pf_enable = 1'b1;
  logic ctrl_hint_enable = 1'b1;
  logic [5:0] ctrl_lead_init = 6'd8;
  logic [5:0] ctrl_lead_min = 6'd4;
  logic [5:0] ctrl_lead_max = 6'd32;
  logic fn_fencei = 1'b0;
  logic fn_sfence_valid = 1'b0;
  logic fn_satp_change = 1'b0;
  logic [1:0] csr_priv = `DMI_PRIV_M;
  logic [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg = '0;
  logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr = '0;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base = '0;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit = '0;
  logic [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr = '0;
  logic m_hint_ready = 1'b0;
  bit accept_random = 1'b1;

  // FTQ MODEL
  // Every entry is a fall-through block of 32 bytes, so entry i starts at
  // CODE_BASE + 32 * i. Fetch stands still with predict 60 blocks ahead, so
  // the hint walk has blocks beyond the lead. A restart moves fetch on by 10
  // blocks, past the lines the filter holds.
  logic [PTR_W-1:0] ftq_pf_ptr = '0;
  logic [PTR_W-1:0] ftq_fetch_ptr = '0;
  logic [PTR_W-1:0] ftq_predict_ptr = 7'd60;
  logic ftq_pf_flush = 1'b0;
  wire [PTR_W-1:0] pf_rd_ptr;
  wire [63:0] ftq_pf_start = CODE_BASE + 64'(32 * int'(pf_rd_ptr[FTQ_IDX_W-1:0]));
  wire pf_advance;
  wire pf_stop_valid;
  wire [PTR_W-1:0] pf_stop_ptr;

  always @(posedge clk) begin
    if (rst) ftq_pf_ptr <= '0;
    else if (ftq_pf_flush) ftq_pf_ptr <= ftq_fetch_ptr;
    else if (pf_stop_valid) ftq_pf_ptr <= pf_stop_ptr;
    else if (pf_advance && ftq_pf_ptr != ftq_predict_ptr) ftq_pf_ptr <= ftq_pf_ptr + 1'b1;
  end

  // ITLB PORT 2: identity map, every page present
  wire pf_tlb_valid;
  wire [63:0] pf_tlb_vaddr;
  wire pf_tlb_hit = 1'b1;
  wire [`DMI_PPN_W-1:0] pf_tlb_ppn = pf_tlb_vaddr[`DMI_PPN_W+11:12];
  wire [1:0] pf_tlb_fault = `DMI_FAULT_NONE;

  // TAG COPY: nothing cached
  wire pf_probe_en;
  wire [7:0] pf_probe_set;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags = '0;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags = '0;
  wire [`DMI_WAYS-1:0] ic_probe_valid = '0;
  wire ic_probe_done = 1'b1;

  // MISS UNIT: accepts at random
  wire [LINE_W-1:0] pf_buffer_line;
  wire pf_valid;
  wire [LINE_W-1:0] pf_line;
  wire [7:0] pf_set;
  wire pf_crit;
  logic pf_accept;
  wire [5:0] pf_lead;
  wire m_hint_valid;
  wire [`DMI_AXI_ADDR_W-1:0] m_hint_addr;

  always_comb pf_accept = pf_valid && (!accept_random || ($urandom_range(0, 3) != 0));

  dmi_prefetch #(
      .VARIANT    (1),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_pf (
      .clk               (clk),
      .rst               (rst),
      .ctrl_pf_enable    (ctrl_pf_enable),
      .ctrl_hint_enable  (ctrl_hint_enable),
      .ctrl_lead_init    (ctrl_lead_init),
      .ctrl_lead_min     (ctrl_lead_min),
      .ctrl_lead_max     (ctrl_lead_max),
      .pf_lead           (pf_lead),
      .ftq_pf_ptr        (ftq_pf_ptr),
      .ftq_fetch_ptr     (ftq_fetch_ptr),
      .ftq_predict_ptr   (ftq_predict_ptr),
      .ftq_pf_flush      (ftq_pf_flush),
      .pf_rd_ptr         (pf_rd_ptr),
      .ftq_pf_start      (ftq_pf_start),
      .ftq_pf_taken      (1'b0),
      .ftq_pf_offset     (4'd0),
      .pf_advance        (pf_advance),
      .pf_stop_valid     (pf_stop_valid),
      .pf_stop_ptr       (pf_stop_ptr),
      .fn_fencei         (fn_fencei),
      .fn_sfence_valid   (fn_sfence_valid),
      .fn_satp_change    (fn_satp_change),
      .csr_priv          (csr_priv),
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
      .pf_match          (1'b0),
      .ic_pf_done        (1'b0),
      .ic_pf_late        (1'b0),
      .ic_pf_unused      (1'b0),
      .m_hint_valid      (m_hint_valid),
      .m_hint_ready      (m_hint_ready),
      .m_hint_addr       (m_hint_addr)
  );

  // CONFIGURATION
  // PMA region 0 covers the code and is executable and cacheable. PMP entry 0
  // is a locked TOR entry over the code, which M mode must obey, and entry 1
  // a locked entry above it without execute.
  localparam logic [7:0] PMP_TOR_LOCKED_X = 8'h8d;  // L, TOR, X, R
  localparam logic [7:0] PMP_TOR_LOCKED_NOX = 8'h89;  // L, TOR, R

  task automatic allow_all();
    csr_pma_base[0+:44] = 44'(CODE_BASE >> 12);
    csr_pma_limit[0+:44] = 44'((CODE_BASE >> 12) + 64'h100);
    csr_pma_attr[0+:3] = 3'b111;
    csr_pmpaddr[0+:54] = 54'((CODE_BASE + 64'h10_0000) >> 2);
    csr_pmpcfg[0+:8] = PMP_TOR_LOCKED_X;
    csr_pmpaddr[54+:54] = 54'((CODE_BASE + 64'h20_0000) >> 2);
    csr_pmpcfg[8+:8] = PMP_TOR_LOCKED_NOX;
  endtask

  // CHECKS
  // Every request and hint must come from a line that was allowed when it
  // was presented, under the configuration of the cycle before.
  int requests = 0;
  int hints = 0;
  int event_cycle = -100;
  bit denied = 1'b0;
  int denied_from = 0;
  always @(posedge clk) begin
    if (!rst) begin
      if (pf_valid) requests++;
      if (m_hint_valid && m_hint_ready) hints++;
      if (cycle == event_cycle + 1 && m_hint_valid)
        fail("hint presented in the cycle after a clearing event");
      if (denied && cycle >= denied_from && pf_valid)
        fail($sformatf("request for line %h after the protection change", {pf_line, 6'd0}));
      if (denied && cycle >= denied_from && m_hint_valid)
        fail($sformatf("hint %h after the protection change", m_hint_addr));
    end
  end

  task automatic step(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic restart_walk();
    @(negedge clk);
    ftq_pf_flush = 1'b1;
    ftq_fetch_ptr = ftq_fetch_ptr + 7'd10;
    ftq_predict_ptr = ftq_fetch_ptr + 7'd60;
    @(negedge clk) ftq_pf_flush = 1'b0;
  endtask

  // Hints fill the queue with ready low, then the event must empty it.
  task automatic test_hint_clear(input int kind);
    string name;
    restart_walk();
    m_hint_ready = 1'b0;
    step(40);
    if (!m_hint_valid) fail("no hint waiting before the event");
    @(negedge clk);
    event_cycle = cycle;
    case (kind)
      0: begin
        name = "fence.i";
        fn_fencei = 1'b1;
      end
      1: begin
        name = "sfence.vma";
        fn_sfence_valid = 1'b1;
      end
      default: begin
        name = "satp change";
        fn_satp_change = 1'b1;
      end
    endcase
    @(negedge clk);
    fn_fencei = 1'b0;
    fn_sfence_valid = 1'b0;
    fn_satp_change = 1'b0;
    if (m_hint_valid) fail($sformatf("%s: hint still presented in the cycle after it", name));
    m_hint_ready = 1'b1;
    step(40);
    $display("%s: hint queue emptied", name);
  endtask

  // A protection change while candidates are in flight: nothing checked
  // before it is presented after it.
  task automatic test_protection(input int kind);
    string name;
    restart_walk();
    m_hint_ready = 1'b1;
    accept_random = 1'b0;
    do @(negedge clk); while (!(u_pf.q1_valid_reg && (u_pf.q0_valid_reg || u_pf.t_valid_reg)));
    case (kind)
      0: begin
        name = "PMP execute removed";
        csr_pmpcfg[0+:8] = PMP_TOR_LOCKED_NOX;
      end
      1: begin
        name = "PMA not cacheable";
        csr_pma_attr[0+:3] = 3'b011;
      end
      default: begin
        name = "PMP address moved";
        csr_pmpaddr[0+:54] = 54'(CODE_BASE >> 2);
      end
    endcase
    denied = 1'b1;
    denied_from = cycle + 1;
    step(60);
    denied = 1'b0;
    allow_all();
    accept_random = 1'b1;
    step(20);
    $display("%s: nothing requested after the change", name);
  endtask

  initial begin
    int count_before;
    allow_all();
    rst = 1'b1;
    step(4);
    @(negedge clk) rst = 1'b0;
    step(60);
    if (requests == 0) fail("no prefetch request with everything allowed");
    test_hint_clear(0);
    test_hint_clear(1);
    test_hint_clear(2);
    test_protection(0);
    test_protection(1);
    test_protection(2);
    count_before = requests;
    restart_walk();
    step(60);
    if (requests == count_before) fail("no request once the configuration allows the code again");
    $display("requests %0d, hints %0d", requests, hints);
    // Every restart leaves 26 lines beyond the lead for the hint walk.
    if (hints < 50) fail($sformatf("only %0d hints taken, the hint walk stalls", hints));
    if (errors == 0) $display("PASS prefetch_events");
    else $display("FAIL prefetch_events: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $display("FAIL prefetch_events: time-out");
    $fatal(1);
  end

endmodule
