// Behavioural IFU that predicts fall-through, used only to check the testbench itself.
module tb_ifu_model
  import tb_pkg::*;
#(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    input  wire                  s_redirect_valid,
    output logic                 s_redirect_ready,
    input  wire [FTQ_IDX_W-1:0]  s_redirect_idx,
    input  wire [           3:0] s_redirect_offset,
    input  wire [           3:0] s_redirect_kind,
    input  wire [          63:0] s_redirect_target,
    input  wire                  s_commit_valid,
    output logic                 s_commit_ready,
    input  wire [FTQ_IDX_W-1:0]  s_commit_idx,
    input  wire                  s_fence_valid,
    output logic                 s_fence_ready,
    input  wire                  s_fence_kind,
    input  wire [          63:0] s_fence_vaddr,
    input  wire [          15:0] s_fence_asid,
    input  wire                  s_fence_vaddr_valid,
    input  wire                  s_fence_asid_valid,
    input  wire [           1:0] csr_priv,
    input  wire [          63:0] csr_satp,
    input  wire [         127:0] csr_pmpcfg,
    input  wire [         863:0] csr_pmpaddr,
    input  wire [         351:0] csr_pma_base,
    input  wire [         351:0] csr_pma_limit,
    input  wire [          23:0] csr_pma_attr,
    input  wire [          63:0] csr_boot_addr,

    output logic                     m_dec_valid,
    input  wire                      m_dec_ready,
    output logic [              7:0] m_dec_lane_valid,
    output logic [            255:0] m_dec_inst,
    output logic [              7:0] m_dec_rvc,
    output logic [            127:0] m_dec_raw,
    output logic [            511:0] m_dec_pc,
    output logic [  8*FTQ_IDX_W-1:0] m_dec_ftq_idx,
    output logic [             31:0] m_dec_offset,
    output logic [             23:0] m_dec_cfi,
    output logic [              7:0] m_dec_pred_taken,
    output logic [            511:0] m_dec_pred_target,
    output logic [             15:0] m_dec_fault,
    output logic [              7:0] m_dec_fault_upper,

    output wire          m_axi_arvalid,
    input  wire          m_axi_arready,
    output logic [  3:0] m_axi_arid,
    output logic [ 55:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    input  wire          m_axi_rvalid,
    output logic         m_axi_rready,
    input  wire  [  3:0] m_axi_rid,
    input  wire  [255:0] m_axi_rdata,
    input  wire  [  1:0] m_axi_rresp,
    input  wire          m_axi_rlast,

    output wire         m_tlb_req_valid,
    input  wire         m_tlb_req_ready,
    output logic [35:0] m_tlb_req_vpn,
    output logic [15:0] m_tlb_req_asid,
    output logic [63:0] m_tlb_req_satp,
    input  wire         m_tlb_resp_valid,
    input  wire  [35:0] m_tlb_resp_vpn,
    input  wire  [15:0] m_tlb_resp_asid,
    input  wire  [63:0] m_tlb_resp_pte,
    input  wire  [ 1:0] m_tlb_resp_level,
    input  wire  [ 1:0] m_tlb_resp_fault,

    output logic        m_hint_valid,
    input  wire         m_hint_ready,
    output logic [55:0] m_hint_addr,

    input  wire         s_reg_req_valid,
    output logic        s_reg_req_ready,
    input  wire         s_reg_req_write,
    input  wire  [ 7:0] s_reg_req_addr,
    input  wire  [63:0] s_reg_req_wdata,
    output wire         s_reg_resp_valid,
    output logic [63:0] s_reg_resp_rdata,
    output logic        s_reg_resp_error
);

  typedef struct {
    longint unsigned pc;
    logic [31:0] inst;
    bit rvc;
    logic [15:0] raw;
    int idx;
    int offset;
    int cfi;
    int fault;
    bit upper;
  } lane_t;

  typedef struct {
    logic [3:0] id;
    longint unsigned line;
    bit stale;
    bit failed;
    int beats;
    logic [255:0] data[2];
  } miss_t;

  // STATE
  logic ar_valid_reg;
  logic tlb_valid_reg;
  logic reg_valid_reg;
  assign m_axi_arvalid = ar_valid_reg && !rst;
  assign m_tlb_req_valid = tlb_valid_reg && !rst;
  assign s_reg_resp_valid = reg_valid_reg && !rst;
  lane_t lanes[$];
  logic [255:0] cache[longint unsigned];  // two halves per line, keyed by half address
  bit line_error[longint unsigned];
  miss_t misses[$];
  longint unsigned ar_queue[$];
  bit ar_active;
  longint unsigned tlb_ppn[longint unsigned];  // 4 KiB page to physical frame
  logic [63:0] tlb_pte[longint unsigned];
  bit tlb_pending;
  bit tlb_stale;
  logic [35:0] tlb_vpn;
  logic [15:0] tlb_asid;
  bit tlb_fault[longint unsigned];
  int alloc_ptr;
  int commit_ptr;
  bit halted;
  bit blocked;  // a fault lane was delivered, wait for the redirect
  longint unsigned block_start;
  longint unsigned parse_pc;
  int bundle_size;  // lanes offered and not yet taken
  logic [63:0] last_satp;
  bit register_pending;
  logic [7:0] register_addr;
  logic [63:0] ctrl;
  logic [63:0] lead;

  function automatic int live_entries();
    return (alloc_ptr - commit_ptr + 2 * FTQ_ENTRIES) % (2 * FTQ_ENTRIES);
  endfunction

  // PROTECTION
  function automatic bit pmp_allows(longint unsigned paddr);
    logic [7:0] config_byte;
    longint unsigned low;
    longint unsigned high;
    longint unsigned napot;
    logic [53:0] address;
    bit any;
    any = 0;
    low = 0;
    for (int i = 0; i < 16; i++) begin
      config_byte = csr_pmpcfg[8*i+:8];
      address = csr_pmpaddr[54*i+:54];
      high = longint'(address) << 2;
      case (config_byte[4:3])
        2'b01: begin
          any = 1;
          if (paddr >= low && paddr < high)
            return csr_priv == 2'd3 && !config_byte[7] ? 1 : config_byte[2];
        end
        2'b11: begin
          any = 1;
          napot = 0;
          for (int bit_index = 0; bit_index < 54 && address[bit_index]; bit_index++)
            napot = bit_index + 1;
          if (((paddr >> 2) >> (napot + 1)) == (longint'(address) >> (napot + 1))
              || napot >= 53)
            return csr_priv == 2'd3 && !config_byte[7] ? 1 : config_byte[2];
        end
        default: ;
      endcase
      low = high;
    end
    return csr_priv == 2'd3;
  endfunction

  function automatic bit pma_executable(longint unsigned paddr);
    logic [43:0] page;
    page = paddr[55:12];
    for (int i = 0; i < 8; i++)
      if (csr_pma_attr[3*i] && csr_pma_attr[3*i+1] && page >= csr_pma_base[44*i+:44]
          && page < csr_pma_limit[44*i+:44])
        return 1;
    return 0;
  endfunction

  // Translation of one page: 0 ready, 1 page fault, 2 access fault, 3 waiting.
  function automatic int translate_page(longint unsigned vaddr, output longint unsigned paddr);
    longint unsigned vpn;
    logic [63:0] pte;
    int top;
    paddr = vaddr;
    if (csr_priv == 2'd3 || csr_satp[63:60] == 0) begin
      if (vaddr[63:56] != 0) return 2;
    end else begin
      top = csr_satp[63:60] == 4'd8 ? 38 : 47;
      for (int i = top + 1; i < 64; i++) if (vaddr[i] != vaddr[top]) return 1;
      vpn = vaddr[47:12];
      if (tlb_fault.exists(vpn)) return 1;
      if (!tlb_ppn.exists(vpn)) begin
        if (!tlb_pending && !m_tlb_req_valid) begin
          tlb_valid_reg <= 1;
          m_tlb_req_vpn <= vpn[35:0];
          m_tlb_req_asid <= csr_satp[59:44];
          m_tlb_req_satp <= csr_satp;
        end
        return 3;
      end
      pte = tlb_pte[vpn];
      if (!pte[3] || !pte[6] || (csr_priv == 2'd1 && pte[4]) || (csr_priv == 2'd0 && !pte[4]))
        return 1;
      paddr = (tlb_ppn[vpn] << 12) | (vaddr & 64'hfff);
    end
    if (!pma_executable(paddr) || !pmp_allows(paddr)) return 2;
    return 0;
  endfunction

  // Fault of the line holding a byte: 0 ready, 1 or 2 a fault, 3 waiting.
  function automatic int line_state(longint unsigned vaddr, output longint unsigned paddr);
    int status;
    longint unsigned line;
    status = translate_page(vaddr, paddr);
    if (status != 0) return status;
    line = paddr >> 6;
    if (line_error.exists(line)) return 2;
    if (cache.exists(line << 1) && cache.exists((line << 1) | 1)) return 0;
    foreach (misses[i]) if (misses[i].line == line) return 3;
    foreach (ar_queue[i]) if (ar_queue[i] == line) return 3;
    ar_queue.push_back(line);
    return 3;
  endfunction

  function automatic logic [15:0] read_half(longint unsigned paddr);
    logic [255:0] data;
    data = cache[paddr >> 5];
    return data[8*(paddr&31)+:16];
  endfunction

  // FETCH ONE BLOCK
  task automatic fetch_block();
    longint unsigned end_addr;
    longint unsigned addr;
    longint unsigned paddr;
    longint unsigned second;
    int status;
    int first_status;
    lane_t lane;
    logic [15:0] low;
    logic [15:0] high;
    int length;
    end_addr = block_start + 32;

    // every line the block needs, so misses overlap
    first_status = 0;
    for (addr = parse_pc & ~64'h3f; addr < end_addr; addr += 64) begin
      status = line_state(addr < parse_pc ? parse_pc : addr, paddr);
      if (status == 3) first_status = 3;
    end
    if (first_status == 3) return;

    addr = parse_pc;
    while (1) begin
      status = line_state(addr, paddr);
      lane = '{default: 0};
      lane.pc = addr;
      lane.idx = alloc_ptr % FTQ_ENTRIES;
      if (status != 0) begin
        lane.fault = status;
        lane.offset = addr < block_start ? 0 : int'((addr - block_start) / 2);
        lanes.push_back(lane);
        blocked = 1;
        break;
      end
      low = read_half(paddr);
      length = low[1:0] == 2'b11 ? 4 : 2;
      if (addr + length - 2 >= end_addr) break;
      if (length == 4) begin
        status = line_state(addr + 2, second);
        if (status != 0) begin
          lane.fault = status;
          lane.upper = 1;
          lane.offset = int'((addr + 2 - block_start) / 2);
          lanes.push_back(lane);
          blocked = 1;
          break;
        end
        high = read_half(second);
        lane.inst = {high, low};
        lane.rvc = 0;
      end else begin
        lane.inst = rvc_expand(low);
        lane.rvc = 1;
        lane.raw = low;
      end
      lane.offset = int'((addr + length - 2 - block_start) / 2);
      lane.cfi = cfi_type(lane.inst);
      lanes.push_back(lane);
      addr += length;
      if (addr >= end_addr) break;
    end
    alloc_ptr = (alloc_ptr + 1) % (2 * FTQ_ENTRIES);
    parse_pc = addr;
    block_start = end_addr;
  endtask

  // OUTPUTS
  always_comb begin
    m_dec_valid = !rst && lanes.size() != 0;
    m_dec_lane_valid = 0;
    m_dec_inst = 0;
    m_dec_rvc = 0;
    m_dec_raw = 0;
    m_dec_pc = 0;
    m_dec_ftq_idx = 0;
    m_dec_offset = 0;
    m_dec_cfi = 0;
    m_dec_pred_taken = 0;
    m_dec_pred_target = 0;
    m_dec_fault = 0;
    m_dec_fault_upper = 0;
    for (int i = 0; i < 8 && i < lanes.size() && (bundle_size == 0 || i < bundle_size); i++) begin
      m_dec_lane_valid[i] = !rst;
      m_dec_inst[32*i+:32] = lanes[i].inst;
      m_dec_rvc[i] = lanes[i].rvc;
      m_dec_raw[16*i+:16] = lanes[i].raw;
      m_dec_pc[64*i+:64] = lanes[i].pc;
      m_dec_ftq_idx[FTQ_IDX_W*i+:FTQ_IDX_W] = FTQ_IDX_W'(lanes[i].idx);
      m_dec_offset[4*i+:4] = 4'(lanes[i].offset);
      m_dec_cfi[3*i+:3] = 3'(lanes[i].cfi);
      m_dec_fault[2*i+:2] = 2'(lanes[i].fault);
      m_dec_fault_upper[i] = lanes[i].upper;
    end
    s_redirect_ready = !rst && !(live_entries() == FTQ_ENTRIES
                                 && int'(s_redirect_idx) == (alloc_ptr + 2 * FTQ_ENTRIES - 1) % FTQ_ENTRIES);
    s_commit_ready = !rst;
    s_fence_ready = !rst;
    s_reg_req_ready = !rst;
    m_axi_rready = !rst;
    m_hint_valid = 0;
    m_hint_addr = 0;
  end

  always @(posedge clk) begin
    int taken;
    if (rst) begin
      lanes.delete();
      bundle_size = 0;
      cache.delete();
      line_error.delete();
      misses.delete();
      ar_queue.delete();
      tlb_ppn.delete();
      tlb_pte.delete();
      tlb_fault.delete();
      tlb_pending = 0;
      alloc_ptr = 0;
      commit_ptr = 0;
      halted = 0;
      blocked = 0;
      block_start = csr_boot_addr;
      parse_pc = csr_boot_addr;
      ar_valid_reg <= 0;
      tlb_valid_reg <= 0;
      reg_valid_reg <= 0;
      register_pending = 0;
      ctrl = 1;
      lead = 64'h20_0410;
    end else begin
      // a satp change empties the translations, because they carry no ASID here
      if (csr_satp != last_satp) begin
        tlb_ppn.delete();
        tlb_pte.delete();
        if (tlb_pending) tlb_stale = 1;
      end
      last_satp = csr_satp;

      // decode transfer
      taken = 0;
      for (int i = 0; i < 8; i++) if (m_dec_lane_valid[i]) taken = i + 1;
      if (m_dec_valid && m_dec_ready) begin
        repeat (taken) void'(lanes.pop_front());
        bundle_size = 0;
      end else begin
        bundle_size = m_dec_valid ? taken : 0;
      end

      // commit
      if (s_commit_valid) commit_ptr = (commit_ptr + 1) % (2 * FTQ_ENTRIES);

      // fence
      if (s_fence_valid && $test$plusargs("model_debug"))
        $display("@%0d model fence commit %0d alloc %0d", cycle, commit_ptr, alloc_ptr);
      if (s_fence_valid) begin
        if (s_fence_kind == 0) begin
          cache.delete();
          foreach (misses[i]) misses[i].stale = 1;
        end else begin
          tlb_ppn.delete();
          tlb_pte.delete();
          if (tlb_pending) tlb_stale = 1;
        end
        lanes.delete();
        bundle_size = 0;
        halted = 1;
      end

      // redirect
      if (s_redirect_valid && s_redirect_ready) begin
        lanes.delete();
        bundle_size = 0;
        line_error.delete();
        tlb_fault.delete();
        alloc_ptr = (commit_ptr + ((int'(s_redirect_idx) - commit_ptr % FTQ_ENTRIES + FTQ_ENTRIES)
                    % FTQ_ENTRIES) + 1) % (2 * FTQ_ENTRIES);
        block_start = s_redirect_target;
        parse_pc = s_redirect_target;
        if ($test$plusargs("model_debug"))
          $display("@%0d model redirect idx %0d commit %0d alloc %0d", cycle, s_redirect_idx, commit_ptr, alloc_ptr);
        halted = 0;
        blocked = 0;
        ar_queue.delete();
        if (tlb_pending) tlb_stale = 1;
      end

      // L2 TLB
      if (m_tlb_req_valid && m_tlb_req_ready) begin
        tlb_valid_reg <= 0;
        tlb_pending = 1;
        tlb_stale = 0;
        tlb_vpn = m_tlb_req_vpn;
        tlb_asid = m_tlb_req_asid;
      end else if (m_tlb_resp_valid && tlb_pending && m_tlb_resp_vpn == tlb_vpn
                   && m_tlb_resp_asid == tlb_asid) begin
        tlb_pending = 0;
        if (!tlb_stale) begin
          if (m_tlb_resp_fault != 0) tlb_fault[longint'(tlb_vpn)] = 1;
          else begin
            tlb_pte[longint'(tlb_vpn)] = m_tlb_resp_pte;
            tlb_ppn[longint'(tlb_vpn)] = (longint'(m_tlb_resp_pte[53:10])
                & ~((64'd1 << (9 * m_tlb_resp_level)) - 1))
                | (longint'(tlb_vpn) & ((64'd1 << (9 * m_tlb_resp_level)) - 1));
          end
        end
      end

      // AXI
      if (m_axi_arvalid && m_axi_arready) begin
        ar_valid_reg <= 0;
        ar_active = 0;
      end
      if (m_axi_rvalid) begin
        foreach (misses[i])
          if (misses[i].id == m_axi_rid) begin
            misses[i].data[misses[i].beats] = m_axi_rdata;
            if (m_axi_rresp[1]) misses[i].failed = 1;
            misses[i].beats++;
            if (m_axi_rlast) begin
              if (misses[i].failed && !misses[i].stale) line_error[misses[i].line] = 1;
              else if (!misses[i].stale) begin
                cache[misses[i].line << 1] = misses[i].data[0];
                cache[(misses[i].line << 1) | 1] = misses[i].data[1];
              end
              misses.delete(i);
            end
            break;
          end
      end
      if (!m_axi_arvalid && !ar_active && ar_queue.size() != 0 && misses.size() < 16) begin
        miss_t miss;
        logic [15:0] used;
        int id;
        used = 0;
        foreach (misses[i]) used[misses[i].id] = 1;
        id = 0;
        for (int i = 15; i >= 0; i--) if (!used[i]) id = i;
        miss = '{default: 0};
        miss.id = 4'(id);
        miss.line = ar_queue.pop_front();
        misses.push_back(miss);
        ar_active = 1;
        ar_valid_reg <= 1;
        m_axi_arid <= 4'(id);
        m_axi_araddr <= 56'(miss.line << 6);
        m_axi_arlen <= 8'd1;
        m_axi_arsize <= 3'd5;
        m_axi_arburst <= 2'b10;
        m_axi_arcache <= pma_lookup(miss.line << 6) & 3'b100 ? 4'b1111 : 4'b0010;
        m_axi_arprot <= 3'b100;
      end

      // fetch
      if (!halted && !blocked && live_entries() < FTQ_ENTRIES && lanes.size() < 16
          && !(s_redirect_valid && s_redirect_ready) && !s_fence_valid)
        fetch_block();

      // registers
      reg_valid_reg <= s_reg_req_valid;
      s_reg_resp_error <= 0;
      s_reg_resp_rdata <= 0;
      if (s_reg_req_valid) begin
        case (s_reg_req_addr)
          8'h00: s_reg_resp_rdata <= ctrl;
          8'h08: s_reg_resp_rdata <= lead;
          8'h10, 8'h20, 8'h28, 8'h30, 8'h38, 8'h40, 8'h48, 8'h50: s_reg_resp_rdata <= 0;
          default: s_reg_resp_error <= 1;
        endcase
      end
    end
  end

endmodule
