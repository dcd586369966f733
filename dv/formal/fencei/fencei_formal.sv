// Proof harness for no stale line delivered after fence.i, on the whole L1I.
`include "dmi_defs.vh"

module fencei_formal #(
    parameter VARIANT = 0
) (
    input logic clk,
    input logic rst,

    // FREE INPUTS
    input logic                                        ftq_f0_valid,
    input logic [                                 3:0] ftq_f0_ptr,
    input logic [                       `DMI_VA_W-1:0] ftq_f0_start,
    input logic                                        ftq_f0_redirect,
    input logic [                   `DMI_HW_IDX_W-1:0] ftq_f0_offset,
    input logic                                        ftq_target_exit_valid,
    input logic [                   `DMI_HW_IDX_W-1:0] ftq_target_offset,
    input logic                                        ftq_flush_all,
    input logic                                        ftq_partial_flush,
    input logic [                                 3:0] ftq_partial_flush_ptr,
    input logic [                                 1:0] tlb_hit,
    input logic [                    2*`DMI_PPN_W-1:0] tlb_ppn,
    input logic [                  2*`DMI_FAULT_W-1:0] tlb_fault,
    input logic                                        tlb_walk_done,
    input logic [                     `DMI_PRIV_W-1:0] csr_priv,
    input logic [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    input logic                                        dl_pkt_ready,
    input logic                                        fn_fencei,
    input logic                                        m_axi_arready,
    input logic                                        m_axi_rvalid,
    input logic [                   `DMI_AXI_ID_W-1:0] m_axi_rid,
    input logic [                                 1:0] m_axi_rresp,
    input logic                                        m_axi_rlast,
    input logic                                        pf_probe_en,
    input logic [                      `DMI_SET_W-1:0] pf_probe_set,
    input logic                                        pf_valid,
    input logic [       `DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input logic [                      `DMI_SET_W-1:0] pf_set,
    input logic                                        pf_crit,
    input logic                                        other_bit,        // data of any other line
    input logic                                        track_pick,       // this fence.i is tracked
    input logic [       `DMI_PA_W-`DMI_LINE_OFF_W-1:0] track_seed
);

  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam HW = `DMI_BLOCK_HW;

  // OUTPUTS
  logic                            ic_f0_ready;
  logic [                     1:0] ic_tlb_valid;
  logic [         2*`DMI_VA_W-1:0] ic_tlb_vaddr;
  logic                            ic_tlb_cancel;
  logic                            ic_pkt_valid;
  logic [                     3:0] ic_pkt_ptr;
  logic [           `DMI_VA_W-1:0] ic_pkt_start;
  logic [   `DMI_BLOCK_DATA_W-1:0] ic_pkt_data;
  logic [        `DMI_FAULT_W-1:0] ic_pkt_fault_lo;
  logic [        `DMI_FAULT_W-1:0] ic_pkt_fault_hi;
  logic                            ic_pkt_whole;
  logic                            m_axi_arvalid;
  logic [       `DMI_AXI_ID_W-1:0] m_axi_arid;
  logic [     `DMI_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [                     7:0] m_axi_arlen;
  logic [                     2:0] m_axi_arsize;
  logic [                     1:0] m_axi_arburst;
  logic [                     3:0] m_axi_arcache;
  logic [                     2:0] m_axi_arprot;
  logic                            m_axi_rready;
  logic [     `DMI_AXI_DATA_W-1:0] m_axi_rdata;
  logic [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags;
  logic [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags;
  logic [           `DMI_WAYS-1:0] ic_probe_valid;
  logic                            ic_probe_done;
  logic                            pf_accept;
  logic                            pf_match;
  logic                            ic_demand_miss;
  logic                            ic_miss_parked;
  logic                            ic_pf_issued;
  logic                            ic_pf_used;
  logic                            ic_pf_late;
  logic                            ic_pf_unused;
  logic                            ic_pf_done;

  // BACKEND PORT
  // A redirect with ftq_flush_all is the backend's, and its target is the F0 start. The L1I
  // sees the port's valid only for a redirect that transfers.
  wire                  backend_redirect = ftq_f0_valid && ftq_f0_redirect && ftq_flush_all;
  wire                  s_redirect_valid = backend_redirect;
  wire [`DMI_VA_W-1:0]  s_redirect_target = ftq_f0_start;
  wire                  ftq_redirect_ready = 1'b1;
  wire                  ftq_f0_pdr = ftq_f0_valid && ftq_f0_redirect && !ftq_flush_all;
  wire [`DMI_VA_W-1:0]  ftq_f0_read_start = ftq_f0_start;
  logic                     ic_whole_valid;
  logic [              3:0] ic_whole_ptr;

  // The harness drives no override, so no block takes a later exit
  wire                  ftq_ovr_valid = 1'b0;
  wire [           3:0] ftq_ovr_ptr = 4'd0;
  wire [           3:0] ftq_ovr_offset = 4'd0;

  dmi_icache #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(8),
      .FTQ_IDX_W  (3),
      .MSHR_COUNT (2),
      .PF_MSHR_CAP(1)
  ) u_icache (
      .*
  );

  // START IN RESET
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

  // TRACKED LINE
  // Taken from a free input in the first cycle and held, so it is any line.
  logic [LINE_W-1:0] track_line;
  always_ff @(posedge clk) if (init_reg) track_line <= track_seed;

  // ADDRESS SPACE
  // Four pages map one to one onto physical pages, and every fetch, fill and
  // probe stays in sets 0 and 1, which the reduced arrays hold.
  always_comb begin
    assume (ftq_f0_start[`DMI_VA_W-1:16] == '0 && ftq_f0_start[13:7] == '0 && !ftq_f0_start[0]);
    assume (!ftq_f0_start[6] || !ftq_f0_start[5] || ftq_f0_start[4:1] == 4'd0);
    assume (pf_probe_set[`DMI_SET_W-1:1] == '0);
    assume (pf_line[LINE_W-1:10] == '0 && pf_line[7:1] == '0 && pf_set == {7'd0, pf_line[0]});
    assume (!tlb_hit[0] || tlb_ppn[0+:`DMI_PPN_W] == ic_tlb_vaddr[12+:`DMI_PPN_W]);
    assume (!tlb_hit[1] || tlb_ppn[`DMI_PPN_W+:`DMI_PPN_W] == ic_tlb_vaddr[`DMI_VA_W+12+:`DMI_PPN_W]);
  end

  // FENCE FLUSH
  // The FTQ flushes everything for every fence, which drops F2's lookup of the
  // fence's cycle one cycle later.
  always_comb if (!rst) assume (!fn_fencei || ftq_flush_all);

  // TRACKED FENCE
  // One fence.i, picked by a free input, is tracked. Every AR accepted after
  // its cycle reads the line's new content.
  wire  fence_now = fn_fencei && track_pick && !rst;
  logic fence_seen_reg;

  always_ff @(posedge clk) begin
    if (rst) fence_seen_reg <= 1'b0;
    else if (fence_now) fence_seen_reg <= 1'b1;
  end

  wire  fenced = fence_seen_reg || fence_now;
  logic fence_prev_reg;

  always_ff @(posedge clk) begin
    if (rst) fence_prev_reg <= 1'b0;
    else fence_prev_reg <= fn_fencei;
  end

  // L2 MODEL
  // Each ID keeps its bursts in AR order, as AXI4 requires, so a burst on a reused ID (after a
  // reclaim or re-arm) is answered only after the drained burst ahead of it. Beats come only for
  // an outstanding AR, RLAST on the second. A burst of the tracked line returns all ones when its
  // AR came after the tracked fence and all zeros before it.
  localparam QUEUE = 4;

  logic [1:0][QUEUE-1:0] watch_reg;
  logic [1:0][QUEUE-1:0] new_reg;
  logic [1:0][QUEUE-1:0] behind_reg;  // AR accepted while another burst of the ID was owed
  logic [1:0][      2:0] count_reg;
  logic [1:0]            first_seen_reg;
  wire                   ar_fire = m_axi_arvalid && m_axi_arready;
  wire                   r_fire = m_axi_rvalid && m_axi_rready;
  wire                   rid = m_axi_rid[0];
  wire                   arid = m_axi_arid[0];
  wire                   ar_watch = (m_axi_araddr[`DMI_AXI_ADDR_W-1:6] == track_line);

  always_ff @(posedge clk) begin
    if (rst) begin
      count_reg      <= '0;
      first_seen_reg <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        logic [QUEUE-1:0] watch_next;
        logic [QUEUE-1:0] new_next;
        logic [QUEUE-1:0] behind_next;
        logic [2:0] count_next;
        watch_next  = watch_reg[id];
        new_next    = new_reg[id];
        behind_next = behind_reg[id];
        count_next  = count_reg[id];

        // last beat retires the oldest burst
        if (r_fire && rid == id[0]) begin
          first_seen_reg[id] <= !first_seen_reg[id];
          if (first_seen_reg[id]) begin
            watch_next  = watch_next >> 1;
            new_next    = new_next >> 1;
            behind_next = behind_next >> 1;
            count_next  = count_next - 1'b1;
          end
        end

        // AR joins the back of its ID's queue
        if (ar_fire && arid == id[0]) begin
          watch_next[count_next[1:0]]  = ar_watch;
          new_next[count_next[1:0]]    = fence_seen_reg;
          behind_next[count_next[1:0]] = (count_next != 3'd0);
          count_next                   = count_next + 1'b1;
        end

        watch_reg[id]  <= watch_next;
        new_reg[id]    <= new_next;
        behind_reg[id] <= behind_next;
        count_reg[id]  <= count_next;
      end
    end
  end

  wire beat_bit = watch_reg[rid][0] ? new_reg[rid][0] : other_bit;
  assign m_axi_rdata = {`DMI_AXI_DATA_W{beat_bit}};

  always_comb begin
    if (!rst) begin
      assume (!m_axi_rvalid || (m_axi_rid[3:1] == 3'd0 && count_reg[rid] != 3'd0 &&
                                m_axi_rlast == first_seen_reg[rid]));
    end
  end

  // The queue must hold every AR that the IFU can have outstanding on one ID
  always_ff @(posedge clk) begin
    if (!rst && ar_fire) begin
      assert (m_axi_arid[3:1] == 3'd0);
      assert (count_reg[arid] < QUEUE || (r_fire && rid == arid && first_seen_reg[rid]));
    end
  end

  // PACKET LINES
  // Translation is one to one, so the packet start names its physical lines.
  // A packet of the fence's own cycle was read before the fence, and the
  // fence's flush drops it in delivery, so the check starts in the next cycle.
  wire [LINE_W-1:0] pkt_line_lo = ic_pkt_start[`DMI_PA_W-1:6];
  wire [LINE_W-1:0] pkt_line_hi = pkt_line_lo + 1'b1;
  wire pkt_cross = ic_pkt_start[5] && (ic_pkt_start[4:1] != 4'd0);
  wire check_lo = ic_pkt_valid && fence_seen_reg && (ic_pkt_fault_lo == `DMI_FAULT_NONE) &&
      (pkt_line_lo == track_line);
  // only a whole block that needs its second line delivers it
  wire [5:0] pkt_last = {1'b0, ic_pkt_start[5:1]} + {2'b00, u_icache.f2_exit_offset};
  wire pkt_second = pkt_last[5] || (&ic_pkt_start[5:1]);
  wire check_hi = ic_pkt_valid && ic_pkt_whole && fence_seen_reg && pkt_second &&
      (ic_pkt_fault_lo == `DMI_FAULT_NONE) &&
      (ic_pkt_fault_hi == `DMI_FAULT_NONE) && (pkt_line_hi == track_line);

  logic [HW-1:0] lo_part;  // halfwords taken from the first line
  logic [HW-1:0] fresh;
  logic [5:0] position;

  always_comb begin
    for (int h = 0; h < HW; h++) begin
      position   = {1'b0, ic_pkt_start[5:1]} + h[5:0];
      lo_part[h] = !(pkt_cross && position[5]);
      fresh[h]   = (ic_pkt_data[h*16+:16] == 16'hffff);
    end
  end

  // DATA MACRO WRITES ARE REPLICATED BITS
  always_ff @(posedge clk) begin
    if (!rst && u_icache.fill_data_we) begin
      assert (u_icache.fill_data == {`DMI_HALF_LINE_W{u_icache.fill_data[0]}});
    end
  end

  // NO STALE LINE DELIVERED AFTER FENCE.I
  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (!check_lo || ((fresh | ~lo_part) == {HW{1'b1}}));
      assert (!check_hi || ((fresh | lo_part) == {HW{1'b1}}));
    end
  end

  // STALE WINDOW
  // F2 is empty in the cycle after the fence, and no record writes the arrays
  // between the valid clear and the registered stale mark.
  always_ff @(posedge clk) begin
    if (!rst && fence_prev_reg) begin
      assert (!ic_pkt_valid && !u_icache.lk_fire);
      assert (!u_icache.fill_data_we && !u_icache.fill_tag_we && !u_icache.fill_valid_set);
    end
  end

  // COVERS
  wire lo_clean = ic_pkt_valid && (ic_pkt_fault_lo == `DMI_FAULT_NONE) && (pkt_line_lo == track_line);

  always_ff @(posedge clk) begin
    if (!rst) begin
      cover (lo_clean && !fenced && fresh == {HW{1'b0}});
      cover (r_fire && watch_reg[rid][0] && !new_reg[rid][0] && fence_seen_reg);
      cover (r_fire && first_seen_reg[rid] && behind_reg[rid][0]);
      cover (r_fire && behind_reg[rid][0] && watch_reg[rid][0] && new_reg[rid][0]);
      cover (lo_clean && fence_seen_reg && fresh == {HW{1'b1}});
      cover (check_hi && fence_seen_reg);
    end
  end

endmodule
