// Backend redirects in the cycle of an F2 demand lookup, seen from inside the miss unit.
package tb_f2_redirect_pkg;

  localparam int CASE_ONE = 0;
  localparam int CASE_TWO = 1;
  localparam int CASE_PREFETCH_HIT = 2;
  localparam int CASE_CAP_FULL = 3;
  localparam int CASE_OLDER_NEXT = 4;
  localparam int CASES = 5;

  longint unsigned counts[CASES] = '{default: 0};
  longint unsigned presented = 0;  // raised at a falling edge
  longint unsigned accepted = 0;
  longint unsigned withdrawn = 0;  // the lookup was gone by the rising edge
  longint unsigned dropped_mshrs = 0;  // MSHRs allocated by a dropped block and seen to free
  longint unsigned merges_kept = 0;  // prefetch MSHRs that kept their class after the drop

  function automatic void report(bit complete, int unsigned minimum);
    string names[CASES] = '{"one line missing", "both lines missing",
                            "a line in a prefetch MSHR", "every prefetch MSHR busy",
                            "an older one in the next cycle"};
    $display("  redirect in the cycle of an F2 demand miss: %0d presented, %0d accepted, %0d with the lookup withdrawn",
             presented, accepted, withdrawn);
    $display("  dropped block: %0d new MSHRs freed without an AR, %0d prefetch MSHRs kept their class",
             dropped_mshrs, merges_kept);
    $display("  redirect on an older instruction in the next cycle: %0d presented (%0d in an older entry), %0d accepted in that cycle",
             tb_pkg::f2_older_presented, tb_pkg::f2_older_entry, tb_pkg::f2_older_next_cycle);
    foreach (names[i]) begin
      $display("  F2 redirect case %-38s %0d", {names[i], ":"}, counts[i]);
      if (complete && counts[i] < minimum)
        tb_pkg::tb_error($sformatf("F2 redirect: case '%s' seen %0d times, the test needs %0d",
                                   names[i], counts[i], minimum));
    end
  endfunction

endpackage

module tb_f2_redirect_tap #(
    parameter int MSHR_COUNT = 16,
    parameter int IDX_W = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  lk_fire,
    input logic [           1:0] lk_need,
    input logic [MSHR_COUNT-1:0] match_lo,
    input logic [MSHR_COUNT-1:0] match_hi,
    input logic                  alloc_lo,
    input logic                  alloc_hi,
    input logic [     IDX_W-1:0] alloc_lo_idx,
    input logic [     IDX_W-1:0] alloc_hi_idx,
    input logic [MSHR_COUNT-1:0] mshr_live,
    input logic [MSHR_COUNT-1:0] mshr_prefetch,
    input logic                  m_axi_arvalid,
    input logic [           3:0] m_axi_arid
);
  import tb_pkg::*;
  import tb_f2_redirect_pkg::*;

  // The redirect's drop is registered in the cycle after it, so the new MSHRs of a dropped
  // block must be free two cycles after the redirect.
  localparam int FREE_BY = 2;

  typedef struct {
    longint unsigned cycle;
    bit held;
    bit one;
    bit two;
    bit prefetch_hit;
    bit cap_full;
    logic [MSHR_COUNT-1:0] allocated;
    logic [MSHR_COUNT-1:0] merged;
  } lookup_t;

  lookup_t pending;
  bit pending_valid;
  longint unsigned qualified_serial = 0;  // the latest redirect that met a held lookup
  longint unsigned older_counted = 0;
  logic [MSHR_COUNT-1:0] watched;
  longint unsigned watch_cycle[MSHR_COUNT];
  logic [MSHR_COUNT-1:0] class_watched;
  longint unsigned class_cycle[MSHR_COUNT];

  wire [MSHR_COUNT-1:0] prefetch_live = mshr_live & mshr_prefetch;
  wire [MSHR_COUNT-1:0] need_lo = {MSHR_COUNT{lk_need[0]}};
  wire [MSHR_COUNT-1:0] need_hi = {MSHR_COUNT{lk_need[1]}};

  // PRESENT AT THE FALLING EDGE
  always @(negedge clk) begin
    if (rst) begin
      f2_redirect_now = 0;
    end else if (f2_redirect_armed && !f2_redirect_now && lk_fire && lk_need != 2'b00) begin
      f2_redirect_now = 1;
      presented++;
    end
  end

  // LOOKUP AT THE RISING EDGE
  // Taken before the edge, with the redirect valid high, so a lookup that the redirect
  // withdraws in its own cycle shows as not held.
  always @(posedge clk) begin
    if (rst) begin
      pending_valid <= 0;
    end else if (f2_redirect_now) begin
      lookup_t lookup;
      int lines;
      lookup.cycle = cycle;
      lookup.held = lk_fire && lk_need != 2'b00;
      lookup.allocated = '0;
      if (lookup.held && alloc_lo) lookup.allocated[alloc_lo_idx] = 1'b1;
      if (lookup.held && alloc_hi) lookup.allocated[alloc_hi_idx] = 1'b1;
      lookup.merged = lookup.held ? ((need_lo & match_lo) | (need_hi & match_hi)) & prefetch_live
                                  : '0;
      lines = $countones(lookup.allocated);
      lookup.one = lines == 1 && lookup.merged == '0;
      lookup.two = lines == 2;
      lookup.prefetch_hit = lookup.merged != '0;
      lookup.cap_full = lines != 0 && prefetch_mshrs >= prefetch_cap;
      pending <= lookup;
      pending_valid <= 1;
      f2_redirect_now <= 0;
    end
  end

  // OUTCOME FROM THE NEXT FALLING EDGE ON
  always @(negedge clk) begin
    if (rst) begin
      watched = '0;
      class_watched = '0;
      pending_valid = 0;
    end else begin
      if (pending_valid && f2_redirect_accepted == pending.cycle + 1) begin
        accepted++;
        if (!pending.held) begin
          // F2's lookup must not wait on the redirect of its own cycle
          withdrawn++;
          tb_error($sformatf("F2 redirect: the demand lookup of cycle %0d was gone once the redirect's valid rose",
                             pending.cycle));
        end else begin
          qualified_serial = redirect_serial;
          if (pending.one) counts[CASE_ONE]++;
          if (pending.two) counts[CASE_TWO]++;
          if (pending.prefetch_hit) counts[CASE_PREFETCH_HIT]++;
          if (pending.cap_full) counts[CASE_CAP_FULL]++;
          for (int i = 0; i < MSHR_COUNT; i++) begin
            if (pending.allocated[i]) begin
              watched[i] = 1'b1;
              watch_cycle[i] = pending.cycle;
            end
            if (pending.merged[i]) begin
              class_watched[i] = 1'b1;
              class_cycle[i] = pending.cycle;
            end
          end
        end
      end
      pending_valid = 0;

      // an older redirect accepted in the cycle after one that met a held lookup
      if (f2_older_serial != older_counted && qualified_serial != 0
          && f2_older_serial == qualified_serial + 1) begin
        older_counted = f2_older_serial;
        counts[CASE_OLDER_NEXT]++;
      end

      // new MSHRs of the dropped block: no AR, no prefetch class, free in time
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (!watched[i]) continue;
        if (m_axi_arvalid && int'(m_axi_arid) == i)
          tb_error($sformatf("F2 redirect: MSHR %0d, allocated by the block that the redirect of cycle %0d dropped, presents an AR",
                             i, watch_cycle[i]));
        if (mshr_live[i] && mshr_prefetch[i])
          tb_error($sformatf("F2 redirect: MSHR %0d, allocated by the block that the redirect of cycle %0d dropped, joined the prefetch class",
                             i, watch_cycle[i]));
        if (!mshr_live[i]) begin
          watched[i] = 1'b0;
          dropped_mshrs++;
        end else if (cycle >= watch_cycle[i] + FREE_BY) begin
          tb_error($sformatf("F2 redirect: MSHR %0d, allocated by the block that the redirect of cycle %0d dropped, is still live in cycle %0d",
                             i, watch_cycle[i], cycle));
          watched[i] = 1'b0;
        end
      end

      // prefetch MSHRs that the dropped block merged into stay prefetches
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (!class_watched[i] || cycle < class_cycle[i] + FREE_BY) continue;
        class_watched[i] = 1'b0;
        if (mshr_live[i] && !mshr_prefetch[i])
          tb_error($sformatf("F2 redirect: prefetch MSHR %0d, which the block that the redirect of cycle %0d dropped merged into, left the prefetch class",
                             i, class_cycle[i]));
        else merges_kept++;
      end
    end
  end

endmodule

`ifndef TB_SELFTEST
bind dmi_miss tb_f2_redirect_tap #(
    .MSHR_COUNT(MSHR_COUNT),
    .IDX_W     (IDX_W)
) u_tb_f2_redirect_tap (
    .clk          (clk),
    .rst          (rst),
    .lk_fire      (lk_fire),
    .lk_need      (lk_need),
    .match_lo     (match_lo),
    .match_hi     (match_hi),
    .alloc_lo     (alloc_lo),
    .alloc_hi     (alloc_hi),
    .alloc_lo_idx (alloc_lo_idx),
    .alloc_hi_idx (alloc_hi_idx),
    .mshr_live    (mshr_live),
    .mshr_prefetch(mshr_prefetch),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arid   (m_axi_arid)
);
`endif
