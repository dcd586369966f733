`include "dmi_defs.vh"

module tb_ftq;

  parameter int FTQ_ENTRIES = 64;
  parameter int FTQ_IDX_W = 6;

  localparam int PTRS = 2 * FTQ_ENTRIES;
  localparam int RECORD_W = 2 + 2 * `DMI_HW_IDX_W + 2 * `DMI_CFI_W + 2 * `DMI_VA_W + 1;
  localparam logic [63:0] BOOT_ADDR = 64'h0000_0000_8000_0000;

  // DUT PORTS
  logic                       clk;
  logic                       rst = 1'b1;
  logic                       s_redirect_valid;
  logic                       s_redirect_ready;
  logic [      FTQ_IDX_W-1:0] s_redirect_idx;
  logic [  `DMI_HW_IDX_W-1:0] s_redirect_offset;
  logic [    `DMI_KIND_W-1:0] s_redirect_kind;
  logic [      `DMI_VA_W-1:0] s_redirect_target;
  logic                       s_commit_valid;
  logic                       s_commit_ready;
  logic [      FTQ_IDX_W-1:0] s_commit_idx;
  logic                       ftq_alloc_ready;
  logic [        FTQ_IDX_W:0] ftq_alloc_ptr;
  logic                       bp_p1_valid;
  logic [      `DMI_VA_W-1:0] bp_p1_start;
  logic                       bp_p1_taken;
  logic [  `DMI_HW_IDX_W-1:0] bp_p1_offset;
  logic [     `DMI_CFI_W-1:0] bp_p1_cfi;
  logic [      `DMI_VA_W-1:0] bp_p1_target;
  logic                       bp_p1_sweep;
  logic                       bp_p2_valid;
  logic [        FTQ_IDX_W:0] bp_p2_ptr;
  logic                       bp_p2_taken;
  logic [  `DMI_HW_IDX_W-1:0] bp_p2_offset;
  logic [     `DMI_CFI_W-1:0] bp_p2_cfi;
  logic [      `DMI_VA_W-1:0] bp_p2_target;
  logic                       bp_p3_valid;
  logic [        FTQ_IDX_W:0] bp_p3_ptr;
  logic                       bp_p3_taken;
  logic [  `DMI_HW_IDX_W-1:0] bp_p3_offset;
  logic [     `DMI_CFI_W-1:0] bp_p3_cfi;
  logic [      `DMI_VA_W-1:0] bp_p3_target;
  logic                       ftq_rec_valid;
  logic [     `DMI_SRC_W-1:0] ftq_rec_src;
  logic [        FTQ_IDX_W:0] ftq_rec_ptr;
  logic [  `DMI_HW_IDX_W-1:0] ftq_rec_offset;
  logic [    `DMI_KIND_W-1:0] ftq_rec_kind;
  logic [      `DMI_VA_W-1:0] ftq_rec_target;
  logic [      `DMI_VA_W-1:0] ftq_rec_start;
  logic                       ftq_cm_valid;
  logic                       bp_cm_ready;
  logic [        FTQ_IDX_W:0] ftq_cm_ptr;
  logic [      `DMI_VA_W-1:0] ftq_cm_start;
  logic                       ftq_cm_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_cm_offset;
  logic [     `DMI_CFI_W-1:0] ftq_cm_cfi;
  logic [      `DMI_VA_W-1:0] ftq_cm_target;
  logic                       ftq_cm_redirected;
  logic [    `DMI_KIND_W-1:0] ftq_cm_kind;
  logic                       ftq_cm_sweep;
  logic [                1:0] ftq_cm_br_valid;
  logic [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset;
  logic [   2*`DMI_CFI_W-1:0] ftq_cm_br_cfi;
  logic [    2*`DMI_VA_W-1:0] ftq_cm_br_target;
  logic                       ftq_cm_br_more;
  logic                       ftq_f0_valid;
  logic                       ic_f0_ready;
  logic [        FTQ_IDX_W:0] ftq_f0_ptr;
  logic [      `DMI_VA_W-1:0] ftq_f0_start;
  logic                       ftq_f0_redirect;
  logic                       ftq_f0_pdr;
  logic [      `DMI_VA_W-1:0] ftq_f0_read_start;
  logic [  `DMI_HW_IDX_W-1:0] ftq_f0_offset;
  logic                       ftq_target_exit_valid;
  logic [  `DMI_HW_IDX_W-1:0] ftq_target_offset;
  logic                       ic_whole_valid;
  logic [        FTQ_IDX_W:0] ic_whole_ptr;
  logic                       ftq_flush_all;
  logic                       ftq_partial_flush;
  logic [        FTQ_IDX_W:0] ftq_partial_flush_ptr;
  logic                       ftq_ovr_valid;
  logic [        FTQ_IDX_W:0] ftq_ovr_ptr;
  logic [  `DMI_HW_IDX_W-1:0] ftq_ovr_offset;
  logic [        FTQ_IDX_W:0] dl_d1_ptr;
  logic                       dl_d2_load;
  logic [      `DMI_VA_W-1:0] ftq_d1_start;
  logic                       ftq_d1_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_d1_offset;
  logic [      `DMI_VA_W-1:0] ftq_d1_target;
  logic [      `DMI_VA_W-1:0] ftq_d2_target;
  logic                       dl_pd_valid;
  logic [        FTQ_IDX_W:0] dl_pd_ptr;
  logic [                1:0] dl_pd_br_valid;
  logic [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset;
  logic [   2*`DMI_CFI_W-1:0] dl_pd_br_cfi;
  logic [    2*`DMI_VA_W-1:0] dl_pd_br_target;
  logic                       dl_pd_br_more;
  logic                       dl_pdr_valid;
  logic                       ftq_pdr_ready;
  logic [        FTQ_IDX_W:0] dl_pdr_ptr;
  logic                       dl_pdr_taken;
  logic [  `DMI_HW_IDX_W-1:0] dl_pdr_offset;
  logic [     `DMI_CFI_W-1:0] dl_pdr_cfi;
  logic [      `DMI_VA_W-1:0] dl_pdr_target;
  logic                       fn_flush;
  logic [        FTQ_IDX_W:0] ftq_pf_ptr;
  logic [        FTQ_IDX_W:0] ftq_fetch_ptr;
  logic [        FTQ_IDX_W:0] ftq_predict_ptr;
  logic                       ftq_pf_flush;
  logic [        FTQ_IDX_W:0] pf_rd_ptr;
  logic [      `DMI_VA_W-1:0] ftq_pf_start;
  logic                       ftq_pf_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_pf_offset;
  logic                       pf_advance;
  logic                       pf_stop_valid;
  logic [        FTQ_IDX_W:0] pf_stop_ptr;

  dmi_ftq #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) dut (
      .*
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST KNOBS
  int unsigned seed = 1;
  int cycles = 20000;
  int mode_full = 0;  // directed full-queue scenario first
  int cm_ready_rate = 80;
  int commit_rate = 60;
  int redirect_rate = 3;
  int pdr_rate = 8;
  int p2_rate = 20;
  int p3_rate = 90;  // of blocks with a taken indirect exit
  int fence_rate = 1;
  int reset_rate = 2;  // per mille

  int errors = 0;
  int cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic int rnd(int limit);
    return int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic logic [63:0] rnd_addr();
    return {32'h0, $urandom} & 64'hFFFF_FFFF_FFFF_FFFE;
  endfunction

  // REFERENCE MODEL OF THE QUEUE
  typedef struct {
    logic [63:0] start;
    bit taken;
    bit [3:0] offset;
    bit [2:0] cfi;
    logic [63:0] target;
    bit sweep;
    bit redirected;
    bit [3:0] kind;
    bit recorded;
    logic [RECORD_W-1:0] records;
    int fetch_count;
    bit delivered;
    bit redirectable;  // delivered since the last backend redirect
  } entry_t;

  entry_t q[$];  // live entries, oldest first
  int base;  // pointer of q[0]
  bit reserved;  // a redirect target was fetched into the slot after q
  int nfetched;  // entries of q (and the reserved slot) handed to F0
  bit halt;
  bit cm_valid;
  entry_t cm_entry;
  int cm_ptr;

  function automatic int ptr_of(int pos);
    return (base + pos) % PTRS;
  endfunction

  // the exit of a block of this start and exit offset lies past its first line
  function automatic bit past_line(logic [63:0] start, bit [3:0] offset);
    return int'(start[5:0]) + 2 * (int'(offset) + 1) > 64;
  endfunction

  function automatic int pos_of(int ptr);
    return (ptr - base + PTRS) % PTRS;
  endfunction

  function automatic logic [63:0] next_start(logic [63:0] start, bit taken, bit [3:0] offset,
                                             logic [63:0] target);
    return taken ? target : start + ({59'b0, offset, 1'b0} + 64'd2);
  endfunction

  task automatic model_reset();
    q.delete();
    base = 0;
    reserved = 0;
    nfetched = 0;
    halt = 0;
    cm_valid = 0;
    prev_override = 0;
    prev_extend = 0;
  endtask

  // Decisions of one cycle
  bit exp_redirect_ready, exp_pdr_ready, exp_alloc_ready, exp_commit_ready;
  int exp_alloc_ptr;
  bit d_pdr_req;
  bit d_backend, d_pdr, d_p3, d_p2, d_restart, d_override, d_truncate, d_p1, d_p1_offer, d_commit;
  bit prev_override;  // an override won in the previous cycle
  int prev_override_ptr;
  bit [3:0] prev_override_offset;
  int d_trunc_pos;
  int d_trunc_ptr;
  bit d_extend;  // the override moves its block's exit past the first line
  bit prev_extend;
  bit d_refetch;  // the extended block of the last cycle's override goes back to fetch
  int exp_f0_offset;
  bit exp_f0_valid, exp_f0_redirect;
  int exp_f0_ptr;
  logic [63:0] exp_f0_start;
  bit d_f0_bypass, d_f0_advance, d_squashed;
  bit d_record;
  int d_record_pos;
  logic [63:0] d_target;

  task automatic model_eval();
    int size;
    int redirect_pos, pdr_pos, p3_pos, p2_pos, best_pos;
    bit pdr_req, p3_req, p2_req, open;
    size = q.size();
    exp_alloc_ready = size < FTQ_ENTRIES;
    exp_alloc_ptr = ptr_of(size);
    exp_redirect_ready =
        !(size == FTQ_ENTRIES && int'(s_redirect_idx) == ptr_of(size - 1) % FTQ_ENTRIES);
    exp_pdr_ready = !(size == FTQ_ENTRIES && int'(dl_pdr_ptr) == ptr_of(size - 1));
    exp_commit_ready = !cm_valid || bp_cm_ready;

    redirect_pos = (int'(s_redirect_idx) - base % FTQ_ENTRIES + FTQ_ENTRIES) % FTQ_ENTRIES;
    pdr_pos = pos_of(int'(dl_pdr_ptr));
    p3_pos = pos_of(int'(bp_p3_ptr));
    p2_pos = pos_of(int'(bp_p2_ptr));

    // The queue takes a redirect without checking that it names a live entry, so the
    // stand-in backend must never present another.
    d_backend = s_redirect_valid && exp_redirect_ready;
    if (s_redirect_valid && !(redirect_pos < size && q[redirect_pos].redirectable))
      fail($sformatf("the stand-in backend presents a redirect on entry %0d, which is not live",
                     s_redirect_idx));
    pdr_req = dl_pdr_valid && exp_pdr_ready && pdr_pos < size;
    d_pdr_req = pdr_req;
    p3_req = bp_p3_valid && p3_pos < size;
    p2_req = bp_p2_valid && p2_pos < size;

    // backend, then predecode, then the older override, ties to P3
    d_pdr = 0;
    d_p3 = 0;
    d_p2 = 0;
    best_pos = PTRS;
    if (!d_backend) begin
      if (pdr_req) begin
        d_pdr = 1;
        best_pos = pdr_pos;
      end else begin
        if (p3_req) begin
          d_p3 = 1;
          best_pos = p3_pos;
        end
        if (p2_req && p2_pos < best_pos) begin
          d_p3 = 0;
          d_p2 = 1;
          best_pos = p2_pos;
        end
      end
    end
    d_restart = d_backend || d_pdr;
    d_override = d_p3 || d_p2;
    d_truncate = d_restart || d_override;
    d_trunc_pos = d_backend ? redirect_pos : best_pos;
    d_trunc_ptr = ptr_of(d_trunc_pos);
    d_extend = 0;
    if (d_override)
      d_extend = !past_line(q[d_trunc_pos].start, q[d_trunc_pos].offset) &&
          past_line(q[d_trunc_pos].start, d_p3 ? bp_p3_offset : bp_p2_offset);
    // A block extended by the last cycle's override that was handed over, but
    // did not leave F2 whole in that cycle, is flushed and fetched again
    d_refetch = prev_override && prev_extend &&
        !(ic_whole_valid && int'(ic_whole_ptr) == prev_override_ptr) &&
        ptr_of(nfetched) == (prev_override_ptr + 1) % PTRS;
    d_target = d_backend ? s_redirect_target : dl_pdr_target;
    d_p1_offer = bp_p1_valid && exp_alloc_ready;
    d_p1 = d_p1_offer && !d_truncate;
    d_commit = s_commit_valid && exp_commit_ready && size > 0;
    d_record_pos = pos_of(int'(dl_pd_ptr));
    d_record = dl_pd_valid && d_record_pos < size;

    // fetch request
    open = !halt && !fn_flush;
    exp_f0_valid = 0;
    exp_f0_redirect = 0;
    exp_f0_ptr = 0;
    exp_f0_start = 'x;
    exp_f0_offset = 15;
    d_f0_bypass = 0;
    d_squashed = 0;
    if (d_backend || (d_pdr && open)) begin
      exp_f0_valid = 1;
      exp_f0_redirect = 1;
      exp_f0_ptr = ptr_of(d_trunc_pos + 1);
      exp_f0_start = d_target;
    end else if (open && !d_restart && !d_refetch) begin
      // a block that this cycle's override squashes is still launched
      d_squashed = d_override && nfetched > d_trunc_pos;
      if (nfetched < size) begin
        exp_f0_valid = 1;
        exp_f0_start = q[nfetched].start;
        exp_f0_offset = q[nfetched].offset;
      end else if (d_p1_offer && nfetched == size && !reserved) begin
        exp_f0_valid = 1;
        d_f0_bypass  = 1;
        exp_f0_start = bp_p1_start;
        exp_f0_offset = bp_p1_offset;
      end
      exp_f0_ptr = ptr_of(nfetched);
    end
    d_f0_advance = exp_f0_valid && !exp_f0_redirect && ic_f0_ready;
  endtask

  function automatic logic [RECORD_W-1:0] pd_record();
    return {dl_pd_br_more, dl_pd_br_target, dl_pd_br_cfi, dl_pd_br_offset, dl_pd_br_valid};
  endfunction

  task automatic model_update();
    entry_t fresh;
    // records, then the commit read, which sees them
    if (d_record) begin
      q[d_record_pos].recorded = 1;
      q[d_record_pos].records  = pd_record();
    end
    if (d_commit) begin
      cm_entry = q[0];
      cm_ptr   = base;
      if (q[0].fetch_count != 1)
        fail($sformatf("entry %0d committed after %0d fetches", base, q[0].fetch_count));
    end
    cm_valid = d_commit ? 1'b1 : (bp_cm_ready ? 1'b0 : cm_valid);

    if (d_refetch && !d_restart) begin
      nfetched = pos_of(prev_override_ptr);
      q[nfetched].fetch_count = 0;
    end
    if (d_truncate) begin
      entry_t e;
      e = q[d_trunc_pos];
      if (d_backend) begin
        e.taken = s_redirect_kind inside {[`DMI_KIND_BRANCH_T : `DMI_KIND_RETCALL]};
        e.offset = s_redirect_offset;
        e.cfi = (s_redirect_kind <= `DMI_KIND_BRANCH_T) ? `DMI_CFI_BRANCH :
            (s_redirect_kind <= `DMI_KIND_RETCALL) ? 3'(s_redirect_kind) : `DMI_CFI_NONE;
        e.target = s_redirect_target;
        e.redirected = 1;
        e.kind = s_redirect_kind;
      end else if (d_pdr) begin
        e.taken = dl_pdr_taken;
        e.offset = dl_pdr_offset;
        e.cfi = dl_pdr_cfi;
        e.target = dl_pdr_target;
      end else if (d_p3) begin
        e.taken = bp_p3_taken;
        e.offset = bp_p3_offset;
        e.cfi = bp_p3_cfi;
        e.target = bp_p3_target;
      end else begin
        e.taken = bp_p2_taken;
        e.offset = bp_p2_offset;
        e.cfi = bp_p2_cfi;
        e.target = bp_p2_target;
      end
      q[d_trunc_pos] = e;
      while (q.size() > d_trunc_pos + 1) void'(q.pop_back());
      if (d_restart) begin
        reserved = 1;
        nfetched = d_trunc_pos + 2;
      end else begin
        reserved = 0;
        if (d_f0_advance && !d_squashed) begin
          q[nfetched].fetch_count++;
          nfetched++;
        end
        if (nfetched > d_trunc_pos + 1) nfetched = d_trunc_pos + 1;
      end
    end else begin
      if (d_p1) begin
        fresh.start = bp_p1_start;
        fresh.taken = bp_p1_taken;
        fresh.offset = bp_p1_offset;
        fresh.cfi = bp_p1_cfi;
        fresh.target = bp_p1_target;
        fresh.sweep = bp_p1_sweep;
        fresh.redirected = 0;
        fresh.kind = 0;
        fresh.recorded = 0;
        fresh.records = '0;
        fresh.fetch_count = reserved ? 1 : 0;
        fresh.delivered = 0;
        fresh.redirectable = 0;
        q.push_back(fresh);
        reserved = 0;
      end
      if (d_f0_advance) begin
        q[nfetched].fetch_count++;
        nfetched++;
      end
    end

    if (d_commit) begin
      void'(q.pop_front());
      base = (base + 1) % PTRS;
      if (nfetched == 0) fail("commit of an entry never fetched");
      else nfetched--;
    end

    // only instructions delivered after a redirect may be named by the next one
    if (d_backend) foreach (q[index]) q[index].redirectable = 0;

    if (d_backend) halt = 0;
    else if (fn_flush) halt = 1;

    prev_override = d_override;
    prev_override_ptr = d_trunc_ptr;
    prev_override_offset = d_p3 ? bp_p3_offset : bp_p2_offset;
    prev_extend = d_extend;
  endtask

  // COMPARISON WITH THE DESIGN
  logic [63:0] chain_next;
  bit chain_known;

  task automatic compare();
    if (s_redirect_ready !== exp_redirect_ready) fail("s_redirect_ready");
    if (ftq_pdr_ready !== exp_pdr_ready) fail("ftq_pdr_ready");
    if (ftq_alloc_ready !== exp_alloc_ready) fail("ftq_alloc_ready");
    if (int'(ftq_alloc_ptr) != exp_alloc_ptr) fail("ftq_alloc_ptr");
    if (s_commit_ready !== exp_commit_ready) fail("s_commit_ready");

    if (ftq_f0_valid !== exp_f0_valid) begin
      fail($sformatf("ftq_f0_valid %b expected %b", ftq_f0_valid, exp_f0_valid));
    end else if (exp_f0_valid) begin
      if (ftq_f0_redirect !== exp_f0_redirect) fail("ftq_f0_redirect");
      if (int'(ftq_f0_ptr) != exp_f0_ptr)
        fail($sformatf("ftq_f0_ptr %0d expected %0d", ftq_f0_ptr, exp_f0_ptr));
      if (ftq_f0_start !== exp_f0_start) fail("ftq_f0_start");
      if (int'(ftq_f0_offset) != exp_f0_offset)
        fail($sformatf("ftq_f0_offset %0d expected %0d", ftq_f0_offset, exp_f0_offset));
    end
    // P1's exit of a redirect target, written while its slot is reserved
    if (ftq_target_exit_valid !== (reserved && d_p1_offer)) fail("ftq_target_exit_valid");
    else if (ftq_target_exit_valid && ftq_target_offset !== bp_p1_offset) fail("ftq_target_offset");

    if (ftq_rec_valid !== d_restart) begin
      fail("ftq_rec_valid");
    end else if (d_restart) begin
      if (ftq_rec_src !== (d_backend ? `DMI_SRC_BACKEND : `DMI_SRC_PREDECODE)) fail("ftq_rec_src");
      if (int'(ftq_rec_ptr) != ptr_of(d_trunc_pos)) fail("ftq_rec_ptr");
      if (ftq_rec_offset !== (d_backend ? s_redirect_offset : dl_pdr_offset))
        fail("ftq_rec_offset");
      if (ftq_rec_target !== d_target) fail("ftq_rec_target");
      if (ftq_rec_start !== q[d_trunc_pos].start) fail("ftq_rec_start");
      if (d_backend) begin
        if (ftq_rec_kind !== s_redirect_kind) fail("ftq_rec_kind");
      end else begin
        logic [3:0] kind;
        if (dl_pdr_taken) kind = (dl_pdr_cfi == `DMI_CFI_CALL) ? `DMI_KIND_CALL : `DMI_KIND_JUMP;
        else kind = (dl_pdr_cfi == `DMI_CFI_BRANCH) ? `DMI_KIND_BRANCH_NT : `DMI_KIND_REFETCH;
        if (ftq_rec_kind !== kind) fail("ftq_rec_kind of a correction");
      end
    end

    if (ftq_flush_all !== (d_backend || fn_flush)) fail("ftq_flush_all");
    // an override is flushed from registers in the next cycle, and a
    // predecode redirect of that cycle takes the partial flush, which never
    // carries the backend redirect
    if (ftq_partial_flush !== (d_pdr_req || prev_override)) begin
      fail("ftq_partial_flush");
    end else if (ftq_partial_flush &&
                 int'(ftq_partial_flush_ptr) != (d_pdr_req ? int'(dl_pdr_ptr) :
                 d_refetch ? (prev_override_ptr + PTRS - 1) % PTRS : prev_override_ptr)) begin
      fail("ftq_partial_flush_ptr");
    end

    // the override's new exit reaches the L1I from registers in the next cycle
    if (ftq_ovr_valid !== prev_override) begin
      fail("ftq_ovr_valid");
    end else if (ftq_ovr_valid && (int'(ftq_ovr_ptr) % PTRS != prev_override_ptr ||
                                   ftq_ovr_offset !== prev_override_offset)) begin
      fail("ftq_ovr_ptr or ftq_ovr_offset");
    end

    if (ftq_cm_valid !== cm_valid) begin
      fail("ftq_cm_valid");
    end else if (cm_valid) begin
      bit [1:0] keep;
      logic [RECORD_W-1:0] r;
      r = cm_entry.records;
      if (int'(ftq_cm_ptr) != cm_ptr) fail("ftq_cm_ptr");
      if (ftq_cm_start !== cm_entry.start) fail("ftq_cm_start");
      if (ftq_cm_taken !== cm_entry.taken) fail("ftq_cm_taken");
      if (ftq_cm_offset !== cm_entry.offset) fail("ftq_cm_offset");
      if (ftq_cm_cfi !== cm_entry.cfi) fail("ftq_cm_cfi");
      if (ftq_cm_target !== cm_entry.target) fail("ftq_cm_target");
      if (ftq_cm_redirected !== cm_entry.redirected) fail("ftq_cm_redirected");
      if (cm_entry.redirected && ftq_cm_kind !== cm_entry.kind) fail("ftq_cm_kind");
      if (ftq_cm_sweep !== cm_entry.sweep) fail("ftq_cm_sweep");
      for (int slot = 0; slot < 2; slot++) begin
        keep[slot] = cm_entry.recorded && r[slot] && (r[2+4*slot+:4] <= cm_entry.offset);
        if (keep[slot]) begin
          if (ftq_cm_br_offset[4*slot+:4] !== r[2+4*slot+:4]) fail("ftq_cm_br_offset");
          if (ftq_cm_br_cfi[3*slot+:3] !== r[10+3*slot+:3]) fail("ftq_cm_br_cfi");
          if (ftq_cm_br_target[64*slot+:64] !== r[16+64*slot+:64]) fail("ftq_cm_br_target");
        end
      end
      if (ftq_cm_br_valid !== keep) fail("ftq_cm_br_valid");
      if (ftq_cm_br_more !== (cm_entry.recorded && r[RECORD_W-1] && (&keep)))
        fail("ftq_cm_br_more");
    end
  endtask

  // Committed blocks must chain through their final exits
  task automatic check_chain();
    logic [63:0] after;
    if (!(ftq_cm_valid && bp_cm_ready)) return;
    if (trace_from >= 0 && cycle >= trace_from)
      $display(
          "  commit %0d start %h taken %b off %0d tgt %h redir %b kind %0d",
          ftq_cm_ptr,
          ftq_cm_start,
          ftq_cm_taken,
          ftq_cm_offset,
          ftq_cm_target,
          ftq_cm_redirected,
          ftq_cm_kind
      );
    if (chain_known && ftq_cm_start !== chain_next)
      fail($sformatf("commit %0d starts at %h, expected %h", ftq_cm_ptr, ftq_cm_start, chain_next));
    if (ftq_cm_redirected && ftq_cm_kind == `DMI_KIND_EXCEPT) after = ftq_cm_target;
    else after = next_start(ftq_cm_start, ftq_cm_taken, ftq_cm_offset, ftq_cm_target);
    chain_next  = after;
    chain_known = 1;
  endtask

  // PREDICTION STAND-IN
  bit p1_have;
  logic [63:0] bpu_next;
  entry_t p1_block;
  bit p2_slot_valid, p3_slot_valid;
  int p2_slot_ptr, p3_slot_ptr;

  task automatic random_exit(logic [63:0] start, output bit taken, output bit [3:0] offset,
                             output bit [2:0] cfi, output logic [63:0] target);
    taken = chance(40);
    if (taken) begin
      offset = 4'(rnd(16));
      cfi = 3'(1 + rnd(7));
      target = rnd_addr();
    end else begin
      offset = 4'd15;
      cfi = `DMI_CFI_NONE;
      target = start + 64'd32;
    end
  endtask

  // P1 offers a block in every cycle. P2 can override only the block that P1
  // wrote in the cycle before, and P3 only the block that was in P2 in the
  // cycle before, keeping its taken indirect exit and changing the target.
  // The init sweep runs for 512 cycles after every reset, and the blocks that
  // P1 predicts then carry the sweep flag
  int sweep_left;

  task automatic bpu_drive();
    int p3_pos;
    bit p3_indirect;
    bp_p2_valid = 0;
    bp_p3_valid = 0;
    if (!p1_have) begin
      p1_block.start = bpu_next;
      random_exit(bpu_next, p1_block.taken, p1_block.offset, p1_block.cfi, p1_block.target);
      p1_block.sweep = sweep_left > 0;
      p1_have = 1;
    end
    if (!rst && sweep_left > 0) sweep_left--;
    bp_p1_valid = 1;
    bp_p1_start = p1_block.start;
    bp_p1_taken = p1_block.taken;
    bp_p1_offset = p1_block.offset;
    bp_p1_cfi = p1_block.cfi;
    bp_p1_target = p1_block.target;
    bp_p1_sweep = p1_block.sweep;

    bp_p2_ptr = (FTQ_IDX_W + 1)'($urandom);
    random_exit(rnd_addr(), bp_p2_taken, bp_p2_offset, bp_p2_cfi, bp_p2_target);
    if (p2_slot_valid && chance(p2_rate)) begin
      bp_p2_valid = 1;
      bp_p2_ptr   = (FTQ_IDX_W + 1)'(p2_slot_ptr);
    end

    bp_p3_ptr = (FTQ_IDX_W + 1)'($urandom);
    random_exit(rnd_addr(), bp_p3_taken, bp_p3_offset, bp_p3_cfi, bp_p3_target);
    p3_pos = pos_of(p3_slot_ptr);
    p3_indirect = p3_slot_valid && p3_pos < q.size() && q[p3_pos].taken &&
        q[p3_pos].cfi inside {`DMI_CFI_IJUMP, `DMI_CFI_ICALL};
    if (p3_indirect && chance(p3_rate)) begin
      bp_p3_valid = 1;
      bp_p3_ptr = (FTQ_IDX_W + 1)'(p3_slot_ptr);
      bp_p3_taken = 1;
      bp_p3_offset = q[p3_pos].offset;
      bp_p3_cfi = q[p3_pos].cfi;
      bp_p3_target = rnd_addr();
    end
  endtask

  task automatic bpu_update();
    if (d_restart) begin
      bpu_next = d_target;
      p1_have = 0;
      p2_slot_valid = 0;
      p3_slot_valid = 0;
    end else if (d_override) begin
      entry_t e;
      e = q[d_trunc_pos];
      if (d_p3) begin
        bpu_next = next_start(e.start, bp_p3_taken, bp_p3_offset, bp_p3_target);
        p3_slot_valid = 0;
      end else begin
        bpu_next = next_start(e.start, bp_p2_taken, bp_p2_offset, bp_p2_target);
        p3_slot_valid = 1;
        p3_slot_ptr = int'(bp_p2_ptr);
      end
      p1_have = 0;
      p2_slot_valid = 0;
    end else begin
      p3_slot_valid = p2_slot_valid;
      p3_slot_ptr   = p2_slot_ptr;
      p2_slot_valid = d_p1;
      p2_slot_ptr   = exp_alloc_ptr;
      if (d_p1) begin
        bpu_next = next_start(p1_block.start, p1_block.taken, p1_block.offset, p1_block.target);
        p1_have  = 0;
      end
    end
  endtask

  // FETCH AND DELIVERY STAND-IN
  // The fetch buffer holds a block from its F0 hand-over until F2 passes it to
  // D1. D2 reads the FTQ, and the next stage (out) writes the block's records
  // and holds a correction until the FTQ takes it.
  localparam int FETCH_BUFFER = 4;

  typedef struct {
    int ptr;
    int push_cycle;
    int ready_cycle;
  } block_t;
  block_t pipe[$];
  bit d1_have, d2_have, out_have;
  block_t d1_block, d2_block, out_block;
  int d2_cycles;  // D2 cycles left, two for a block of more than 8 instructions
  bit out_pdr, out_pd_done;
  bit pdr_taken_pick;
  bit [3:0] pdr_offset_pick;
  bit [2:0] pdr_cfi_pick;
  logic [63:0] pdr_target_pick;

  function automatic bit older_than(int ptr, int ref_ptr);
    int distance;
    distance = (ptr - ref_ptr + PTRS) % PTRS;
    return distance != 0 && distance <= FTQ_ENTRIES;
  endfunction

  task automatic deliver_drive();
    ic_f0_ready = !rst && pipe.size() < FETCH_BUFFER;
    dl_pdr_valid = 0;
    dl_pd_valid = 0;
    dl_d1_ptr = (FTQ_IDX_W + 1)'($urandom);
    dl_d2_load = 1'($urandom);
    dl_pdr_ptr = (FTQ_IDX_W + 1)'($urandom);
    // the L1I reports a whole packet of the last override's block now and then
    ic_whole_valid = !rst && $urandom_range(1) == 1;
    ic_whole_ptr = $urandom_range(1) == 1 ? (FTQ_IDX_W + 1)'(prev_override_ptr) :
        (FTQ_IDX_W + 1)'($urandom);
    dl_pd_ptr = (FTQ_IDX_W + 1)'($urandom);
    dl_pd_br_valid = 2'($urandom);
    dl_pd_br_offset = 8'($urandom);
    dl_pd_br_cfi = 6'($urandom);
    dl_pd_br_target = {rnd_addr(), rnd_addr()};
    dl_pd_br_more = 1'($urandom);
    dl_pdr_taken = 0;
    dl_pdr_offset = 0;
    dl_pdr_cfi = 0;
    dl_pdr_target = rnd_addr();
    if (d1_have) dl_d1_ptr = (FTQ_IDX_W + 1)'(d1_block.ptr);
    if (!out_have) return;
    dl_pd_ptr  = (FTQ_IDX_W + 1)'(out_block.ptr);
    dl_pdr_ptr = dl_pd_ptr;
    if (out_pdr) begin
      dl_pdr_valid = 1;
      dl_pdr_taken = pdr_taken_pick;
      dl_pdr_offset = pdr_offset_pick;
      dl_pdr_cfi = pdr_cfi_pick;
      dl_pdr_target = pdr_target_pick;
    end
  endtask

  // Records are written once, in the first cycle after D2
  task automatic deliver_records();
    dl_pd_valid = out_have && !out_pd_done;
  endtask

  // D1's entry is read in its cycle. The D2 target register takes the
  // entry's target as the cycle starts, or the target of a P3 request for the
  // same entry in that cycle.
  bit d2_target_expected;
  logic [63:0] d2_target_expect;

  task automatic check_d1();
    int pos;
    if (d2_target_expected && ftq_d2_target !== d2_target_expect) fail("ftq_d2_target");
    pos = pos_of(int'(dl_d1_ptr));
    d2_target_expected = dl_d2_load ? 0 : d2_target_expected;
    if (dl_d2_load && pos < q.size()) begin
      d2_target_expected = 1;
      d2_target_expect = (bp_p3_valid && bp_p3_ptr == dl_d1_ptr) ? bp_p3_target : q[pos].target;
    end
    if (!d1_have) return;
    pos = pos_of(d1_block.ptr);
    if (pos >= q.size()) begin
      fail($sformatf("block %0d in D1 is not live", d1_block.ptr));
      return;
    end
    if (ftq_d1_start !== q[pos].start) fail("ftq_d1_start");
    if (ftq_d1_taken !== q[pos].taken) fail("ftq_d1_taken");
    if (ftq_d1_offset !== q[pos].offset) fail("ftq_d1_offset");
    if (ftq_d1_target !== q[pos].target) fail("ftq_d1_target");
  endtask

  // Outputs seen before the clock edge
  bit seen_flush_all, seen_flush_valid, seen_f0_valid, seen_f0_redirect, seen_pd_valid;
  bit seen_f0_ready, seen_pdr_taken;
  logic [FTQ_IDX_W:0] seen_flush_ptr, seen_f0_ptr;
  bit seen_pf_flush;
  int seen_pf_ptr, seen_fetch_ptr, seen_predict_ptr;

  task automatic sample_outputs();
    seen_flush_all = ftq_flush_all;
    seen_flush_valid = ftq_partial_flush;
    seen_flush_ptr = ftq_partial_flush_ptr;
    seen_f0_valid = ftq_f0_valid;
    seen_f0_redirect = ftq_f0_redirect;
    seen_f0_ptr = ftq_f0_ptr;
    seen_f0_ready = ic_f0_ready;
    seen_pd_valid = dl_pd_valid;
    seen_pdr_taken = dl_pdr_valid && ftq_pdr_ready;
    seen_override = d_override;
    seen_override_ptr = d_trunc_ptr;
    seen_pf_flush = ftq_pf_flush;
    seen_pf_ptr = int'(ftq_pf_ptr);
    seen_fetch_ptr = int'(ftq_fetch_ptr);
    seen_predict_ptr = int'(ftq_predict_ptr);
    engine_hold = 0;
  endtask

  // F0 never takes a block before P1 writes it, so a block handed over two or
  // more cycles before an override, which stands for F2 and beyond, is never
  // younger than the override's entry. The registered flush drops the rest.
  bit seen_override;
  int seen_override_ptr;

  task automatic deliver_update();
    if (seen_override && !seen_flush_all) begin
      foreach (pipe[index])
      if (pipe[index].push_cycle < cycle - 1 && older_than(pipe[index].ptr, seen_override_ptr))
        fail($sformatf("block %0d, fetched in cycle %0d, younger than the override of %0d",
                       pipe[index].ptr, pipe[index].push_cycle, seen_override_ptr));
      if (d1_have && older_than(d1_block.ptr, seen_override_ptr))
        fail($sformatf("block %0d in D1 younger than the override of %0d", d1_block.ptr,
                       seen_override_ptr));
      if (d2_have && older_than(d2_block.ptr, seen_override_ptr))
        fail($sformatf("block %0d in D2 younger than the override of %0d", d2_block.ptr,
                       seen_override_ptr));
    end

    // the block after D2 leaves once its records are out and any correction is taken
    if (out_have) begin
      if (seen_pd_valid) out_pd_done = 1;
      if (out_pd_done && (!out_pdr || seen_pdr_taken)) begin
        int pos;
        pos = pos_of(out_block.ptr);
        if (pos < q.size()) begin
          q[pos].delivered = 1;
          q[pos].redirectable = 1;
        end
        out_have = 0;
      end
    end

    // a flush drops blocks in flight, but not the request of the same cycle
    if (seen_flush_all) begin
      pipe.delete();
      d1_have  = 0;
      d2_have  = 0;
      out_have = 0;
    end else if (seen_flush_valid) begin
      block_t kept[$];
      foreach (pipe[index])
      if (!older_than(pipe[index].ptr, int'(seen_flush_ptr))) kept.push_back(pipe[index]);
      pipe = kept;
      if (d1_have && older_than(d1_block.ptr, int'(seen_flush_ptr))) d1_have = 0;
      if (d2_have && older_than(d2_block.ptr, int'(seen_flush_ptr))) d2_have = 0;
      if (out_have && older_than(out_block.ptr, int'(seen_flush_ptr))) out_have = 0;
    end

    // a redirect restarts the fetch buffer with its target
    if (seen_f0_valid && (seen_f0_redirect || seen_f0_ready)) begin
      block_t b;
      b.ptr = int'(seen_f0_ptr);
      b.push_cycle = cycle;
      b.ready_cycle = cycle + 2;
      // a demand miss parks the block in F2 and holds everything behind it
      if (chance(8)) b.ready_cycle += 6 + rnd(30);
      if (seen_f0_redirect) pipe.delete();
      pipe.push_back(b);
    end
  endtask

  task automatic pick_correction();
    int pos;
    pos = pos_of(d2_block.ptr);
    if (chance(50)) begin
      // a direct jump or call found, or a direct target fixed
      pdr_offset_pick = 4'(rnd(16));
      pdr_taken_pick = 1;
      pdr_cfi_pick = chance(15) ? `DMI_CFI_BRANCH : chance(50) ? `DMI_CFI_CALL : `DMI_CFI_JUMP;
      pdr_target_pick = rnd_addr();
    end else begin
      // a block extended to its last halfword
      pdr_offset_pick = 4'd15;
      pdr_taken_pick = 0;
      pdr_cfi_pick = chance(50) ? `DMI_CFI_BRANCH : `DMI_CFI_NONE;
      if (pos < q.size()) pdr_target_pick = q[pos].start + 64'd32;
      else pdr_target_pick = rnd_addr();
    end
  endtask

  // Runs after the model update, so the new D2 block sees the updated queue
  task automatic deliver_advance();
    bit hold;
    hold = out_have && out_pdr;
    if (d2_have && !hold && d2_cycles > 1) d2_cycles--;
    else if (d2_have && !out_have) begin
      out_block = d2_block;
      out_have = 1;
      out_pd_done = 0;
      out_pdr = chance(pdr_rate);
      d2_have = 0;
      if (out_pdr) begin
        // the correction drops the younger block in D1
        pick_correction();
        d1_have = 0;
        hold = 1;
      end
    end
    if (!d2_have && d1_have && !hold) begin
      d2_block = d1_block;
      d2_have = 1;
      d2_cycles = chance(20) ? 2 : 1;
      d1_have = 0;
    end
    if (!d1_have && !hold && pipe.size() > 0 && pipe[0].ready_cycle <= cycle) begin
      d1_block = pipe.pop_front();
      d1_have  = 1;
    end
  endtask

  // BACKEND STAND-IN
  bit redirect_have;
  int redirect_ptr;
  int redirect_delay;
  bit commit_enable;
  bit fence_pending;

  task automatic backend_pick_redirect(bit refetch);
    int candidates[$];
    int pos;
    for (int index = 0; index < q.size(); index++)
      if (q[index].redirectable) candidates.push_back(index);
    if (candidates.size() == 0) return;
    pos = chance(30) ? candidates[candidates.size()-1] : candidates[rnd(candidates.size())];
    redirect_have = 1;
    redirect_ptr = ptr_of(pos);
    s_redirect_idx = FTQ_IDX_W'(redirect_ptr % FTQ_ENTRIES);
    s_redirect_offset = 4'(rnd(16));
    s_redirect_kind = refetch ? `DMI_KIND_REFETCH : 4'(rnd(10));
    if (s_redirect_kind inside {`DMI_KIND_BRANCH_NT, `DMI_KIND_REFETCH})
      s_redirect_target = q[pos].start + ({59'b0, s_redirect_offset, 1'b0} + 64'd2);
    else s_redirect_target = rnd_addr();
  endtask

  int commit_stall;  // cycles left in a commit stall, which fills the queue

  // The engine walks the block at the prefetch pointer while that block is
  // written and fewer than the lead ahead of fetch, and sends an advance or a
  // stop from flops in the cycle after deciding it. A stop names a block walked
  // two to four cycles before, and the engine then waits until the pointer
  // leaves that block. A flush empties the engine, which decides nothing in
  // the flush cycle.
  localparam int LEAD = (FTQ_ENTRIES < 32) ? FTQ_ENTRIES : 32;
  bit engine_hold;  // the last cycle was a reset cycle
  bit engine_advanced;
  int engine_walk_ptr;
  bit engine_waiting;
  int engine_stop_ptr;
  int engine_stop_cycle;
  int walked_ptr[$];
  int walked_cycle[$];

  task automatic engine_reset();
    engine_hold = 1;
    engine_advanced = 0;
    engine_waiting = 0;
    walked_ptr.delete();
    walked_cycle.delete();
  endtask

  function automatic bit walkable(int ptr);
    int written, ahead;
    written = (seen_predict_ptr - ptr + PTRS) % PTRS;
    ahead = (ptr - seen_fetch_ptr + PTRS) % PTRS;
    return written >= 1 && written <= FTQ_ENTRIES && ahead < LEAD;
  endfunction

  task automatic prefetch_drive();
    int walk;
    int stops[$];
    bit advance, stop;
    advance = 0;
    stop = 0;
    walk = engine_advanced ? (engine_walk_ptr + 1) % PTRS : seen_pf_ptr;
    if (rst || engine_hold || seen_pf_flush) begin
      engine_reset();
    end else begin
      if (engine_waiting && cycle > engine_stop_cycle && seen_pf_ptr != engine_stop_ptr)
        engine_waiting = 0;
      foreach (walked_ptr[index])
      if (walked_cycle[index] >= cycle - 4 && walked_cycle[index] <= cycle - 2)
        stops.push_back(walked_ptr[index]);
      if (!engine_waiting && stops.size() > 0 && chance(3)) begin
        stop = 1;
        engine_waiting = 1;
        engine_stop_ptr = stops[rnd(stops.size())];
        engine_stop_cycle = cycle + 1;
        walked_ptr.delete();
        walked_cycle.delete();
      end else if (!engine_waiting && walkable(walk) && chance(60)) begin
        advance = 1;
        engine_walk_ptr = walk;
        walked_ptr.push_back(walk);
        walked_cycle.push_back(cycle);
        if (walked_ptr.size() > 4) begin
          void'(walked_ptr.pop_front());
          void'(walked_cycle.pop_front());
        end
      end
    end
    engine_advanced = advance;
    pf_advance = advance;
    pf_stop_valid = stop;
    pf_stop_ptr = stop ? (FTQ_IDX_W + 1)'(engine_stop_ptr) : (FTQ_IDX_W + 1)'($urandom);
    pf_rd_ptr = advance ? (FTQ_IDX_W + 1)'((walk + 1) % PTRS) : ftq_pf_ptr;
  endtask

  task automatic backend_drive();
    fn_flush = 0;
    prefetch_drive();
    if (commit_stall > 0) begin
      commit_stall--;
      if (commit_stall == 0) commit_enable = 1;
    end else if (mode_full == 0 && rnd(1000) < 3) begin
      commit_stall  = 50 + rnd(350);
      commit_enable = 0;
    end
    if (redirect_delay > 0) redirect_delay--;
    if (!redirect_have && fence_pending && redirect_delay == 0) begin
      backend_pick_redirect(1);
      if (redirect_have) fence_pending = 0;
    end
    if (!redirect_have && !fence_pending && chance(redirect_rate)) backend_pick_redirect(0);
    if (!redirect_have && !fence_pending && rnd(100) < fence_rate) begin
      bit any;
      any = 0;
      foreach (q[index]) any |= q[index].redirectable;
      if (any) begin
        fn_flush = 1;
        fence_pending = 1;
        redirect_delay = 1 + rnd(6);
      end
    end
    s_redirect_valid = redirect_have;
    if (!redirect_have) begin
      s_redirect_idx = FTQ_IDX_W'($urandom);
      s_redirect_offset = 4'($urandom);
      s_redirect_kind = 4'(rnd(10));
      s_redirect_target = rnd_addr();
    end

    s_commit_valid = 0;
    s_commit_idx   = FTQ_IDX_W'(base % FTQ_ENTRIES);
    if (commit_enable && q.size() > 0 && q[0].delivered && chance(
            commit_rate
        ) && !(redirect_have && redirect_ptr == base) && !fence_pending && !(
            p3_slot_valid && p3_slot_ptr == base) && !(p2_slot_valid && p2_slot_ptr == base)) begin
      s_commit_valid = 1;
    end
    bp_cm_ready = chance(cm_ready_rate);
  endtask

  task automatic backend_update();
    if (d_backend) redirect_have = 0;
  endtask

  // RESET
  task automatic reset_all();
    model_reset();
    p1_have = 0;
    bpu_next = BOOT_ADDR;
    sweep_left = 512;
    p2_slot_valid = 0;
    p3_slot_valid = 0;
    pipe.delete();
    d1_have = 0;
    d2_have = 0;
    d2_target_expected = 0;
    out_have = 0;
    engine_reset();
    redirect_have = 0;
    redirect_delay = 0;
    commit_stall = 0;
    fence_pending = 0;
    chain_next = BOOT_ADDR;
    chain_known = 1;
  endtask

  // Only the registered commit output must be low, from the second reset
  // cycle on. The block's ports are held low at the top level.
  bit reset_seen = 0;
  task automatic check_reset_outputs();
    if (reset_seen && ftq_cm_valid) fail("a commit is offered after the first reset cycle");
  endtask

  // DIRECTED FULL-QUEUE CHECKS
  int full_stage;
  int full_wait;
  int full_youngest;

  task automatic full_drive();
    if (full_stage == 0) begin
      commit_enable = 0;
      // stalled P1 while the queue is full and fetched; F0 must idle
      if (q.size() == FTQ_ENTRIES && nfetched == FTQ_ENTRIES && !d1_have && !d2_have && !out_have &&
          pipe.size() == 0) begin
        full_stage = 1;
        full_youngest = ptr_of(FTQ_ENTRIES - 1);
        redirect_have = 1;
        redirect_ptr = full_youngest;
        s_redirect_idx = FTQ_IDX_W'(full_youngest % FTQ_ENTRIES);
        s_redirect_offset = 4'd3;
        s_redirect_kind = `DMI_KIND_JUMP;
        s_redirect_target = 64'h0000_0000_9000_0000;
        s_redirect_valid = 1;
        full_wait = 0;
      end
    end
  endtask

  task automatic full_check();
    if (full_stage == 0 && q.size() == FTQ_ENTRIES && nfetched == FTQ_ENTRIES && ftq_f0_valid)
      fail("F0 requested with a full, fully fetched queue");
    if (full_stage == 1) begin
      if (ftq_f0_valid) fail("F0 requested while the redirect waits on a full queue");
      if (s_redirect_ready) fail("redirect on the youngest entry of a full queue accepted");
      full_wait++;
      if (full_wait == 8) begin
        commit_enable = 1;
        full_stage = 2;
      end
    end else if (full_stage == 2 && d_backend) begin
      if (int'(ftq_f0_ptr) != (full_youngest + 1) % PTRS || !ftq_f0_redirect)
        fail("target of the youngest entry not sent to F0 with the next pointer");
      full_stage = 3;
      $display("full-queue redirect accepted at cycle %0d after %0d cycles of backpressure", cycle,
               full_wait);
    end
  endtask

  // MAIN LOOP
  int reset_hold;
  int count_backend, count_pdr, count_p3, count_p2, count_commit, count_bypass, count_squash;
  int count_both;
  int count_full, count_redirect_wait, count_pdr_wait, count_reset, count_fence, count_age;
  int count_refetch;  // overrides that send their own block back to fetch

  task automatic count_events();
    count_backend += int'(d_backend);
    count_pdr += int'(d_pdr);
    count_p3 += int'(d_p3);
    count_p2 += int'(d_p2);
    count_commit += int'(d_commit);
    count_bypass += int'(d_f0_bypass && exp_f0_valid);
    count_squash += int'(d_squashed);
    count_full += int'(q.size() == FTQ_ENTRIES);
    count_redirect_wait += int'(s_redirect_valid && !s_redirect_ready);
    count_pdr_wait += int'(dl_pdr_valid && !ftq_pdr_ready);
    count_fence += int'(fn_flush);
    count_both += int'(bp_p2_valid && bp_p3_valid);
    count_refetch += int'(d_refetch);
    count_age += int'(d_p2 && bp_p3_valid && pos_of(int'(bp_p3_ptr)) < q.size());
    count_age += int'((d_p2 || d_p3) && dl_pdr_valid && exp_pdr_ready && pos_of(
        int'(dl_pdr_ptr)
    ) < q.size());
  endtask
  int trace_from = -1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("full=%d", mode_full));
    void'($value$plusargs("trace=%d", trace_from));
    void'($urandom(seed));
    if (mode_full != 0) begin
      redirect_rate = 0;
      pdr_rate = 0;
      p2_rate = 0;
      p3_rate = 0;
      fence_rate = 0;
      reset_rate = 0;
      full_stage = 0;
    end else begin
      full_stage = 3;
    end

    reset_all();
    commit_enable = 1;
    rst = 1;
    reset_hold = 3;
    bpu_drive();
    deliver_drive();
    backend_drive();

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (rst) begin
        #1;
        if (cycle > 0) check_reset_outputs();
        reset_seen = 1;
        @(posedge clk);
        #1;
        reset_hold--;
        if (reset_hold == 0) begin
          rst = 0;
          reset_seen = 0;
        end
        reset_all();
        bpu_drive();
        deliver_drive();
        backend_drive();
        continue;
      end

      #1;
      deliver_records();
      #1;
      model_eval();
      compare();
      check_d1();
      check_chain();
      full_check();
      count_events();
      if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_from + 40) begin
        foreach (pipe[i]) $display("   pipe %0d ready %0d", pipe[i].ptr, pipe[i].ready_cycle);
        $display(
            "%0d: rst=%b base=%0d size=%0d nf=%0d res=%b | p1 %b@%0d f0 %b%b p%0d rdy%b | bk %b pdr %b p3 %b p2 %b pos %0d | cm %b | d2 %b %0d pd %b | fl %b %b %0d",
            cycle, rst, base, q.size(), nfetched, reserved, d_p1, exp_alloc_ptr, ftq_f0_valid,
            ftq_f0_redirect, ftq_f0_ptr, ic_f0_ready, d_backend, d_pdr, d_p3, d_p2, d_trunc_pos,
            d_commit, d2_have, d2_block.ptr, dl_pd_valid, ftq_flush_all, ftq_partial_flush,
            ftq_partial_flush_ptr);
      end

      sample_outputs();
      @(posedge clk);
      #1;
      deliver_update();
      bpu_update();
      backend_update();
      model_update();
      deliver_advance();

      if (rnd(1000) < reset_rate) begin
        rst = 1;
        count_reset++;
        reset_hold = 1 + rnd(3);
      end
      bpu_drive();
      deliver_drive();
      backend_drive();
      if (mode_full != 0) full_drive();
    end

    $display("events: backend %0d, predecode %0d, P3 %0d, P2 %0d, commits %0d, bypass %0d",
             count_backend, count_pdr, count_p3, count_p2, count_commit, count_bypass);
    $display("        squashed F0 %0d, full cycles %0d, redirect waits %0d, predecode waits %0d",
             count_squash, count_full, count_redirect_wait, count_pdr_wait);
    $display("        fences %0d, resets %0d, P2 and P3 together %0d, older override won %0d",
             count_fence, count_reset, count_both, count_age);
    $display("        overrides that fetch their block again %0d", count_refetch);
    if (mode_full == 0 && count_refetch == 0) fail("no override moved its block's exit past its first line");
    if (mode_full != 0 && full_stage != 3) fail("full-queue scenario did not complete");
    if (errors == 0) begin
      if (mode_full != 0)
        $display(
            "PASS ftq seed %0d, %0d cycles, %0d entries, full-queue redirect",
            seed,
            cycles,
            FTQ_ENTRIES
        );
      else $display("PASS ftq seed %0d, %0d cycles, %0d entries", seed, cycles, FTQ_ENTRIES);
    end else begin
      $display("FAIL ftq seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

  final if (errors != 0) $fatal(1, "FAIL ftq");

endmodule
