`include "dmi_defs.vh"

module dmi_miss_checker #(
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter IDX_W = 4,
    parameter LINE_W = 50,
    parameter PB_LINES = 16,
    parameter PB_ENTRY_W = 4
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             fencei,
    input logic [         MSHR_COUNT*3-1:0] state_reg,
    input logic [    MSHR_COUNT*LINE_W-1:0] line_reg,
    input logic [MSHR_COUNT*`DMI_SET_W-1:0] set_reg,
    input logic [MSHR_COUNT*`DMI_WAY_W-1:0] way_reg,
    input logic [           MSHR_COUNT-1:0] uncached_reg,
    input logic [           MSHR_COUNT-1:0] stale_reg,
    input logic [           MSHR_COUNT-1:0] to_buffer_reg,
    input logic [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg,
    input logic                             mv_live,
    input logic                             mv_stale_reg,
    input logic [               LINE_W-1:0] mv_line_reg,
    input logic [           `DMI_SET_W-1:0] mv_set_reg,
    input logic [           `DMI_WAY_W-1:0] mv_way_reg,
    input logic [           PB_ENTRY_W-1:0] mv_entry_reg,
    input logic                             mv_start,
    input logic                             mv_clear,
    input logic                             mv_done,
    input logic                             pf_accept,
    input logic                             pb_wr_en,
    input logic                             pb_wr_set_valid,
    input logic                             fill_move,
    input logic [           MSHR_COUNT-1:0] live,
    input logic [           MSHR_COUNT-1:0] demand_reg,
    input logic [           MSHR_COUNT-1:0] convert,
    input logic                             lk_fire,
    input logic [                      1:0] lk_need,
    input logic [           MSHR_COUNT-1:0] match_lo,
    input logic [           MSHR_COUNT-1:0] match_hi,
    input logic                             want_lo,
    input logic                             want_hi,
    input logic                             abandon_valid,
    input logic [           MSHR_COUNT-1:0] abandon_mask,
    input logic                             alloc_lo,
    input logic                             alloc_hi,
    input logic [                IDX_W-1:0] alloc_lo_idx,
    input logic [                IDX_W-1:0] alloc_hi_idx,
    input logic                             lock_reg,
    input logic                             beat_full,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic [        `DMI_AXI_ID_W-1:0] m_axi_arid,
    input logic [      `DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                      3:0] m_axi_arcache,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready,
    input logic [        `DMI_AXI_ID_W-1:0] m_axi_rid,
    input logic                             m_axi_rlast,
    input logic                             fill_valid_set,
    input logic [                IDX_W-1:0] fill_id,
    input logic                             uc_clear,
    input logic [                      1:0] uc_consume,
    input logic [                      1:0] uc_pending_reg,
    input logic [                      1:0] uc_valid_reg
);

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // OWNERSHIP
  // The move record takes part in every check like an MSHR
  function automatic bit duplicate_line();
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (live[i] && mv_live && line_reg[i*LINE_W+:LINE_W] == mv_line_reg) return 1'b1;
      for (int j = i + 1; j < MSHR_COUNT; j++)
      if (live[i] && live[j] && line_reg[i*LINE_W+:LINE_W] == line_reg[j*LINE_W+:LINE_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit fills_way(int i);
    return live[i] && !uncached_reg[i] && !to_buffer_reg[i];
  endfunction

  function automatic bit duplicate_way();
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (fills_way(i) && mv_live && set_reg[i*`DMI_SET_W+:`DMI_SET_W] == mv_set_reg &&
          way_reg[i*`DMI_WAY_W+:`DMI_WAY_W] == mv_way_reg)
        return 1'b1;
      for (int j = i + 1; j < MSHR_COUNT; j++)
      if (fills_way(i) && fills_way(j) &&
            set_reg[i*`DMI_SET_W+:`DMI_SET_W] == set_reg[j*`DMI_SET_W+:`DMI_SET_W] &&
            way_reg[i*`DMI_WAY_W+:`DMI_WAY_W] == way_reg[j*`DMI_WAY_W+:`DMI_WAY_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit duplicate_buffer_line();
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (live[i] && to_buffer_reg[i] && mv_live &&
          entry_reg[i*PB_ENTRY_W+:PB_ENTRY_W] == mv_entry_reg)
        return 1'b1;
      for (int j = i + 1; j < MSHR_COUNT; j++)
      if (live[i] && live[j] && to_buffer_reg[i] && to_buffer_reg[j] &&
            entry_reg[i*PB_ENTRY_W+:PB_ENTRY_W] == entry_reg[j*PB_ENTRY_W+:PB_ENTRY_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  assert property (@(posedge clk) disable iff (rst) !duplicate_buffer_line())
  else $error("two records hold one prefetch buffer line");

  assert property (@(posedge clk) disable iff (rst) !(mv_start && pf_accept))
  else $error("move and prefetch allocated in one cycle");

  assert property (@(posedge clk) disable iff (rst) !duplicate_line())
  else $error("two MSHRs hold one line");

  assert property (@(posedge clk) disable iff (rst) !duplicate_way())
  else $error("two MSHRs fill one way of a set");

  // PREFETCH CAP AND DEMAND RESERVE
  // An abandoned demand MSHR joins the prefetch class even past the cap, so
  // the cap holds for the MSHRs that the engine allocated and still owns.
  logic [MSHR_COUNT-1:0] converted;
  wire [MSHR_COUNT-1:0] demand_alloc = ({MSHR_COUNT{alloc_lo}} & (1 << alloc_lo_idx)) |
      ({MSHR_COUNT{alloc_hi}} & (1 << alloc_hi_idx));

  // Demand misses allocated or abandoned since the engine last allocated
  logic [MSHR_COUNT-1:0] recent;
  logic [MSHR_COUNT-1:0] converting;  // abandoned, converted at the next edge

  always @(posedge clk) begin
    if (rst) begin
      converted <= '0;
      recent <= '0;
      converting <= '0;
    end else begin
      converting <= abandon_valid ? abandon_mask : '0;
      converted <= live & (converted | convert);
      recent <= pf_accept ? '0 : (live & recent) | convert | demand_alloc;
    end
  end

  function automatic int engine_count();
    int count = 0;
    for (int i = 0; i < MSHR_COUNT; i++) if (live[i] && !demand_reg[i] && !converted[i]) count++;
    return count;
  endfunction

  function automatic bit owned(int i);
    return (lk_need[0] && match_lo[i]) || (lk_need[1] && match_hi[i]);
  endfunction

  function automatic int own_count();
    int count = 0;
    for (int i = 0; i < MSHR_COUNT; i++) if (live[i] && owned(i)) count++;
    return count;
  endfunction

  // MSHRs of other blocks that the engine could not have counted at its last
  // allocation: demand misses since then, finished demand misses, and an
  // abandon still waiting for its conversion
  function automatic int late_demand_count();
    int count = 0;
    for (int i = 0; i < MSHR_COUNT; i++)
    if (live[i] && !owned(i) &&
        (recent[i] || (demand_reg[i] && (state_reg[i*3+:3] == ST_DONE || converting[i]))))
      count++;
    return count;
  endfunction

  wire [1:0] wanted = {1'b0, want_lo} + {1'b0, want_hi};
  wire short_of_mshrs = lk_fire && (int'(wanted) > MSHR_COUNT - $countones(live));

  assert property (@(posedge clk) disable iff (rst) engine_count() <= PF_MSHR_CAP)
  else $error("prefetch MSHRs above the cap");

  // A demand lookup is left short only when demand misses that came after
  // the engine's last allocation fill the reserve
  assert property (@(posedge clk) disable iff (rst)
                   short_of_mshrs |->
                   late_demand_count() + int'(wanted) + own_count() > MSHR_COUNT - PF_MSHR_CAP)
  else $error("a demand lookup found no free MSHR with prefetches in the demand reserve");

  cover property (@(posedge clk) disable iff (rst) short_of_mshrs);

  // AR CHANNEL
  assert property (@(posedge clk) disable iff (rst)
                   m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arcache
  ))
  else $error("AR withdrawn or changed before ARREADY");

  assert property (@(posedge clk) disable iff (rst) lock_reg |-> m_axi_arvalid)
  else $error("AR lock without ARVALID");

  // ONE BURST PER AR
  logic [MSHR_COUNT-1:0] outstanding;
  logic [MSHR_COUNT-1:0] first_seen;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
      first_seen  <= '0;
    end else begin
      if (r_fire) begin
        first_seen[m_axi_rid[IDX_W-1:0]] <= !first_seen[m_axi_rid[IDX_W-1:0]];
        if (first_seen[m_axi_rid[IDX_W-1:0]]) outstanding[m_axi_rid[IDX_W-1:0]] <= 1'b0;
      end
      if (ar_fire) outstanding[m_axi_arid[IDX_W-1:0]] <= 1'b1;
    end
  end

  wire ar_busy = outstanding[m_axi_arid[IDX_W-1:0]];

  assert property (@(posedge clk) disable iff (rst) ar_fire |-> !ar_busy)
  else $error("second AR on an ID with a burst outstanding");

  assert property (@(posedge clk) disable iff (rst) ar_fire |-> (m_axi_arid < MSHR_COUNT))
  else $error("ARID is not an MSHR");

  // ENVIRONMENT: beats only for an outstanding AR, RLAST on the second
  wire r_expected = outstanding[m_axi_rid[IDX_W-1:0]];
  wire r_last_expected = first_seen[m_axi_rid[IDX_W-1:0]];

  assert property (@(posedge clk) disable iff (rst)
                   r_fire |-> r_expected && (m_axi_rlast == r_last_expected))
  else $error("R beat with no AR outstanding, or RLAST misplaced");

  for (genvar g = 0; g < MSHR_COUNT; g++) begin : g_mshr
    assert property (@(posedge clk) disable iff (rst)
                     outstanding[g] |-> state_reg[g*3+:3] == ST_DATA)
    else $error("MSHR %0d left its burst before the last beat", g);
  end

  // BEAT BUFFER
  assert property (@(posedge clk) disable iff (rst) beat_full |-> !m_axi_rready)
  else $error("RREADY high with the beat buffer full");

  // FENCE.I: a stale MSHR never makes its line valid
  assert property (@(posedge clk) disable iff (rst)
                   fill_valid_set |-> (fill_move ? !mv_stale_reg : !stale_reg[fill_id]) && !fencei)
  else $error("stale fill made a line valid");

  assert property (@(posedge clk) disable iff (rst)
                   pb_wr_en && pb_wr_set_valid |-> !stale_reg[fill_id] && !fencei)
  else $error("stale refill made a prefetch buffer line valid");

  assert property (@(posedge clk) disable iff (rst) mv_clear |-> mv_done && !mv_stale_reg)
  else $error("buffer line cleared before the move finished");

  // A stale move writes nothing, and fence.i made every record live at the time stale
  assert property (@(posedge clk) disable iff (rst) fill_move |-> !mv_stale_reg)
  else $error("stale move wrote the L1I");

  assert property (@(posedge clk) disable iff (rst) fencei && mv_live |=> !mv_live || mv_stale_reg)
  else $error("move survived fence.i without its stale bit");

  // UNCACHED LINE BUFFERS: a delivered or dropped head block leaves nothing behind
  for (genvar k = 0; k < 2; k++) begin : g_uc
    assert property (@(posedge clk) disable iff (rst)
                     uc_clear || uc_consume[k] || fencei |=> !uc_pending_reg[k] && !uc_valid_reg[k])
    else $error("uncached line buffer %0d outlived its block", k);
  end

endmodule

bind dmi_miss dmi_miss_checker #(
    .MSHR_COUNT (MSHR_COUNT),
    .PF_MSHR_CAP(PF_MSHR_CAP),
    .IDX_W      (IDX_W),
    .LINE_W     (LINE_W),
    .PB_LINES   (PB_LINES),
    .PB_ENTRY_W (PB_ENTRY_W)
) u_miss_checker (.*);
