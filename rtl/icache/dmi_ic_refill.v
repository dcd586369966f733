// Miss unit, prefetch buffer and prefetch events of the L1I.
`include "dmi_defs.vh"

module dmi_ic_refill #(
    parameter VARIANT = 0,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter IDX_W = 4,
    parameter PB_LINES = 16
) (
    input wire clk,
    input wire rst,
    input wire fn_fencei,

    // MISS LOOKUP
    input  wire                                 lk_fire,
    input  wire [                          1:0] lk_need,
    input  wire                                 lk_drop_hi,  // undo the last second line lookup
    input  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_lo,
    input  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_hi,
    input  wire [               `DMI_SET_W-1:0] f2_set_lo,
    input  wire [               `DMI_SET_W-1:0] f2_set_hi,
    input  wire [                `DMI_VA_W-1:0] f2_start_reg,
    input  wire [               `DMI_PPN_W-1:0] f2_next_ppn,  // translation of the second page
    output wire [                          1:0] lk_match,
    output wire [                          1:0] lk_wait_free,
    output wire [                          1:0] lk_alloc,
    output wire [                  2*IDX_W-1:0] lk_idx,
    output wire [                          1:0] lk_move,

    // HEAD BLOCK
    input wire                  flush_all_reg,
    input wire                  head_dropped,
    input wire                  write_block,        // a read holds the macro port
    input wire [           1:0] prot_deny_reg,
    input wire [           1:0] prot_uncached_reg,
    input wire                  abandon,
    input wire [MSHR_COUNT-1:0] park_own_reg,

    // MISS UNIT STATUS
    output wire [MSHR_COUNT-1:0] mshr_live,
    output wire [MSHR_COUNT-1:0] mshr_busy,
    output wire [MSHR_COUNT-1:0] done_error,
    output wire                  any_freed,
    output wire                  move_live,

    // USES OF THE LINES
    input wire [           1:0] touch_valid,
    input wire [`DMI_WAY_W-1:0] way_lo,
    input wire [`DMI_WAY_W-1:0] way_hi,
    input wire [ `DMI_WAYS-1:0] hit_lo,
    input wire [ `DMI_WAYS-1:0] hit_hi,

    // FILL
    output wire                        fill_busy,
    output wire                        fill_tag_wanted,
    output wire                        fill_data_we,
    output wire                        fill_tag_we,
    output wire [      `DMI_SET_W-1:0] fill_set,
    output wire [      `DMI_WAY_W-1:0] fill_way,
    output wire                        fill_half,
    output wire [`DMI_HALF_LINE_W-1:0] fill_data,
    output wire [      `DMI_TAG_W-1:0] fill_tag,
    output wire                        fill_valid_clr,
    output wire                        fill_valid_set,

    // UNCACHED LINE BUFFERS
    input  wire [                              1:0] uc_consume,
    output wire [                              1:0] uc_valid,
    output wire [2*(`DMI_PA_W-`DMI_LINE_OFF_W)-1:0] uc_line,
    output wire [           4*`DMI_HALF_LINE_W-1:0] uc_data,

    // PREFETCH BUFFER
    input  wire [                   1:0] pb_use,
    input  wire [          PB_LINES-1:0] pb_protect,
    input  wire                          pf_yield,
    output wire [        2*PB_LINES-1:0] pb_entry,
    output wire [                   1:0] pb_hit,
    output wire [4*`DMI_HALF_LINE_W-1:0] pb_data,

    // PREFETCH ENGINE
    input  wire                                 pf_valid,
    input  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input  wire [               `DMI_SET_W-1:0] pf_set,
    input  wire                                 pf_crit,
    output wire                                 pf_accept,
    output wire                                 pf_match,

    // AXI4 READ
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DMI_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `DMI_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,

    // EVENTS
    output wire ic_pf_issued,
    output wire ic_pf_used,
    output wire ic_pf_late,
    output wire ic_pf_unused,
    output wire ic_pf_done
);

  localparam VA_W = `DMI_VA_W;
  localparam SET_W = `DMI_SET_W;
  localparam WAYS = `DMI_WAYS;
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam PB_ENTRY_W = $clog2(PB_LINES);
  localparam BUFFERED = (VARIANT != 0);

  // MISS UNIT STATUS
  wire [MSHR_COUNT-1:0] mshr_prefetch;
  wire [MSHR_COUNT-1:0] mshr_stale;
  wire [1:0] lk_merge;
  wire [IDX_W-1:0] fill_id;

  // PREFETCH BUFFER SIGNALS
  wire [1:0] pb_first_use;
  wire pb_probe_hit;
  wire pb_room;
  wire [PB_ENTRY_W-1:0] pb_victim;
  wire pb_alloc;
  wire [PB_LINES-1:0] pb_held;
  wire pb_wr_en;
  wire pb_wr_first;
  wire pb_wr_data_en;
  wire pb_wr_set_valid;
  wire pb_wr_used;
  wire [PB_ENTRY_W-1:0] pb_wr_entry;
  wire pb_wr_half;
  wire [LINE_W-1:0] pb_wr_line;
  wire [HALF_W-1:0] pb_wr_data;
  wire mv_start;
  wire [PB_ENTRY_W-1:0] mv_entry;
  wire mv_half;
  wire [HALF_W-1:0] mv_data;
  wire mv_clear;
  wire [4:0] pb_unused_count;
  wire [1:0] pf_reclaim_unused;
  wire fill_move;
  wire [2*PB_ENTRY_W-1:0] pb_use_entry;
  wire pb_pend_valid;
  wire [PB_ENTRY_W-1:0] pb_pend_entry;
  wire [SET_W-1:0] pb_pend_set;
  wire [LINE_W-1:0] pb_pend_line;

  // MISS UNIT
  wire pf_req_valid = pf_valid;
  wire [LINE_W-1:0] pf_req_line = pf_line;
  wire [SET_W-1:0] pf_req_set = pf_set;
  wire pf_req_crit = pf_crit;
  wire pf_req_accept;
  wire pf_req_done;
  wire [1:0] pf_req_late;
  wire fill_prefetch;
  wire fill_marked;
  wire [2*WAYS-1:0] lk_marks;
  wire [WAYS-1:0] pf_marks;

  dmi_miss #(
      .VARIANT    (VARIANT),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP),
      .IDX_W      (IDX_W),
      .LINE_W     (LINE_W),
      .PB_LINES   (PB_LINES),
      .PB_ENTRY_W (PB_ENTRY_W)
  ) u_miss (
      .clk            (clk),
      .rst            (rst),
      .fencei         (fn_fencei),
      .lk_fire        (lk_fire),
      .lk_need        (lk_need),
      .lk_line        ({line_hi, line_lo}),
      .lk_set         ({f2_set_hi, f2_set_lo}),
      .lk_crit        ({1'b0, f2_start_reg[5]}),
      .lk_match       (lk_match),
      .lk_wait_free   (lk_wait_free),
      .lk_alloc       (lk_alloc),
      .lk_merge       (lk_merge),
      .lk_idx         (lk_idx),
      .lk_move        (lk_move),
      .lk_drop        (flush_all_reg),
      .lk_drop_hi     (lk_drop_hi),
      .prot_deny      (prot_deny_reg),
      .prot_uncached  (prot_uncached_reg),
      .touch_valid    (touch_valid),
      .touch_set      ({f2_set_hi, f2_set_lo}),
      .touch_way      ({way_hi, way_lo}),
      .lk_marks       (lk_marks),
      .pf_marks       (pf_marks),
      .pf_valid       (pf_req_valid),
      .pf_line        (pf_req_line),
      .pf_set         (pf_req_set),
      .pf_crit        (pf_req_crit),
      .pf_accept      (pf_req_accept),
      .pf_match       (pf_match),
      .pf_done        (pf_req_done),
      .pf_late        (pf_req_late),
      .pf_reclaim_unused(pf_reclaim_unused),
      .abandon_valid  (abandon),
      .abandon_mask   (park_own_reg),
      .mshr_live      (mshr_live),
      .mshr_busy      (mshr_busy),
      .mshr_prefetch  (mshr_prefetch),
      .mshr_stale     (mshr_stale),
      .done_error     (done_error),
      .any_freed      (any_freed),
      .move_live      (move_live),
      .write_block    (write_block),
      .fill_busy      (fill_busy),
      .fill_tag_wanted(fill_tag_wanted),
      .fill_data_we   (fill_data_we),
      .fill_tag_we    (fill_tag_we),
      .fill_set       (fill_set),
      .fill_way       (fill_way),
      .fill_half      (fill_half),
      .fill_data      (fill_data),
      .fill_tag       (fill_tag),
      .fill_valid_clr (fill_valid_clr),
      .fill_valid_set (fill_valid_set),
      .fill_id        (fill_id),
      .fill_prefetch  (fill_prefetch),
      .fill_marked    (fill_marked),
      .fill_move      (fill_move),
      .pb_probe_hit   (pb_probe_hit),
      .pb_room        (pb_room),
      .pb_victim      (pb_victim),
      .pb_alloc       (pb_alloc),
      .pb_held        (pb_held),
      .pb_protect     (pb_protect),
      .pf_yield       (pf_yield),
      .pb_wr_en       (pb_wr_en),
      .pb_wr_first    (pb_wr_first),
      .pb_wr_data_en  (pb_wr_data_en),
      .pb_wr_set_valid(pb_wr_set_valid),
      .pb_wr_used     (pb_wr_used),
      .pb_wr_entry    (pb_wr_entry),
      .pb_wr_half     (pb_wr_half),
      .pb_wr_line     (pb_wr_line),
      .pb_wr_data     (pb_wr_data),
      .mv_req         (pb_use),
      .mv_req_entry   (pb_use_entry),
      .mv_start       (mv_start),
      .mv_entry       (mv_entry),
      .mv_half        (mv_half),
      .mv_data        (mv_data),
      .mv_clear       (mv_clear),
      .pb_pend_valid  (pb_pend_valid),
      .pb_pend_entry  (pb_pend_entry),
      .pb_pend_set    (pb_pend_set),
      .pb_pend_line   (pb_pend_line),
      .uc_clear       (flush_all_reg || head_dropped),
      .uc_consume     (uc_consume),
      .uc_valid       (uc_valid),
      .uc_line        (uc_line),
      .uc_data        (uc_data),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // PREFETCH BUFFER
  // The one-hot hit vectors are encoded only for the use and move ports
  function [PB_ENTRY_W-1:0] encode_entry;
    input [PB_LINES-1:0] onehot;
    integer bit_index;
    begin
      encode_entry = {PB_ENTRY_W{1'b0}};
      for (bit_index = 0; bit_index < PB_LINES; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) begin
          encode_entry = encode_entry | bit_index[PB_ENTRY_W-1:0];
        end
      end
    end
  endfunction

  assign pb_use_entry = {
    encode_entry(pb_entry[PB_LINES+:PB_LINES]), encode_entry(pb_entry[0+:PB_LINES])
  };

  // A block's second line is on the next page only past the page's last line
  wire lk_cross_page = f2_start_reg[5] && (f2_start_reg[4:1] != 4'd0) && (&f2_start_reg[11:6]);

  generate
    if (BUFFERED) begin : g_buffer
      dmi_pf_buffer #(
          .LINES  (PB_LINES),
          .ENTRY_W(PB_ENTRY_W),
          .LINE_W (LINE_W)
      ) u_pf_buffer (
          .clk         (clk),
          .rst         (rst),
          .fencei      (fn_fencei),
          .lk_line     ({line_hi, line_lo}),
          .lk_next_ppn (f2_next_ppn),
          .lk_cross_page(lk_cross_page),
          .lk_entry    (pb_entry),
          .lk_hit      (pb_hit),
          .lk_data     (pb_data),
          .use_valid   (pb_use),
          .use_entry   (pb_use_entry),
          .use_set     ({f2_set_hi, f2_set_lo}),
          .use_first   (pb_first_use),
          .pend_valid  (pb_pend_valid),
          .pend_entry  (pb_pend_entry),
          .pend_set    (pb_pend_set),
          .pend_line   (pb_pend_line),
          .probe_line  (pf_req_line),
          .probe_hit   (pb_probe_hit),
          .wr_en       (pb_wr_en),
          .wr_first    (pb_wr_first),
          .wr_data_en  (pb_wr_data_en),
          .wr_set_valid(pb_wr_set_valid),
          .wr_used     (pb_wr_used),
          .wr_entry    (pb_wr_entry),
          .wr_half     (pb_wr_half),
          .wr_line     (pb_wr_line),
          .wr_data     (pb_wr_data),
          .move_entry  (mv_entry),
          .move_half   (mv_half),
          .move_data   (mv_data),
          .move_clear  (mv_clear),
          .held        (pb_held),
          .room        (pb_room),
          .victim      (pb_victim),
          .alloc_valid (pb_alloc),
          .unused_count(pb_unused_count)
      );
    end else begin : g_no_buffer
      assign pb_entry = {2 * PB_LINES{1'b0}};
      assign pb_hit = 2'b00;
      assign pb_data = {4 * HALF_W{1'b0}};
      assign pb_first_use = 2'b00;
      assign pb_probe_hit = 1'b0;
      assign pb_room = 1'b0;
      assign pb_victim = {PB_ENTRY_W{1'b0}};
      assign mv_data = {HALF_W{1'b0}};
      assign pb_pend_valid = 1'b0;
      assign pb_pend_entry = {PB_ENTRY_W{1'b0}};
      assign pb_pend_set = {SET_W{1'b0}};
      assign pb_pend_line = {LINE_W{1'b0}};
      wire unused_next_page = |{f2_next_ppn, lk_cross_page};
      assign pb_unused_count = 5'd0;

      // Variant F has no buffer to write or move from
      wire unused_buffer = |{pb_alloc, pb_held, pb_wr_en, pb_wr_first, pb_wr_data_en,
          pb_wr_set_valid, pb_wr_used, pb_wr_entry, pb_wr_half, pb_wr_line, pb_wr_data, mv_entry, mv_half,
          mv_clear};
    end
  endgenerate

  assign pf_accept = pf_req_accept;

  // PREFETCH EVENTS
  dmi_ic_events #(
      .VARIANT(VARIANT)
  ) u_events (
      .clk            (clk),
      .rst            (rst),
      .fn_fencei      (fn_fencei),
      .touch_valid    (touch_valid),
      .touch_set      ({f2_set_hi, f2_set_lo}),
      .touch_way      ({way_hi, way_lo}),
      .hit_lo         (hit_lo),
      .hit_hi         (hit_hi),
      .fill_valid_clr (fill_valid_clr),
      .fill_valid_set (fill_valid_set),
      .fill_prefetch  (fill_prefetch),
      .fill_marked    (fill_marked),
      .fill_set       (fill_set),
      .fill_way       (fill_way),
      .pf_set         (pf_req_set),
      .lk_marks       (lk_marks),
      .pf_marks       (pf_marks),
      .lk_fire        (lk_fire),
      .lk_drop        (flush_all_reg),
      .lk_drop_hi     (lk_drop_hi),
      .pf_req_late    (pf_req_late),
      .pf_req_valid   (pf_req_valid),
      .pf_req_accept  (pf_req_accept),
      .pf_req_done    (pf_req_done),
      .pb_first_use   (pb_first_use),
      .pb_unused_count(pb_unused_count + {4'd0, pf_reclaim_unused[0]} +
                       {4'd0, pf_reclaim_unused[1]}),
      .ic_pf_issued   (ic_pf_issued),
      .ic_pf_used     (ic_pf_used),
      .ic_pf_late     (ic_pf_late),
      .ic_pf_unused   (ic_pf_unused),
      .ic_pf_done     (ic_pf_done)
  );

  // Class and stale status and the move start are for the checkers
  wire unused_status = |{mshr_prefetch, mshr_stale, fill_id, lk_merge, fill_move, mv_start};

  // The lookup takes only the half-line bit of F2's start
  wire unused_start = |{f2_start_reg[VA_W-1:6], f2_start_reg[4:0]};

endmodule
