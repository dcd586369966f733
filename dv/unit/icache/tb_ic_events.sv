`include "dmi_defs.vh"

module tb_ic_events;

  localparam int SET_W = `DMI_SET_W;
  localparam int WAY_W = `DMI_WAY_W;
  localparam int SETS = 1 << SET_W;
  localparam int WAYS = `DMI_WAYS;
  localparam int BOUND = 1030;  // cycles from an event to its count, from the interface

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

  // DUT
  logic fn_fencei = 1'b0;
  logic [1:0] touch_valid = '0;
  logic [SET_W-1:0] touch_set_lo = '0;
  logic [WAY_W-1:0] touch_way_lo = '0;
  logic [WAY_W-1:0] touch_way_hi = '0;
  wire [SET_W-1:0] touch_set_hi = touch_set_lo + 1'b1;
  logic fill_valid_clr = 1'b0;
  logic fill_valid_set = 1'b0;
  logic fill_prefetch = 1'b0;
  logic fill_marked = 1'b0;
  logic [SET_W-1:0] fill_set = '0;
  logic [WAY_W-1:0] fill_way = '0;
  logic lk_fire = 1'b0;
  logic [1:0] pf_req_late = '0;
  logic pf_req_valid = 1'b0;
  logic pf_req_accept = 1'b0;
  logic pf_req_done = 1'b0;
  wire ic_pf_issued;
  wire ic_pf_used;
  wire ic_pf_late;
  wire ic_pf_unused;
  wire ic_pf_done;

  dmi_ic_events #(
      .VARIANT(0)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .fn_fencei      (fn_fencei),
      .touch_valid    (touch_valid),
      .touch_set      ({touch_set_hi, touch_set_lo}),
      .touch_way      ({touch_way_hi, touch_way_lo}),
      .hit_lo         (WAYS'(1) << touch_way_lo),
      .hit_hi         (WAYS'(1) << touch_way_hi),
      .fill_valid_clr (fill_valid_clr),
      .fill_valid_set (fill_valid_set),
      .fill_prefetch  (fill_prefetch),
      .fill_marked    (fill_marked),
      .fill_set       (fill_set),
      .fill_way       (fill_way),
      .pf_set         (touch_set_lo),
      .lk_marks       (),
      .pf_marks       (),
      .lk_fire        (lk_fire),
      .lk_drop        (1'b0),
      .lk_drop_hi     (1'b0),
      .pf_req_late    (pf_req_late),
      .pf_req_valid   (pf_req_valid),
      .pf_req_accept  (pf_req_accept),
      .pf_req_done    (pf_req_done),
      .pb_first_use   (2'b00),
      .pb_unused_count(5'd0),
      .ic_pf_issued   (ic_pf_issued),
      .ic_pf_used     (ic_pf_used),
      .ic_pf_late     (ic_pf_late),
      .ic_pf_unused   (ic_pf_unused),
      .ic_pf_done     (ic_pf_done)
  );

  // REFERENCE
  // The marks and events of the prefetch note, with every write taking effect
  // at the end of its cycle.
  bit mark[SETS][WAYS];
  int marked = 0;
  longint model_used = 0;
  longint model_late = 0;
  longint model_unused = 0;
  longint seen_used = 0;
  longint seen_late = 0;
  longint seen_unused = 0;
  longint used_at[$];  // model totals by cycle, for the bound
  longint late_at[$];
  longint unused_at[$];
  int same_cycle_use_evict = 0;
  int fence_with_use = 0;
  int fence_max = 0;
  int max_waiting = 0;

  function automatic void model_cycle();
    bit used_lo;
    bit used_hi;
    int fence_count;
    used_lo = touch_valid[0] && mark[touch_set_lo][touch_way_lo];
    used_hi = touch_valid[1] && mark[touch_set_hi][touch_way_hi];
    model_used += longint'(used_lo) + longint'(used_hi);
    if (lk_fire) model_late += longint'(pf_req_late[0]) + longint'(pf_req_late[1]);
    if (fn_fencei) begin
      fence_count = marked - int'(used_lo) - int'(used_hi);
      model_unused += fence_count;
      if (fence_count > fence_max) fence_max = fence_count;
      if (used_lo || used_hi) fence_with_use++;
      foreach (mark[s, w]) mark[s][w] = 1'b0;
      marked = 0;
      return;
    end
    if (used_lo) begin
      mark[touch_set_lo][touch_way_lo] = 1'b0;
      marked--;
    end
    if (used_hi) begin
      mark[touch_set_hi][touch_way_hi] = 1'b0;
      marked--;
    end
    if (fill_valid_clr) begin
      if ((used_lo && fill_set == touch_set_lo && fill_way == touch_way_lo) ||
          (used_hi && fill_set == touch_set_hi && fill_way == touch_way_hi))
        same_cycle_use_evict++;
      if (mark[fill_set][fill_way]) begin
        model_unused++;
        mark[fill_set][fill_way] = 1'b0;
        marked--;
      end
    end
    if (fill_valid_set && fill_prefetch && !mark[fill_set][fill_way]) begin
      mark[fill_set][fill_way] = 1'b1;
      marked++;
    end
  endfunction

  // CHECKS
  // Seen totals never pass the model's, reach the totals of BOUND cycles
  // before, and the mark count matches.
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.marked_count != 11'(marked))
        fail($sformatf("marked count %0d, expected %0d", dut.marked_count, marked));
      model_cycle();
      seen_used += longint'(ic_pf_used);
      seen_late += longint'(ic_pf_late);
      seen_unused += longint'(ic_pf_unused);
      used_at.push_back(model_used);
      late_at.push_back(model_late);
      unused_at.push_back(model_unused);
      if (seen_used > model_used) fail($sformatf("PF_USED %0d events, model %0d", seen_used, model_used));
      if (seen_late > model_late) fail($sformatf("PF_LATE %0d events, model %0d", seen_late, model_late));
      if (seen_unused > model_unused)
        fail($sformatf("PF_UNUSED %0d events, model %0d", seen_unused, model_unused));
      // a pulse in this cycle is counted two cycles later
      if (used_at.size() > BOUND - 2) begin
        if (seen_used < used_at[0]) fail($sformatf("PF_USED events later than %0d cycles", BOUND));
        if (seen_late < late_at[0]) fail($sformatf("PF_LATE events later than %0d cycles", BOUND));
        if (seen_unused < unused_at[0])
          fail($sformatf("PF_UNUSED events later than %0d cycles", BOUND));
        void'(used_at.pop_front());
        void'(late_at.pop_front());
        void'(unused_at.pop_front());
      end
      if (int'(model_unused - seen_unused) > max_waiting) max_waiting = int'(model_unused - seen_unused);
      if (int'(model_used - seen_used) > max_waiting) max_waiting = int'(model_used - seen_used);
    end
  end

  // STIMULUS
  task automatic idle();
    touch_valid = '0;
    fill_valid_clr = 1'b0;
    fill_valid_set = 1'b0;
    fill_marked = 1'b0;
    fn_fencei = 1'b0;
    lk_fire = 1'b0;
    pf_req_late = '0;
  endtask

  function automatic void random_touch(input int pct);
    touch_set_lo = SET_W'($urandom);
    touch_way_lo = WAY_W'($urandom);
    touch_way_hi = WAY_W'($urandom);
    touch_valid = {$urandom_range(99) < pct, $urandom_range(99) < pct};
  endfunction

  // The miss unit's stand-in: the MSHR keeps its victim's mark from allocation and clears it on
  // every use, so at the eviction it holds the line's mark unless a use of this cycle took it.
  function automatic bit kept_mark();
    logic [SET_W-1:0] set_hi;
    bit used;
    set_hi = touch_set_lo + 1'b1;
    used = (touch_valid[0] && fill_set == touch_set_lo && fill_way == touch_way_lo) ||
        (touch_valid[1] && fill_set == set_hi && fill_way == touch_way_hi);
    return mark[fill_set][fill_way] && !used;
  endfunction

  // Mark every unmarked line, one a cycle
  task automatic mark_all();
    for (int s = 0; s < SETS; s++)
    for (int w = 0; w < WAYS; w++) begin
      if (mark[s][w]) continue;
      @(negedge clk);
      idle();
      fill_valid_set = 1'b1;
      fill_prefetch = 1'b1;
      fill_set = SET_W'(s);
      fill_way = WAY_W'(w);
    end
    @(negedge clk);
    idle();
  endtask

  // Random uses, retags, marks, late merges and fences. A retag often meets
  // a use of the same way in its cycle.
  task automatic random_phase(input int cycles, input int fence_permille);
    repeat (cycles) begin
      @(negedge clk);
      idle();
      random_touch(70);
      case ($urandom_range(2))
        0: begin
          fill_valid_clr = 1'b1;
          if ($urandom_range(1) == 0) begin
            fill_set = touch_set_lo;
            fill_way = touch_way_lo;
          end else begin
            fill_set = touch_set_hi;
            fill_way = touch_way_hi;
          end
        end
        1: begin
          // a fill that finds its way still marked would have cleared it at its first beat
          fill_valid_set = 1'b1;
          fill_set = SET_W'($urandom);
          fill_way = WAY_W'($urandom);
          fill_prefetch = $urandom_range(3) != 0 && !mark[fill_set][fill_way];
        end
        default: ;
      endcase
      fill_marked = fill_valid_clr && kept_mark();
      lk_fire = $urandom_range(3) == 0;
      pf_req_late = 2'($urandom);
      fn_fencei = $urandom_range(999) < fence_permille;
    end
    @(negedge clk);
    idle();
  endtask

  // Two uses a cycle of marked lines, then a fence.i with the rest marked
  task automatic use_burst();
    for (int s = 0; s < SETS - 1; s += 2) begin
      @(negedge clk);
      idle();
      touch_set_lo = SET_W'(s);
      touch_way_lo = WAY_W'($urandom);
      touch_way_hi = WAY_W'($urandom);
      touch_valid = 2'b11;
    end
    @(negedge clk);
    idle();
    fn_fencei = 1'b1;
    random_touch(100);
    @(negedge clk);
    idle();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (mark[s, w]) mark[s][w] = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    for (int round = 0; round < 3; round++) begin
      mark_all();
      use_burst();
      mark_all();
      @(negedge clk);
      fn_fencei = 1'b1;
      random_touch(100);
      @(negedge clk);
      idle();
      random_phase(3000, 2);
      mark_all();
      random_phase(3000, 0);
    end

    idle();
    repeat (2 * BOUND) @(negedge clk);
    $display("events model/seen: used %0d/%0d, late %0d/%0d, unused %0d/%0d", model_used, seen_used,
             model_late, seen_late, model_unused, seen_unused);
    $display("largest fence.i %0d lines, %0d fences with a use, %0d retags with a use, most waiting %0d",
             fence_max, fence_with_use, same_cycle_use_evict, max_waiting);
    if (seen_used != model_used || seen_late != model_late || seen_unused != model_unused)
      fail("event totals differ after the quiet cycles");
    if (fence_max < 1000) fail("no fence.i found nearly every line marked");
    if (fence_with_use == 0 || same_cycle_use_evict == 0) fail("a same-cycle case was not reached");
    if (errors == 0) $display("PASS icache_events seed %0d", seed);
    else $display("FAIL icache_events: %0d errors", errors);
    $finish;
  end

endmodule
