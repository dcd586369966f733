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
    input logic [                  IDX_W:0] pf_count,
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

  assert property (@(posedge clk) disable iff (rst) pf_count <= PF_MSHR_CAP)
  else $error("prefetch MSHRs above the cap");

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
