// Overrides of the first block after each redirect, seen at the FTQ and L1I ports.
package tb_override_pkg;

  // Records are numbered by the F0 redirect requests that both taps see in the same order.
  localparam int SOURCE_OTHER = 0;
  localparam int SOURCE_BACKEND = 1;
  localparam int SOURCE_PREDECODE = 2;

  typedef struct {
    int source;
    bit p2;                  // the first block was overridden at P2
    bit p3;                  // the first block was overridden at P3
    int delay2;              // cycles from the redirect to each override
    int delay3;
    int first_bypass;        // cycles from the redirect to the first and the last time F0
    int last_bypass;         // took the next entry from P1, 0 for never
  } ftq_record_t;

  typedef struct {
    bit l1i_miss;
    bit itlb_lookup_miss;
    bit itlb_miss;           // a lookup of its page missed and a walk then completed
    bit delivered;
  } fetch_record_t;

  ftq_record_t ftq_records[int];
  fetch_record_t fetch_records[int];

  // Redirects, by their cycle, whose first block P1 ended past its first line and P2 ended
  // inside it in cycle 2
  bit exit_moved[longint unsigned];

  // A P2 override of the first block must come in cycle 2 after the redirect and a P3
  // override in cycle 3. Set where the test asks for the first-block cases.
  bit check_timing = 0;
  localparam int P2_DELAY = 2;
  localparam int P3_DELAY = 3;

  function automatic void report(bit complete, int unsigned minimum);
    string names[11] = '{"backend redirect, P3", "backend redirect, P2",
                         "predecode redirect, P3", "predecode redirect, P2",
                         "L1I miss, P3", "L1I miss, P2", "ITLB miss, P3", "ITLB miss, P2",
                         "P3, squashed block fetched from P1",
                         "P2, next block fetched from P1",
                         "P2, squashed block fetched from P1"};
    longint unsigned counts[11];
    longint unsigned redirects[3];
    longint unsigned overridden[3];
    longint unsigned delays[2][8];
    string line;
    foreach (counts[i]) counts[i] = 0;
    foreach (redirects[i]) begin
      redirects[i] = 0;
      overridden[i] = 0;
    end
    foreach (delays[i, j]) delays[i][j] = 0;

    foreach (ftq_records[n]) begin
      ftq_record_t record;
      fetch_record_t fetch;
      bit p3;
      bit p2;
      record = ftq_records[n];
      fetch = fetch_records.exists(n) ? fetch_records[n] : '{0, 0, 0, 0};
      p3 = record.p3;
      p2 = record.p2;
      redirects[record.source]++;
      if (p2 || p3) overridden[record.source]++;
      if (p2) delays[0][record.delay2 > 7 ? 7 : record.delay2]++;
      if (p3) delays[1][record.delay3 > 7 ? 7 : record.delay3]++;
      if (record.source == SOURCE_BACKEND && p3) counts[0]++;
      if (record.source == SOURCE_BACKEND && p2) counts[1]++;
      if (record.source == SOURCE_PREDECODE && p3) counts[2]++;
      if (record.source == SOURCE_PREDECODE && p2) counts[3]++;
      if (fetch.l1i_miss && p3) counts[4]++;
      if (fetch.l1i_miss && p2) counts[5]++;
      if (fetch.itlb_miss && p3) counts[6]++;
      if (fetch.itlb_miss && p2) counts[7]++;
      // A block taken from P1 up to the override's cycle is the one the override squashes.
      if (p3 && record.first_bypass != 0 && record.first_bypass <= record.delay3) counts[8]++;
      if (p2 && record.last_bypass > record.delay2) counts[9]++;
      if (p2 && record.first_bypass != 0 && record.first_bypass <= record.delay2) counts[10]++;
    end

    $display("  first block after a redirect: backend %0d (overridden %0d), predecode %0d (overridden %0d), other %0d",
             redirects[SOURCE_BACKEND], overridden[SOURCE_BACKEND], redirects[SOURCE_PREDECODE],
             overridden[SOURCE_PREDECODE], redirects[SOURCE_OTHER]);
    for (int stage = 0; stage < 2; stage++) begin
      line = $sformatf("  first block overrides at P%0d (cycles after the redirect:count):", stage + 2);
      for (int i = 0; i < 8; i++)
        if (delays[stage][i] != 0) line = {line, $sformatf(" %0d:%0d", i, delays[stage][i])};
      $display("%s", line);
    end
    foreach (names[i]) begin
      $display("  first block case %-36s %0d", {names[i], ":"}, counts[i]);
      // F0 takes a P1 block in a P2 override's own cycle only where P1 still offers it then
      if (complete && i < 10 && counts[i] < minimum)
        tb_pkg::tb_error($sformatf("first block override: case '%s' seen %0d times, the test needs %0d",
                                   names[i], counts[i], minimum));
    end
  endfunction

endpackage

// FTQ side: redirects, overrides and the P1 bypass into F0.
module tb_override_ftq_tap #(
    parameter int FTQ_IDX_W = 6
) (
    input logic clk,
    input logic rst,
    input logic s_redirect_valid,
    input logic s_redirect_ready,
    input logic dl_pdr_valid,
    input logic ftq_pdr_ready,
    input logic bp_p1_valid,
    input logic ftq_alloc_ready,
    input logic [FTQ_IDX_W:0] ftq_alloc_ptr,
    input logic bp_p2_valid,
    input logic [FTQ_IDX_W:0] bp_p2_ptr,
    input logic bp_p3_valid,
    input logic [FTQ_IDX_W:0] bp_p3_ptr,
    input logic [3:0] bp_p2_offset,
    input logic ftq_f0_valid,
    input logic ic_f0_ready,
    input logic [FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [63:0] ftq_f0_start,
    input logic ftq_f0_redirect,
    input logic ftq_target_exit_valid,
    input logic [3:0] ftq_target_offset
);
  import tb_override_pkg::*;

  int number = 0;
  bit open;
  int age;
  logic [FTQ_IDX_W-1:0] first;
  ftq_record_t record;
  longint unsigned redirect_cycle;
  logic [5:0] line_offset;  // of the first block's start
  bit p1_past;  // P1's exit ends the first block past its first line

  function automatic bit past_first_line(logic [5:0] offset, logic [3:0] exit_offset);
    return int'(offset) + 2 * (int'(exit_offset) + 1) > 64;
  endfunction

  wire f0_redirect = ftq_f0_valid && ftq_f0_redirect;  // taken whatever ic_f0_ready says
  wire bypass = bp_p1_valid && ftq_alloc_ready && ftq_f0_valid && ic_f0_ready &&
      !ftq_f0_redirect && ftq_f0_ptr == ftq_alloc_ptr;
  wire [FTQ_IDX_W-1:0] next = first + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      open <= 0;
    end else begin
      // CLOSE OR FOLLOW THE OPEN RECORD
      if (open && (f0_redirect || age > 12)) begin
        ftq_records[number - 1] = record;
        open <= 0;
      end else if (open) begin
        age <= age + 1;
        // P1's exit reaches the L1I in cycle 1, or offset 15 when P1 did not write the block
        if (age == 1)
          p1_past <= past_first_line(line_offset, ftq_target_exit_valid ? ftq_target_offset : 4'd15);
        if (!record.p3 && bp_p3_valid && bp_p3_ptr[FTQ_IDX_W-1:0] == first) begin
          record.p3 = 1;
          record.delay3 = age;
          if (check_timing && age != P3_DELAY)
            tb_pkg::tb_error($sformatf("first block override: P3 override of entry %0d in cycle %0d after the redirect, expected %0d",
                                       first, age, P3_DELAY));
        end
        if (!record.p2 && bp_p2_valid && bp_p2_ptr[FTQ_IDX_W-1:0] == first) begin
          record.p2 = 1;
          record.delay2 = age;
          if (age == P2_DELAY && p1_past && !past_first_line(line_offset, bp_p2_offset))
            exit_moved[redirect_cycle] = 1;
          if (check_timing && age != P2_DELAY)
            tb_pkg::tb_error($sformatf("first block override: P2 override of entry %0d in cycle %0d after the redirect, expected %0d",
                                       first, age, P2_DELAY));
        end
        if (bypass && ftq_f0_ptr[FTQ_IDX_W-1:0] == next) begin
          if (record.first_bypass == 0) record.first_bypass = age;
          record.last_bypass = age;
        end
      end

      // OPEN A RECORD AT EACH F0 REDIRECT
      if (f0_redirect) begin
        record = '{SOURCE_OTHER, 0, 0, 0, 0, 0, 0};
        if (s_redirect_valid && s_redirect_ready) record.source = SOURCE_BACKEND;
        else if (dl_pdr_valid && ftq_pdr_ready) record.source = SOURCE_PREDECODE;
        first <= ftq_f0_ptr[FTQ_IDX_W-1:0];
        redirect_cycle <= tb_pkg::cycle;
        line_offset <= ftq_f0_start[5:0];
        p1_past <= 0;
        open <= 1;
        age <= 1;
        number <= number + 1;
      end
    end
  end

endmodule

// L1I side: whether the first block missed in the L1I or the ITLB before its packet.
module tb_override_fetch_tap #(
    parameter int FTQ_IDX_W = 6
) (
    input logic clk,
    input logic rst,
    input logic ftq_f0_valid,
    input logic [FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [63:0] ftq_f0_start,
    input logic ftq_f0_redirect,
    input logic [1:0] ic_tlb_valid,
    input logic [127:0] ic_tlb_vaddr,
    input logic [1:0] tlb_hit,
    input logic tlb_walk_done,
    input logic ic_pkt_valid,
    input logic [FTQ_IDX_W:0] ic_pkt_ptr,
    input logic ic_demand_miss
);
  import tb_override_pkg::*;

  int number = 0;
  bit open;
  logic [FTQ_IDX_W-1:0] first;
  logic [51:0] page;
  fetch_record_t record;

  wire f0_redirect = ftq_f0_valid && ftq_f0_redirect;  // taken whatever ic_f0_ready says

  always @(posedge clk) begin
    if (rst) begin
      open <= 0;
    end else begin
      if (open) begin
        if (ic_demand_miss) record.l1i_miss = 1;
        for (int i = 0; i < 2; i++)
          if (ic_tlb_valid[i] && !tlb_hit[i] && ic_tlb_vaddr[64*i+12+:52] == page)
            record.itlb_lookup_miss = 1;
        if (record.itlb_lookup_miss && tlb_walk_done) record.itlb_miss = 1;
        if (ic_pkt_valid && ic_pkt_ptr[FTQ_IDX_W-1:0] == first) record.delivered = 1;
        if (record.delivered || f0_redirect) begin
          fetch_records[number - 1] = record;
          open <= 0;
        end
      end

      if (f0_redirect) begin
        record = '{0, 0, 0, 0};
        first <= ftq_f0_ptr[FTQ_IDX_W-1:0];
        page <= ftq_f0_start[63:12];
        open <= 1;
        number <= number + 1;
      end
    end
  end

endmodule

`ifndef TB_SELFTEST
bind dmi_ftq tb_override_ftq_tap #(.FTQ_IDX_W(FTQ_IDX_W)) u_override_ftq_tap (.*);
bind dmi_icache tb_override_fetch_tap #(.FTQ_IDX_W(FTQ_IDX_W)) u_override_fetch_tap (.*);
`endif
