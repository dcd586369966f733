`timescale 1ns / 1ps

module tb_deliver;
  import deliver_ref_pkg::*;
  import deliver_model_pkg::*;

  localparam int FTQ_ENTRIES = 8;
  localparam int IDX_W = 3;
  localparam int LANES = 8;
  localparam logic [63:0] BASE = 64'h0000_0000_8000_0000;
  localparam int MEM_BYTES = 16384;
  localparam int PAGE_BYTES = 4096;
  localparam logic [63:0] FAULT_PAGE = BASE + 2 * PAGE_BYTES;  // page fault on the whole page

  typedef logic [IDX_W:0] ptr_t;

  // DUT PORTS
  logic clk = 0;
  logic rst = 1;
  logic ic_pkt_valid = 0;
  logic dl_pkt_ready;
  ptr_t ic_pkt_ptr = 0;
  logic [63:0] ic_pkt_start = 0;
  logic [255:0] ic_pkt_data = 0;
  logic [1:0] ic_pkt_fault_lo = 0;
  logic [1:0] ic_pkt_fault_hi = 0;
  logic ic_pkt_whole = 1;
  logic ftq_flush_all = 0;
  logic ftq_partial_flush = 0;
  ptr_t ftq_partial_flush_ptr = 0;
  ptr_t dl_d1_ptr;
  logic dl_d2_load;
  logic [63:0] ftq_d1_start;
  logic ftq_d1_taken;
  logic [3:0] ftq_d1_offset;
  logic [63:0] ftq_d1_target;
  logic [63:0] ftq_d2_target;
  logic dl_pd_valid;
  ptr_t dl_pd_ptr;
  logic [1:0] dl_pd_br_valid;
  logic [7:0] dl_pd_br_offset;
  logic [5:0] dl_pd_br_cfi;
  logic [127:0] dl_pd_br_target;
  logic dl_pd_br_more;
  logic dl_pdr_valid;
  logic ftq_pdr_ready = 0;
  ptr_t dl_pdr_ptr;
  logic dl_pdr_taken;
  logic [3:0] dl_pdr_offset;
  logic [2:0] dl_pdr_cfi;
  logic [63:0] dl_pdr_target;
  logic dl_ibuf_empty;
  logic m_dec_valid;
  logic m_dec_ready = 0;
  logic [7:0] m_dec_lane_valid;
  logic [255:0] m_dec_inst;
  logic [7:0] m_dec_rvc;
  logic [127:0] m_dec_raw;
  logic [511:0] m_dec_pc;
  logic [23:0] m_dec_ftq_idx;
  logic [31:0] m_dec_offset;
  logic [23:0] m_dec_cfi;
  logic [7:0] m_dec_pred_taken;
  logic [511:0] m_dec_pred_target;
  logic [15:0] m_dec_fault;
  logic [7:0] m_dec_fault_upper;

  dmi_deliver #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (IDX_W)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .ic_pkt_valid     (ic_pkt_valid),
      .dl_pkt_ready     (dl_pkt_ready),
      .ic_pkt_ptr       (ic_pkt_ptr),
      .ic_pkt_start     (ic_pkt_start),
      .ic_pkt_data      (ic_pkt_data),
      .ic_pkt_fault_lo  (ic_pkt_fault_lo),
      .ic_pkt_fault_hi  (ic_pkt_fault_hi),
      .ic_pkt_whole     (ic_pkt_whole),
      .ftq_flush_all    (ftq_flush_all),
      .ftq_partial_flush(ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .dl_d1_ptr        (dl_d1_ptr),
      .dl_d2_load       (dl_d2_load),
      .ftq_d1_start     (ftq_d1_start),
      .ftq_d1_taken     (ftq_d1_taken),
      .ftq_d1_offset    (ftq_d1_offset),
      .ftq_d1_target    (ftq_d1_target),
      .ftq_d2_target    (ftq_d2_target),
      .dl_pd_valid      (dl_pd_valid),
      .dl_pd_ptr        (dl_pd_ptr),
      .dl_pd_br_valid   (dl_pd_br_valid),
      .dl_pd_br_offset  (dl_pd_br_offset),
      .dl_pd_br_cfi     (dl_pd_br_cfi),
      .dl_pd_br_target  (dl_pd_br_target),
      .dl_pd_br_more    (dl_pd_br_more),
      .dl_pdr_valid     (dl_pdr_valid),
      .ftq_pdr_ready    (ftq_pdr_ready),
      .dl_pdr_ptr       (dl_pdr_ptr),
      .dl_pdr_taken     (dl_pdr_taken),
      .dl_pdr_offset    (dl_pdr_offset),
      .dl_pdr_cfi       (dl_pdr_cfi),
      .dl_pdr_target    (dl_pdr_target),
      .dl_ibuf_empty    (dl_ibuf_empty),
      .m_dec_valid      (m_dec_valid),
      .m_dec_ready      (m_dec_ready),
      .m_dec_lane_valid (m_dec_lane_valid),
      .m_dec_inst       (m_dec_inst),
      .m_dec_rvc        (m_dec_rvc),
      .m_dec_raw        (m_dec_raw),
      .m_dec_pc         (m_dec_pc),
      .m_dec_ftq_idx    (m_dec_ftq_idx),
      .m_dec_offset     (m_dec_offset),
      .m_dec_cfi        (m_dec_cfi),
      .m_dec_pred_taken (m_dec_pred_taken),
      .m_dec_pred_target(m_dec_pred_target),
      .m_dec_fault      (m_dec_fault),
      .m_dec_fault_upper(m_dec_fault_upper)
  );

  always #5 clk = ~clk;

  // MEMORY IMAGE AND FAULT MAP
  logic [7:0] mem[MEM_BYTES];
  int line_fault[MEM_BYTES/64];

  function automatic int image_index(logic [63:0] addr);
    return int'(addr[13:0]);
  endfunction

  function automatic int fault_of(logic [63:0] addr);
    return line_fault[addr[13:6]];
  endfunction

  function automatic void put16(logic [63:0] addr, logic [15:0] value);
    mem[image_index(addr)]   = value[7:0];
    mem[image_index(addr+1)] = value[15:8];
  endfunction

  function automatic void put32(logic [63:0] addr, logic [31:0] value);
    put16(addr, value[15:0]);
    put16(addr + 2, value[31:16]);
  endfunction

  // Bytes of a faulting line are undefined, so they are filled with noise.
  function automatic logic [255:0] window_at(logic [63:0] start);
    logic [255:0] w;
    for (int n = 0; n < 32; n++) begin
      logic [63:0] a = start + n;
      w[8*n+:8] = (fault_of(a) != 0) ? 8'($urandom) : mem[image_index(a)];
    end
    return w;
  endfunction

  function automatic logic [15:0] random_rvc();
    logic [15:0] v = 16'($urandom);
    if (v[1:0] == 2'b11) v[1:0] = 2'($urandom_range(0, 2));
    return v;
  endfunction

  function automatic logic [31:0] random_jal(int span);
    int offset = 2 * $urandom_range(0, span) - span;
    int regs[4] = '{0, 1, 5, 9};
    return enc_j(offset, regs[$urandom_range(0, 3)]);
  endfunction

  function automatic logic [15:0] enc_cj(int offset);
    logic [11:0] i = 12'(offset);
    return {3'b101, i[11], i[4], i[9:8], i[10], i[6], i[7], i[3:1], i[5], 2'b01};
  endfunction

  task automatic fill_image();
    int addr = 0;
    while (addr < MEM_BYTES) begin
      int pick = $urandom_range(0, 99);
      logic [63:0] a = BASE + addr;
      // Dense RVC makes most blocks take two D2 cycles
      if (skid_mode && $urandom_range(0, 99) < 60) pick = 0;
      if (pick < 35) begin
        put16(a, random_rvc());
        addr += 2;
      end else if (pick < 40) begin
        // c.j, c.beqz and c.jr with short reach
        logic [15:0] v;
        case ($urandom_range(
            0, 2
        ))
          0: v = {3'b101, 11'($urandom) & 11'h0ff, 2'b01};
          1: v = {3'b110, 11'($urandom), 2'b01};
          default: v = {4'b1000, 5'($urandom_range(1, 5)), 5'd0, 2'b10};
        endcase
        put16(a, v);
        addr += 2;
      end else if (pick < 50) begin
        put32(a, random_jal(512));
        addr += 4;
      end else if (pick < 56) begin
        put32(a, enc_b(
              2 * $urandom_range(
                  0, 128
              ) - 128,
              $urandom_range(
                  0, 31
              ),
              $urandom_range(
                  0, 31
              ),
              $urandom_range(
                  0, 1) ? 0 : 5
              ));
        addr += 4;
      end else if (pick < 60) begin
        int regs[4] = '{0, 1, 5, 12};
        put32(a, enc_i(0, regs[$urandom_range(0, 3)], 0, regs[$urandom_range(0, 3)], 'h67));
        addr += 4;
      end else begin
        logic [31:0] w = $urandom;
        w[1:0] = 2'b11;
        if (w[6:2] == 5'b11011 || w[6:2] == 5'b11001 || w[6:2] == 5'b11000) w[6:2] = 5'b00100;
        put32(a, w);
        addr += 4;
      end
    end
  endtask

  // FTQ EXIT TABLE
  exit_t ftq_exit[FTQ_ENTRIES];
  logic [63:0] ftq_start[FTQ_ENTRIES];

  // The exit of the block in D1 is read in the same cycle, and the target that D2 hands to
  // the buffer is a register of the FTQ that follows D2's load. No entry of the table changes
  // while its block is in D1, so the stand-in needs no P3 bypass.
  always_comb begin
    ftq_d1_taken = ftq_exit[dl_d1_ptr[IDX_W-1:0]].taken;
    ftq_d1_offset = 4'(ftq_exit[dl_d1_ptr[IDX_W-1:0]].offset);
    ftq_d1_target = ftq_exit[dl_d1_ptr[IDX_W-1:0]].target;
    ftq_d1_start = ftq_start[dl_d1_ptr[IDX_W-1:0]];
  end

  always @(posedge clk) if (dl_d2_load) ftq_d2_target <= ftq_d1_target;

  // PLAN OF BLOCKS
  typedef struct {
    ptr_t ptr;
    logic [63:0] start;
    logic [255:0] data;
    int fault_lo;
    int fault_hi;
    bit whole;
    bit wrong_path;
    bit long_block;  // more than 8 lanes
  } packet_t;

  typedef struct {
    packet_t packet;
    exit_t   predicted;
    result_t result;
  } plan_t;

  typedef struct {
    ptr_t ptr;
    records_t records;
  } pd_t;

  typedef struct {
    logic [IDX_W-1:0] idx;
    lane_t lane;
  } expect_t;

  packet_t packets[$];
  expect_t expect_lanes[$];
  pd_t expect_pd[$];
  bit waiting_pdr = 0;
  int pdr_full_left = 0;  // cycles the FTQ stays full behind a correcting youngest entry
  int pdr_taken_at = -100;
  bit pdr_long_expected;
  bit plan_fall_through = 0;  // the next planned block is predicted to fall through
  bit plan_short = 0;  // the next planned block comes without its second line
  ptr_t pdr_ptr_expected;
  exit_t pdr_exit_expected;
  logic [63:0] pdr_target_expected;
  logic [63:0] next_start;
  ptr_t next_ptr = 0;
  bit pend_state = 0;
  logic [15:0] pend_parcel_state;
  int errors = 0;
  int max_errors;  // the run stops here, so a broken design does not run to the end
  bit skid_mode = 0;  // stalls in D2 with packets behind, flushes of every kind around them
  bit stream_phase = 0;  // short perfect blocks after the redirect, one a cycle

  // L1I OFFER STATE
  bit offered_any = 0;  // a packet of this path has been offered
  ptr_t youngest_offered;
  bit offer_held = 0;  // the packet offered in the last cycle was not taken
  int hold_until = 0;  // no packet younger than hold_ptr before this cycle
  int override_at = -100;
  ptr_t hold_ptr;

  function automatic bit is_younger(ptr_t a, ptr_t b);
    ptr_t distance = a - b;
    return distance != 0 && distance <= FTQ_ENTRIES;
  endfunction

  // COVERAGE
  int cover_blocks = 0;
  int cover_corrections[3];
  int cover_pend = 0;
  int cover_fault_cross_block = 0;
  int cover_fault_upper = 0;
  int cover_fault_start = 0;
  int cover_fault_skipped = 0;
  int cover_long_blocks = 0;
  int cover_overrides = 0;
  int cover_redirects = 0;
  int cover_latency = 0;
  int cover_resets = 0;
  int cover_full_buffer = 0;
  int cover_pdr_stall = 0;
  int cover_skid[4];  // full at a correction, flush of every block, override flush; drained
  int cover_correct_two = 0;
  int cover_short = 0;  // packets without their second line
  int cover_short_cut = 0;  // and corrected to the first line's end
  int cover_short_planned = 0;
  int cover_short_pend = 0;  // and left the pending half in the first line's last halfword
  int lanes_checked = 0;
  // A packet taken in the cycle D2 stalls or corrects, with D1 full, goes into the skid entry.
  // These count, from the stimulus and the ports, flushes that come just after two packets
  // were taken in a row, where the second may be in the skid entry.
  int cover_row20_planned = 0;
  int cover_row20 = 0;  // corrections of blocks that deliver more than 8 lanes
  int cover_skid_correction = 0;
  int cover_skid_redirect = 0;
  int cover_skid_fence = 0;
  int cover_skid_override = 0;
  int cover_skid_long = 0;
  int cover_fences = 0;
  int cover_streams = 0;
  bit accepted_before[3];  // packets taken one, two and three cycles ago
  bit long_before[3];  // and whether each was a correct-path block of over 8 lanes
  bit pdr_valid_before = 0;
  int flush_before[2];  // kind of the full flush one and two cycles ago, 0 for none
  bit skid_full_before;
  bit last_taken_long = 0;  // the latest packet taken is a correct-path block of over 8 lanes

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, text);
  endfunction

  function automatic exit_t fall_through();
    exit_t x = '{0, 15, CFI_NONE, 64'd0};
    return x;
  endfunction

  // A prediction that is right, near right or wrong.
  function automatic exit_t choose_prediction(logic [63:0] start, logic [255:0] data, int lo,
                                              int hi);
    result_t perfect = run_block(
        start, data, lo, hi, 1, pend_state, pend_parcel_state, fall_through()
    );
    exit_t p = perfect.final_exit;
    int pick = $urandom_range(0, 99);
    if (pick < 60) return p;
    if (pick < 72 && perfect.records.count > 0 && !p.taken) begin
      p = '{1, perfect.records.offset[0], perfect.records.cfi[0], perfect.records.target[0]};
      if (!direct(p.cfi)) p.target = {$urandom, $urandom} & ~64'd1;
      return p;
    end
    if (pick < 80 && p.taken) begin
      p.target = p.target + 2 * $urandom_range(1, 8);
      return p;
    end
    p.taken  = $urandom_range(0, 1);
    p.offset = $urandom_range(0, 15);
    p.target = start + 2 * $urandom_range(0, 300);
    return p;
  endfunction

  function automatic packet_t make_packet(ptr_t ptr, logic [63:0] start, bit wrong_path);
    packet_t k;
    logic [63:0] next_line = {start[63:6], 6'd0} + 64;
    k.ptr = ptr;
    k.start = start;
    k.data = window_at(start);
    k.fault_lo = fault_of(start);
    k.fault_hi = (start[5:0] > 32) ? fault_of(next_line) : ($urandom_range(0, 3) == 0 ? 1 : 0);
    k.whole = 1;
    k.wrong_path = wrong_path;
    return k;
  endfunction

  // A packet without its second line, as the L1I hands over for a block that
  // ends in its first line when that line misses. The bytes past the first
  // line are noise.
  function automatic packet_t cut_packet(packet_t k);
    int room = 64 - int'(k.start[5:0]);
    k.whole = 0;
    for (int n = room; n < 32; n++) k.data[8*n+:8] = 8'($urandom);
    return k;
  endfunction

  // Plans the next block of the path and queues what it must deliver.
  function automatic void plan_block(bit force_perfect);
    plan_t b;
    int room;
    b.packet = make_packet(next_ptr, next_start, 0);
    room = 64 - int'(next_start[5:0]);
    b.predicted = plan_fall_through ? fall_through() : force_perfect ? run_block(
        next_start,
        b.packet.data,
        b.packet.fault_lo,
        b.packet.fault_hi,
        1,
        pend_state,
        pend_parcel_state,
        fall_through()
    ).final_exit : choose_prediction(
        next_start, b.packet.data, b.packet.fault_lo, b.packet.fault_hi
    );
    if (plan_short) begin
      // Predicted taken at an offset in the first line where no control flow ends
      b.predicted = '{1, $urandom_range(0, room / 2 - 1), CFI_NONE, next_start + 64'd256};
      b.packet = cut_packet(b.packet);
      cover_short_planned++;
    end else if (room < 32 && room > 2 && b.packet.fault_lo == 0 && b.packet.fault_hi == 0 &&
                 b.predicted.offset < room / 2 && $urandom_range(0, 3) == 0) begin
      b.packet = cut_packet(b.packet);
    end
    b.result = run_block(
        next_start,
        b.packet.data,
        b.packet.fault_lo,
        b.packet.fault_hi,
        b.packet.whole,
        pend_state,
        pend_parcel_state,
        b.predicted
    );
    if (!b.packet.whole) begin
      cover_short++;
      if (b.result.corrected && !b.result.final_exit.taken &&
          b.result.final_exit.offset == room / 2 - 1)
        cover_short_cut++;
      if (b.result.pend) cover_short_pend++;
    end
    plan_fall_through = 0;
    plan_short = 0;
    b.packet.long_block = b.result.lanes.size() > 8;
    ftq_exit[next_ptr[IDX_W-1:0]] = b.predicted;
    ftq_start[next_ptr[IDX_W-1:0]] = next_start;
    packets.push_back(b.packet);
    foreach (b.result.lanes[n]) expect_lanes.push_back('{next_ptr[IDX_W-1:0], b.result.lanes[n]});
    expect_pd.push_back('{next_ptr, b.result.records});
    cover_blocks++;
    if (b.result.lanes.size() > 8) cover_long_blocks++;
    if (pend_state) cover_pend++;
    foreach (b.result.lanes[n]) begin
      if (b.result.lanes[n].fault != 0) begin
        if (b.result.lanes[n].upper && b.result.lanes[n].pc == next_start - 2)
          cover_fault_cross_block++;
        else if (b.result.lanes[n].upper) cover_fault_upper++;
        else if (b.result.lanes[n].pc == next_start) cover_fault_start++;
      end
    end
    if ((b.packet.fault_lo != 0 || (b.packet.fault_hi != 0 && next_start[5:0] > 32)) &&
        (b.result.lanes.size() == 0 || b.result.lanes[$].fault == 0))
      cover_fault_skipped++;

    pend_state = b.result.pend;
    pend_parcel_state = b.result.pend_parcel;
    if (b.result.corrected) begin
      // Wrong-path blocks follow until the correction is taken.
      logic [63:0] wrong = b.predicted.taken ? b.predicted.target :
          next_start + 2 * (b.predicted.offset + 1);
      int fillers = $urandom_range(0, 2);
      // Two wrong-path packets keep D1 and the incoming port busy in the correcting cycle
      if (skid_mode && $urandom_range(0, 3) != 0) fillers = 2;
      waiting_pdr = 1;
      // The FTQ holds a correction back only when it is full and the corrected
      // block is its youngest entry, until a commit frees a slot.
      if (fillers == 0 && $urandom_range(0, 1) == 1) pdr_full_left = $urandom_range(1, 12);
      pdr_ptr_expected = next_ptr;
      pdr_exit_expected = b.result.final_exit;
      pdr_long_expected = b.packet.long_block;
      if (b.result.final_exit.cfi == CFI_JUMP || b.result.final_exit.cfi == CFI_CALL)
        cover_corrections[0]++;
      if (!b.result.final_exit.taken) cover_corrections[1]++;
      if (b.result.final_exit.taken && b.result.final_exit.offset == b.predicted.offset)
        cover_corrections[2]++;
      for (int n = 1; n <= fillers; n++) begin
        packet_t w = make_packet(next_ptr + ptr_t'(n), wrong, 1);
        ftq_exit[w.ptr[IDX_W-1:0]] = fall_through();
        packets.push_back(w);
        wrong += 32;
      end
    end
    next_start = b.result.next_start;
    next_ptr   = next_ptr + 1'b1;
  endfunction

  // Starts a new path, as a backend redirect does.
  function automatic void new_path(logic [63:0] start);
    packets.delete();
    offered_any = 0;
    offer_held = 0;
    hold_until = 0;
    expect_lanes.delete();
    expect_pd.delete();
    waiting_pdr = 0;
    pend_state = 0;
    next_start = start;
    next_ptr = next_ptr + ptr_t'($urandom_range(1, 3));
  endfunction

  // DIRECTED STARTS
  // Redirect targets and the code placed there for the corner cases.
  int scenario_count = 0;
  bit latency_mode = 0;
  bit trace = 0;
  logic [63:0] sweep[$];

  function automatic logic [63:0] redirect_target(output bit perfect);
    logic [63:0] s;
    int pick = $urandom_range(0, 6);
    perfect = 0;
    stream_phase = 0;
    if (skid_mode && sweep.size() == 0) begin
      int choice = $urandom_range(0, 9);
      if (choice < 4) begin
        // 16 RVC instructions with a c.j at the tenth, predicted to fall through, so the
        // correction comes in the first of two D2 cycles
        s = BASE + 64 * $urandom_range(20, 60) + 2 * $urandom_range(0, 31);
        for (int n = 0; n < 9; n++) put16(s + 2 * n, 16'h0505);
        put16(s + 18, enc_cj(2 * $urandom_range(2, 60)));
        for (int n = 10; n < 16; n++) put16(s + 2 * n, 16'h0585);
        plan_fall_through = 1;
        cover_row20_planned++;
        return s;
      end
      if (choice < 6) begin
        // 12 blocks of eight 32-bit instructions with no control flow, one a cycle
        s = BASE + 64 * $urandom_range(70, 90);
        for (int n = 0; n < 96; n++) put32(s + 4 * n, 32'h00150513);
        perfect = 1;
        stream_phase = 1;
        return s;
      end
    end
    if (sweep.size() > 0) begin
      s = sweep.pop_front();
      if (s[5:0] == 6'd62) put32(s, 32'h00108093);
      perfect = 1;
      return s;
    end
    case (pick)
      0: begin
        // 32-bit instruction straddling two blocks and into the faulting page
        s = FAULT_PAGE - 32;
        for (int n = 0; n < 15; n++) put16(s + 2 * n, 16'h0001);
        put32(FAULT_PAGE - 2, 32'h00208113);
        perfect = 1;
      end
      1: begin
        // straddle into a faulting line inside one block
        s = BASE + 64 * 9 - 6;
        put16(s, 16'h0001);
        put16(s + 2, 16'h4501);
        put32(s + 4, 32'h00308193);
        perfect = 1;
      end
      2: begin
        // the block exits before the faulting line
        s = BASE + 64 * 9 - 20;
        for (int n = 0; n < 10; n++) put16(s + 2 * n, 16'h0001);
        put16(s + 6, 16'hA8A1);  // c.j
        perfect = 1;
      end
      3: begin
        // straddle across the page boundary without a fault
        s = BASE + PAGE_BYTES - 32;
        put32(BASE + PAGE_BYTES - 2, 32'h00408213);
      end
      4: begin
        // RVC code to the end of the line, in half the cases with a 32-bit
        // instruction in its last halfword, in a packet without the next line.
        // The L1I never cuts a block that starts in the last halfword.
        logic [63:0] line_end;
        s = BASE + 64 * $urandom_range(30, 60) + 2 * $urandom_range(17, 30);
        line_end = {s[63:6], 6'd0} + 64;
        for (logic [63:0] a = s; a < line_end; a += 2) put16(a, 16'h0505);
        if ($urandom_range(0, 1) == 1) put32(line_end - 2, 32'h00108093);
        plan_short = 1;
        perfect = 1;
      end
      default: s = BASE + 2 * $urandom_range(0, MEM_BYTES / 2 - 1);
    endcase
    return s;
  endfunction

  // MAIN LOOP
  int cycle = 0;
  int redirect_at = -100;
  int next_redirect = 60;
  bit redirect_perfect = 0;
  logic [63:0] redirect_start;
  int stall_left = 0;
  int reset_left = 0;
  bit in_reset = 0;
  int blocks_limit;
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks_limit)) blocks_limit = 4000;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 100;
    latency_mode = $test$plusargs("latency");
    skid_mode = $test$plusargs("skid");
    trace = $test$plusargs("trace");
    process::self().srandom(seed);

    fill_image();
    foreach (line_fault[n]) line_fault[n] = 0;
    for (int n = 0; n < PAGE_BYTES / 64; n++) line_fault[(2*PAGE_BYTES)/64+n] = 1;
    line_fault[9]   = 2;
    line_fault[100] = 2;
    line_fault[200] = 2;
    foreach (ftq_exit[n]) ftq_exit[n] = fall_through();

    if (latency_mode) begin
      for (int h = 0; h < 32; h++) sweep.push_back(BASE + 64 * 20 + 2 * h);
      sweep.push_back(BASE + PAGE_BYTES - 2);
      sweep.push_back(BASE + 2 * PAGE_BYTES - 2);
      blocks_limit = 1000000;
    end

    next_start = BASE;
    repeat (3) @(negedge clk);
    rst = 0;

    forever begin
      @(negedge clk);
      cycle++;
      drive_cycle();
      #1;
      sample_cycle();
      if (latency_mode ? (sweep.size() == 0 && cycle > redirect_at + 10) : cover_blocks >= blocks_limit)
        break;
      if (cycle > 400000) begin
        error("run did not finish");
        break;
      end
      if (errors >= max_errors) break;
    end
    finish_run();
  end

  // INPUTS FOR THIS CYCLE
  localparam int STREAM_CYCLES = 12;
  bit   flush_all_now;
  bit   fence_now;
  bit   fence_idle = 0;  // between a fence and its redirect
  int   fence_redirect_at = -1;
  bit   backpressure_phase = 0;
  int   phase_end = 0;
  bit   override_now;
  ptr_t override_ptr;

  task automatic drive_cycle();
    int since = cycle - redirect_at;
    int quiet;
    bit pdr_take;
    bit stalled = 1;  // D2 does not take the block in D1 in this cycle
    if (stream_phase && since > STREAM_CYCLES + 2) stream_phase = 0;
    quiet = stream_phase ? STREAM_CYCLES + 2 : 6;
    flush_all_now = 0;
    fence_now = 0;
    override_now  = 0;

    // Reset in mid-traffic. The L1I offers nothing while it is in reset.
    if (reset_left == 0 && !latency_mode && since > quiet && $urandom_range(0, 599) == 0) begin
      reset_left = $urandom_range(1, 3);
      cover_resets++;
    end
    in_reset = reset_left > 0;
    if (in_reset) begin
      reset_left--;
      rst = 1;
      ftq_flush_all = 0;
      ftq_partial_flush = 0;
      ftq_pdr_ready = 1'($urandom_range(0, 1));
      m_dec_ready = 1'($urandom_range(0, 1));
      ic_pkt_valid = 0;
      offer_held = 0;
      pdr_full_left = 0;
      return;
    end
    rst = 0;

    // Backend redirect, in skid mode sometimes a fence first. The fence flushes delivery, the
    // L1I offers nothing more, and the redirect that follows comes 1 to 4 cycles later.
    // In skid mode the flush waits a few cycles for a packet taken in the cycle before and one
    // about to be taken, so that the flush often meets a packet behind a stalled D1.
    stalled = !dl_d2_load;
    if (fence_idle) begin
      if (cycle == fence_redirect_at) flush_all_now = 1;
    end else if (cycle >= next_redirect && !waiting_pdr && since > quiet &&
                 (!skid_mode || (accepted_before[0] && dl_pkt_ready && stalled && packets.size() > 0) ||
                  cycle > next_redirect + 20)) begin
      flush_all_now = 1;
      next_redirect = cycle + (latency_mode ? 30 : skid_mode ? $urandom_range(12, 60) :
          $urandom_range(20, 200));
      if (skid_mode && $urandom_range(0, 99) < 40) begin
        fence_now = 1;
        fence_redirect_at = cycle + $urandom_range(1, 4);
      end
    end

    // Registered flush of an override. The overriding block was written by P1
    // at least two cycles ago, after every block that fetch has offered, so the
    // flush names the youngest offered block or one not yet offered. Only a
    // P3 override of the block that P2 overrode can follow in the next cycle.
    if (!flush_all_now && !fence_idle && !waiting_pdr && !dl_pdr_valid && offered_any &&
        since > quiet && cycle - pdr_taken_at > 2) begin
      if (cycle == override_at + 1) begin
        if ($urandom_range(0, 99) < 20) begin
          override_now = 1;
          override_ptr = hold_ptr;
        end
      end else if (cycle > override_at + 1 && ($urandom_range(0, 99) < 3 ||
                   (skid_mode && !dl_pkt_ready && $urandom_range(0, 99) < 30))) begin
        override_now = 1;
        override_ptr = youngest_offered;
        if (packets.size() > 0 && $urandom_range(0, 1) == 1)
          override_ptr = packets[$urandom_range(0, packets.size() - 1)].ptr;
      end
    end
    if (override_now) begin
      override_at = cycle;
      hold_until  = cycle + 2;
      hold_ptr    = override_ptr;
    end

    ftq_flush_all         = flush_all_now;
    ftq_partial_flush     = 0;
    ftq_partial_flush_ptr = 0;

    // Correction handshake
    if (pdr_full_left > 0 && dl_pdr_valid) begin
      pdr_full_left--;
      ftq_pdr_ready = 0;
      cover_pdr_stall++;
    end else begin
      ftq_pdr_ready = !flush_all_now;
    end
    pdr_take = dl_pdr_valid && ftq_pdr_ready;
    if (pdr_take) begin
      ftq_partial_flush     = 1;
      ftq_partial_flush_ptr = dl_pdr_ptr;
    end else if (override_now) begin
      ftq_partial_flush     = 1;
      ftq_partial_flush_ptr = override_ptr;
    end

    // Decode backpressure in bursts. Skid mode alternates phases of heavy backpressure,
    // which fill the buffer, with phases of none, in which D2 stalls only on long blocks.
    if (skid_mode && cycle >= phase_end) begin
      backpressure_phase = !backpressure_phase;
      phase_end = cycle + $urandom_range(50, 300);
    end
    if (stall_left > 0) begin
      stall_left--;
      m_dec_ready = 0;
    end else if (skid_mode && !backpressure_phase) begin
      m_dec_ready = 1;
    end else begin
      m_dec_ready = $urandom_range(0, 99) < (skid_mode ? 40 : 80);
      if ($urandom_range(0, 199) == 0) stall_left = $urandom_range(5, 40);
    end
    if (latency_mode || since <= quiet) m_dec_ready = 1;

    // Packet offer. F2 holds its first packet two cycles after the F0 read of
    // a redirect, a correction or the boot block, keeps a packet that waits
    // for predecode, and withdraws one that the flush of its cycle drops,
    // which every queued packet is in a correction cycle. The blocks after an
    // override are read again from F0 in the flush cycle, so they reach F2
    // two cycles later.
    // In skid mode the L1I also hands over a packet in the cycle of a backend redirect or
    // fence, which the interface allows because F2's packet does not wait on the flush.
    while (packets.size() < 3 && !waiting_pdr && !flush_all_now && !fence_idle && since >= 2)
      plan_block(stream_phase);
    ic_pkt_valid = 0;
    if (packets.size() > 0 && (!flush_all_now || (skid_mode && !fence_idle)) && !fence_idle &&
        !pdr_take && since >= 2 && cycle - pdr_taken_at >= 2 &&
        !(cycle < hold_until && is_younger(packets[0].ptr, hold_ptr))) begin
      ic_pkt_valid = offer_held || (since == 2) || latency_mode || stream_phase ||
          ($urandom_range(0, 99) < (skid_mode ? 95 : 85));
      ic_pkt_ptr = packets[0].ptr;
      ic_pkt_start = packets[0].start;
      ic_pkt_data = packets[0].data;
      ic_pkt_fault_lo = 2'(packets[0].fault_lo);
      ic_pkt_fault_hi = 2'(packets[0].fault_hi);
      ic_pkt_whole = packets[0].whole;
    end
    if (ic_pkt_valid) begin
      offered_any = 1;
      youngest_offered = ic_pkt_ptr;
    end
  endtask

  // HANDSHAKES AT THE COMING EDGE
  task automatic sample_cycle();
    int since = cycle - redirect_at;
    if (trace)
      $display(
          "%0d: fa %0d fv %0d/%0d pkt %0d/%0d ptr %0d start %h | d1 %0d load %0d ftq %h | pdr %0d/%0d wait %0d | dec %0d/%0d %b",
          cycle,
          ftq_flush_all,
          ftq_partial_flush,
          ftq_partial_flush_ptr,
          ic_pkt_valid,
          dl_pkt_ready,
          ic_pkt_ptr,
          ic_pkt_start,
          dl_d1_ptr,
          dl_d2_load,
          ftq_d1_start,
          dl_pdr_valid,
          ftq_pdr_ready,
          waiting_pdr,
          m_dec_valid,
          m_dec_ready,
          m_dec_lane_valid
      );

    // Decode transfers
    if (m_dec_valid && m_dec_ready) begin
      for (int n = 0; n < LANES; n++) begin
        if (m_dec_lane_valid[n]) check_lane(n);
      end
    end

    // Redirect chain
    if (since == 2 && !(ic_pkt_valid && dl_pkt_ready))
      error("redirect packet not accepted in cycle 2");
    if (since >= 1 && since <= 4 && m_dec_valid)
      error($sformatf("decode valid %0d cycles after a redirect", since));
    if (since == 5) begin
      if (!m_dec_valid) error("no decode bundle in cycle 5 after a redirect");
      else if (m_dec_pc[63:0] != redirect_start) error("wrong first PC after a redirect");
      else cover_latency++;
    end

    // Predecode records
    if (dl_pd_valid) begin
      if (expect_pd.size() == 0) error("unexpected predecode record");
      else begin
        pd_t p = expect_pd.pop_front();
        check_pd(p);
      end
    end

    // Correction
    if (dl_pdr_valid && ftq_pdr_ready) begin
      if (!waiting_pdr) error("unexpected correction");
      else begin
        logic [63:0] t = pdr_exit_expected.target;
        if (dl_pdr_ptr != pdr_ptr_expected || dl_pdr_taken != pdr_exit_expected.taken ||
            dl_pdr_offset != 4'(pdr_exit_expected.offset) || dl_pdr_cfi != 3'(pdr_exit_expected.cfi) ||
            dl_pdr_target != t)
          error($sformatf(
                "correction ptr %0d taken %0d offset %0d cfi %0d target %h, expected %0d %0d %0d %0d %h",
                dl_pdr_ptr,
                dl_pdr_taken,
                dl_pdr_offset,
                dl_pdr_cfi,
                dl_pdr_target,
                pdr_ptr_expected,
                pdr_exit_expected.taken,
                pdr_exit_expected.offset,
                pdr_exit_expected.cfi,
                t
                ));
        ftq_exit[pdr_ptr_expected[IDX_W-1:0]] = pdr_exit_expected;
        if (pdr_long_expected) cover_row20++;
        waiting_pdr = 0;
        packets.delete();
        next_ptr = pdr_ptr_expected + 1'b1;
        pdr_taken_at = cycle;
        youngest_offered = pdr_ptr_expected;
      end
    end

    // Skid entry cases
    if (skid_mode) begin
      bit accepted_now = !in_reset && ic_pkt_valid && dl_pkt_ready;
      if (dl_pdr_valid && !pdr_valid_before && accepted_before[0] && accepted_before[1])
        cover_skid_correction++;
      if (flush_all_now && accepted_now && accepted_before[0]) begin
        if (fence_now) cover_skid_fence++;
        else cover_skid_redirect++;
      end
      if (override_now && accepted_before[0] && accepted_before[1]) cover_skid_override++;
      if (accepted_now && accepted_before[0] && packets.size() > 0 && packets[0].long_block &&
          !packets[0].wrong_path)
        cover_skid_long++;
      check_skid(accepted_now);
      accepted_before[2] = accepted_before[1];
      accepted_before[1] = accepted_before[0];
      accepted_before[0] = accepted_now;
      long_before[2] = long_before[1];
      long_before[1] = long_before[0];
      long_before[0] = accepted_now && packets.size() > 0 && packets[0].long_block &&
          !packets[0].wrong_path;
      pdr_valid_before = dl_pdr_valid;
    end

    // One block a cycle while short blocks stream
    if (stream_phase && since >= 2 && since < 2 + STREAM_CYCLES) begin
      if (!(ic_pkt_valid && dl_pkt_ready))
        error($sformatf("stream: packet not taken %0d cycles after the redirect", since));
      if (since >= 5 && !(m_dec_valid && &m_dec_lane_valid))
        error($sformatf("stream: no full bundle %0d cycles after the redirect", since));
      if (since == 1 + STREAM_CYCLES) cover_streams++;
    end

    // Packet accepted
    if (ic_pkt_valid && dl_pkt_ready && packets.size() > 0) begin
      last_taken_long = packets[0].long_block && !packets[0].wrong_path;
      void'(packets.pop_front());
    end
    offer_held = ic_pkt_valid && !dl_pkt_ready;

    if (!u_dut.u_ibuf.space_ok) cover_full_buffer++;

    if (u_dut.u_d1.skid_valid_reg) begin
      if (u_dut.u_d2.u_exit.correct_now) cover_skid[0]++;
      if (u_dut.flush_all_reg) cover_skid[1]++;
      if (ftq_partial_flush && !dl_pdr_valid) cover_skid[2]++;
      if (u_dut.u_d1.move) cover_skid[3]++;
    end
    if (u_dut.u_d2.u_exit.correct_now && u_dut.u_d2.u_exit.need_second) cover_correct_two++;

    if (override_now) cover_overrides++;

    // The boot block is read in the first cycle after reset
    if (in_reset) begin
      fence_idle = 0;
      stream_phase = 0;
      if (reset_left == 0) begin
        redirect_at = cycle + 1;
        redirect_start = BASE + 2 * $urandom_range(0, MEM_BYTES / 2 - 1);
        new_path(redirect_start);
        plan_block(1);
      end
      return;
    end

    // Fence: everything in flight is dropped, and nothing comes until the redirect
    if (fence_now) begin
      cover_fences++;
      packets.delete();
      expect_lanes.delete();
      expect_pd.delete();
      waiting_pdr = 0;
      offered_any = 0;
      offer_held = 0;
      fence_idle = 1;
      return;
    end

    // Backend redirect
    if (flush_all_now) begin
      bit perfect;
      fence_idle = 0;
      cover_redirects++;
      redirect_at = cycle;
      redirect_start = redirect_target(perfect);
      new_path(redirect_start);
      redirect_perfect = perfect;
      plan_block(perfect);
    end
  endtask

  // dl_pkt_ready is low exactly while the skid entry is full or a correction waits, so with
  // no correction planned or presented a low ready shows a full skid entry.
  int skid_full_at_redirect = 0;
  int skid_full_at_fence = 0;
  int skid_full_at_override = 0;
  int skid_long = 0;
  int skid_behind_long = 0;

  // Delivery drops the old path in the cycle after a backend redirect or fence, and no
  // correction can wait then, because none was planned when the flush was issued.
  function automatic void check_skid(bit accepted_now);
    bit full = !in_reset && !dl_pkt_ready && !dl_pdr_valid;
    if (full && flush_before[0] == 1) skid_full_at_redirect++;
    if (full && flush_before[0] == 2) skid_full_at_fence++;
    if (full && override_now) skid_full_at_override++;
    if (full && !waiting_pdr && !skid_full_before && accepted_before[0] && last_taken_long)
      skid_long++;
    // Three packets taken in a row: the first is in its first D2 cycle when the third arrives
    if (full && !waiting_pdr && !skid_full_before && accepted_before[0] && accepted_before[1] &&
        accepted_before[2] && long_before[2])
      skid_behind_long++;
    if (full && skid_full_before && flush_before[1] != 0)
      error("skid entry still full two cycles after a backend redirect or fence flush");
    if (!in_reset && !dl_pkt_ready && !dl_pdr_valid && cycle == pdr_taken_at + 1)
      error("packet ready low in the cycle after a correction was taken");
    flush_before[1] = flush_before[0];
    flush_before[0] = !flush_all_now ? 0 : fence_now ? 2 : 1;
    skid_full_before = full;
  endfunction

  function automatic void check_lane(int n);
    expect_t e;
    lane_t   l;
    if (expect_lanes.size() == 0) begin
      error($sformatf("unexpected lane pc %h", m_dec_pc[64*n+:64]));
      return;
    end
    e = expect_lanes.pop_front();
    l = e.lane;
    lanes_checked++;
    if (m_dec_inst[32*n+:32] !== l.inst || m_dec_rvc[n] !== l.rvc || m_dec_raw[16*n+:16] !== l.raw ||
        m_dec_pc[64*n+:64] !== l.pc || m_dec_ftq_idx[IDX_W*n+:IDX_W] !== e.idx ||
        m_dec_offset[4*n+:4] !== 4'(l.offset) || m_dec_cfi[3*n+:3] !== 3'(l.cfi) ||
        m_dec_pred_taken[n] !== l.pred_taken || m_dec_pred_target[64*n+:64] !== l.pred_target ||
        m_dec_fault[2*n+:2] !== 2'(l.fault) || m_dec_fault_upper[n] !== l.upper)
      error($sformatf(
            {
              "lane %0d: pc %h inst %h rvc %0d raw %h idx %0d off %0d cfi %0d pt %0d ptgt %h fault %0d up %0d; ",
              "expected pc %h inst %h rvc %0d raw %h idx %0d off %0d cfi %0d pt %0d ptgt %h fault %0d up %0d"
            },
            n,
            m_dec_pc[64*n+:64],
            m_dec_inst[32*n+:32],
            m_dec_rvc[n],
            m_dec_raw[16*n+:16],
            m_dec_ftq_idx[IDX_W*n+:IDX_W],
            m_dec_offset[4*n+:4],
            m_dec_cfi[3*n+:3],
            m_dec_pred_taken[n],
            m_dec_pred_target[64*n+:64],
            m_dec_fault[2*n+:2],
            m_dec_fault_upper[n],
            l.pc,
            l.inst,
            l.rvc,
            l.raw,
            e.idx,
            l.offset,
            l.cfi,
            l.pred_taken,
            l.pred_target,
            l.fault,
            l.upper
            ));
  endfunction

  function automatic void check_pd(pd_t p);
    bit ok = (dl_pd_ptr == p.ptr) && (dl_pd_br_more == p.records.more);
    for (int n = 0; n < 2; n++) begin
      bit v = n < p.records.count;
      ok &= dl_pd_br_valid[n] == v;
      if (v) begin
        ok &= dl_pd_br_offset[4*n+:4] == 4'(p.records.offset[n]);
        ok &= dl_pd_br_cfi[3*n+:3] == 3'(p.records.cfi[n]);
        ok &= dl_pd_br_target[64*n+:64] == p.records.target[n];
      end
    end
    if (!ok)
      error($sformatf(
            "predecode record ptr %0d valid %b offsets %h cfi %h more %0d, expected ptr %0d count %0d offsets %0d %0d more %0d",
            dl_pd_ptr,
            dl_pd_br_valid,
            dl_pd_br_offset,
            dl_pd_br_cfi,
            dl_pd_br_more,
            p.ptr,
            p.records.count,
            p.records.offset[0],
            p.records.offset[1],
            p.records.more
            ));
  endfunction

  task automatic finish_run();
    bit covered;
    string name;
    $display(
        "blocks %0d, lanes checked %0d, redirects %0d, resets %0d (latency checked %0d), overrides %0d",
        cover_blocks, lanes_checked, cover_redirects, cover_resets, cover_latency, cover_overrides);
    $display("corrections: jump %0d, fall-through %0d, target %0d; pdr stalls %0d",
             cover_corrections[0], cover_corrections[1], cover_corrections[2], cover_pdr_stall);
    $display("pending halves %0d, blocks over 8 lanes %0d, buffer full cycles %0d", cover_pend,
             cover_long_blocks, cover_full_buffer);
    $display("skid full at a correction %0d, a flush of every block %0d, an override flush %0d, drained %0d",
             cover_skid[0], cover_skid[1], cover_skid[2], cover_skid[3]);
    $display("corrections in the first of two D2 cycles %0d", cover_correct_two);
    $display(
        "packets without their second line %0d (directed %0d), cut at the first line's end %0d, pending half at that end %0d",
        cover_short, cover_short_planned, cover_short_cut, cover_short_pend);
    $display(
        "faults: across blocks %0d, upper in block %0d, at start %0d, skipped by an early exit %0d",
        cover_fault_cross_block, cover_fault_upper, cover_fault_start, cover_fault_skipped);
    if (skid_mode)
      $display(
          "skid cases: corrections of blocks over 8 lanes %0d (directed %0d); packets taken in two cycles in a row before a correction %0d, a redirect flush %0d, a fence flush %0d, an override flush %0d; blocks over 8 lanes taken right behind another %0d; fences %0d, streams %0d",
          cover_row20, cover_row20_planned, cover_skid_correction, cover_skid_redirect,
          cover_skid_fence, cover_skid_override, cover_skid_long, cover_fences, cover_streams);
    if (skid_mode)
      $display("skid entry full at a redirect flush %0d, a fence flush %0d, an override flush %0d; long blocks taken into it %0d, filled behind a long block in D2 %0d",
               skid_full_at_redirect, skid_full_at_fence, skid_full_at_override, skid_long,
               skid_behind_long);
    if (latency_mode) covered = cover_latency == 34;
    else if (skid_mode)
      covered = cover_row20 >= 20 && cover_skid_correction >= 20 && cover_skid_redirect >= 20 &&
          cover_skid_fence >= 20 && cover_skid_override >= 20 && cover_skid_long >= 20 &&
          skid_full_at_redirect >= 20 && skid_full_at_fence >= 20 &&
          skid_full_at_override >= 20 && skid_long >= 20 && skid_behind_long >= 20 &&
          cover_streams >= 10 && cover_latency > 0 && cover_resets > 0;
    else
      covered = cover_corrections[0] > 0 && cover_corrections[1] > 0 && cover_corrections[2] > 0 &&
          cover_pend > 0 && cover_long_blocks > 0 && cover_full_buffer > 0 &&
          cover_fault_cross_block > 0 && cover_fault_upper > 0 && cover_fault_start > 0 &&
          cover_fault_skipped > 0 && cover_overrides > 0 && cover_pdr_stall > 0 && cover_resets > 0
          && cover_skid[3] > 0 && cover_correct_two > 0 && cover_short_planned > 0 &&
          cover_short_cut > 0 && cover_short_pend > 0
          ;
    if (!covered) error("a required case was not reached");
    name = latency_mode ? "deliver_latency" : skid_mode ? "deliver_skid" : "deliver_flow";
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors);
    if (errors != 0) $fatal(1);
    $finish;
  endtask

endmodule
