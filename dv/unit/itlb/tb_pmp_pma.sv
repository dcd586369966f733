// PMP and PMA checks against a byte-granular reference.
`include "dmi_defs.vh"

module tb_pmp_pma;

  localparam ENTRIES = `DMI_PMP_ENTRIES;
  localparam REGIONS = `DMI_PMA_REGIONS;
  localparam longint unsigned PA_MASK = (64'd1 << `DMI_PA_W) - 1;
  localparam longint unsigned ADDR_MASK = (64'd1 << `DMI_PMP_ADDR_W) - 1;
  localparam longint unsigned PAGE_MASK = (64'd1 << `DMI_PMA_PAGE_W) - 1;

  // STIMULUS
  logic [`DMI_PA_W-1:0] paddr;
  logic [`DMI_PRIV_W-1:0] priv;
  logic [ENTRIES*`DMI_PMP_CFG_W-1:0] pmpcfg;
  logic [ENTRIES*`DMI_PMP_ADDR_W-1:0] pmpaddr;
  logic [REGIONS*`DMI_PMA_PAGE_W-1:0] pma_base;
  logic [REGIONS*`DMI_PMA_PAGE_W-1:0] pma_limit;
  logic [REGIONS*`DMI_PMA_ATTR_W-1:0] pma_attr;
  wire allow;
  wire executable;
  wire cacheable;

  dmi_pmp_check u_pmp (
      .paddr      (paddr),
      .priv       (priv),
      .csr_pmpcfg (pmpcfg),
      .csr_pmpaddr(pmpaddr),
      .allow      (allow)
  );

  dmi_pma_check u_pma (
      .paddr        (paddr),
      .csr_pma_base (pma_base),
      .csr_pma_limit(pma_limit),
      .csr_pma_attr (pma_attr),
      .executable   (executable),
      .cacheable    (cacheable)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned bound);
    return int'(rand64() % longint'(bound));
  endfunction

  // CONFIGURATION AS SOFTWARE SEES IT
  logic [7:0] cfg[ENTRIES];
  longint unsigned addr[ENTRIES];
  longint unsigned base[REGIONS];
  longint unsigned limit[REGIONS];
  logic [2:0] attr[REGIONS];

  // PMP REFERENCE
  // Privileged specification, Physical Memory Protection, with G = 4:
  // NAPOT reads pmpaddr bits 2:0 as ones, TOR ignores bits 3:0 of both
  // bounds, and NA4 stands for the 64-byte region that holds it.
  function automatic bit ref_byte_match(int entry, longint unsigned pa);
    longint unsigned low;
    longint unsigned high;
    longint unsigned value;
    longint unsigned size;
    int ones;
    case (cfg[entry][4:3])
      2'd1: begin
        low  = (entry == 0) ? 0 : ((addr[entry-1] & ~64'hf) << 2);
        high = (addr[entry] & ~64'hf) << 2;
        return (pa >= low) && (pa < high);
      end
      2'd2: begin
        low = (addr[entry] << 2) & ~64'h3f;
        return (pa >= low) && (pa < low + 64);
      end
      2'd3: begin
        value = addr[entry] | 64'h7;
        ones  = 0;
        while (ones < `DMI_PMP_ADDR_W && value[ones]) ones++;
        if (ones + 3 >= `DMI_PA_W) return 1'b1;
        size = 64'd1 << (ones + 3);
        low  = (value << 2) & ~(size - 1);
        return (pa >= low) && (pa < low + size);
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit ref_entry_permits(int entry, logic [1:0] mode);
    if (mode == `DMI_PRIV_M && !cfg[entry][7]) return 1'b1;
    return cfg[entry][2];
  endfunction

  // Each byte on its own, and the line as one access; the two must agree.
  function automatic bit ref_pmp(longint unsigned line_pa, logic [1:0] mode, output bit consistent);
    bit byte_allow;
    bit all_allow;
    bit matched;
    bit whole;
    bit access_allow;
    int first;
    all_allow = 1'b1;
    for (int offset = 0; offset < 64; offset++) begin
      matched = 1'b0;
      byte_allow = (mode == `DMI_PRIV_M);
      for (int entry = 0; entry < ENTRIES && !matched; entry++) begin
        if (ref_byte_match(entry, line_pa + longint'(offset))) begin
          matched = 1'b1;
          byte_allow = ref_entry_permits(entry, mode);
        end
      end
      all_allow &= byte_allow;
    end

    first = -1;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      for (int offset = 0; offset < 64; offset++) begin
        if (ref_byte_match(entry, line_pa + longint'(offset))) first = entry;
      end
    end
    if (first < 0) begin
      access_allow = (mode == `DMI_PRIV_M);
    end else begin
      whole = 1'b1;
      for (int offset = 0; offset < 64; offset++) begin
        whole &= ref_byte_match(first, line_pa + longint'(offset));
      end
      access_allow = whole && ref_entry_permits(first, mode);
    end
    consistent = (access_allow == all_allow);
    return all_allow;
  endfunction

  // PMA REFERENCE
  function automatic logic [1:0] ref_pma(longint unsigned line_pa, output bit consistent);
    logic [1:0] result;
    logic [1:0] first_result;
    longint unsigned page;
    consistent   = 1'b1;
    first_result = 2'b00;
    for (int offset = 0; offset < 64; offset++) begin
      page   = (line_pa + longint'(offset)) >> 12;
      result = 2'b00;
      for (int region = REGIONS - 1; region >= 0; region--) begin
        if (attr[region][0] && page >= base[region] && page < limit[region]) begin
          result = {attr[region][2], attr[region][1]};
        end
      end
      if (offset == 0) first_result = result;
      else if (result != first_result) consistent = 1'b0;
    end
    return first_result;
  endfunction

  // CONFIGURATION GENERATORS
  longint unsigned hot[4];

  function automatic longint unsigned near_hot();
    longint unsigned value;
    value = hot[rand_below(4)] + (rand64() % 4096) - 2048;
    return value & PA_MASK;
  endfunction

  function automatic longint unsigned make_pmpaddr();
    int size_log2;
    longint unsigned value;
    case (rand_below(
        6
    ))
      0: return rand64() & ADDR_MASK;
      1: return ADDR_MASK;
      2: return (near_hot() >> 2) | (rand64() & 64'hf);
      default: begin
        size_log2 = 2 + rand_below(30);
        value = near_hot() >> 2;
        value = (value & ~((64'd1 << (size_log2 - 2)) - 1)) | ((64'd1 << (size_log2 - 3)) - 1);
        if (size_log2 == 2) value = near_hot() >> 2;
        return value & ADDR_MASK;
      end
    endcase
  endfunction

  task automatic random_pmp(int flavour);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      cfg[entry] = 8'(rand64());
      cfg[entry][6:5] = 2'b00;
      addr[entry] = make_pmpaddr();
      if (flavour == 1) cfg[entry][4:3] = 2'd0;
      if (flavour == 2 && rand_below(2) == 0) cfg[entry][4:3] = 2'd1;
      if (flavour == 3 && entry > 0) addr[entry] = addr[entry-1] + (rand64() % 64);
      if (flavour == 4 && rand_below(3) != 0) cfg[entry][4:3] = 2'd0;
      addr[entry] &= ADDR_MASK;
    end
  endtask

  task automatic random_pma();
    for (int region = 0; region < REGIONS; region++) begin
      base[region]  = (near_hot() >> 12) + (rand64() % 3) - 1;
      limit[region] = base[region] + (rand64() % 5) - 1;
      if (rand_below(8) == 0) limit[region] = PAGE_MASK;
      if (rand_below(8) == 0) base[region] = 0;
      base[region] &= PAGE_MASK;
      limit[region] &= PAGE_MASK;
      attr[region] = 3'(rand64());
    end
  endtask

  task automatic drive_config();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      pmpcfg[entry*`DMI_PMP_CFG_W+:`DMI_PMP_CFG_W] = cfg[entry];
      pmpaddr[entry*`DMI_PMP_ADDR_W+:`DMI_PMP_ADDR_W] = addr[entry][`DMI_PMP_ADDR_W-1:0];
    end
    for (int region = 0; region < REGIONS; region++) begin
      pma_base[region*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W]  = base[region][`DMI_PMA_PAGE_W-1:0];
      pma_limit[region*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W] = limit[region][`DMI_PMA_PAGE_W-1:0];
      pma_attr[region*`DMI_PMA_ATTR_W+:`DMI_PMA_ATTR_W]  = attr[region];
    end
  endtask

  // CHECKS
  int errors = 0;
  int checks = 0;
  int allowed[4];
  int denied[4];
  int pma_seen[4];

  task automatic check_line(longint unsigned line_pa);
    bit expect_allow;
    bit consistent;
    logic [1:0] expect_pma;
    logic [1:0] modes[3] = '{`DMI_PRIV_U, `DMI_PRIV_S, `DMI_PRIV_M};
    line_pa = line_pa & PA_MASK & ~64'h3f;
    paddr   = line_pa[`DMI_PA_W-1:0];
    foreach (modes[index]) begin
      priv = modes[index];
      #1;
      expect_allow = ref_pmp(line_pa, modes[index], consistent);
      checks++;
      if (!consistent) begin
        errors++;
        $display("ERROR reference disagrees with itself on line %h", line_pa);
      end
      if (allow !== expect_allow) begin
        errors++;
        if (errors == 1)
          foreach (cfg[entry]) $display("  cfg %0d %h addr %h", entry, cfg[entry], addr[entry]);
        if (errors < 20)
          $display(
              "ERROR pmp line %h priv %0d: got %b expected %b",
              line_pa,
              modes[index],
              allow,
              expect_allow
          );
      end
      if (expect_allow) allowed[modes[index]]++;
      else denied[modes[index]]++;
    end
    expect_pma = ref_pma(line_pa, consistent);
    if (!consistent) begin
      errors++;
      $display("ERROR PMA attributes differ inside line %h", line_pa);
    end
    if ({cacheable, executable} !== expect_pma) begin
      errors++;
      if (errors < 20)
        $display(
            "ERROR pma line %h: got %b%b expected %b", line_pa, cacheable, executable, expect_pma
        );
    end
    pma_seen[expect_pma]++;
  endtask

  task automatic check_config(int lines);
    longint unsigned edge_pa;
    drive_config();
    for (int line = 0; line < lines; line++) begin
      check_line(near_hot());
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      edge_pa = (addr[entry] << 2) & PA_MASK;
      check_line(edge_pa);
      check_line(edge_pa - 64);
      check_line(edge_pa + 64);
    end
    for (int region = 0; region < REGIONS; region++) begin
      check_line(base[region] << 12);
      check_line((base[region] << 12) - 64);
      check_line(limit[region] << 12);
      check_line((limit[region] << 12) - 64);
    end
    check_line(0);
    check_line(PA_MASK);
  endtask

  // DIRECTED CORNERS
  task automatic corner_configs();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      cfg[entry]  = 8'h00;
      addr[entry] = 0;
    end
    for (int region = 0; region < REGIONS; region++) begin
      base[region]  = 0;
      limit[region] = 0;
      attr[region]  = 3'b000;
    end
    hot = '{64'h0, 64'h8000_0000, PA_MASK - 4095, 64'h1000};
    check_config(8);

    // whole space NAPOT, locked, no execute
    cfg[3]   = 8'h98;
    addr[3]  = ADDR_MASK;
    attr[0]  = 3'b111;
    limit[0] = PAGE_MASK;
    check_config(8);

    // TOR from zero, empty TOR, NA4 and a sub-grain NAPOT
    cfg[0] = 8'h0c;
    addr[0] = 64'h2000_0000 >> 2;
    cfg[1] = 8'h0c;
    addr[1] = 64'h1000_0000 >> 2;
    cfg[2] = 8'h14;
    addr[2] = (64'h8000_0040 >> 2) | 64'h3;
    cfg[4] = 8'h1c;
    addr[4] = (64'h8000_1000 >> 2) | 64'h1;
    cfg[5] = 8'h0c;
    addr[5] = (64'h8000_2000 >> 2) | 64'hf;
    hot = '{64'h2000_0000, 64'h8000_0040, 64'h8000_1000, 64'h8000_2000};
    check_config(64);
  endtask

  initial begin
    int configs;
    if (!$value$plusargs("configs=%d", configs)) configs = 1500;
    corner_configs();
    for (int config_index = 0; config_index < configs; config_index++) begin
      for (int index = 0; index < 4; index++) begin
        hot[index] = rand64() & PA_MASK;
        if (rand_below(4) == 0) hot[index] = hot[0] + (rand64() % 65536);
      end
      random_pmp(config_index % 5);
      random_pma();
      check_config(16);
    end
    for (int index = 0; index < 4; index++) begin
      if (index != 2 && (allowed[index] == 0 || denied[index] == 0)) begin
        errors++;
        $display("ERROR priv %0d never saw both outcomes", index);
      end
      if (pma_seen[index] == 0) begin
        errors++;
        $display("ERROR PMA outcome %0d never seen", index);
      end
    end
    $display("pmp allowed U %0d S %0d M %0d, denied U %0d S %0d M %0d", allowed[0], allowed[1],
             allowed[3], denied[0], denied[1], denied[3]);
    if (errors == 0) $display("PASS itlb_pmp_pma: %0d checks", checks);
    else begin
      $display("FAIL itlb_pmp_pma: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
