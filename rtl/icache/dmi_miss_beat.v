// Beat buffer, owed-beat drain and refill writes of the miss unit, with its uncached line buffers.
`include "dmi_defs.vh"

module dmi_miss_beat #(
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4,
    parameter LINE_W = 50,
    parameter BEAT_DEPTH = 4,
    parameter BEAT_DEPTH_W = 2,
    parameter PB_LINES = 16,
    parameter PB_ENTRY_W = 4,
    parameter DRAIN_W = 3
) (
    input wire clk,
    input wire rst,
    input wire fencei,
    input wire fencei_reg,

    // AXI4 READ DATA
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `DMI_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,

    // MSHRS
    input wire [          MSHR_COUNT-1:0] data_st,
    input wire [          MSHR_COUNT-1:0] reclaim_now,
    input wire [  MSHR_COUNT*DRAIN_W-1:0] drain_reg,
    input wire [        MSHR_COUNT*2-1:0] gen_reg,
    input wire [   MSHR_COUNT*LINE_W-1:0] line_reg,
    input wire [MSHR_COUNT*`DMI_SET_W-1:0] set_reg,
    input wire [MSHR_COUNT*`DMI_WAY_W-1:0] way_reg,
    input wire [          MSHR_COUNT-1:0] crit_reg,
    input wire [          MSHR_COUNT-1:0] stale_reg,
    input wire [          MSHR_COUNT-1:0] uncached_reg,
    input wire [          MSHR_COUNT-1:0] to_buffer_reg,
    input wire [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg,
    input wire [          MSHR_COUNT-1:0] err_reg,
    input wire [          MSHR_COUNT-1:0] beat_reg,
    input wire [          MSHR_COUNT-1:0] check_st,
    input wire [          MSHR_COUNT-1:0] deny,
    input wire [          MSHR_COUNT-1:0] unc_now,
    input wire [          MSHR_COUNT-1:0] slot_reg,

    // BEATS
    output wire             r_fire,
    output wire [IDX_W-1:0] r_id,
    output wire             beat_full,
    output wire             head_valid,
    output wire [IDX_W-1:0] head_id,
    output wire             drop_pop,
    output wire             wr_fire,
    output wire             wr_first,
    output wire             wr_err_all,
    output wire             wr_stale,
    output wire             wr_macro,

    // WAITING BEATS BY ID
    output reg [MSHR_COUNT-1:0] gen_wait,

    // MOVE RECORD
    input wire                        mv_go,
    input wire                        mv_live,
    input wire                        mv_half_reg,
    input wire [          LINE_W-1:0] mv_line_reg,
    input wire [      `DMI_SET_W-1:0] mv_set_reg,
    input wire [      `DMI_WAY_W-1:0] mv_way_reg,
    input wire [`DMI_HALF_LINE_W-1:0] mv_data,

    // REFILL WRITES
    input  wire                       write_block,
    output wire                       fill_busy,
    output wire                       fill_tag_wanted,
    output wire                       fill_data_we,
    output wire                       fill_tag_we,
    output wire [     `DMI_SET_W-1:0] fill_set,
    output wire [     `DMI_WAY_W-1:0] fill_way,
    output wire                       fill_half,
    output wire [`DMI_AXI_DATA_W-1:0] fill_data,
    output wire [     `DMI_TAG_W-1:0] fill_tag,
    output wire                       fill_valid_clr,
    output wire                       fill_valid_set,
    output wire [          IDX_W-1:0] fill_id,
    output wire                       fill_move,

    // PREFETCH BUFFER WRITES
    input  wire [        PB_LINES-1:0] pb_protect,
    output wire                        pb_wr_en,
    output wire                        pb_wr_first,
    output wire                        pb_wr_data_en,
    output wire                        pb_wr_set_valid,
    output wire [      PB_ENTRY_W-1:0] pb_wr_entry,
    output wire                        pb_wr_half,
    output wire [          LINE_W-1:0] pb_wr_line,
    output wire [`DMI_HALF_LINE_W-1:0] pb_wr_data,

    // UNCACHED LINE BUFFERS
    input  wire                          uc_clear,
    input  wire [                   1:0] uc_consume,
    output wire [                   1:0] uc_pending_reg,
    output wire [                   1:0] uc_valid_reg,
    output wire [          2*LINE_W-1:0] uc_line,
    output wire [4*`DMI_HALF_LINE_W-1:0] uc_data
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam GEN_W = 2;
  localparam BEAT_W = 1 + IDX_W + GEN_W + 1 + `DMI_AXI_DATA_W;
  localparam TAG_W = 1 + IDX_W + GEN_W;

  // BEAT BUFFER
  wire [BEAT_W-1:0] head_beat;
  assign r_fire = m_axi_rvalid && !beat_full;
  assign r_id = m_axi_rid[IDX_W-1:0];

  // DRAIN
  // AXI returns the bursts of one ID in order, so the beats owed to a
  // reclaimed request arrive before any beat of the MSHR's new request. They
  // are marked at the R handshake and dropped at the head of the beat buffer.
  wire r_drop = (drain_reg[r_id*DRAIN_W+:DRAIN_W] != {DRAIN_W{1'b0}}) ||
      (reclaim_now[r_id] && data_st[r_id]);

  assign m_axi_rready = !beat_full && !rst;

  // REFILL WRITE
  wire head_drop = head_beat[BEAT_W-1];
  assign head_id = head_beat[BEAT_W-2-:IDX_W];
  wire [GEN_W-1:0] head_gen = head_beat[`DMI_AXI_DATA_W+1+:GEN_W];
  wire head_err = head_beat[`DMI_AXI_DATA_W];

  // A beat of a request that a re-arm replaced carries the old generation
  wire head_own = head_valid && !head_drop && (head_gen == gen_reg[head_id*GEN_W+:GEN_W]);
  assign drop_pop = head_valid && !head_own;
  // Stale bits are set one cycle after the fence, which the fence register
  // stands in for until then.
  assign wr_stale = stale_reg[head_id] || fencei_reg;
  wire wr_unc = uncached_reg[head_id];
  wire wr_buf = head_own && !wr_stale && to_buffer_reg[head_id];
  assign wr_macro = head_own && !wr_stale && !wr_unc && !to_buffer_reg[head_id];
  assign wr_first = !beat_reg[head_id];
  assign wr_err_all = err_reg[head_id] || head_err;
  wire [PB_ENTRY_W-1:0] wr_entry = entry_reg[head_id*PB_ENTRY_W+:PB_ENTRY_W];

  // The first beat of a buffer refill clears the line's valid bit, so it
  // waits while a packet that takes that line waits for predecode.
  assign wr_fire = head_own && !(wr_macro && write_block) &&
      !(wr_buf && wr_first && pb_protect[wr_entry]);
  wire beat_macro = wr_fire && wr_macro;

  // A beat with an error response writes no data, but the first beat still
  // takes the port to retag the victim and clear its valid bit.
  assign fill_busy = beat_macro || mv_go;

  // A probe of the tag copy is lost whenever a tag write is due, whether or
  // not a redirect read holds it back, so that the probe does not wait on the
  // redirect port.
  assign fill_tag_wanted = (wr_macro && wr_first) || (mv_live && !mv_half_reg);
  assign fill_data_we = (beat_macro && !head_err) || mv_go;
  assign fill_tag_we = (beat_macro && wr_first) || (mv_go && !mv_half_reg);
  assign fill_set = mv_go ? mv_set_reg : set_reg[head_id*SET_W+:SET_W];
  assign fill_way = mv_go ? mv_way_reg : way_reg[head_id*WAY_W+:WAY_W];
  assign fill_half = mv_go ? mv_half_reg : crit_reg[head_id] ^ beat_reg[head_id];
  assign fill_data = mv_go ? mv_data : head_beat[`DMI_AXI_DATA_W-1:0];
  // The tag is chosen by whose turn it is, without the redirect read, so
  // that the read holds back only the write enable.
  assign fill_tag = wr_macro ? line_reg[head_id*LINE_W+LINE_W-1-:`DMI_TAG_W] :
      mv_line_reg[LINE_W-1-:`DMI_TAG_W];
  assign fill_valid_clr = fill_tag_we;
  assign fill_valid_set = ((beat_macro && !wr_first && !wr_err_all) || (mv_go && mv_half_reg)) &&
      !fencei;
  assign fill_id = head_id;
  assign fill_move = mv_go;

  // BUFFER REFILL WRITE
  assign pb_wr_en = wr_fire && wr_buf;
  assign pb_wr_first = wr_first;
  assign pb_wr_data_en = !head_err;
  assign pb_wr_set_valid = !wr_first && !wr_err_all && !fencei;
  assign pb_wr_entry = wr_entry;
  assign pb_wr_half = crit_reg[head_id] ^ beat_reg[head_id];
  assign pb_wr_line = line_reg[head_id*LINE_W+:LINE_W];
  assign pb_wr_data = head_beat[`DMI_AXI_DATA_W-1:0];

  wire [BEAT_DEPTH-1:0] entry_valid;
  wire [BEAT_DEPTH*TAG_W-1:0] entry_tag;

  dmi_ic_beat_buf #(
      .DEPTH  (BEAT_DEPTH),
      .DEPTH_W(BEAT_DEPTH_W),
      .WIDTH  (BEAT_W),
      .TAG_W  (TAG_W),
      .RESET_W(BEAT_W - `DMI_AXI_DATA_W)
  ) u_beat_buf (
      .clk        (clk),
      .rst        (rst),
      .push       (r_fire),
      .push_data  ({r_drop, r_id, gen_reg[r_id*GEN_W+:GEN_W], m_axi_rresp[1], m_axi_rdata}),
      .full       (beat_full),
      .pop        (wr_fire || drop_pop),
      .head_valid (head_valid),
      .head_data  (head_beat),
      .entry_valid(entry_valid),
      .entry_tag  (entry_tag)
  );

  // WAITING BEATS THREE RE-ARMS OLD
  // A beat that a re-arm overtook leaves at the buffer head because its
  // generation differs from its MSHR's. A fourth re-arm would bring the
  // generation back to that of a beat still waiting, so the MSHR is not
  // re-armed while its ID has a waiting beat one generation ahead of it.
  integer b;
  integer m;

  always @(*) begin
    gen_wait = {MSHR_COUNT{1'b0}};
    for (m = 0; m < MSHR_COUNT; m = m + 1) begin
      for (b = 0; b < BEAT_DEPTH; b = b + 1) begin
        if (entry_valid[b] && !entry_tag[b*TAG_W+TAG_W-1] &&
            (entry_tag[b*TAG_W+GEN_W+:IDX_W] == m[IDX_W-1:0]) &&
            (entry_tag[b*TAG_W+:GEN_W] == gen_reg[m*GEN_W+:GEN_W] + 1'b1)) begin
          gen_wait[m] = 1'b1;
        end
      end
    end
  end

  // UNCACHED LINE BUFFERS
  dmi_miss_uncached #(
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W),
      .LINE_W    (LINE_W)
  ) u_uncached (
      .clk           (clk),
      .rst           (rst),
      .fencei        (fencei),
      .check_st      (check_st),
      .deny          (deny),
      .unc_now       (unc_now),
      .slot_reg      (slot_reg),
      .line_reg      (line_reg),
      .wr_fire       (wr_fire),
      .wr_unc        (wr_unc),
      .wr_stale      (wr_stale),
      .wr_first      (wr_first),
      .head_id       (head_id),
      .head_err      (head_err),
      .fill_half     (fill_half),
      .fill_data     (fill_data),
      .uc_clear      (uc_clear),
      .uc_consume    (uc_consume),
      .uc_pending_reg(uc_pending_reg),
      .uc_valid_reg  (uc_valid_reg),
      .uc_line_reg   (uc_line),
      .uc_data_reg   (uc_data)
  );

  // The move record's low line bits are for the checkers
  wire unused_move_line = |mv_line_reg[LINE_W-`DMI_TAG_W-1:0];

  // SLVERR and DECERR both have bit 1 set
  wire unused_rresp = m_axi_rresp[0];

endmodule
