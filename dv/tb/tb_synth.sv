// Directed code images that the testbench writes into memory for its own tests.
package tb_synth_pkg;
  import tb_pkg::*;

  localparam longint unsigned BOOT = 64'h8000_0000;
  localparam longint unsigned TABLE_ROOT = 64'h8030_0000;
  localparam longint unsigned TABLE_MID = 64'h8030_1000;
  localparam longint unsigned TABLE_LEAF = 64'h8030_2000;
  localparam longint unsigned COPY_OFFSET = 64'h0100_0000;  // second physical copy of the code
  localparam longint unsigned LOOP_BASE = 64'h8001_0000;
  localparam longint unsigned LOOP_BYTES = 64'h2_0000;
  localparam longint unsigned WINDOW_BYTES = 4096;
  localparam longint unsigned STRAIGHT_BASE = 64'h8008_0000;
  localparam longint unsigned STRAIGHT_BYTES = 64'h8_0000;
  localparam longint unsigned EXIT_LOOP = 64'h8000_0800;
  localparam longint unsigned EXIT_BLOCK = 64'h8000_0fe0;
  localparam longint unsigned LAST_HALF_BLOCK = 64'h8000_0fde;
  localparam longint unsigned LAST_HALF_JUMP = 64'h8000_0ffc;
  localparam longint unsigned LAST_HALF_TARGET = 64'h8003_0ffc;
  localparam longint unsigned CHAIN_BASE = 64'h8000_0100;
  localparam longint unsigned CHAIN_EDGE_LINK = 64'h8000_0ff0;
  localparam longint unsigned SHORT_LINE = 64'h8000_0fc0;
  localparam logic [15:0] ASID = 16'd1;

  // Settings of the built program, read by the backend model.
  logic [1:0] start_priv;
  logic [63:0] start_satp;
  bit translated;
  int filler_kind[longint unsigned];  // length of every rewritable instruction by address
  int rewrite_generation = 0;
  bit page_in_copy[longint unsigned];  // virtual page now mapped to the second copy

  // ENCODINGS
  function automatic logic [31:0] encode_addi(int generation);
    logic [11:0] imm;
    imm = 12'(generation * 7 + 1);
    return {imm, 5'd11, 3'b000, 5'd11, 7'b0010011};
  endfunction

  function automatic logic [15:0] encode_c_addi(int generation);
    logic [5:0] imm;
    imm = 6'(generation * 5 + 1);
    if (imm == 0) imm = 6'd1;
    return {3'b000, imm[5], 5'd10, imm[4:0], 2'b01};
  endfunction

  function automatic logic [31:0] encode_beq_zero(longint signed offset);
    logic [12:0] imm;
    imm = offset[12:0];
    return {imm[12], imm[10:5], 5'd0, 5'd0, 3'b000, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] encode_bne_zero(longint signed offset);
    logic [12:0] imm;
    imm = offset[12:0];
    return {imm[12], imm[10:5], 5'd0, 5'd0, 3'b001, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic void emit_filler(longint unsigned addr, int length, int generation);
    if (length == 2) mem_write16(addr, encode_c_addi(generation));
    else mem_write32(addr, encode_addi(generation));
    filler_kind[addr] = length;
  endfunction

  function automatic void emit_jump(longint unsigned from, longint unsigned to);
    mem_write32(from, encode_jal(5'd0, longint'(to) - longint'(from)));
  endfunction

  // CONFIGURATION
  function automatic void setup_bare();
    config_clear();
    pma_base[0] = 44'h80000;
    pma_limit[0] = 44'h88000;
    pma_attr[0] = 3'b111;
    start_priv = 2'd3;
    start_satp = 0;
    translated = 0;
  endfunction

  // Identity map of the first 2 MiB above BOOT with 4 KiB pages, run in S mode.
  function automatic void setup_sv39();
    logic [63:0] leaf;
    setup_bare();
    pmp_cfg[0] = 8'h1f;
    pmp_addr[0] = {54{1'b1}};
    mem_write64(TABLE_ROOT + 8 * 2, {10'd0, 44'(TABLE_MID >> 12), 10'h001});
    mem_write64(TABLE_MID, {10'd0, 44'(TABLE_LEAF >> 12), 10'h001});
    for (int page = 0; page < 512; page++) begin
      leaf = {10'd0, 44'((BOOT >> 12) + page), 10'h0cf};
      mem_write64(TABLE_LEAF + 8 * page, leaf);
    end
    page_in_copy.delete();
    start_priv = 2'd1;
    start_satp = {4'd8, ASID, 44'(TABLE_ROOT >> 12)};
    translated = 1;
  endfunction

  // Maps one virtual page of the loop to the other physical copy.
  function automatic void remap_page(longint unsigned vpn);
    longint unsigned index;
    longint unsigned frame;
    index = vpn - (BOOT >> 12);
    if (page_in_copy.exists(vpn)) begin
      page_in_copy.delete(vpn);
      frame = vpn;
    end else begin
      page_in_copy[vpn] = 1;
      frame = vpn + (COPY_OFFSET >> 12);
    end
    mem_write64(TABLE_LEAF + 8 * index, {10'd0, 44'(frame), 10'h0cf});
  endfunction

  // PROGRAMS
  // Lines with a 16-bit instruction at every halfword offset, 32-bit ones at even and
  // odd offsets and across lines, and a 32-bit instruction across the page end.
  function automatic void build_latency();
    longint unsigned page_end;
    longint unsigned addr;
    page_end = BOOT + 64'h2000;
    addr = page_end - 6 * 64;
    emit_jump(BOOT, addr);
    for (int i = 0; i < 32; i++) begin
      emit_filler(addr, 2, i);
      addr += 2;
    end
    for (int i = 0; i < 16; i++) begin
      emit_filler(addr, 4, i);
      addr += 4;
    end
    emit_filler(addr, 2, 0);
    addr += 2;
    while (addr < page_end) begin
      emit_filler(addr, 4, int'(addr));
      addr += 4;
    end
    for (int i = 0; i < 3; i++) begin
      emit_filler(addr, 2, i);
      addr += 2;
      emit_filler(addr, 4, i);
      addr += 4;
    end
    emit_jump(addr, page_end - 6 * 64);
  endfunction

  // A ring of short blocks, each ending in a taken jump.
  function automatic void build_ring(int blocks, longint unsigned base, longint unsigned stride);
    longint unsigned addr;
    emit_jump(BOOT, base);
    for (int i = 0; i < blocks; i++) begin
      addr = base + stride * i;
      emit_filler(addr, 4, i);
      emit_filler(addr + 4, 2, i);
      emit_jump(addr + 6, base + stride * ((i + 1) % blocks));
    end
  endfunction

  // A ring of elements of three never-taken branches and a jump. The main BTB
  // cuts each element's first block after its second branch, and the second
  // block holds the third branch and the jump.
  function automatic void build_cut_ring(int elements, longint unsigned base,
                                         longint unsigned stride);
    longint unsigned addr;
    emit_jump(BOOT, base);
    for (int i = 0; i < elements; i++) begin
      addr = base + stride * i;
      for (int branch = 0; branch < 3; branch++) mem_write32(addr + 4 * branch, encode_bne_zero(8));
      emit_jump(addr + 12, base + stride * ((i + 1) % elements));
    end
  endfunction

  // Code twice the size of the L1I. Segments of each 4 KiB window are visited in a
  // random order through always-taken branches, and windows are chained by jumps.
  function automatic void build_big_loop(tb_random random);
    longint unsigned segment_start[$];
    longint unsigned exit_addr[$];
    longint unsigned window_first[$];
    longint unsigned window_last_exit[$];
    int order[$];
    longint unsigned addr;
    longint unsigned window;
    int length;
    int swap;
    int temp;
    int offset;
    for (window = LOOP_BASE; window < LOOP_BASE + LOOP_BYTES; window += WINDOW_BYTES) begin
      segment_start.delete();
      exit_addr.delete();
      addr = window;
      while (addr + 100 < window + WINDOW_BYTES) begin
        segment_start.push_back(addr);
        length = 2 * random.range(12, 48);
        offset = 0;
        while (offset < length - 4) begin
          if (length - 4 - offset == 2 || random.chance(40)) begin
            emit_filler(addr + offset, 2, offset);
            offset += 2;
          end else begin
            emit_filler(addr + offset, 4, offset);
            offset += 4;
          end
        end
        exit_addr.push_back(addr + offset);
        addr += offset + 4;
      end
      order.delete();
      for (int i = 0; i < segment_start.size(); i++) order.push_back(i);
      for (int i = order.size() - 1; i > 0; i--) begin
        swap = random.range(0, i);
        temp = order[i];
        order[i] = order[swap];
        order[swap] = temp;
      end
      for (int i = 0; i + 1 < order.size(); i++)
        mem_write32(exit_addr[order[i]], encode_beq_zero(
                    longint'(segment_start[order[i+1]]) - longint'(exit_addr[order[i]])));
      window_first.push_back(segment_start[order[0]]);
      window_last_exit.push_back(exit_addr[order[order.size()-1]]);
    end
    for (int i = 0; i < window_first.size(); i++)
      emit_jump(window_last_exit[i], window_first[(i + 1) % window_first.size()]);
    emit_jump(BOOT, window_first[0]);
  endfunction

  // A ring of blocks 16 KiB apart in the loop region, so that every line of the ring falls in
  // L1I set 0 and the misses and prefetches in flight hold the ways of one set.
  function automatic void build_set_chain(int blocks);
    longint unsigned addr;
    emit_jump(BOOT, LOOP_BASE);
    for (int i = 0; i < blocks; i++) begin
      addr = LOOP_BASE + 64'h4000 * i + 64'(8 * (i % 4));
      for (int k = 0; k < 5; k++) emit_filler(addr + 4 * k, 4, i * 5 + k);
      emit_jump(addr + 20, LOOP_BASE + 64'h4000 * ((i + 1) % blocks) + 64'(8 * ((i + 1) % 4)));
    end
  endfunction

  // Second physical copy of the loop with other immediates and the same control flow.
  function automatic void build_copy();
    longint unsigned addr;
    for (addr = LOOP_BASE; addr < LOOP_BASE + LOOP_BYTES; addr += 8)
      mem_write64(addr + COPY_OFFSET, mem_read64(addr));
    foreach (filler_kind[filler]) begin
      if (filler < LOOP_BASE || filler >= LOOP_BASE + LOOP_BYTES) continue;
      if (filler_kind[filler] == 2) mem_write16(filler + COPY_OFFSET, encode_c_addi(1000));
      else mem_write32(filler + COPY_OFFSET, encode_addi(1000));
    end
  endfunction

  // Rewrites every filler instruction that starts in a line, as self-modifying code.
  function automatic void rewrite_line(longint unsigned line_addr);
    longint unsigned addr;
    for (int half = 0; half < 32; half++) begin
      addr = line_addr + 2 * half;
      if (!filler_kind.exists(addr)) continue;
      emit_filler(addr, filler_kind[addr], rewrite_generation + half);
    end
  endfunction

  function automatic void next_generation();
    rewrite_generation++;
  endfunction

  // Straight-line code with one jump back at its end
  function automatic void build_straight();
    longint unsigned last;
    last = STRAIGHT_BASE + STRAIGHT_BYTES - 4;
    emit_jump(BOOT, STRAIGHT_BASE);
    for (longint unsigned addr = STRAIGHT_BASE; addr < last; addr += 4)
      emit_filler(addr, 4, int'(addr >> 2));
    emit_jump(last, STRAIGHT_BASE);
  endfunction

  // A loop whose jump back sits at 0x...ff0, in the line before a page that is executable and
  // not cacheable. The loop reaches that line at 0x...fe0, so that no block of the loop, cold
  // or not, covers the next page.
  function automatic void build_exit_line();
    emit_jump(BOOT, EXIT_LOOP);
    for (int i = 0; i < 8; i++) emit_filler(EXIT_LOOP + 4 * i, 4, i);
    emit_jump(EXIT_LOOP + 32, EXIT_BLOCK);
    for (int i = 0; i < 4; i++) emit_filler(EXIT_BLOCK + 4 * i, 4, i);
    emit_jump(EXIT_BLOCK + 16, EXIT_LOOP);
    for (longint unsigned addr = EXIT_BLOCK + 20; addr < BOOT + 64'h2000; addr += 4)
      emit_filler(addr, 4, int'(addr >> 2));
  endfunction

  // The loop jumps through a chain of 100 jal blocks before the block at EXIT_BLOCK, so that
  // the micro BTB never holds the jump at 0x80000ff0 when a redirect comes to it
  function automatic void build_exit_line_chain();
    longint unsigned link;
    build_exit_line();
    link = EXIT_LOOP + 64;
    emit_jump(EXIT_LOOP + 32, link);
    for (int i = 0; i < 100; i++) begin
      emit_jump(link, i == 99 ? EXIT_BLOCK : link + 16);
      link += 16;
    end
  endfunction

  // A loop whose block at 0x...fde falls through to 0x...ffe, the last halfword of its line, where
  // a jal from 0x...ffc ends, so that the block at 0x...ffe exits at offset 0. The jal's upper
  // half reads as a 32-bit load (its offset 0x30000 sets bits 17:16), so an exception to
  // 0x...ffe runs a load that ends in the next line, which is executable and not cacheable, and
  // a jal back to the loop after it.
  function automatic void build_last_half();
    emit_jump(BOOT, EXIT_LOOP);
    for (int i = 0; i < 8; i++) emit_filler(EXIT_LOOP + 4 * i, 4, i);
    emit_jump(EXIT_LOOP + 32, LAST_HALF_BLOCK);
    for (int i = 0; i < 7; i++) emit_filler(LAST_HALF_BLOCK + 4 * i, 4, i);
    emit_filler(LAST_HALF_BLOCK + 28, 2, 0);
    emit_jump(LAST_HALF_JUMP, LAST_HALF_TARGET);
    emit_jump(LAST_HALF_TARGET, EXIT_LOOP);
    mem_write16(BOOT + 64'h1000, 16'h0000);
    emit_jump(BOOT + 64'h1002, EXIT_LOOP);
  endfunction

  // A ring of 192 links of three fillers and a jal, one every 16 bytes from CHAIN_BASE, except
  // that the 97th sits at 0x...ff0 with its jal at 0x...ffc, in the line before the page that
  // is not cacheable. Commit lags prediction by up to the FTQ's 64 blocks, so a ring of 96
  // left fewer than 64 micro BTB writes between a link's commit and its next lookup, and the
  // round-robin micro BTB still held most links. With 192 the main BTB predicts every jal at P2.
  function automatic void build_p2_after_f0();
    longint unsigned links[$];
    for (int i = 0; i < 191; i++) begin
      links.push_back(CHAIN_BASE + 16 * i);
      if (i == 95) links.push_back(CHAIN_EDGE_LINK);
    end
    emit_jump(BOOT, links[0]);
    foreach (links[i]) begin
      for (int k = 0; k < 3; k++) emit_filler(links[i] + 4 * k, 4, i * 3 + k);
      emit_jump(links[i] + 12, links[(i + 1) % links.size()]);
    end
  endfunction

  // A loop at EXIT_LOOP, and from SHORT_LINE to the end of the next line's first 32 bytes code
  // with no branch (16-bit fillers in the cacheable line, 32-bit ones in the next page, which is
  // not cacheable), then a jal back to the loop
  function automatic void build_short_target();
    longint unsigned addr;
    emit_jump(BOOT, EXIT_LOOP);
    for (int i = 0; i < 8; i++) emit_filler(EXIT_LOOP + 4 * i, 4, i);
    emit_jump(EXIT_LOOP + 32, EXIT_LOOP);
    for (addr = SHORT_LINE; addr < BOOT + 64'h1000; addr += 2) emit_filler(addr, 2, int'(addr >> 1));
    for (; addr < BOOT + 64'h1020; addr += 4) emit_filler(addr, 4, int'(addr >> 2));
    emit_jump(addr, EXIT_LOOP);
  endfunction

  // Pairs of lines 128 bytes apart from LOOP_BASE. The first line of each pair starts with a
  // jal of a chain that the loop runs, so it stays resident, and the rest of the pair is code
  // with no branch (16-bit fillers, then in the second line 32-bit ones) up to a jal back to the
  // loop at offset 0x20 of the second line. After each pair the chain runs through five lines
  // of the second line's set, 16 KiB apart, which evict that line whenever a wrong-path or
  // exception block has fetched it.
  function automatic void build_short_pairs(int pairs);
    longint unsigned link[$];
    longint unsigned pair;
    longint unsigned addr;
    emit_jump(BOOT, EXIT_LOOP);
    for (int i = 0; i < 8; i++) emit_filler(EXIT_LOOP + 4 * i, 4, i);
    for (int j = 0; j < pairs; j++) begin
      pair = LOOP_BASE + 128 * j;
      link.push_back(pair);
      for (int k = 1; k <= 5; k++) link.push_back(pair + 64 + 64'h4000 * k);
      for (addr = pair + 4; addr < pair + 64; addr += 2) emit_filler(addr, 2, int'(addr >> 1));
      for (; addr < pair + 96; addr += 4) emit_filler(addr, 4, int'(addr >> 2));
      emit_jump(addr, EXIT_LOOP);
    end
    emit_jump(EXIT_LOOP + 32, link[0]);
    foreach (link[i]) emit_jump(link[i], i + 1 < link.size() ? link[i+1] : EXIT_LOOP);
  endfunction

  // PMA region 0 is the loop's page (cacheable), region 1 the next page (not cacheable) and
  // region 2 the page tables
  function automatic void setup_exit_regions();
    pma_base[0] = 44'h80000;
    pma_limit[0] = 44'h80001;
    pma_attr[0] = 3'b111;
    pma_base[1] = 44'h80001;
    pma_limit[1] = 44'h80002;
    pma_attr[1] = 3'b011;
    pma_base[2] = 44'(TABLE_ROOT >> 12);
    pma_limit[2] = 44'(TABLE_ROOT >> 12) + 44'd3;
    pma_attr[2] = 3'b101;
  endfunction

  function automatic int build(string name, tb_random random);
    filler_kind.delete();
    case (name)
      "latency": begin
        setup_bare();
        build_latency();
      end
      "latency_sv39": begin
        setup_sv39();
        build_latency();
      end
      "ubtb": begin
        setup_bare();
        build_ring(16, BOOT + 64'h1000, 128);
      end
      "mbtb": begin
        setup_bare();
        build_ring(192, BOOT + 64'h4000, 96);
      end
      "cut": begin
        setup_bare();
        build_cut_ring(16, BOOT + 64'h1000, 128);
      end
      "bigloop": begin
        setup_bare();
        build_big_loop(random);
      end
      "straight": begin
        setup_bare();
        build_straight();
      end
      "exit_line": begin
        setup_bare();
        setup_exit_regions();
        build_exit_line();
      end
      "exit_line_sv39": begin
        setup_sv39();
        setup_exit_regions();
        build_exit_line();
      end
      "exit_line_chain": begin
        setup_bare();
        setup_exit_regions();
        build_exit_line_chain();
      end
      "exit_line_chain_sv39": begin
        setup_sv39();
        setup_exit_regions();
        build_exit_line_chain();
      end
      "p2_after_f0": begin
        setup_bare();
        setup_exit_regions();
        build_p2_after_f0();
      end
      "short_target": begin
        setup_bare();
        setup_exit_regions();
        build_short_target();
      end
      "short_pairs": begin
        setup_bare();
        build_short_pairs(32);
      end
      "last_half": begin
        setup_bare();
        setup_exit_regions();
        pma_base[3] = 44'(LAST_HALF_TARGET >> 12);
        pma_limit[3] = 44'(LAST_HALF_TARGET >> 12) + 44'd2;
        pma_attr[3] = 3'b111;
        build_last_half();
      end
      "set_chain": begin
        setup_bare();
        build_set_chain(8);
      end
      "bigloop_sv39": begin
        setup_sv39();
        build_big_loop(random);
        build_copy();
      end
      default: return -1;
    endcase
    return 0;
  endfunction

endpackage
