`include "dmi_defs.vh"

module mshr_formal #(
    parameter VARIANT = 0
) (
    input logic         clk,
    input logic         rst,
    input logic         fencei,
    input logic         lk_fire,
    input logic         lk_drop,
    input logic [  1:0] lk_need,
    input logic [ 99:0] lk_line,
    input logic [ 15:0] lk_set,
    input logic [  1:0] lk_crit,
    input logic [  1:0] prot_deny,
    input logic [  1:0] prot_uncached,
    input logic [  1:0] touch_valid,
    input logic [ 15:0] touch_set,
    input logic [  3:0] touch_way,
    input logic [  7:0] lk_marks,
    input logic [  3:0] pf_marks,
    input logic         pf_valid,
    input logic [ 49:0] pf_line,
    input logic [  7:0] pf_set,
    input logic         pf_crit,
    input logic         abandon_valid,
    input logic [  1:0] abandon_mask,
    input logic         write_block,
    input logic         uc_clear,
    input logic [  1:0] uc_consume,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         pb_probe_hit,
    input logic         pb_victim,
    input logic [  1:0] pb_protect,
    input logic         pb_use_any,
    input logic [  1:0] mv_req,
    input logic [  1:0] mv_req_entry,
    input logic [255:0] mv_data,
    input logic         pb_pend_valid,
    input logic         pb_pend_entry,
    input logic [  7:0] pb_pend_set,
    input logic [ 49:0] pb_pend_line
);

  localparam MSHR_COUNT = 2;
  localparam LINE_W = 50;
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_DATA = 3'd3;

  wire [1:0] lk_match;
  wire [1:0] lk_wait_free;
  wire [1:0] lk_alloc;
  wire [1:0] lk_merge;
  wire [1:0] lk_idx;
  wire pf_accept;
  wire [1:0] pf_reclaim_unused;
  wire [1:0] mshr_live;
  wire [1:0] mshr_busy;
  wire [1:0] mshr_prefetch;
  wire [1:0] mshr_stale;
  wire [1:0] done_error;
  wire any_freed;
  wire fill_busy;
  wire fill_data_we;
  wire fill_tag_we;
  wire [7:0] fill_set;
  wire [1:0] fill_way;
  wire fill_half;
  wire [255:0] fill_data;
  wire [43:0] fill_tag;
  wire fill_valid_clr;
  wire fill_valid_set;
  wire [0:0] fill_id;
  wire fill_move;
  wire [1:0] lk_move;
  wire pf_match;
  wire move_live;
  wire pb_alloc;
  wire [1:0] pb_held;
  wire pb_wr_en;
  wire pb_wr_first;
  wire pb_wr_data_en;
  wire pb_wr_set_valid;
  wire pb_wr_used;
  wire pb_wr_entry;
  wire pb_wr_half;
  wire [49:0] pb_wr_line;
  wire [255:0] pb_wr_data;
  wire mv_start;
  wire mv_entry;
  wire mv_half;
  wire mv_clear;
  wire [1:0] uc_valid;
  wire [99:0] uc_line;
  wire [1023:0] uc_data;
  wire m_axi_arvalid;
  wire [3:0] m_axi_arid;
  wire [55:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;

  dmi_miss #(
      .VARIANT     (VARIANT),
      .PB_LINES    (2),
      .PB_ENTRY_W  (1),
      .MSHR_COUNT  (MSHR_COUNT),
      .PF_MSHR_CAP (1),
      .IDX_W       (1),
      .LINE_W      (LINE_W),
      .BEAT_DEPTH  (2),
      .BEAT_DEPTH_W(1)
  ) u_miss (
      .clk           (clk),
      .rst           (rst),
      .fencei        (fencei),
      .lk_fire       (lk_fire),
      .lk_need       (lk_need),
      .lk_line       (lk_line),
      .lk_set        (lk_set),
      .lk_crit       (lk_crit),
      .lk_match      (lk_match),
      .lk_wait_free  (lk_wait_free),
      .lk_alloc      (lk_alloc),
      .lk_merge      (lk_merge),
      .lk_idx        (lk_idx),
      .lk_move       (lk_move),
      .lk_drop       (lk_drop),
      .prot_deny     (prot_deny),
      .prot_uncached (prot_uncached),
      .touch_valid   (touch_valid),
      .touch_set     (touch_set),
      .touch_way     (touch_way),
      .lk_marks      (lk_marks),
      .pf_marks      (pf_marks),
      .pf_valid      (pf_valid),
      .pf_line       (pf_line),
      .pf_set        (pf_set),
      .pf_crit       (pf_crit),
      .pf_accept     (pf_accept),
      .pf_match    (pf_match),
      .pf_reclaim_unused(pf_reclaim_unused),
      .abandon_valid (abandon_valid),
      .abandon_mask  (abandon_mask),
      .mshr_live     (mshr_live),
      .mshr_busy     (mshr_busy),
      .mshr_prefetch (mshr_prefetch),
      .mshr_stale    (mshr_stale),
      .done_error    (done_error),
      .any_freed     (any_freed),
      .move_live     (move_live),
      .write_block   (write_block),
      .fill_busy     (fill_busy),
      .fill_tag_wanted(),
      .fill_data_we  (fill_data_we),
      .fill_tag_we   (fill_tag_we),
      .fill_set      (fill_set),
      .fill_way      (fill_way),
      .fill_half     (fill_half),
      .fill_data     (fill_data),
      .fill_tag      (fill_tag),
      .fill_valid_clr(fill_valid_clr),
      .fill_valid_set(fill_valid_set),
      .fill_id       (fill_id),
      .fill_move     (fill_move),
      .pb_probe_hit  (pb_probe_hit),
      .pb_room       (pb_held != 2'b11),
      .pb_victim     (pb_victim),
      .pb_alloc      (pb_alloc),
      .pb_held       (pb_held),
      .pb_protect    (pb_protect),
      .pf_yield      (lk_fire || touch_valid[1] || pb_use_any),
      .pb_wr_en      (pb_wr_en),
      .pb_wr_first   (pb_wr_first),
      .pb_wr_data_en (pb_wr_data_en),
      .pb_wr_set_valid(pb_wr_set_valid),
      .pb_wr_used     (pb_wr_used),
      .pb_wr_entry   (pb_wr_entry),
      .pb_wr_half    (pb_wr_half),
      .pb_wr_line    (pb_wr_line),
      .pb_wr_data    (pb_wr_data),
      .mv_req        (mv_req),
      .mv_req_entry  (mv_req_entry),
      .mv_start      (mv_start),
      .mv_entry      (mv_entry),
      .mv_half       (mv_half),
      .mv_data       (mv_data),
      .mv_clear      (mv_clear),
      .pb_pend_valid (pb_pend_valid),
      .pb_pend_entry (pb_pend_entry),
      .pb_pend_set   (pb_pend_set),
      .pb_pend_line  (pb_pend_line),
      .uc_clear      (uc_clear),
      .uc_consume    (uc_consume),
      .uc_valid      (uc_valid),
      .uc_line       (uc_line),
      .uc_data       (uc_data),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast)
  );

  // START IN RESET
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // L2 MODEL STATE
  // Bursts outstanding per ID, those of reclaimed requests included
  reg [2:0] outstanding[2];
  reg [1:0] first_seen;
  reg [1:0] fenced;  // fence.i seen since the MSHR was allocated or re-armed
  reg move_fenced;  // fence.i seen since the move started
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [1:0] live = u_miss.live;
  wire [1:0] reclaim_now = u_miss.reclaim_now;
  integer k;

  always @(posedge clk) begin
    if (rst) begin
      outstanding[0] <= 3'd0;
      outstanding[1] <= 3'd0;
      first_seen <= 2'b00;
      fenced <= 2'b00;
      move_fenced <= 1'b0;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        outstanding[k] <= outstanding[k] + {2'd0, ar_fire && (m_axi_arid[0] == k[0])} -
            {2'd0, r_fire && (m_axi_rid[0] == k[0]) && first_seen[k]};
      end
      if (r_fire) begin
        first_seen[m_axi_rid[0]] <= !first_seen[m_axi_rid[0]];
      end
      fenced <= ((fenced & ~u_miss.rearm_now) | (fencei ? live : 2'b00)) & live & ~reclaim_now;
      move_fenced <= (move_fenced || (fencei && move_live)) && move_live;
    end
  end

  // ENVIRONMENT
  // Beats only for an outstanding AR, in order, RLAST on the second. The two
  // lines of one lookup are consecutive lines and never equal.
  always @(*) begin
    if (!rst) begin
      assume (!m_axi_rvalid || (m_axi_rid[3:1] == 3'd0 && outstanding[m_axi_rid[0]] != 3'd0 &&
                                m_axi_rlast == first_seen[m_axi_rid[0]]));
      assume (!(lk_need[0] && lk_need[1]) || (lk_line[49:0] != lk_line[99:50]));
    end
    // Data, sets and the upper line bits play no part in the properties, so
    // they are held constant to keep the state space small. Four lines in two
    // sets are enough for every collision.
    assume (m_axi_rdata == 256'd0);
    assume (lk_line[49:2] == 48'd0 && lk_line[99:52] == 48'd0 && pf_line[49:2] == 48'd0);
    assume (lk_set == {8'd1, 8'd0} && pf_set[7:1] == 7'd0);
    assume (touch_valid == 2'b00);
    // The buffer gives an unheld victim, and a move is asked for only when a
    // packet takes a buffer line, which is a use
    assume (!(pb_held[pb_victim]) || (pb_held == 2'b11));
    assume (!(|mv_req) || pb_use_any);
    assume (!(lk_fire && pb_use_any));
    // A buffer line is protected only while F2's packet waits, and used
    // only when it is accepted
    assume (!(|pb_protect) || !pb_use_any);
    assume (mv_data == 256'd0);
    // A pending line is valid in the buffer, so the only record that can
    // hold it is the refill that wrote it into its own buffer line
    assume (pb_pend_line[49:2] == 48'd0 && pb_pend_set[7:1] == 7'd0);
    for (int i = 0; i < 2; i++)
      assume (!pb_pend_valid || !live[i] || u_miss.line_reg[i*50+:50] != pb_pend_line ||
              (u_miss.to_buffer_reg[i] && !u_miss.stale_reg[i] &&
               u_miss.entry_reg[i] == pb_pend_entry));
  end

  // ONE RECORD PER LINE
  always @(posedge clk) begin
    if (!rst) begin
      assert (!(live[0] && live[1] && u_miss.line_reg[49:0] == u_miss.line_reg[99:50]));
      assert (!(live[0] && move_live && u_miss.line_reg[49:0] == u_miss.mv_line_reg));
      assert (!(live[1] && move_live && u_miss.line_reg[99:50] == u_miss.mv_line_reg));
    end
  end

  // ONE RESPONSE PER REQUEST
  // Beats an ID still owes, and how many of them belong to reclaimed
  // requests and are discarded. An AR goes out only on an ID whose older
  // bursts are all discarded, and an MSHR leaves its burst only by a reclaim.
  wire [3:0] owed0 = {outstanding[0], 1'b0} - {3'd0, first_seen[0]};
  wire [3:0] owed1 = {outstanding[1], 1'b0} - {3'd0, first_seen[1]};
  wire [3:0] drain0 = {1'b0, u_miss.drain_reg[2:0]};
  wire [3:0] drain1 = {1'b0, u_miss.drain_reg[5:3]};

  always @(posedge clk) begin
    if (!rst) begin
      assert (!ar_fire || (m_axi_arid[3:1] == 3'd0 &&
                           (m_axi_arid[0] ? owed1 == drain1 : owed0 == drain0)));
      assert (drain0 <= owed0 && drain1 <= owed1);
      assert (owed0 == drain0 || u_miss.state_reg[2:0] == ST_DATA);
      assert (owed1 == drain1 || u_miss.state_reg[5:3] == ST_DATA);
    end
  end

  // A DISCARDED BEAT WRITES NOTHING
  always @(posedge clk) begin
    if (!rst) begin
      assert (!(u_miss.drop_pop && (u_miss.wr_fire || pb_wr_en || (|done_error) ||
                                    ((fill_data_we || fill_tag_we || fill_valid_set) && !fill_move))));
    end
  end

  // NO STALE LINE MADE VALID AFTER FENCE.I
  always @(posedge clk) begin
    if (!rst) begin
      assert (!(fill_valid_set && !fill_move && (fencei || fenced[fill_id])));
      assert (!(fill_valid_set && fill_move && (fencei || move_fenced)));
      assert (!(pb_wr_en && pb_wr_set_valid && (fencei || fenced[fill_id])));
    end
  end

  // INDUCTION INVARIANTS
  // The properties above close by k-induction only with these, which tie the
  // MSHRs, the beat buffer and the AR lock to the L2 model. They are proved
  // along with the properties.
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_AR = 3'd2;
  localparam [2:0] ST_DONE = 3'd4;
  localparam BEAT_DROP = 260;  // fields of a beat buffer entry
  localparam BEAT_ID = 259;
  localparam BEAT_GEN = 257;

  wire [1:0] rbeat = u_miss.u_mshr.rbeat_reg;
  wire [1:0] rboth = u_miss.u_mshr.rboth_reg;
  wire [1:0] beat_written = u_miss.beat_reg;
  wire [3:0] gen = u_miss.gen_reg;
  wire [1:0] beat_count = u_miss.u_beat.u_beat_buf.count_reg;
  wire beat_rd = u_miss.u_beat.u_beat_buf.rd_idx_reg;
  wire beat_wr = u_miss.u_beat.u_beat_buf.wr_idx_reg;
  wire [260:0] beat_entry0 = {
    u_miss.u_beat.u_beat_buf.entry_top_reg[0], u_miss.u_beat.u_beat_buf.entry_reg[0]
  };
  wire [260:0] beat_entry1 = {
    u_miss.u_beat.u_beat_buf.entry_top_reg[1], u_miss.u_beat.u_beat_buf.entry_reg[1]
  };
  wire lock = u_miss.u_mshr.u_ar.lock_reg;
  wire lock_idx = u_miss.u_mshr.u_ar.lock_idx_reg;

  // valid entries of the beat buffer
  wire entry0_valid = (beat_count == 2'd2) || (beat_count == 2'd1 && beat_rd == 1'b0);
  wire entry1_valid = (beat_count == 2'd2) || (beat_count == 2'd1 && beat_rd == 1'b1);

  // beats of the MSHR's own burst that are still to arrive, and in the buffer
  function automatic [1:0] own_owed(input [2:0] state, input has_one, input has_both);
    own_owed = (state == ST_DATA) ? (2'd2 - {1'b0, has_one} - {1'b0, has_both}) : 2'd0;
  endfunction

  function automatic [1:0] own_buffered(input [2:0] state, input has_one, input has_both,
                                        input written);
    own_buffered = (state == ST_DATA) ?
        ({1'b0, has_one} + {1'b0, has_both} - {1'b0, written}) : 2'd0;
  endfunction

  function automatic own_entry(input valid, input [260:0] entry, input id, input [1:0] id_gen);
    own_entry = valid && !entry[BEAT_DROP] && entry[BEAT_ID] == id &&
        entry[BEAT_GEN+:2] == id_gen;
  endfunction

  // re-arms of the entry's MSHR since the beat was accepted
  function automatic [1:0] entry_age(input [260:0] entry, input [3:0] gens);
    entry_age = gens[entry[BEAT_ID]*2+:2] - entry[BEAT_GEN+:2];
  endfunction

  wire head_valid = beat_count != 2'd0;
  wire [260:0] head_entry = beat_rd ? beat_entry1 : beat_entry0;
  wire [2:0] st0 = u_miss.state_reg[2:0];
  wire [2:0] st1 = u_miss.state_reg[5:3];
  wire [1:0] in_buffer0 = {1'b0, own_entry(entry0_valid, beat_entry0, 1'b0, gen[1:0])} +
      {1'b0, own_entry(entry1_valid, beat_entry1, 1'b0, gen[1:0])};
  wire [1:0] in_buffer1 = {1'b0, own_entry(entry0_valid, beat_entry0, 1'b1, gen[3:2])} +
      {1'b0, own_entry(entry1_valid, beat_entry1, 1'b1, gen[3:2])};

  always @(posedge clk) begin
    if (!rst) begin
      // beat buffer pointers
      assert (beat_count <= 2'd2);
      assert (beat_wr == (beat_rd ^ (beat_count == 2'd1)));
      // owed beats are the drain count and the rest of the own burst
      assert (owed0 == drain0 + {2'd0, own_owed(st0, rbeat[0], rboth[0])});
      assert (owed1 == drain1 + {2'd0, own_owed(st1, rbeat[1], rboth[1])});
      // own beats accepted and written
      assert (!rboth[0] || rbeat[0]);
      assert (!rboth[1] || rbeat[1]);
      assert (!(st0 == ST_CHECK || st0 == ST_AR) || (!rbeat[0] && !beat_written[0]));
      assert (!(st1 == ST_CHECK || st1 == ST_AR) || (!rbeat[1] && !beat_written[1]));
      assert (st0 != ST_DATA || !beat_written[0] || rbeat[0]);
      assert (st1 != ST_DATA || !beat_written[1] || rbeat[1]);
      assert (st0 != ST_DONE || (rboth[0] && beat_written[0]));
      assert (st1 != ST_DONE || (rboth[1] && beat_written[1]));
      assert (st0 <= ST_DONE && st1 <= ST_DONE);
      // own beats waiting in the buffer
      assert (in_buffer0 == own_buffered(st0, rbeat[0], rboth[0], beat_written[0]));
      assert (in_buffer1 == own_buffered(st1, rbeat[1], rboth[1], beat_written[1]));
      // No bound on how far a waiting beat falls behind is needed: a re-arm
      // that steps the generation waits while a beat of its ID one
      // generation ahead is in the buffer, so the own-beat counts above
      // carry the step.
      // the locked AR belongs to an MSHR that presents it
      assert (!lock || (lock_idx ? st1 : st0) == ST_AR);
      // reclaim candidates
      assert (!u_miss.reclaim_reg[0] || ((st0 == ST_AR || st0 == ST_DATA) &&
                                         !u_miss.demand_reg[0] && !rbeat[0] && drain0 <= 4'd5));
      assert (!u_miss.reclaim_reg[1] || ((st1 == ST_AR || st1 == ST_DATA) &&
                                         !u_miss.demand_reg[1] && !rbeat[1] && drain1 <= 4'd5));
      // a fence.i leaves its stale mark from the cycle after, when its
      // register stands in for it
      assert ((fenced & live & ~u_miss.stale_reg & ~{2{u_miss.fencei_reg}}) == 2'b00);
      assert (!move_fenced || !move_live || u_miss.fencei_reg);
    end
  end

  // COVERS
  wire ar_reused = ar_fire && (m_axi_arid[0] ? drain1 : drain0) != 4'd0;

  always @(posedge clk) begin
    if (!rst) begin
      cover ((u_miss.rearm_now & u_miss.data_st) != 2'b00);
      cover ((u_miss.reclaim_now & u_miss.data_st) != 2'b00);
      cover (ar_reused);
      cover (u_miss.drop_pop);
      cover (head_valid && !head_entry[BEAT_DROP] && entry_age(head_entry, gen) != 2'd0);
      cover (fill_valid_set && !fill_move);
    end
  end

  generate
    if (VARIANT != 0) begin : g_move_cover
      always @(posedge clk) begin
        if (!rst) begin
          cover (fill_valid_set && fill_move);
          cover (pb_wr_en && pb_wr_set_valid);
          // a refill that a buffer use made stale re-armed after its AR
          cover ((u_miss.rearm_now & u_miss.data_st & $past(u_miss.pb_cancel)) != 2'b00);
        end
      end
    end
  endgenerate

endmodule
