// Shared memory, scoreboards and instruction helpers of the top-level testbench.
package tb_pkg;

  // RESULT
  int unsigned error_count = 0;
  int unsigned max_errors = 1;
  string first_error = "";
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;  // last decode transfer or commit
  bit stop_request = 0;

  function automatic void tb_error(string message);
    error_count++;
    if (first_error == "") first_error = message;
    $display("ERROR @%0d: %s", cycle, message);
    if (error_count >= max_errors) stop_request = 1;
  endfunction

  // RANDOM NUMBERS
  // Each model owns a stream seeded from +seed, so a change in one model leaves the
  // others' sequences alone.
  class tb_random;
    longint unsigned state;

    function new(longint unsigned seed, longint unsigned stream);
      state = (seed + 1) * 64'h9E3779B97F4A7C15 ^ (stream * 64'hBF58476D1CE4E5B9);
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      longint unsigned span;
      span = longint'(high) - longint'(low) + 1;
      return low + int'((next64() >> 20) % span);
    endfunction

    function bit chance(int unsigned percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // SPARSE MEMORY
  localparam longint unsigned IMAGE_BASE = 64'h8000_0000;
  logic [63:0] memory_words[longint unsigned];

  function automatic logic [63:0] mem_read64(longint unsigned addr);
    longint unsigned key;
    key = addr >> 3;
    if (memory_words.exists(key)) return memory_words[key];
    return 64'd0;
  endfunction

  function automatic logic [7:0] mem_read8(longint unsigned addr);
    logic [63:0] word;
    word = mem_read64(addr);
    return word[8*(addr&7)+:8];
  endfunction

  function automatic logic [15:0] mem_read16(longint unsigned addr);
    return {mem_read8(addr + 1), mem_read8(addr)};
  endfunction

  function automatic void mem_write8(longint unsigned addr, logic [7:0] value);
    logic [63:0] word;
    word = mem_read64(addr);
    word[8*(addr&7)+:8] = value;
    memory_words[addr>>3] = word;
  endfunction

  function automatic void mem_write16(longint unsigned addr, logic [15:0] value);
    mem_write8(addr, value[7:0]);
    mem_write8(addr + 1, value[15:8]);
  endfunction

  function automatic void mem_write32(longint unsigned addr, logic [31:0] value);
    mem_write16(addr, value[15:0]);
    mem_write16(addr + 2, value[31:16]);
  endfunction

  function automatic void mem_write64(longint unsigned addr, logic [63:0] value);
    mem_write32(addr, value[31:0]);
    mem_write32(addr + 4, value[63:32]);
  endfunction

  // Loads the program image format: 16-digit words, "@" lines give a word index.
  function automatic int mem_load_hex(string path);
    int fd;
    string line;
    longint unsigned index;
    logic [63:0] word;
    int words;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    index = 0;
    words = 0;
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] == "@") begin
        if ($sscanf(line.substr(1, line.len() - 1), "%h", index) != 1) begin
          $fclose(fd);
          return -1;
        end
        continue;
      end
      if ($sscanf(line, "%h", word) != 1) begin
        $fclose(fd);
        return -1;
      end
      memory_words[(IMAGE_BASE >> 3) + index] = word;
      index++;
      words++;
    end
    $fclose(fd);
    return words;
  endfunction

  // PMP AND PMA CONFIGURATION
  logic [7:0] pmp_cfg[16];
  logic [53:0] pmp_addr[16];
  logic [43:0] pma_base[8];
  logic [43:0] pma_limit[8];
  logic [2:0] pma_attr[8];

  function automatic void config_clear();
    for (int i = 0; i < 16; i++) begin
      pmp_cfg[i] = 0;
      pmp_addr[i] = 0;
    end
    for (int i = 0; i < 8; i++) begin
      pma_base[i] = 0;
      pma_limit[i] = 0;
      pma_attr[i] = 0;
    end
  endfunction

  function automatic int config_load(string path);
    int fd;
    string line;
    string keyword;
    int index;
    int regions;
    logic [63:0] value_a;
    logic [63:0] value_b;
    logic [63:0] value_c;
    logic [63:0] value_d;
    config_clear();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    regions = 0;
    while ($fgets(line, fd)) begin
      if (line.len() < 3) continue;
      if (line.substr(0, 3) == "pmp ") begin
        if ($sscanf(line, "%s %d %h %h", keyword, index, value_a, value_b) != 4 || index > 15) begin
          $fclose(fd);
          return -1;
        end
        pmp_cfg[index] = value_a[7:0];
        pmp_addr[index] = value_b[53:0];
      end else if (line.substr(0, 3) == "pma ") begin
        if ($sscanf(line, "%s %h %h %h %h", keyword, value_a, value_b, value_c, value_d) != 5
            || regions > 7) begin
          $fclose(fd);
          return -1;
        end
        pma_base[regions] = value_a[55:12];
        pma_limit[regions] = (value_a[55:0] + value_b[55:0]) >> 12;
        pma_attr[regions] = {value_d[0], value_c[0], 1'b1};
        regions++;
      end else begin
        $fclose(fd);
        return -1;
      end
    end
    $fclose(fd);
    return regions;
  endfunction

  // Attribute bits of the PMA region holding a physical address, zero when none does.
  function automatic logic [2:0] pma_lookup(longint unsigned addr);
    logic [43:0] page;
    page = addr[55:12];
    if (addr[63:56] != 0) return 3'b000;
    for (int i = 0; i < 8; i++)
      if (pma_attr[i][0] && page >= pma_base[i] && page < pma_limit[i]) return pma_attr[i];
    return 3'b000;
  endfunction

  // SCOREBOARDS SHARED BY THE MODELS
  // Lines and translations that the testbench knows to be cached, from what it saw
  // at the ports since the last fence or reset.
  longint unsigned line_resident[longint unsigned];  // cycle of the last beat of the fill
  bit line_failed[longint unsigned];
  int line_outstanding[longint unsigned];
  longint unsigned line_last_ar[longint unsigned];
  longint unsigned line_ar_epoch[longint unsigned];  // fence.i epoch of the line's last AR
  longint unsigned line_first_arvalid[longint unsigned];
  longint unsigned line_blocked_snapshot[longint unsigned];
  longint unsigned ar_blocked_cycles = 0;  // cycles with ARVALID high and ARREADY low
  bit page_walked[longint unsigned];
  longint unsigned page_last_request[longint unsigned];
  longint unsigned axi_epoch = 0;  // advanced by fence.i and reset
  int axi_outstanding = 0;
  bit tlb_busy = 0;
  longint unsigned tlb_walk_vpn = 0;
  longint unsigned tlb_epoch = 0;  // advanced by sfence.vma, satp changes and reset

  // Fence.i window test. While an aligned fence.i waits, the L2 offers held last beats, and
  // tb_top asks it for a last beat of one kind in the cycle after the fence (1 for an L1I
  // refill, 2 for a prefetch buffer refill, 3 for either).
  bit fence_window_open = 0;
  int fence_push_kind = 0;
  bit l2_last_ready[4];  // a held last beat of each kind can go in the next cycle
  bit f2_miss_soon = 0;  // F1 holds a block with a line not filled since the fence, or F2 is parked
  int fence_soon_kind = 3;  // kind of held last beat to offer then
  bit axi_id_buffer[16];  // the burst on the ID fills the prefetch buffer (variant B)
  int l2_l1i_bursts = 0;  // bursts outstanding that fill the L1I

  // MSHR classes, from the probe bound into the miss unit (the index is the AXI ID)
  bit mshr_prefetch_live[16];
  int prefetch_mshrs = 0;
  int prefetch_cap = 12;
  longint unsigned prefetch_cap_cycles = 0;

  // Redirect in the cycle of an F2 demand lookup. The backend arms it at a rising edge, the
  // tap in the miss unit raises it at the falling edge of a cycle whose F2 lookup misses, and
  // it drops again at the next rising edge.
  bit f2_redirect_armed = 0;
  bit f2_redirect_now = 0;
  longint unsigned f2_redirect_accepted = 0;  // cycle of the latest one accepted, plus one
  longint unsigned redirect_serial = 0;  // redirects accepted

  // Redirect held for an L1I valid-bit write and raised at a falling edge with a target in the
  // written set. The backend arms it, tb_top raises it, and it drops at the next rising edge.
  bit fill_redirect_armed = 0;
  bit fill_redirect_now = 0;
  int mshr_live_count = 0;  // live MSHRs of either class

  // Redirect on an older instruction, presented in the cycle after an F2 one is accepted
  longint unsigned f2_older_presented = 0;
  longint unsigned f2_older_entry = 0;  // presented on an entry older than the F2 one's
  longint unsigned f2_older_next_cycle = 0;  // accepted in that cycle
  longint unsigned f2_older_serial = 0;  // the latest one accepted in that cycle

  function automatic longint unsigned page_key(int level, longint unsigned vpn);
    return (longint'(level) << 40) | (vpn >> (9 * level));
  endfunction

  // Most lines of one L1I set with a burst outstanding. The code of the tests that use it
  // runs untranslated, so the set is the physical line's low 8 bits.
  function automatic int most_lines_in_one_set();
    int per_set[int];
    int most;
    most = 0;
    foreach (line_outstanding[line]) begin
      int set;
      if (line_outstanding[line] <= 0) continue;
      set = int'(line & 64'hff);
      per_set[set] = (per_set.exists(set) ? per_set[set] : 0) + 1;
      if (per_set[set] > most) most = per_set[set];
    end
    return most;
  endfunction

  function automatic void scoreboard_fence_i();
    line_resident.delete();
    axi_epoch++;
  endfunction

  function automatic void scoreboard_sfence();
    page_walked.delete();
    tlb_epoch++;
  endfunction

  // sfence.vma of one address drops only the pages that hold it
  function automatic void scoreboard_sfence_page(longint unsigned vaddr);
    for (int level = 0; level < 4; level++)
      page_walked.delete(page_key(level, (vaddr >> 12) & 64'hf_ffff_ffff));
    tlb_epoch++;
  endfunction

  function automatic void scoreboard_reset();
    line_resident.delete();
    line_failed.delete();
    line_outstanding.delete();
    page_walked.delete();
    tlb_epoch++;
    axi_outstanding = 0;
    tlb_busy = 0;
    axi_epoch++;
  endfunction

  // PAGE TABLE WALK
  typedef struct {
    bit page_fault;
    bit access_fault;
    logic [63:0] pte;
    int level;
  } walk_t;

  // Sv39 and Sv48 walk of the RISC-V privileged specification, section "Virtual
  // Address Translation Process", without A/D updates.
  function automatic walk_t page_walk(logic [63:0] satp, logic [35:0] vpn);
    walk_t result;
    int levels;
    longint unsigned table_addr;
    longint unsigned pte_addr;
    logic [63:0] pte;
    logic [43:0] ppn;
    result.page_fault = 0;
    result.access_fault = 0;
    result.pte = 0;
    result.level = 0;
    case (satp[63:60])
      4'd8: levels = 3;
      4'd9: levels = 4;
      default: begin
        result.page_fault = 1;
        return result;
      end
    endcase
    table_addr = {satp[43:0], 12'd0};
    for (int level = levels - 1; level >= 0; level--) begin
      pte_addr = table_addr + 8 * ((vpn >> (9 * level)) & 9'h1ff);
      if (pma_lookup(pte_addr) == 3'b000) begin
        result.access_fault = 1;
        return result;
      end
      pte = mem_read64(pte_addr);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) begin
        result.page_fault = 1;
        return result;
      end
      ppn = pte[53:10];
      if (pte[1] || pte[3]) begin
        if (level > 0 && (ppn & ((44'd1 << (9 * level)) - 1)) != 0) begin
          result.page_fault = 1;
          return result;
        end
        result.pte = pte;
        result.level = level;
        return result;
      end
      table_addr = {ppn, 12'd0};
    end
    result.page_fault = 1;
    return result;
  endfunction

  typedef struct {
    bit fault;
    longint unsigned paddr;
  } translation_t;

  // Fetch translation as the specification defines it, including the leaf checks
  // that the IFU makes itself.
  function automatic translation_t translate(longint unsigned vaddr, logic [63:0] satp,
                                             logic [1:0] priv);
    translation_t result;
    walk_t walk;
    int top;
    logic [43:0] ppn;
    longint unsigned mask;
    result.fault = 0;
    result.paddr = vaddr;
    if (priv == 2'd3 || satp[63:60] == 4'd0) begin
      result.fault = vaddr[63:56] != 0;
      return result;
    end
    top = satp[63:60] == 4'd8 ? 38 : 47;
    for (int i = top + 1; i < 64; i++)
      if (vaddr[i] != vaddr[top]) result.fault = 1;
    if (result.fault) return result;
    walk = page_walk(satp, vaddr[47:12]);
    if (walk.page_fault || walk.access_fault || !walk.pte[3] || !walk.pte[6]
        || (priv == 2'd1 && walk.pte[4]) || (priv == 2'd0 && !walk.pte[4])) begin
      result.fault = 1;
      return result;
    end
    ppn = walk.pte[53:10];
    mask = (64'd1 << (12 + 9 * walk.level)) - 1;
    result.paddr = ({8'd0, ppn, 12'd0} & ~mask) | (vaddr & mask);
    return result;
  endfunction

  // RVC EXPANSION
  // Standard expansion of every RV64GC compressed encoding. Reserved encodings
  // give zero, as the decode port carries them.
  function automatic logic [31:0] rvc_expand(logic [15:0] c);
    logic [4:0] rd;
    logic [4:0] rs2;
    logic [4:0] rdp;
    logic [4:0] rs1p;
    logic [4:0] rs2p;
    logic [11:0] imm;
    logic [5:0] shamt;
    logic [20:0] jimm;
    logic [12:0] bimm;
    rd = c[11:7];
    rs2 = c[6:2];
    rdp = {2'b01, c[4:2]};
    rs1p = {2'b01, c[9:7]};
    rs2p = {2'b01, c[4:2]};
    shamt = {c[12], c[6:2]};
    case ({c[1:0], c[15:13]})
      // QUADRANT 0
      5'b00_000: begin
        imm = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
        if (imm == 0) return 32'd0;
        return {imm, 5'd2, 3'b000, rdp, 7'b0010011};
      end
      5'b00_001: return {4'b0, c[6:5], c[12:10], 3'b0, rs1p, 3'b011, rdp, 7'b0000111};
      5'b00_010: return {5'b0, c[5], c[12:10], c[6], 2'b0, rs1p, 3'b010, rdp, 7'b0000011};
      5'b00_011: return {4'b0, c[6:5], c[12:10], 3'b0, rs1p, 3'b011, rdp, 7'b0000011};
      5'b00_101: begin
        imm = {4'b0, c[6:5], c[12:10], 3'b0};
        return {imm[11:5], rs2p, rs1p, 3'b011, imm[4:0], 7'b0100111};
      end
      5'b00_110: begin
        imm = {5'b0, c[5], c[12:10], c[6], 2'b0};
        return {imm[11:5], rs2p, rs1p, 3'b010, imm[4:0], 7'b0100011};
      end
      5'b00_111: begin
        imm = {4'b0, c[6:5], c[12:10], 3'b0};
        return {imm[11:5], rs2p, rs1p, 3'b011, imm[4:0], 7'b0100011};
      end
      // QUADRANT 1
      5'b01_000: return {{7{c[12]}}, c[6:2], rd, 3'b000, rd, 7'b0010011};
      5'b01_001: begin
        if (rd == 0) return 32'd0;
        return {{7{c[12]}}, c[6:2], rd, 3'b000, rd, 7'b0011011};
      end
      5'b01_010: return {{7{c[12]}}, c[6:2], 5'd0, 3'b000, rd, 7'b0010011};
      5'b01_011: begin
        if (rd == 5'd2) begin
          imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0};
          if ({c[12], c[6:2]} == 0) return 32'd0;
          return {imm, 5'd2, 3'b000, 5'd2, 7'b0010011};
        end
        if ({c[12], c[6:2]} == 0) return 32'd0;
        return {{15{c[12]}}, c[6:2], rd, 7'b0110111};
      end
      5'b01_100: begin
        case (c[11:10])
          2'b00: return {6'b000000, shamt, rs1p, 3'b101, rs1p, 7'b0010011};
          2'b01: return {6'b010000, shamt, rs1p, 3'b101, rs1p, 7'b0010011};
          2'b10: return {{7{c[12]}}, c[6:2], rs1p, 3'b111, rs1p, 7'b0010011};
          default: begin
            case ({c[12], c[6:5]})
              3'b000: return {7'b0100000, rs2p, rs1p, 3'b000, rs1p, 7'b0110011};
              3'b001: return {7'b0000000, rs2p, rs1p, 3'b100, rs1p, 7'b0110011};
              3'b010: return {7'b0000000, rs2p, rs1p, 3'b110, rs1p, 7'b0110011};
              3'b011: return {7'b0000000, rs2p, rs1p, 3'b111, rs1p, 7'b0110011};
              3'b100: return {7'b0100000, rs2p, rs1p, 3'b000, rs1p, 7'b0111011};
              3'b101: return {7'b0000000, rs2p, rs1p, 3'b000, rs1p, 7'b0111011};
              default: return 32'd0;
            endcase
          end
        endcase
      end
      5'b01_101: begin
        jimm = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
        return {jimm[20], jimm[10:1], jimm[11], jimm[19:12], 5'd0, 7'b1101111};
      end
      5'b01_110, 5'b01_111: begin
        bimm = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
        return {bimm[12], bimm[10:5], 5'd0, rs1p, 2'b00, c[13], bimm[4:1], bimm[11],
                7'b1100011};
      end
      // QUADRANT 2
      5'b10_000: return {6'b000000, shamt, rd, 3'b001, rd, 7'b0010011};
      5'b10_001: return {3'b0, c[4:2], c[12], c[6:5], 3'b0, 5'd2, 3'b011, rd, 7'b0000111};
      5'b10_010: begin
        if (rd == 0) return 32'd0;
        return {4'b0, c[3:2], c[12], c[6:4], 2'b0, 5'd2, 3'b010, rd, 7'b0000011};
      end
      5'b10_011: begin
        if (rd == 0) return 32'd0;
        return {3'b0, c[4:2], c[12], c[6:5], 3'b0, 5'd2, 3'b011, rd, 7'b0000011};
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (rs2 == 0) begin
            if (rd == 0) return 32'd0;
            return {12'd0, rd, 3'b000, 5'd0, 7'b1100111};
          end
          return {7'b0, rs2, 5'd0, 3'b000, rd, 7'b0110011};
        end
        if (rs2 == 0) begin
          if (rd == 0) return 32'h0010_0073;
          return {12'd0, rd, 3'b000, 5'd1, 7'b1100111};
        end
        return {7'b0, rs2, rd, 3'b000, rd, 7'b0110011};
      end
      5'b10_101: begin
        imm = {3'b0, c[9:7], c[12:10], 3'b0};
        return {imm[11:5], rs2, 5'd2, 3'b011, imm[4:0], 7'b0100111};
      end
      5'b10_110: begin
        imm = {4'b0, c[8:7], c[12:9], 2'b0};
        return {imm[11:5], rs2, 5'd2, 3'b010, imm[4:0], 7'b0100011};
      end
      5'b10_111: begin
        imm = {3'b0, c[9:7], c[12:10], 3'b0};
        return {imm[11:5], rs2, 5'd2, 3'b011, imm[4:0], 7'b0100011};
      end
      default: return 32'd0;
    endcase
  endfunction

  // CONTROL-FLOW TYPE
  localparam int CFI_NONE = 0;
  localparam int CFI_BRANCH = 1;
  localparam int CFI_JUMP = 2;
  localparam int CFI_CALL = 3;
  localparam int CFI_IJUMP = 4;
  localparam int CFI_ICALL = 5;
  localparam int CFI_RET = 6;
  localparam int CFI_RETCALL = 7;

  function automatic bit is_link(logic [4:0] register);
    return register == 5'd1 || register == 5'd5;
  endfunction

  // Classifies a 32-bit or expanded instruction as the decode port table does.
  function automatic int cfi_type(logic [31:0] inst);
    logic [4:0] rd;
    logic [4:0] rs1;
    rd = inst[11:7];
    rs1 = inst[19:15];
    case (inst[6:0])
      7'b1100011: return CFI_BRANCH;
      7'b1101111: return is_link(rd) ? CFI_CALL : CFI_JUMP;
      7'b1100111: begin
        if (inst[14:12] != 3'b000) return CFI_NONE;
        if (!is_link(rd)) return is_link(rs1) ? CFI_RET : CFI_IJUMP;
        if (!is_link(rs1) || rs1 == rd) return CFI_ICALL;
        return CFI_RETCALL;
      end
      default: return CFI_NONE;
    endcase
  endfunction

  function automatic longint unsigned jal_offset(logic [31:0] inst);
    logic [20:0] imm;
    imm = {inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
    return longint'(signed'({{43{imm[20]}}, imm}));
  endfunction

  function automatic logic [31:0] encode_jal(logic [4:0] rd, longint signed offset);
    logic [20:0] imm;
    imm = offset[20:0];
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  function automatic string hex16(longint unsigned value);
    return $sformatf("%016h", value);
  endfunction

endpackage
