// ITLB against a page-table model of Sv39 and Sv48 and an L2 TLB model.
`include "dmi_defs.vh"

module tb_itlb;

  localparam ENTRIES = 48;
  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_PAGE = 1;
  localparam int unsigned FAULT_ACCESS = 2;
  localparam logic [1:0] PRIV_U = 2'd0;
  localparam logic [1:0] PRIV_S = 2'd1;
  localparam logic [1:0] PRIV_M = 2'd3;
  localparam longint unsigned MODE_SV39 = 8;
  localparam longint unsigned MODE_SV48 = 9;

  // PTE FLAGS
  localparam longint unsigned PTE_V = 64'h01;
  localparam longint unsigned PTE_R = 64'h02;
  localparam longint unsigned PTE_W = 64'h04;
  localparam longint unsigned PTE_X = 64'h08;
  localparam longint unsigned PTE_U = 64'h10;
  localparam longint unsigned PTE_G = 64'h20;
  localparam longint unsigned PTE_A = 64'h40;
  localparam longint unsigned PTE_D = 64'h80;
  localparam longint unsigned PPN_MASK = (64'd1 << 44) - 1;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [1:0] csr_priv;
  logic [63:0] csr_satp;
  logic [1:0] ic_tlb_valid;
  logic [127:0] ic_tlb_vaddr;
  wire [1:0] tlb_hit;
  wire [87:0] tlb_ppn;
  wire [3:0] tlb_fault;
  wire tlb_walk_done;
  logic pf_tlb_valid;
  logic [63:0] pf_tlb_vaddr;
  wire pf_tlb_hit;
  wire [43:0] pf_tlb_ppn;
  wire [1:0] pf_tlb_fault;
  logic fn_sfence_valid;
  logic [63:0] fn_sfence_vaddr;
  logic [15:0] fn_sfence_asid;
  logic fn_sfence_vaddr_valid;
  logic fn_sfence_asid_valid;
  logic fn_satp_change;
  wire m_tlb_req_valid;
  logic m_tlb_req_ready;
  wire [35:0] m_tlb_req_vpn;
  wire [15:0] m_tlb_req_asid;
  wire [63:0] m_tlb_req_satp;
  logic m_tlb_resp_valid;
  logic [35:0] m_tlb_resp_vpn;
  logic [15:0] m_tlb_resp_asid;
  logic [63:0] m_tlb_resp_pte;
  logic [1:0] m_tlb_resp_level;
  logic [1:0] m_tlb_resp_fault;

  dmi_itlb #(
      .ITLB_ENTRIES(ENTRIES)
  ) u_itlb (
      .clk                  (clk),
      .rst                  (rst),
      .csr_priv             (csr_priv),
      .csr_satp             (csr_satp),
      .ic_tlb_valid         (ic_tlb_valid),
      .ic_tlb_vaddr         (ic_tlb_vaddr),
      .ic_tlb_cancel        (1'b0),
      .tlb_hit              (tlb_hit),
      .tlb_ppn              (tlb_ppn),
      .tlb_fault            (tlb_fault),
      .tlb_walk_done        (tlb_walk_done),
      .pf_tlb_valid         (pf_tlb_valid),
      .pf_tlb_vaddr         (pf_tlb_vaddr),
      .pf_tlb_hit           (pf_tlb_hit),
      .pf_tlb_ppn           (pf_tlb_ppn),
      .pf_tlb_fault         (pf_tlb_fault),
      .fn_sfence_valid      (fn_sfence_valid),
      .fn_sfence_vaddr      (fn_sfence_vaddr),
      .fn_sfence_asid       (fn_sfence_asid),
      .fn_sfence_vaddr_valid(fn_sfence_vaddr_valid),
      .fn_sfence_asid_valid (fn_sfence_asid_valid),
      .fn_satp_change       (fn_satp_change),
      .m_tlb_req_valid      (m_tlb_req_valid),
      .m_tlb_req_ready      (m_tlb_req_ready),
      .m_tlb_req_vpn        (m_tlb_req_vpn),
      .m_tlb_req_asid       (m_tlb_req_asid),
      .m_tlb_req_satp       (m_tlb_req_satp),
      .m_tlb_resp_valid     (m_tlb_resp_valid),
      .m_tlb_resp_vpn       (m_tlb_resp_vpn),
      .m_tlb_resp_asid      (m_tlb_resp_asid),
      .m_tlb_resp_pte       (m_tlb_resp_pte),
      .m_tlb_resp_level     (m_tlb_resp_level),
      .m_tlb_resp_fault     (m_tlb_resp_fault)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned bound);
    return int'(rand64() % longint'(bound));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  int errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endfunction

  // PHYSICAL MEMORY
  // Page tables live in a sparse array of 64-bit words. Pages listed as
  // blocked give an access fault when the walker reads them.
  longint unsigned mem[longint unsigned];
  bit blocked[longint unsigned];
  longint unsigned next_table = 64'h8_0000;

  function automatic longint unsigned read_pte(longint unsigned address);
    return mem.exists(address) ? mem[address] : 64'd0;
  endfunction

  function automatic int unsigned vpn_part(longint unsigned vpn, int level);
    return int'((vpn >> (9 * level)) & 64'h1ff);
  endfunction

  function automatic bit pte_leaf(longint unsigned pte);
    return (pte & (PTE_R | PTE_X)) != 0;
  endfunction

  // Creates the tables down to the leaf level and writes the leaf; returns
  // zero when another mapping is in the way.
  function automatic bit map_page(longint unsigned root, int levels, longint unsigned vpn,
                                  int level, longint unsigned leaf);
    longint unsigned table_ppn = root;
    longint unsigned address;
    longint unsigned pte;
    for (int walk_level = levels - 1; walk_level > level; walk_level--) begin
      address = table_ppn * 4096 + vpn_part(vpn, walk_level) * 8;
      pte = read_pte(address);
      if ((pte & PTE_V) == 0) begin
        pte = (next_table << 10) | PTE_V;
        next_table++;
        mem[address] = pte;
      end else if (pte_leaf(pte)) begin
        return 1'b0;
      end
      table_ppn = (pte >> 10) & PPN_MASK;
    end
    address = table_ppn * 4096 + vpn_part(vpn, level) * 8;
    pte = read_pte(address);
    if ((pte & PTE_V) != 0 && !pte_leaf(pte)) return 1'b0;
    mem[address] = leaf;
    return 1'b1;
  endfunction

  // True when map_page would succeed, without changing memory
  function automatic bit can_map(longint unsigned root, int levels, longint unsigned vpn,
                                 int level);
    longint unsigned table_ppn = root;
    longint unsigned pte;
    for (int walk_level = levels - 1; walk_level > level; walk_level--) begin
      pte = read_pte(table_ppn * 4096 + vpn_part(vpn, walk_level) * 8);
      if ((pte & PTE_V) == 0) return 1'b1;
      if (pte_leaf(pte)) return 1'b0;
      table_ppn = (pte >> 10) & PPN_MASK;
    end
    pte = read_pte(table_ppn * 4096 + vpn_part(vpn, level) * 8);
    return (pte & PTE_V) == 0 || pte_leaf(pte);
  endfunction

  function automatic longint unsigned leaf_address(longint unsigned root, int levels,
                                                   longint unsigned vpn, int level);
    longint unsigned table_ppn = root;
    for (int walk_level = levels - 1; walk_level > level; walk_level--) begin
      table_ppn = (read_pte(table_ppn * 4096 + vpn_part(vpn, walk_level) * 8) >> 10) & PPN_MASK;
    end
    return table_ppn * 4096 + vpn_part(vpn, level) * 8;
  endfunction

  // WALKER
  // Privileged specification, Virtual Address Translation Process. Kind 0 is
  // a leaf, 1 a bad PTE on the way, 2 an access fault, 3 a reserved or
  // misaligned leaf.
  typedef struct {
    int kind;
    longint unsigned pte;
    int level;
  } walk_t;

  function automatic walk_t walk(longint unsigned vpn, longint unsigned satp);
    walk_t result;
    int levels = (satp[63:60] == 4'(MODE_SV48)) ? 4 : 3;
    longint unsigned table_ppn = satp & PPN_MASK;
    longint unsigned address;
    longint unsigned pte;
    longint unsigned ppn;
    for (int level = levels - 1; level >= 0; level--) begin
      address = table_ppn * 4096 + vpn_part(vpn, level) * 8;
      result.level = level;
      if (blocked.exists(address >> 12)) begin
        result.kind = 2;
        result.pte  = 0;
        return result;
      end
      pte = read_pte(address);
      result.pte = pte;
      if ((pte & PTE_V) == 0 || ((pte & PTE_W) != 0 && (pte & PTE_R) == 0)) begin
        result.kind = 1;
        return result;
      end
      if (pte_leaf(pte)) begin
        ppn = (pte >> 10) & PPN_MASK;
        if ((pte >> 54) != 0 || (ppn & ((64'd1 << (9 * level)) - 1)) != 0) result.kind = 3;
        else result.kind = 0;
        return result;
      end
      table_ppn = (pte >> 10) & PPN_MASK;
    end
    result.kind = 1;
    return result;
  endfunction

  // TRANSLATION MODEL
  typedef struct {
    int unsigned fault;
    longint unsigned ppn;
    bit walked;  // the outcome needs a page-table walk
  } xlate_t;

  function automatic longint unsigned va_vpn(longint unsigned vaddr, longint unsigned satp);
    return (satp[63:60] == 4'(MODE_SV48)) ? ((vaddr >> 12) & ((64'd1 << 36) - 1)) :
        ((vaddr >> 12) & ((64'd1 << 27) - 1));
  endfunction

  function automatic xlate_t model_translate(longint unsigned vaddr, logic [1:0] priv,
                                             longint unsigned satp);
    xlate_t result;
    walk_t leaf;
    int levels;
    longint unsigned top;
    longint unsigned low_mask;
    result.fault  = FAULT_NONE;
    result.ppn    = 0;
    result.walked = 1'b0;
    if (priv == PRIV_M || (satp[63:60] != 4'(MODE_SV39) && satp[63:60] != 4'(MODE_SV48))) begin
      if ((vaddr >> 56) != 0) result.fault = FAULT_ACCESS;
      else result.ppn = vaddr >> 12;
      return result;
    end
    levels = (satp[63:60] == 4'(MODE_SV48)) ? 4 : 3;
    top = vaddr >> (12 + 9 * levels - 1);
    if (top != 0 && top != ((64'd1 << (64 - (12 + 9 * levels - 1))) - 1)) begin
      result.fault = FAULT_PAGE;
      return result;
    end
    result.walked = 1'b1;
    leaf = walk(va_vpn(vaddr, satp), satp);
    if (leaf.kind == 2) begin
      result.fault = FAULT_ACCESS;
      return result;
    end
    if (leaf.kind != 0 || (leaf.pte & PTE_X) == 0 || (leaf.pte & PTE_A) == 0 ||
        ((leaf.pte & PTE_U) != 0) != (priv == PRIV_U)) begin
      result.fault = FAULT_PAGE;
      return result;
    end
    low_mask   = (64'd1 << (9 * leaf.level)) - 1;
    result.ppn = (((leaf.pte >> 10) & PPN_MASK) & ~low_mask) | ((vaddr >> 12) & low_mask);
    return result;
  endfunction

  // L2 TLB MODEL
  // It walks when it accepts a request and answers after a random delay.
  // Bad PTEs come back either as a walk fault or raw for the ITLB to check.
  int l2_ready_percent = 70;
  int l2_max_delay = 6;
  int l2_spurious_percent = 3;
  int l2_hold = 0;  // answers wait while set
  bit l2_busy = 1'b0;
  int l2_timer;
  logic [35:0] l2_vpn;
  logic [15:0] l2_asid;
  logic [63:0] l2_pte;
  logic [1:0] l2_level;
  logic [1:0] l2_fault;
  int requests = 0;
  int responses = 0;
  int dones = 0;
  bit real_resp;
  logic [35:0] spurious_vpn;
  logic [15:0] spurious_asid;

  always @(posedge clk) begin
    walk_t result;
    real_resp <= 1'b0;
    if (rst) begin
      // the L2 TLB shares the reset and accepts nothing in it
      l2_busy <= 1'b0;
      m_tlb_resp_valid <= 1'b0;
      m_tlb_req_ready <= 1'b0;
    end else begin
      m_tlb_resp_valid <= 1'b0;
      m_tlb_req_ready  <= chance(l2_ready_percent);
      if (m_tlb_req_valid && m_tlb_req_ready) begin
        requests++;
        result   = walk(64'(m_tlb_req_vpn), m_tlb_req_satp);
        l2_vpn   = m_tlb_req_vpn;
        l2_asid  = m_tlb_req_asid;
        l2_pte   = result.pte;
        l2_level = 2'(result.level);
        case (result.kind)
          0: l2_fault = 2'd0;
          2: l2_fault = 2'd2;
          default: l2_fault = chance(50) ? 2'd1 : 2'd0;
        endcase
        l2_timer = rand_below(l2_max_delay + 1);
        l2_busy  = 1'b1;
      end else if (l2_busy && l2_timer > 0 && l2_hold == 0) begin
        l2_timer--;
      end
      if (l2_busy && l2_timer == 0 && l2_hold == 0) begin
        m_tlb_resp_valid <= 1'b1;
        m_tlb_resp_vpn   <= l2_vpn;
        m_tlb_resp_asid  <= l2_asid;
        m_tlb_resp_pte   <= l2_pte;
        m_tlb_resp_level <= l2_level;
        m_tlb_resp_fault <= l2_fault;
        real_resp        <= 1'b1;
        l2_busy = 1'b0;
        responses++;
      end else if (chance(l2_spurious_percent)) begin
        // A good-looking leaf that must never be installed. With a request
        // outstanding its VPN or ASID differs, otherwise it repeats the last.
        spurious_vpn  = l2_vpn;
        spurious_asid = l2_asid;
        if (l2_busy) begin
          if (chance(50)) spurious_vpn = l2_vpn ^ 36'(1 + rand_below(255));
          else spurious_asid = l2_asid ^ 16'(1 + rand_below(255));
        end
        m_tlb_resp_valid <= 1'b1;
        m_tlb_resp_vpn   <= spurious_vpn;
        m_tlb_resp_asid  <= spurious_asid;
        m_tlb_resp_pte   <= (64'hdead << 10) | PTE_V | PTE_X | PTE_A | PTE_U | PTE_G;
        m_tlb_resp_level <= 2'd0;
        m_tlb_resp_fault <= 2'd0;
      end
    end
  end

  // WALK DONE ONE CYCLE AFTER EACH REAL RESPONSE
  bit resp_seen;
  always @(posedge clk) begin
    resp_seen <= !rst && m_tlb_resp_valid && real_resp;
    if (!rst && tlb_walk_done) dones++;
    if (!rst && tlb_walk_done !== resp_seen) error("tlb_walk_done does not follow the response");
  end

  // CONTEXT
  longint unsigned root[2][2];  // [sv48][asid - 1]

  function automatic longint unsigned make_satp(bit sv48, int asid);
    return ((sv48 ? MODE_SV48 : MODE_SV39) << 60) | (longint'(asid) << 44) | root[sv48][asid-1];
  endfunction

  // Changes satp as the backend does, with the fence unit's pulse
  task automatic set_context(logic [1:0] priv, longint unsigned satp);
    @(negedge clk);
    fn_satp_change = (satp != csr_satp);
    csr_satp = satp;
    csr_priv = priv;
    @(negedge clk);
    fn_satp_change = 1'b0;
  endtask

  task automatic sfence(bit use_vaddr, longint unsigned vaddr, bit use_asid, int asid);
    @(negedge clk);
    fn_sfence_valid = 1'b1;
    fn_sfence_vaddr_valid = use_vaddr;
    fn_sfence_vaddr = vaddr;
    fn_sfence_asid_valid = use_asid;
    fn_sfence_asid = 16'(asid);
    @(negedge clk);
    fn_sfence_valid = 1'b0;
    fn_sfence_vaddr = rand64();
    fn_sfence_asid  = 16'(rand64());
  endtask

  // LOOKUP CHECKS
  int hits = 0;
  int faults[3];
  int misses = 0;

  function automatic bit check_port(int port, longint unsigned vaddr, logic hit, logic [43:0] ppn,
                                    logic [1:0] fault, output bit resolved);
    xlate_t expect_value = model_translate(vaddr, csr_priv, csr_satp);
    resolved = 1'b1;
    if (fault != 2'(FAULT_NONE)) begin
      faults[fault]++;
      if (int'(fault) != expect_value.fault)
        error($sformatf(
              "port %0d va %h: fault %0d, expected fault %0d ppn %h",
              port,
              vaddr,
              fault,
              expect_value.fault,
              expect_value.ppn
              ));
      return 1'b0;
    end
    if (hit) begin
      hits++;
      if (expect_value.fault != FAULT_NONE || ppn != 44'(expect_value.ppn))
        error($sformatf(
              "port %0d va %h: ppn %h, expected fault %0d ppn %h",
              port,
              vaddr,
              ppn,
              expect_value.fault,
              expect_value.ppn
              ));
      return 1'b1;
    end
    misses++;
    resolved = 1'b0;
    if (!expect_value.walked)
      error($sformatf("port %0d va %h: miss where no walk is needed", port, vaddr));
    return 1'b0;
  endfunction

  // One fetch block on one or two pages, replayed on each walk until it
  // resolves, as the fetch pipeline does.
  int max_tries = 4;

  task automatic fetch(longint unsigned va0, bit two, longint unsigned va1);
    bit clean0;
    bit done0;
    bit done1;
    int tries = 0;
    int wait_cycles;
    forever begin
      @(negedge clk);
      ic_tlb_valid = {two, 1'b1};
      ic_tlb_vaddr = {va1, va0};
      #1;
      clean0 = check_port(0, va0, tlb_hit[0], tlb_ppn[43:0], tlb_fault[1:0], done0);
      done1  = 1'b1;
      if (two && clean0)
        void'(check_port(1, va1, tlb_hit[1], tlb_ppn[87:44], tlb_fault[3:2], done1));
      if (done0 && done1) break;
      tries++;
      if (tries > max_tries) begin
        error($sformatf("va %h %h still misses after %0d walks", va0, va1, max_tries));
        break;
      end
      wait_cycles = 0;
      @(posedge clk);
      #1;
      if (!chance(30)) ic_tlb_valid = 2'b00;
      while (!tlb_walk_done) begin
        @(posedge clk);
        #1;
        wait_cycles++;
        if (wait_cycles > 200) begin
          error($sformatf("no walk done for va %h", va0));
          break;
        end
      end
    end
    @(negedge clk);
    ic_tlb_valid = 2'b00;
  endtask

  // PREFETCH LOOKUPS
  // Every cycle checks the prefetch port on a random pool address.
  longint unsigned pool[$];
  bit prefetch_on = 1'b0;

  always @(negedge clk) begin
    bit resolved;
    if (prefetch_on && pool.size() > 0) begin
      pf_tlb_valid = chance(60);
      pf_tlb_vaddr = pool[rand_below(pool.size())];
      #1;
      if (pf_tlb_valid) begin
        automatic xlate_t expect_value = model_translate(pf_tlb_vaddr, csr_priv, csr_satp);
        if (pf_tlb_fault != 2'(FAULT_NONE) && int'(pf_tlb_fault) != expect_value.fault)
          error($sformatf(
                "prefetch va %h: fault %0d expected %0d",
                pf_tlb_vaddr,
                pf_tlb_fault,
                expect_value.fault
                ));
        if (pf_tlb_hit && (expect_value.fault != FAULT_NONE || pf_tlb_ppn != 44'(expect_value.ppn)))
          error($sformatf(
                "prefetch va %h: ppn %h expected %h", pf_tlb_vaddr, pf_tlb_ppn, expect_value.ppn));
        if (!pf_tlb_hit && pf_tlb_fault == 2'(FAULT_NONE) && !expect_value.walked)
          error($sformatf("prefetch va %h: miss where no walk is needed", pf_tlb_vaddr));
      end
    end else begin
      pf_tlb_valid = 1'b0;
    end
  end

  // ADDRESS SPACE
  function automatic longint unsigned sign_extend(longint unsigned vpn, bit sv48);
    int top = sv48 ? 47 : 38;
    longint unsigned vaddr = (vpn << 12) | (rand64() & 64'hfc0);
    if (vaddr[top]) vaddr = vaddr | ~((64'd1 << top) - 1);
    return vaddr;
  endfunction

  function automatic longint unsigned leaf_flags(output bit global_page);
    longint unsigned flags = PTE_V | PTE_X | PTE_A;
    global_page = chance(15);
    if (chance(50)) flags |= PTE_R;
    if (chance(40)) flags |= PTE_U;
    if (chance(30)) flags |= PTE_D;
    if (global_page) flags |= PTE_G;
    case (rand_below(
        12
    ))
      0: flags &= ~PTE_V;
      1: flags = (flags & ~PTE_X) | PTE_R;
      2: flags &= ~PTE_A;
      3: flags = (flags & ~PTE_R) | PTE_W;
      4: flags |= 64'd1 << (54 + rand_below(10));
      default: ;
    endcase
    return flags;
  endfunction

  // Maps random pages of every level in both ASIDs of one mode
  task automatic build_space(bit sv48, int count);
    int levels = sv48 ? 4 : 3;
    int level;
    int made = 0;
    bit global_page;
    longint unsigned vpn;
    longint unsigned flags;
    longint unsigned target;
    int asid;
    while (made < count) begin
      level = rand_below(10) < 6 ? 0 : 1 + rand_below(levels - 1);
      vpn   = rand64() & ((64'd1 << (9 * levels)) - 1);
      if (chance(50))
        vpn = (pool.size() > 0 && chance(
            50
        )) ? va_vpn(
            pool[rand_below(pool.size())], make_satp(sv48, 1)
        ) ^ 64'(rand_below(
            4
        )) : vpn & 64'h3f_ffff;
      flags  = leaf_flags(global_page);
      target = (rand64() & PPN_MASK & ~((64'd1 << (9 * level)) - 1));
      if (level > 0 && chance(8)) target |= 64'd1;
      asid = 1 + rand_below(2);
      if (global_page) begin
        if (can_map(
                root[sv48][0], levels, vpn, level
            ) && can_map(
                root[sv48][1], levels, vpn, level
            ) && map_page(
                root[sv48][0], levels, vpn, level, (target << 10) | flags
            ) && map_page(
                root[sv48][1], levels, vpn, level, (target << 10) | flags
            ))
          made++;
      end else if (map_page(root[sv48][asid-1], levels, vpn, level, (target << 10) | flags)) begin
        made++;
      end
      pool.push_back(sign_extend(vpn, sv48));
      if (level > 0) pool.push_back(sign_extend(vpn | 64'(rand_below(1 << (9 * level))), sv48));
    end
  endtask

  longint unsigned recent[$];

  function automatic longint unsigned pool_va();
    longint unsigned vaddr = pool[rand_below(pool.size())];
    if (recent.size() > 0 && chance(50)) vaddr = recent[rand_below(recent.size())];
    recent.push_back(vaddr);
    if (recent.size() > 24) void'(recent.pop_front());
    case (rand_below(
        20
    ))
      0: vaddr ^= 64'd1 << (39 + rand_below(25));
      1: vaddr ^= 64'd1 << 56;
      2: vaddr = rand64();
      default: ;
    endcase
    return vaddr;
  endfunction

  // RANDOM TRAFFIC
  task automatic random_traffic(int count);
    bit sv48;
    int asid;
    logic [1:0] priv;
    longint unsigned va0;
    for (int index = 0; index < count; index++) begin
      if (chance(5)) begin
        sv48 = chance(50);
        asid = 1 + rand_below(2);
        case (rand_below(
            8
        ))
          0: priv = PRIV_M;
          1, 2, 3: priv = PRIV_U;
          default: priv = PRIV_S;
        endcase
        set_context(priv, chance(5) ? 64'h0 : make_satp(sv48, asid));
      end
      va0 = pool_va();
      if (chance(30)) fetch(va0, 1'b1, va0 + 4096);
      else if (chance(10)) fetch(va0, 1'b1, pool_va());
      else fetch(va0, 1'b0, 0);
    end
  endtask

  // DIRECTED CASES
  // A page the tests remap; returns its virtual address.
  longint unsigned probe_vpn;

  task automatic remap_probe(bit sv48, int asid, int level, longint unsigned target);
    longint unsigned address = leaf_address(root[sv48][asid-1], sv48 ? 4 : 3, probe_vpn, level);
    mem[address] = (target << 10) | (read_pte(address) & 64'h3ff);
  endtask

  task automatic wait_request_accepted();
    int start_count = requests;
    int cycles = 0;
    while (requests == start_count && cycles < 100) begin
      @(posedge clk);
      cycles++;
    end
    if (requests == start_count) error("no request was accepted");
  endtask

  // A walk in flight meets a flush and its answer must be dropped
  task automatic stale_walk(int flush_kind, bit hold_ready, bit same_cycle = 1'b0);
    longint unsigned vaddr;
    longint unsigned old_target = 64'h1234_5000;
    longint unsigned new_target = 64'h5678_9000;
    int start_count;
    xlate_t expect_value;
    set_context(PRIV_S, make_satp(1'b0, 1));
    probe_vpn = 64'h1_2345 + 64'(flush_kind * 16 + (hold_ready ? 8 : 0) + (same_cycle ? 4 : 0));
    void'(map_page(root[0][0], 3, probe_vpn, 0, (old_target << 10) | PTE_V | PTE_X | PTE_A));
    vaddr = probe_vpn << 12;
    sfence(1'b0, 0, 1'b0, 0);
    if (hold_ready) l2_ready_percent = 0;
    l2_hold = 1;
    start_count = requests;
    @(negedge clk);
    ic_tlb_valid = 2'b01;
    ic_tlb_vaddr[63:0] = vaddr;
    @(negedge clk);
    ic_tlb_valid = 2'b00;
    if (!hold_ready) wait_request_accepted();
    repeat (2) @(negedge clk);
    if (same_cycle) begin
      // the response arrives in the cycle of the flush
      l2_timer = 0;
      l2_hold  = 0;
      @(negedge clk);
      if (!m_tlb_resp_valid) error("same-cycle stale test: no response in the flush cycle");
    end
    // new mapping and the flush in the same cycle
    case (flush_kind)
      0: begin
        remap_probe(1'b0, 1, 0, new_target);
        fn_sfence_valid = 1'b1;
        fn_sfence_vaddr_valid = 1'b1;
        fn_sfence_vaddr = vaddr;
        fn_sfence_asid_valid = 1'b0;
      end
      1: begin
        remap_probe(1'b0, 1, 0, new_target);
        fn_sfence_valid = 1'b1;
        fn_sfence_vaddr_valid = 1'b0;
        fn_sfence_asid_valid = 1'b1;
        fn_sfence_asid = 16'd1;
      end
      default: begin
        // a copy of the root for ASID 1 in which only the probe page moves
        longint unsigned old_root = root[0][0];
        root[0][0] = next_table++;
        for (int slot = 0; slot < 512; slot++) begin
          if (mem.exists(old_root * 4096 + slot * 8))
            mem[root[0][0]*4096+slot*8] = mem[old_root*4096+slot*8];
        end
        remap_probe(1'b0, 1, 0, new_target);
        csr_satp = make_satp(1'b0, 1);
        fn_satp_change = 1'b1;
      end
    endcase
    @(negedge clk);
    fn_sfence_valid  = 1'b0;
    fn_satp_change   = 1'b0;
    l2_ready_percent = 70;
    repeat (3) @(negedge clk);
    l2_hold = 0;
    fetch(vaddr, 1'b0, 0);
    expect_value = model_translate(vaddr, csr_priv, csr_satp);
    if (expect_value.ppn != new_target) error("stale test: model did not see the new mapping");
    if (requests - start_count != 2)
      error($sformatf("stale walk %0d: %0d requests, expected 2", flush_kind, requests - start_count
            ));
  endtask

  // Fills every entry, then expects hits without walks
  task automatic capacity();
    longint unsigned base_vpn = 64'h4_0000;
    int start_count;
    set_context(PRIV_S, make_satp(1'b0, 2));
    for (int index = 0; index < ENTRIES; index++) begin
      void'(map_page(
          root[0][1],
          3,
          base_vpn + longint'(index),
          0,
          ((64'h9_0000 + longint'(index)) << 10) | PTE_V | PTE_X | PTE_A
      ));
    end
    sfence(1'b0, 0, 1'b0, 0);
    for (int index = 0; index < ENTRIES; index++)
      fetch((base_vpn + longint'(index)) << 12, 1'b0, 0);
    start_count = requests;
    for (int index = 0; index < ENTRIES; index++)
      fetch((base_vpn + longint'(index)) << 12, 1'b0, 0);
    if (requests != start_count)
      error($sformatf("capacity: %0d walks on refetch", requests - start_count));
  endtask

  // Each sfence.vma form against global and non-global pages of two ASIDs
  // and superpages that cover the flushed address.
  task automatic sfence_forms();
    longint unsigned base_vpn = 64'h6_0000;
    longint unsigned page_vpn[4];
    int page_level[4] = '{0, 0, 1, 2};
    bit page_global[4] = '{1'b0, 1'b1, 1'b0, 1'b0};
    longint unsigned flush_va;
    int start_count;
    for (int form = 0; form < 4; form++) begin
      for (int page = 0; page < 4; page++) begin
        page_vpn[page] = (base_vpn << (form + 1)) + (64'd1 << (9 * page_level[page])) * 64'(page + 1);
        page_vpn[page] &= ~((64'd1 << (9 * page_level[page])) - 1);
        for (int asid = 1; asid <= 2; asid++) begin
          // a global page maps alike in every address space
          longint unsigned target = (64'h10_0000 * longint'(page_global[page] ? 3 : longint'(asid))) <<
              (9 * page_level[page]);
          void'(map_page(
              root[0][asid-1],
              3,
              page_vpn[page],
              page_level[page],
              (target << 10) | PTE_V | PTE_X | PTE_A | (page_global[page] ? PTE_G : 64'd0)
          ));
        end
      end
      sfence(1'b0, 0, 1'b0, 0);
      for (int asid = 2; asid >= 1; asid--) begin
        set_context(PRIV_S, make_satp(1'b0, asid));
        for (int page = 0; page < 4; page++) fetch(page_vpn[page] << 12, 1'b0, 0);
      end

      // remap in both ASIDs what this form must flush
      flush_va = (page_vpn[2] << 12) + 64'h3000;
      for (int asid = 1; asid <= 2; asid++) begin
        for (int page = 0; page < 4; page++) begin
          bit flushed;
          case (form)
            0: flushed = 1'b1;
            1: flushed = (asid == 1) && !page_global[page];
            2: flushed = (page == 2);
            default: flushed = (page == 2) && (asid == 1);
          endcase
          if (flushed) begin
            probe_vpn = page_vpn[page];
            remap_probe(1'b0, asid, page_level[page],
                        (64'h20_0000 + 64'(form * 8 + (page_global[page] ? 0 : asid * 2))) <<
                        (9 * page_level[page]));
          end
        end
      end
      sfence(form >= 2, flush_va, form == 1 || form == 3, 1);

      // ASID 1 context: global page kept by an ASID flush
      set_context(PRIV_S, make_satp(1'b0, 1));
      start_count = requests;
      if (form == 1) begin
        fetch(page_vpn[1] << 12, 1'b0, 0);
        if (requests != start_count) error("ASID flush removed a global entry");
      end
      for (int asid = 1; asid <= 2; asid++) begin
        set_context(PRIV_S, make_satp(1'b0, asid));
        for (int page = 0; page < 4; page++) fetch(page_vpn[page] << 12, 1'b0, 0);
      end
    end
  endtask

  // One walk per superpage serves every address inside it
  task automatic superpage_reuse();
    longint unsigned vpn;
    longint unsigned vaddr;
    int start_count;
    int start_hits;
    set_context(PRIV_S, make_satp(1'b1, 1));
    for (int level = 1; level < 4; level++) begin
      vpn = (64'h0ab << 27) + (64'd1 << (9 * level)) * 64'(3 + level);
      vpn &= ~((64'd1 << (9 * level)) - 1);
      if (!map_page(root[1][0], 4, vpn, level, (64'h7_0000_0000 << 10) | PTE_V | PTE_X | PTE_A))
        error($sformatf("superpage test: level %0d page not mapped", level));
      fetch(vpn << 12, 1'b0, 0);
      start_count = requests;
      start_hits  = hits;
      for (int index = 0; index < 8; index++) begin
        vaddr = ((vpn | (rand64() & ((64'd1 << (9 * level)) - 1))) << 12) | (rand64() & 64'hfc0);
        fetch(vaddr, 1'b0, 0);
      end
      if (hits - start_hits != 8)
        error($sformatf("superpage level %0d: %0d of 8 lookups hit", level, hits - start_hits));
      if (requests != start_count)
        error($sformatf(
              "superpage level %0d: %0d walks inside a mapped page", level, requests - start_count
              ));
    end
  endtask

  // Fault register: the replay sees the fault without a second walk
  task automatic fault_held();
    int start_count;
    set_context(PRIV_S, make_satp(1'b1, 1));
    start_count = requests;
    fetch(64'h0000_7fff_f000_0000, 1'b0, 0);
    if (requests - start_count != 1) error("a walk fault was not held for the replay");
    fetch(64'h0000_7fff_f000_0000, 1'b0, 0);
    if (requests - start_count != 1) error("the fault register did not answer the second lookup");
    set_context(PRIV_U, make_satp(1'b1, 1));
    fetch(64'h0000_7fff_f000_0000, 1'b0, 0);
    if (requests - start_count != 2) error("a privilege change did not clear the fault register");

    // a block whose first page faults never walks its second page
    void'(map_page(
        root[1][0], 4, 64'h7_ffff_1000 >> 12, 0, (64'h3_3333 << 10) | PTE_V | PTE_X | PTE_A | PTE_U
    ));
    sfence(1'b0, 0, 1'b0, 0);
    start_count = requests;
    fetch(64'h0000_7fff_f000_0000, 1'b1, 64'h0000_7fff_f000_1000);
    repeat (10) @(negedge clk);
    if (requests - start_count != 1)
      error($sformatf(
            "second page walked after a fault on the first: %0d walks", requests - start_count));
  endtask

  // Reset with a walk in flight, then a lookup in the first cycle after it
  task automatic reset_in_walk(int cycles);
    longint unsigned vaddr;
    set_context(PRIV_S, make_satp(1'b1, 2));
    vaddr   = pool_va();
    l2_hold = 1;
    @(negedge clk);
    ic_tlb_valid = 2'b01;
    ic_tlb_vaddr[63:0] = vaddr;
    @(negedge clk);
    ic_tlb_valid = 2'b00;
    repeat (rand_below(4)) @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    l2_hold = 0;
    rst = 1'b0;
    fetch(pool_va(), 1'b0, 0);
  endtask

  // Only the prefetch port looks up: it must never start a walk
  task automatic prefetch_only(int cycles);
    int start_count = requests;
    sfence(1'b0, 0, 1'b0, 0);
    set_context(PRIV_S, make_satp(1'b0, 1));
    repeat (cycles) @(negedge clk);
    if (requests != start_count) error("a prefetch lookup started a walk");
  endtask

  // SEQUENCE
  initial begin
    int traffic;
    if (!$value$plusargs("traffic=%d", traffic)) traffic = 3000;
    csr_priv = PRIV_S;
    ic_tlb_valid = 2'b00;
    ic_tlb_vaddr = '0;
    pf_tlb_valid = 1'b0;
    pf_tlb_vaddr = '0;
    fn_sfence_valid = 1'b0;
    fn_sfence_vaddr = '0;
    fn_sfence_asid = '0;
    fn_sfence_vaddr_valid = 1'b0;
    fn_sfence_asid_valid = 1'b0;
    fn_satp_change = 1'b0;
    m_tlb_resp_vpn = '0;
    m_tlb_resp_asid = '0;
    m_tlb_resp_pte = '0;
    m_tlb_resp_level = '0;
    m_tlb_resp_fault = '0;
    for (int sv48 = 0; sv48 < 2; sv48++) begin
      for (int asid = 0; asid < 2; asid++) root[sv48][asid] = next_table++;
    end
    build_space(1'b0, 150);
    build_space(1'b1, 150);
    // walks of one table page fault with an access fault
    blocked[leaf_address(root[1][0], 4, va_vpn(pool[5], 64'(MODE_SV48)<<60), 0)>>12] = 1'b1;
    csr_satp = make_satp(1'b0, 1);

    // lookup in the first cycle after reset
    repeat (3) @(negedge clk);
    rst = 1'b0;
    fetch(pool[0], 1'b0, 0);

    capacity();
    sfence_forms();
    for (int kind = 0; kind < 3; kind++) begin
      stale_walk(kind, 1'b0);
      stale_walk(kind, 1'b1);
      stale_walk(kind, 1'b0, 1'b1);
    end
    superpage_reuse();
    fault_held();
    prefetch_on = 1'b1;
    prefetch_only(200);
    random_traffic(traffic / 2);
    for (int index = 0; index < 6; index++) reset_in_walk(1 + index % 3);
    l2_max_delay = 20;
    l2_spurious_percent = 10;
    random_traffic(traffic / 2);
    repeat (30) @(negedge clk);

    $display("lookups: %0d hits, %0d misses, %0d page faults, %0d access faults", hits, misses,
             faults[FAULT_PAGE], faults[FAULT_ACCESS]);
    $display("walks: %0d requests, %0d responses, %0d done", requests, responses, dones);
    if (hits < 500 || faults[FAULT_PAGE] < 50 || faults[FAULT_ACCESS] < 10)
      error("too few hits or faults were seen");
    if (errors == 0) $display("PASS itlb_tlb: %0d lookups", hits + misses);
    else begin
      $display("FAIL itlb_tlb: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL itlb_tlb: time-out");
    $fatal(1);
  end

endmodule
