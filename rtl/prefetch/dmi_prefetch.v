// Fetch-directed prefetch engine that walks the FTQ ahead of fetch.
`include "dmi_defs.vh"

module dmi_prefetch #(
    parameter VARIANT = 0,
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter FILTER_ENTRIES = 8,
    parameter FILTER_IDX_W = 3,
    parameter PMP_ENTRIES = `DMI_PMP_ENTRIES,
    parameter PMA_REGIONS = `DMI_PMA_REGIONS
) (
    input wire clk,
    input wire rst,

    // CONTROL
    input  wire                   ctrl_pf_enable,
    input  wire                   ctrl_hint_enable,
    input  wire [`DMI_LEAD_W-1:0] ctrl_lead_init,
    input  wire [`DMI_LEAD_W-1:0] ctrl_lead_min,
    input  wire [`DMI_LEAD_W-1:0] ctrl_lead_max,
    output wire [`DMI_LEAD_W-1:0] pf_lead,

    // FTQ
    input  wire [      FTQ_IDX_W:0] ftq_pf_ptr,
    input  wire [      FTQ_IDX_W:0] ftq_fetch_ptr,
    input  wire [      FTQ_IDX_W:0] ftq_predict_ptr,
    input  wire                     ftq_pf_flush,
    output wire [      FTQ_IDX_W:0] pf_rd_ptr,
    input  wire [    `DMI_VA_W-1:0] ftq_pf_start,
    input  wire                     ftq_pf_taken,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_pf_offset,
    output wire                     pf_advance,
    output wire                     pf_stop_valid,
    output wire [      FTQ_IDX_W:0] pf_stop_ptr,

    // FENCES AND TRANSLATION CONTEXT
    input wire                   fn_fencei,
    input wire                   fn_sfence_valid,
    input wire                   fn_satp_change,
    input wire [`DMI_PRIV_W-1:0] csr_priv,

    // ITLB PREFETCH PORT
    output wire                    pf_tlb_valid,
    output wire [   `DMI_VA_W-1:0] pf_tlb_vaddr,
    input  wire                    pf_tlb_hit,
    input  wire [  `DMI_PPN_W-1:0] pf_tlb_ppn,
    input  wire [`DMI_FAULT_W-1:0] pf_tlb_fault,

    // PROTECTION CONFIGURATION
    input wire [ PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input wire [PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input wire [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input wire [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input wire [PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,

    // TAG COPY PROBE
    output wire                            pf_probe_en,
    output wire [          `DMI_SET_W-1:0] pf_probe_set,
    input  wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags,
    input  wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags,
    input  wire [           `DMI_WAYS-1:0] ic_probe_valid,
    input  wire                            ic_probe_done,

    // PREFETCH BUFFER
    output wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_buffer_line,
    input  wire                                 pf_buffer_hit,

    // MISS UNIT REQUEST
    output wire                                 pf_valid,
    output wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    output wire [               `DMI_SET_W-1:0] pf_set,
    output wire                                 pf_crit,
    input  wire                                 pf_accept,
    input  wire                                 pf_match,

    // LEAD EVENTS
    input wire ic_pf_done,
    input wire ic_pf_late,
    input wire ic_pf_unused,

    // L2 HINT PORT
    output wire                       m_hint_valid,
    input  wire                       m_hint_ready,
    output wire [`DMI_AXI_ADDR_W-1:0] m_hint_addr
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam VA_W = `DMI_VA_W;
  localparam VLINE_W = VA_W - `DMI_LINE_OFF_W;
  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam PPN_W = `DMI_PPN_W;
  localparam SET_W = `DMI_SET_W;
  localparam TAG_W = `DMI_TAG_W;
  localparam WAYS = `DMI_WAYS;
  localparam LEAD_W = `DMI_LEAD_W;
  localparam HW_W = `DMI_HW_IDX_W;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [HW_W-1:0] LAST_HW = {HW_W{1'b1}};
  localparam CMP_W = PTR_W + LEAD_W;
  localparam LINE_HW_W = 5;  // halfword offset in a line
  localparam INDEX_W = 8;  // VA bits 13:6 that Q0 still needs
  localparam PMP_CFG_W = PMP_ENTRIES * `DMI_PMP_CFG_W;
  localparam PMP_ADDR_W = PMP_ENTRIES * `DMI_PMP_ADDR_W;
  localparam PMA_PAGES_W = PMA_REGIONS * `DMI_PMA_PAGE_W;
  localparam PMA_ATTR_W = PMA_REGIONS * `DMI_PMA_ATTR_W;
  localparam PROT_W = PMP_CFG_W + PMP_ADDR_W + 2 * PMA_PAGES_W + PMA_ATTR_W;

  // a is younger than b
  function automatic is_younger;
    input [PTR_W-1:0] a;
    input [PTR_W-1:0] b;
    reg [PTR_W-1:0] distance;
    begin
      distance   = a - b;
      is_younger = (distance != {PTR_W{1'b0}}) && ({1'b0, distance} <= FTQ_ENTRIES);
    end
  endfunction

  // PROTECTION CONFIGURATION
  // Q0 checks against a copy of the configuration taken one cycle earlier, so
  // the CSR inputs stay off the check. A change is seen one cycle late, and in
  // that cycle no request or hint leaves before the flush.
  wire [PROT_W-1:0] prot = {csr_pmpcfg, csr_pmpaddr, csr_pma_base, csr_pma_limit, csr_pma_attr};
  reg [PROT_W-1:0] prot_reg;
  reg prot_change_reg;

  always @(posedge clk) begin
    prot_reg <= prot;
  end

  always @(posedge clk) begin
    if (rst) begin
      prot_change_reg <= 1'b0;
    end else begin
      prot_change_reg <= prot != prot_reg;
    end
  end

  wire [PMP_CFG_W-1:0] pmpcfg_reg = prot_reg[PROT_W-1-:PMP_CFG_W];
  wire [PMP_ADDR_W-1:0] pmpaddr_reg = prot_reg[PROT_W-PMP_CFG_W-1-:PMP_ADDR_W];
  wire [PMA_PAGES_W-1:0] pma_base_reg = prot_reg[PMA_ATTR_W+PMA_PAGES_W+:PMA_PAGES_W];
  wire [PMA_PAGES_W-1:0] pma_limit_reg = prot_reg[PMA_ATTR_W+:PMA_PAGES_W];
  wire [PMA_ATTR_W-1:0] pma_attr_reg = prot_reg[PMA_ATTR_W-1:0];

  // ENABLES AND FLUSHES
  reg [`DMI_PRIV_W-1:0] priv_reg;
  wire priv_change = csr_priv != priv_reg;
  wire enable = ctrl_pf_enable;
  wire hint_enable = (VARIANT == 1) && ctrl_pf_enable && ctrl_hint_enable;
  wire context_flush = fn_sfence_valid || fn_satp_change || priv_change;
  wire hint_clear = fn_fencei || context_flush || prot_change_reg;
  wire flush = !enable || ftq_pf_flush || hint_clear;
  wire [LEAD_W-1:0] lead;

  always @(posedge clk) begin
    priv_reg <= csr_priv;
  end

  // STAGE REGISTERS
  reg stop_reg;
  reg [PTR_W-1:0] stop_ptr_reg;
  reg stop_valid_reg;  // stop on its way to the FTQ
  reg advance_reg;  // advance on its way to the FTQ
  reg [PTR_W-1:0] advance_ptr_reg;
  reg second_reg;  // the block's second line is next
  reg [PTR_W-1:0] second_ptr_reg;
  reg second_hint_reg;
  reg prev_valid_reg;
  reg [VLINE_W-1:0] prev_line_reg;
  reg prev_hint_valid_reg;
  reg [VLINE_W-1:0] prev_hint_line_reg;
  reg hint_ptr_valid_reg;
  reg [PTR_W-1:0] hint_ptr_reg;

  reg t_valid_reg;
  reg t_hint_reg;
  reg [PTR_W-1:0] t_ptr_reg;
  reg [VLINE_W-1:0] t_line_reg;
  reg t_crit_reg;

  reg q0_valid_reg;
  reg q0_hint_reg;
  reg [PTR_W-1:0] q0_ptr_reg;
  reg [INDEX_W-1:0] q0_index_reg;
  reg q0_crit_reg;
  reg q0_tlb_ok_reg;
  reg [PPN_W-1:0] q0_ppn_reg;

  reg q1_valid_reg;
  reg q1_hint_reg;
  reg q1_reread_reg;  // Q1 repeats its own tag read this cycle
  reg [PTR_W-1:0] q1_ptr_reg;
  reg [LINE_W-1:0] q1_line_reg;
  reg [SET_W-1:0] q1_set_reg;
  reg q1_crit_reg;
  reg q1_prot_ok_reg;
  reg [WAYS-1:0] q1_way_valid_reg;

  // W: BLOCK SELECT
  // The FTQ moves its pointer one cycle after the advance, so the walk runs
  // on from the pointer the advance names until then.
  wire [PTR_W-1:0] walk_ptr = advance_reg ? advance_ptr_reg : ftq_pf_ptr;

  // The lead is compared at a width that holds both it and a pointer
  // distance, and a lead past the queue size is cut to the queue size.
  wire [CMP_W-1:0] lead_wide = {{PTR_W{1'b0}}, lead};
  wire [CMP_W-1:0] lead_cut = (lead_wide > FTQ_ENTRIES) ? FTQ_ENTRIES : lead_wide;
  wire [PTR_W-1:0] pf_ahead = walk_ptr - ftq_fetch_ptr;
  wire pf_walk = enable && !stop_reg && is_younger(
      ftq_predict_ptr, walk_ptr
  ) && ({{LEAD_W{1'b0}}, pf_ahead} < lead_wide);

  wire [PTR_W-1:0] hint_floor = ftq_fetch_ptr + lead_cut[PTR_W-1:0];
  wire [PTR_W-1:0] hint_ahead = hint_ptr_reg - ftq_fetch_ptr;
  wire [CMP_W-1:0] hint_ahead_wide = {{LEAD_W{1'b0}}, hint_ahead};
  wire hint_behind = !hint_ptr_valid_reg || (hint_ahead_wide < lead_cut) ||
      (hint_ahead_wide > FTQ_ENTRIES);
  wire [PTR_W-1:0] hint_ptr = hint_behind ? hint_floor : hint_ptr_reg;
  wire hint_walk = hint_enable && is_younger(ftq_predict_ptr, hint_ptr);

  wire w_hint = second_reg ? second_hint_reg : !pf_walk;
  wire w_active = !flush && (second_reg || pf_walk || hint_walk);

  assign pf_rd_ptr = w_hint ? hint_ptr : walk_ptr;

  // W: LINES OF THE BLOCK
  wire [HW_W-1:0] exit_last = (ftq_pf_offset == LAST_HW) ? LAST_HW : ftq_pf_offset + 1'b1;
  wire [HW_W-1:0] last_hw = ftq_pf_taken ? exit_last : LAST_HW;
  wire [LINE_HW_W:0] end_hw = {1'b0, ftq_pf_start[LINE_HW_W:1]} + {2'b00, last_hw};
  wire cross_line = end_hw[LINE_HW_W];
  wire [VLINE_W-1:0] first_line = ftq_pf_start[VA_W-1:`DMI_LINE_OFF_W];
  // The second line is formed from the first line's register, because fetch
  // can push the prefetch pointer past the block between the two cycles.
  wire [VLINE_W-1:0] prev_block_line = second_hint_reg ? prev_hint_line_reg : prev_line_reg;
  wire [VLINE_W-1:0] w_line = second_reg ? prev_block_line + 1'b1 : first_line;
  wire w_crit = !second_reg && ftq_pf_start[5];
  wire w_merge = w_hint ? (prev_hint_valid_reg && (prev_hint_line_reg == w_line)) :
      (prev_valid_reg && (prev_line_reg == w_line));
  wire w_last = second_reg || !cross_line;

  // PIPELINE MOVES
  wire t_load;
  wire w_step = w_active && (t_load || w_merge);
  wire w_emit = w_step && !w_merge;

  // T: ITLB PREFETCH PORT
  assign pf_tlb_valid = t_valid_reg && enable;
  assign pf_tlb_vaddr = {t_line_reg, {`DMI_LINE_OFF_W{1'b0}}};
  wire t_tlb_ok = pf_tlb_hit && (pf_tlb_fault == `DMI_FAULT_NONE);

  // Q0: PAGE RULES, TAG READ AND PROTECTION
  wire [LINE_W-1:0] q0_phys = {q0_ppn_reg, q0_index_reg[5:0]};
  wire [SET_W-1:0] q0_set = q0_index_reg[SET_W-1:0];
  wire q0_stop = q0_valid_reg && !q0_hint_reg && !q0_tlb_ok_reg;
  wire q0_wants_read = q0_valid_reg && !q0_hint_reg && q0_tlb_ok_reg;
  wire q0_read = q0_wants_read && !q1_reread_reg;
  wire q0_read_done = q0_read && ic_probe_done;
  wire pmp_allow;
  wire pma_exec;
  wire pma_cache;

  dmi_pmp_check #(
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_pmp (
      .paddr      ({q0_phys, {`DMI_LINE_OFF_W{1'b0}}}),
      .priv       (priv_reg),
      .csr_pmpcfg (pmpcfg_reg),
      .csr_pmpaddr(pmpaddr_reg),
      .allow      (pmp_allow)
  );

  dmi_pma_check #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr        ({q0_phys, {`DMI_LINE_OFF_W{1'b0}}}),
      .csr_pma_base (pma_base_reg),
      .csr_pma_limit(pma_limit_reg),
      .csr_pma_attr (pma_attr_reg),
      .executable   (pma_exec),
      .cacheable    (pma_cache)
  );

  wire q0_prot_ok = pmp_allow && pma_exec && pma_cache;

  assign pf_probe_en  = enable && (q1_reread_reg || q0_read);
  assign pf_probe_set = q1_reread_reg ? q1_set_reg : q0_set;

  // Q1: TAG COMPARE
  wire [WAYS*TAG_W-1:0] q1_tags = q1_set_reg[0] ? ic_probe_odd_tags : ic_probe_even_tags;
  reg [WAYS-1:0] q1_way_hit;
  integer w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      q1_way_hit[w] = q1_way_valid_reg[w] &&
          (q1_tags[w*TAG_W+:TAG_W] == q1_line_reg[LINE_W-1-:TAG_W]);
    end
  end

  // Q1: FILTER OF RECENT PREFETCH LINES
  reg [FILTER_ENTRIES-1:0] filter_valid_reg;
  reg [LINE_W-1:0] filter_line_reg[0:FILTER_ENTRIES-1];
  reg [FILTER_IDX_W-1:0] filter_slot_reg;
  reg [FILTER_ENTRIES-1:0] filter_hit_way;
  integer f;

  always @(*) begin
    for (f = 0; f < FILTER_ENTRIES; f = f + 1) begin
      filter_hit_way[f] = filter_valid_reg[f] && (filter_line_reg[f] == q1_line_reg);
    end
  end

  // Q1: DECISION
  wire q1_compare = q1_valid_reg && !q1_reread_reg;
  wire q1_pf = q1_compare && !q1_hint_reg;
  wire q1_stop = q1_pf && !q1_prot_ok_reg;
  wire q1_skip = (|q1_way_hit) || (|filter_hit_way) || pf_buffer_hit;
  wire q1_request = q1_pf && q1_prot_ok_reg && !q1_skip;
  wire q1_retry = q1_request && !pf_accept && !pf_match;
  wire q1_hint_push = q1_compare && q1_hint_reg && q1_prot_ok_reg && !hint_clear;
  wire q1_reread_done = q1_reread_reg && ic_probe_done;
  wire q1_free = !q1_valid_reg || (q1_compare && !q1_retry);

  // A request in the cycle of sfence.vma or a satp or privilege change is
  // ordered before it, which keeps the fence and CSR ports off this path.
  // The FTQ's flush comes one cycle after the redirect or override, so Q1
  // then holds a block of the old path and its request is held back.
  assign pf_valid = q1_request && enable && !prot_change_reg && !ftq_pf_flush;
  assign pf_line = q1_line_reg;
  assign pf_set = q1_set_reg;
  assign pf_crit = q1_crit_reg;
  assign pf_buffer_line = q1_line_reg;

  // STOPS
  // A stop at Q1 is older than one at Q0 and takes its place.
  wire stop_now = q1_stop || q0_stop;
  wire [PTR_W-1:0] stop_ptr = q1_stop ? q1_ptr_reg : q0_ptr_reg;
  assign pf_stop_valid = stop_valid_reg;
  assign pf_stop_ptr   = stop_ptr_reg;

  // STAGE MOVES
  wire q0_hint_move = q0_valid_reg && q0_hint_reg && q0_tlb_ok_reg && q1_free;
  wire q0_to_q1 = (q0_read_done && q1_free) || q0_hint_move;
  wire q0_leaves = q0_to_q1 || q0_stop || (q0_valid_reg && q0_hint_reg && !q0_tlb_ok_reg);
  wire q0_free = !q0_valid_reg || q0_leaves;
  wire t_leaves = t_valid_reg && q0_free && !stop_now;
  wire t_free = !t_valid_reg || t_leaves;
  assign t_load = t_free && !stop_now;

  // Fetch may push the pointer past a block while W waits for its second
  // line, and the FTQ must then not count the block again.
  wire second_passed = second_reg && (walk_ptr != second_ptr_reg);
  wire advance_now = w_step && w_last && !w_hint && !flush && !stop_now && !second_passed;
  assign pf_advance = advance_reg;
  wire hint_advance = w_step && w_last && w_hint && !flush;

  // W STATE
  always @(posedge clk) begin
    if (rst || flush) begin
      stop_reg <= 1'b0;
      stop_valid_reg <= 1'b0;
      advance_reg <= 1'b0;
      second_reg <= 1'b0;
      second_hint_reg <= 1'b0;
      prev_valid_reg <= 1'b0;
      prev_hint_valid_reg <= 1'b0;
      hint_ptr_valid_reg <= 1'b0;
    end else begin
      stop_valid_reg <= stop_now;
      advance_reg <= advance_now;

      if (stop_now) begin
        stop_reg <= 1'b1;
      end else if (stop_reg && !stop_valid_reg && (walk_ptr != stop_ptr_reg)) begin
        stop_reg <= 1'b0;
      end

      if (stop_now && !w_hint) begin
        second_reg <= 1'b0;
        prev_valid_reg <= 1'b0;
      end else if (w_step) begin
        second_reg <= !w_last;
        second_hint_reg <= w_hint;
        if (w_hint) begin
          prev_hint_valid_reg <= 1'b1;
        end else begin
          prev_valid_reg <= 1'b1;
        end
      end

      if (hint_advance) begin
        hint_ptr_valid_reg <= 1'b1;
      end else if (hint_behind) begin
        hint_ptr_valid_reg <= 1'b0;
      end
    end
  end

  // The pointers and lines are compared and selected under their valid bits,
  // and are reset as well so that no unknown value reaches the walk's
  // decisions in a netlist that shares the compare with the load enable.
  always @(posedge clk) begin
    if (rst) begin
      stop_ptr_reg <= {PTR_W{1'b0}};
      advance_ptr_reg <= {PTR_W{1'b0}};
      second_ptr_reg <= {PTR_W{1'b0}};
      prev_hint_line_reg <= {VLINE_W{1'b0}};
      prev_line_reg <= {VLINE_W{1'b0}};
      hint_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (stop_now) begin
        stop_ptr_reg <= stop_ptr;
      end
      if (advance_now) begin
        advance_ptr_reg <= walk_ptr + PTR_ONE;
      end
      if (w_step && !second_reg) begin
        second_ptr_reg <= pf_rd_ptr;
      end
      if (w_step && w_hint) begin
        prev_hint_line_reg <= w_line;
      end
      if (w_step && !w_hint) begin
        prev_line_reg <= w_line;
      end
      if (hint_advance) begin
        hint_ptr_reg <= hint_ptr + PTR_ONE;
      end
    end
  end

  // T, Q0 AND Q1 VALID BITS
  // A stop empties the stages younger than the stopping candidate. Hint
  // candidates in them are lost too, which only costs hints.
  always @(posedge clk) begin
    if (rst || flush) begin
      t_valid_reg   <= 1'b0;
      q0_valid_reg  <= 1'b0;
      q1_valid_reg  <= 1'b0;
      q1_reread_reg <= 1'b0;
    end else begin
      if (t_load) begin
        t_valid_reg <= w_emit;
      end else if (stop_now) begin
        t_valid_reg <= 1'b0;
      end

      if (stop_now) begin
        q0_valid_reg <= 1'b0;
      end else if (q0_free) begin
        q0_valid_reg <= t_leaves;
      end

      if (q1_stop) begin
        q1_valid_reg  <= 1'b0;
        q1_reread_reg <= 1'b0;
      end else if (q1_retry) begin
        q1_reread_reg <= 1'b1;
      end else if (q1_reread_reg) begin
        q1_reread_reg <= !q1_reread_done;
      end else if (q1_free) begin
        q1_valid_reg <= q0_to_q1;
      end
    end
  end

  // STAGE PAYLOADS
  // Q1's line is compared by the miss unit and the filter in every cycle, so
  // the payloads leave reset known.
  always @(posedge clk) begin
    if (rst) begin
      t_hint_reg <= 1'b0;
      t_ptr_reg <= {PTR_W{1'b0}};
      t_line_reg <= {VLINE_W{1'b0}};
      t_crit_reg <= 1'b0;
      q0_hint_reg <= 1'b0;
      q0_ptr_reg <= {PTR_W{1'b0}};
      q0_index_reg <= {INDEX_W{1'b0}};
      q0_crit_reg <= 1'b0;
      q0_tlb_ok_reg <= 1'b0;
      q0_ppn_reg <= {PPN_W{1'b0}};
      q1_hint_reg <= 1'b0;
      q1_ptr_reg <= {PTR_W{1'b0}};
      q1_line_reg <= {LINE_W{1'b0}};
      q1_set_reg <= {SET_W{1'b0}};
      q1_crit_reg <= 1'b0;
      q1_prot_ok_reg <= 1'b0;
      q1_way_valid_reg <= {WAYS{1'b0}};
    end else begin
      if (t_load && w_emit) begin
        t_hint_reg <= w_hint;
        t_ptr_reg  <= second_reg ? second_ptr_reg : pf_rd_ptr;
        t_line_reg <= w_line;
        t_crit_reg <= w_crit;
      end

      if (q0_free && t_leaves) begin
        q0_hint_reg   <= t_hint_reg;
        q0_ptr_reg    <= t_ptr_reg;
        q0_index_reg  <= t_line_reg[INDEX_W-1:0];
        q0_crit_reg   <= t_crit_reg;
        q0_tlb_ok_reg <= t_tlb_ok;
        q0_ppn_reg    <= pf_tlb_ppn;
      end

      if (q1_free && q0_to_q1) begin
        q1_hint_reg    <= q0_hint_reg;
        q1_ptr_reg     <= q0_ptr_reg;
        q1_line_reg    <= q0_phys;
        q1_set_reg     <= q0_set;
        q1_crit_reg    <= q0_crit_reg;
        q1_prot_ok_reg <= q0_prot_ok;
      end

      // valid bits sampled with every completed tag read
      if (q1_reread_done) begin
        q1_way_valid_reg <= ic_probe_valid;
      end else if (q0_read_done && q1_free) begin
        q1_way_valid_reg <= ic_probe_valid;
      end
    end
  end

  // FILTER UPDATE
  always @(posedge clk) begin
    if (rst || !enable || fn_fencei) begin
      filter_valid_reg <= {FILTER_ENTRIES{1'b0}};
      filter_slot_reg  <= {FILTER_IDX_W{1'b0}};
    end else if (pf_valid && pf_accept) begin
      filter_valid_reg[filter_slot_reg] <= 1'b1;
      filter_slot_reg <= filter_slot_reg + 1'b1;
    end
  end

  integer r;

  always @(posedge clk) begin
    if (rst) begin
      for (r = 0; r < FILTER_ENTRIES; r = r + 1) begin
        filter_line_reg[r] <= {LINE_W{1'b0}};
      end
    end else if (pf_valid && pf_accept) begin
      filter_line_reg[filter_slot_reg] <= q1_line_reg;
    end
  end

  // LEAD
  dmi_pf_lead u_lead (
      .clk      (clk),
      .rst      (rst),
      .enable   (enable),
      .lead_init(ctrl_lead_init),
      .lead_min (ctrl_lead_min),
      .lead_max (ctrl_lead_max),
      .done     (ic_pf_done),
      .late     (ic_pf_late),
      .unused   (ic_pf_unused),
      .lead     (lead)
  );

  assign pf_lead = lead;

  // HINT QUEUE
  wire [LINE_W-1:0] hint_line;

  // Fetch blocks start on halfwords
  wire unused_start_bit = ftq_pf_start[0];
  wire unused_hint_dropped;
  wire hint_valid;

  generate
    if (VARIANT == 1) begin : g_hint
      dmi_pf_hint #(
          .LINE_W(LINE_W)
      ) u_hint (
          .clk         (clk),
          .rst         (rst),
          .clear       (hint_clear),
          .enable      (hint_enable),
          .push        (q1_hint_push),
          .push_line   (q1_line_reg),
          .dropped     (unused_hint_dropped),
          .m_hint_valid(hint_valid),
          .m_hint_ready(m_hint_ready),
          .m_hint_line (hint_line)
      );
    end else begin : g_no_hint
      assign hint_valid = 1'b0;
      assign hint_line = {LINE_W{1'b0}};
      assign unused_hint_dropped = 1'b0;
      wire unused_hint_ready = |{m_hint_ready, q1_hint_push};
    end
  endgenerate

  assign m_hint_valid = hint_valid && !prot_change_reg;
  assign m_hint_addr  = {hint_line, {`DMI_LINE_OFF_W{1'b0}}};

endmodule
