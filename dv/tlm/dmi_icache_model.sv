// Reference model of the L1I contents, compared with the icache ports.
`include "dmi_defs.vh"

module dmi_icache_model #(
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter SETS = 256
) (
    input logic clk,
    input logic rst,

    input logic [1:0]                ic_tlb_valid,
    input logic [2*`DMI_VA_W-1:0]    ic_tlb_vaddr,
    input logic [1:0]                tlb_hit,
    input logic [2*`DMI_PPN_W-1:0]   tlb_ppn,
    input logic [2*`DMI_FAULT_W-1:0] tlb_fault,

    input logic                         ic_pkt_valid,
    input logic                         dl_pkt_ready,
    input logic [FTQ_IDX_W:0]           ic_pkt_ptr,
    input logic [`DMI_VA_W-1:0]         ic_pkt_start,
    input logic [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [`DMI_FAULT_W-1:0]      ic_pkt_fault_lo,
    input logic [`DMI_FAULT_W-1:0]      ic_pkt_fault_hi,

    input logic fn_fencei,

    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [`DMI_AXI_ID_W-1:0]   m_axi_arid,
    input logic [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0]                 m_axi_arlen,
    input logic [2:0]                 m_axi_arsize,
    input logic [1:0]                 m_axi_arburst,
    input logic [3:0]                 m_axi_arcache,
    input logic [2:0]                 m_axi_arprot,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [`DMI_AXI_ID_W-1:0]   m_axi_rid,
    input logic [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0]                 m_axi_rresp,
    input logic                       m_axi_rlast
);

  localparam int Ways = `DMI_WAYS;
  localparam int LineBits = 8 * `DMI_LINE_BYTES;
  localparam int LineNumW = `DMI_AXI_ADDR_W - `DMI_LINE_OFF_W;

  typedef logic [LineNumW-1:0] line_t;

  // CACHE CONTENTS
  logic [`DMI_TAG_W-1:0] tag_array  [SETS][Ways];
  logic                  valid_array[SETS][Ways];
  logic [LineBits-1:0]   data_array [SETS][Ways];
  logic [2:0]            plru       [SETS];

  // MISSES IN FLIGHT
  logic                         mshr_busy     [MSHR_COUNT];
  logic                         mshr_stale    [MSHR_COUNT];
  logic                         mshr_cacheable[MSHR_COUNT];
  logic                         mshr_error    [MSHR_COUNT];
  logic                         mshr_critical [MSHR_COUNT];
  line_t                        mshr_line     [MSHR_COUNT];
  int                           mshr_set      [MSHR_COUNT];
  int                           mshr_way      [MSHR_COUNT];
  int                           mshr_beats    [MSHR_COUNT];
  logic [`DMI_HALF_LINE_W-1:0]  mshr_half     [MSHR_COUNT][2];

  // TRANSLATIONS SEEN AT THE LOOKUP PORT
  logic [`DMI_PPN_W-1:0] page_map    [logic [`DMI_VPN_W-1:0]];
  logic [`DMI_VPN_W-1:0] reverse_map [logic [`DMI_PPN_W-1:0]];

  // LINES FILLED SINCE THE LAST FENCE.I
  logic [LineBits-1:0] fill_data    [line_t];
  logic [LineBits-1:0] uncached_data[line_t];

  // RESULTS
  int packets_compared;
  int lines_compared;
  int requests_compared;
  int fills_seen;
  int way_free_lines;  // lines compared against the latest fill because replacement is not checked
  int mismatches;
  int cycle;
  int trace_set = -1;
  int check_replacement = 1;  // 0 checks data against the latest fill, whatever way holds it

  initial begin
    void'($value$plusargs("tlm_icache_trace_set=%d", trace_set));
    void'($value$plusargs("tlm_icache_replacement=%d", check_replacement));
  end

  function automatic void report(input string what, input string expected, input string seen);
    mismatches++;
    $error("tlm_icache mismatch at cycle %0d: %s: expected %s, seen %s", cycle, what, expected, seen);
  endfunction

  // TREE PLRU
  // Bit 0 points to the older pair, bit 1 to the older way of ways 0 and 1, bit 2 of ways 2 and 3.
  function automatic void plru_touch(input int set, input int way);
    if (set == trace_set) $display("tlm_icache %0d: set %0d touch way %0d", cycle, set, way);
    if (way < 2) begin
      plru[set][0] = 1'b1;
      plru[set][1] = (way == 0);
    end else begin
      plru[set][0] = 1'b0;
      plru[set][2] = (way == 2);
    end
  endfunction

  function automatic bit way_held(input int set, input int way);
    for (int m = 0; m < MSHR_COUNT; m++)
      if (mshr_busy[m] && mshr_cacheable[m] && mshr_set[m] == set && mshr_way[m] == way) return 1'b1;
    return 1'b0;
  endfunction

  // Follows the tree, turning aside at any node whose preferred side holds only ways that a
  // miss in flight already owns.
  function automatic int plru_victim(input int set);
    bit left_free;
    bit right_free;
    int way;
    left_free  = !way_held(set, 0) || !way_held(set, 1);
    right_free = !way_held(set, 2) || !way_held(set, 3);
    if (!left_free && !right_free) return -1;
    if ((plru[set][0] == 1'b0 && left_free) || !right_free) begin
      way = plru[set][1] ? 1 : 0;
      if (way_held(set, way)) way = 1 - way;
    end else begin
      way = plru[set][2] ? 3 : 2;
      if (way_held(set, way)) way = 5 - way;
    end
    return way;
  endfunction

  function automatic int find_way(input int set, input logic [`DMI_TAG_W-1:0] tag);
    for (int w = 0; w < Ways; w++) if (valid_array[set][w] && tag_array[set][w] == tag) return w;
    return -1;
  endfunction

  function automatic int line_mshr(input line_t line);
    for (int m = 0; m < MSHR_COUNT; m++) if (mshr_busy[m] && mshr_line[m] == line) return m;
    return -1;
  endfunction

  // The set comes from the virtual address, which the AR does not carry, so it is taken from
  // the latest lookup that translated to the line's page.
  function automatic int line_set(input line_t line);
    logic [`DMI_PPN_W-1:0] ppn;
    logic [`DMI_VA_W-1:0]  vaddr;
    ppn = `DMI_PPN_W'(line >> (`DMI_PAGE_OFF_W - `DMI_LINE_OFF_W));
    if (!reverse_map.exists(ppn)) return -1;
    vaddr = {reverse_map[ppn], `DMI_PAGE_OFF_W'(line << `DMI_LINE_OFF_W)};
    return int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
  endfunction

  // PACKET CHECK
  function automatic void check_line(input logic [`DMI_VA_W-1:0] vaddr, input int first_byte,
                                     input int last_byte, input logic [`DMI_FAULT_W-1:0] fault,
                                     input string which);
    logic [`DMI_VPN_W-1:0] vpn;
    logic [`DMI_PPN_W-1:0] ppn;
    line_t                 line;
    logic [LineBits-1:0]   expected;
    int                    set;
    int                    way;
    int                    line_byte;
    vpn = vaddr[`DMI_PAGE_OFF_W+:`DMI_VPN_W];
    if (fault != `DMI_FAULT_NONE) return;
    if (!page_map.exists(vpn)) begin
      report($sformatf("%s line of packet %h", which, ic_pkt_start), "a translated page",
             "no lookup of the page");
      return;
    end
    ppn  = page_map[vpn];
    line = {ppn, vaddr[`DMI_PAGE_OFF_W-1:`DMI_LINE_OFF_W]};
    set  = int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
    way  = find_way(set, ppn);
    lines_compared++;
    if (way >= 0) begin
      expected = data_array[set][way];
      plru_touch(set, way);
    end else if (uncached_data.exists(line)) begin
      expected = uncached_data[line];
    end else if (fill_data.exists(line) && check_replacement == 0) begin
      expected = fill_data[line];
      way_free_lines++;
    end else begin
      report($sformatf("%s line %h of packet %h ptr %0d", which, line << `DMI_LINE_OFF_W,
                       ic_pkt_start, ic_pkt_ptr),
             fill_data.exists(line) ? "a miss (line evicted)" : "a miss (line never filled since fence.i)",
             "a hit");
      return;
    end
    for (int b = first_byte; b <= last_byte; b++) begin
      line_byte = int'(vaddr[`DMI_LINE_OFF_W-1:0]) + b - first_byte;
      if (ic_pkt_data[8*b+:8] !== expected[8*line_byte+:8]) begin
        report($sformatf("%s line byte %0d of packet %h ptr %0d", which, b, ic_pkt_start, ic_pkt_ptr),
               $sformatf("%h", expected[8*line_byte+:8]), $sformatf("%h", ic_pkt_data[8*b+:8]));
        return;
      end
    end
  endfunction

  // CYCLE
  always @(posedge clk) begin
    logic [`DMI_VA_W-1:0] vaddr;
    logic [`DMI_VA_W-1:0] hi_addr;
    line_t line;
    int id;
    int lo_bytes;
    int set;
    int way;
    int half;

    if (rst) begin
      cycle = 0;
      for (int s = 0; s < SETS; s++) begin
        plru[s] = '0;
        for (int w = 0; w < Ways; w++) valid_array[s][w] = 1'b0;
      end
      for (int m = 0; m < MSHR_COUNT; m++) mshr_busy[m] = 1'b0;
      fill_data.delete();
      uncached_data.delete();
    end else begin
      cycle++;

      // TRANSLATIONS
      for (int i = 0; i < 2; i++) begin
        if (ic_tlb_valid[i] && tlb_hit[i] && tlb_fault[i*`DMI_FAULT_W+:`DMI_FAULT_W] == `DMI_FAULT_NONE) begin
          vaddr = ic_tlb_vaddr[i*`DMI_VA_W+:`DMI_VA_W];
          page_map[vaddr[`DMI_PAGE_OFF_W+:`DMI_VPN_W]] = tlb_ppn[i*`DMI_PPN_W+:`DMI_PPN_W];
          reverse_map[tlb_ppn[i*`DMI_PPN_W+:`DMI_PPN_W]] = vaddr[`DMI_PAGE_OFF_W+:`DMI_VPN_W];
        end
      end

      // DELIVERED PACKETS
      if (ic_pkt_valid && dl_pkt_ready) begin
        packets_compared++;
        lo_bytes = `DMI_LINE_BYTES - int'(ic_pkt_start[`DMI_LINE_OFF_W-1:0]);
        if (lo_bytes >= `DMI_BLOCK_BYTES) begin
          check_line(ic_pkt_start, 0, `DMI_BLOCK_BYTES - 1, ic_pkt_fault_lo, "lower");
        end else begin
          hi_addr = {ic_pkt_start[`DMI_VA_W-1:`DMI_LINE_OFF_W] + 1'b1, `DMI_LINE_OFF_W'(0)};
          check_line(ic_pkt_start, 0, lo_bytes - 1, ic_pkt_fault_lo, "lower");
          check_line(hi_addr, lo_bytes, `DMI_BLOCK_BYTES - 1, ic_pkt_fault_hi, "upper");
        end
      end

      // READ DATA
      if (m_axi_rvalid && m_axi_rready) begin
        id = int'(m_axi_rid);
        if (!mshr_busy[id]) begin
          report($sformatf("R beat on ID %0d", id), "an outstanding AR", "none");
        end else begin
          half = mshr_beats[id] == 0 ? int'(mshr_critical[id]) : 1 - int'(mshr_critical[id]);
          mshr_half[id][half] = m_axi_rdata;
          if (m_axi_rresp[1]) mshr_error[id] = 1'b1;
          if (mshr_beats[id] == 0 && mshr_cacheable[id] && !mshr_stale[id] && mshr_way[id] >= 0)
            valid_array[mshr_set[id]][mshr_way[id]] = 1'b0;
          mshr_beats[id]++;
          if (m_axi_rlast != (mshr_beats[id] == 2))
            report($sformatf("RLAST on ID %0d beat %0d", id, mshr_beats[id]),
                   $sformatf("%0d", mshr_beats[id] == 2), $sformatf("%0d", m_axi_rlast));
          if (mshr_beats[id] == 2) begin
            fills_seen++;
            line = mshr_line[id];
            if (!mshr_stale[id]) begin
              if (mshr_error[id]) fill_data.delete(line);
              if (!mshr_error[id]) begin
                if (mshr_cacheable[id]) begin
                  fill_data[line] = {mshr_half[id][1], mshr_half[id][0]};
                  if (mshr_way[id] >= 0) begin
                    tag_array[mshr_set[id]][mshr_way[id]]   = `DMI_TAG_W'(line >> (`DMI_PAGE_OFF_W - `DMI_LINE_OFF_W));
                    data_array[mshr_set[id]][mshr_way[id]]  = {mshr_half[id][1], mshr_half[id][0]};
                    valid_array[mshr_set[id]][mshr_way[id]] = 1'b1;
                  end
                end else begin
                  uncached_data[line] = {mshr_half[id][1], mshr_half[id][0]};
                end
              end
            end
            mshr_busy[id] = 1'b0;
          end
        end
      end

      // READ REQUESTS
      if (m_axi_arvalid && m_axi_arready) begin
        id   = int'(m_axi_arid);
        line = m_axi_araddr[`DMI_AXI_ADDR_W-1:`DMI_LINE_OFF_W];
        requests_compared++;
        if (m_axi_arlen != 8'd1 || m_axi_arsize != `DMI_AXI_SIZE_32B || m_axi_arburst != `DMI_AXI_BURST_WRAP
            || m_axi_arprot != `DMI_AXI_PROT_INST || m_axi_araddr[4:0] != 5'd0
            || !(m_axi_arcache == `DMI_AXI_CACHE_WB || m_axi_arcache == `DMI_AXI_CACHE_NC))
          report($sformatf("AR fields on ID %0d", id), "a two-beat WRAP line request",
                 $sformatf("len %0d size %0d burst %0d prot %0d cache %b addr %h", m_axi_arlen,
                           m_axi_arsize, m_axi_arburst, m_axi_arprot, m_axi_arcache, m_axi_araddr));
        if (mshr_busy[id])
          report($sformatf("AR on ID %0d", id), "a free ID", "an ID with a burst outstanding");
        if (line_mshr(line) >= 0)
          report($sformatf("AR for line %h", m_axi_araddr & ~56'h3f), "one AR per line",
                 $sformatf("a second AR, ID %0d still outstanding", line_mshr(line)));
        set = line_set(line);
        way = -1;
        if (m_axi_arcache == `DMI_AXI_CACHE_WB) begin
          if (set < 0) begin
            report($sformatf("AR for line %h", m_axi_araddr & ~56'h3f), "a line of a translated page",
                   "an untranslated page");
          end else begin
            if (find_way(set, `DMI_TAG_W'(line >> (`DMI_PAGE_OFF_W - `DMI_LINE_OFF_W))) >= 0
                && check_replacement != 0)
              report($sformatf("AR for line %h set %0d", m_axi_araddr & ~56'h3f, set), "a hit", "a miss");
            way = plru_victim(set);
            if (set == trace_set)
              $display("tlm_icache %0d: set %0d AR ID %0d line %h victim way %0d plru %b", cycle, set, id,
                       m_axi_araddr & ~56'h3f, way, plru[set]);
            if (way < 0) report($sformatf("AR for line %h set %0d", m_axi_araddr & ~56'h3f, set),
                                "a free way", "every way held by a miss");
            else plru_touch(set, way);
          end
        end
        mshr_busy[id]      = 1'b1;
        mshr_stale[id]     = 1'b0;
        mshr_error[id]     = 1'b0;
        mshr_cacheable[id] = m_axi_arcache == `DMI_AXI_CACHE_WB;
        mshr_critical[id]  = m_axi_araddr[5];
        mshr_line[id]      = line;
        mshr_set[id]       = set;
        mshr_way[id]       = way;
        mshr_beats[id]     = 0;
      end

      // FENCE.I
      if (fn_fencei) begin
        for (int s = 0; s < SETS; s++) for (int w = 0; w < Ways; w++) valid_array[s][w] = 1'b0;
        for (int m = 0; m < MSHR_COUNT; m++) if (mshr_busy[m]) mshr_stale[m] = 1'b1;
        fill_data.delete();
          uncached_data.delete();
      end
    end
  end

  // SUMMARY
  final begin
    $display("tlm_icache: %0d packets compared, %0d lines, %0d ARs, %0d fills, %0d mismatches",
             packets_compared, lines_compared, requests_compared, fills_seen, mismatches);
    if (check_replacement == 0)
      $display("tlm_icache: replacement not checked, %0d lines compared against their latest fill only",
               way_free_lines);
    if (packets_compared == 0) $display("FAIL tlm_icache: no packet was compared");
  end

endmodule
