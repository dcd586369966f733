// Transaction-level model of the prediction pipeline, written from the unit note.

package bpu_model_pkg;

  localparam int FTQ_ENTRIES = 64;
  localparam int UBTB_ENTRIES = 64;
  localparam int BTB_SETS = 1024;
  localparam int BTB_WAYS = 4;
  localparam int BIM_ROWS = 4096;
  localparam int RAS_NODES = 32;
  localparam int QUEUE_DEPTH = 4;
  localparam int SWEEP_CYCLES = 512;

  // CONTROL-FLOW TYPES AND KINDS
  localparam bit [2:0] CFI_NONE = 0, CFI_BRANCH = 1, CFI_JUMP = 2, CFI_CALL = 3;
  localparam bit [2:0] CFI_IJUMP = 4, CFI_ICALL = 5, CFI_RET = 6, CFI_RETCALL = 7;
  localparam bit [3:0] KIND_BRANCH_NT = 0, KIND_BRANCH_T = 1, KIND_JUMP = 2, KIND_CALL = 3;
  localparam bit [3:0] KIND_IJUMP = 4, KIND_ICALL = 5, KIND_RET = 6, KIND_RETCALL = 7;
  localparam bit [3:0] KIND_EXCEPT = 8, KIND_REFETCH = 9;

  localparam bit [1:0] CODE_SAME = 0, CODE_PLUS = 1, CODE_MINUS = 2, CODE_NONE = 3;

  typedef struct {
    bit        taken;
    bit [3:0]  offset;
    bit [2:0]  cfi;
    bit [63:0] target;
  } exit_t;

  typedef struct {
    bit        valid;
    bit [3:0]  offset;
    bit [2:0]  cfi;
    bit [1:0]  code;
    bit [19:0] low;
  } slot_t;

  typedef struct {
    bit        valid;
    bit [19:0] tag;
    bit        cut;
    slot_t     slot[2];
  } btb_entry_t;

  typedef struct {
    bit [5:0] top;
    bit       top_live;
    bit [5:0] wptr;
    bit [4:0] sp;
  } ras_state_t;

  typedef struct {
    btb_entry_t entry;
    bit         hit;
    bit [1:0]   way;
    bit [3:0]   way_valid;
    bit [1:0]   ctr[2];
    bit [5:0]   wptr;
  } meta_t;

  typedef struct {
    bit        valid;
    bit [6:0]  ptr;
    bit [63:0] start;
    bit        taken;
    bit [3:0]  offset;
    bit [2:0]  cfi;
    bit [63:0] target;
    bit        redirected;
    bit [3:0]  kind;
    bit        sweep;
    bit [1:0]  br_valid;
    bit [3:0]  br_offset[2];
    bit [2:0]  br_cfi[2];
    bit [63:0] br_target[2];
    bit        br_more;
  } commit_t;

  typedef struct {
    bit        rst;
    bit [63:0] boot;
    bit        alloc_ready;
    bit [6:0]  alloc_ptr;
    bit        rec_valid;
    bit [6:0]  rec_ptr;
    bit [3:0]  rec_offset;
    bit [3:0]  rec_kind;
    bit [63:0] rec_target;
    bit [63:0] rec_start;
    commit_t   cm;
  } inputs_t;

  typedef struct {
    bit    p1_valid;
    bit [63:0] p1_start;
    exit_t p1;
    bit    p1_sweep;
    bit    p2_valid;
    bit [6:0] p2_ptr;
    exit_t p2;
    bit    p3_valid;  // the P3 registers hold a block (fields comparable)
    bit [6:0] p3_ptr;
    exit_t p3;
    bit    cm_ready;
    bit    ras_drop;
  } outputs_t;

  // INDEX FUNCTIONS
  function automatic bit [15:0] ubtb_tag(bit [63:0] start);
    return start[16:1] ^ start[32:17];
  endfunction

  function automatic bit [9:0] btb_set(bit [63:0] start);
    return start[14:5] ^ start[24:15];
  endfunction

  function automatic bit [19:0] btb_tag(bit [63:0] start);
    return {start[4:1], start[30:15] ^ start[46:31]};
  endfunction

  function automatic bit [11:0] bim_index(bit [63:0] start);
    return start[16:5] ^ start[28:17] ^ {8'd0, start[4:1]};
  endfunction

  function automatic bit [63:0] after(bit [63:0] start, bit [3:0] offset);
    return start + 64'(2 * (int'(offset) + 1));
  endfunction

  function automatic bit is_return(bit [2:0] cfi);
    return cfi == CFI_RET || cfi == CFI_RETCALL;
  endfunction

  function automatic bit is_push(bit [2:0] cfi);
    return cfi == CFI_CALL || cfi == CFI_ICALL || cfi == CFI_RETCALL;
  endfunction

  function automatic bit is_indirect(bit [2:0] cfi);
    return cfi == CFI_IJUMP || cfi == CFI_ICALL;
  endfunction

  function automatic bit [63:0] expand(bit [63:0] start, bit [1:0] code, bit [19:0] low);
    bit [42:0] upper;
    upper = start[63:21];
    if (code == CODE_PLUS) upper = upper + 1;
    else if (code == CODE_MINUS) upper = upper - 1;
    return {upper, low, 1'b0};
  endfunction

  class BpuModel;
    // P1 and sweep
    int                sweep_count;
    bit         [63:0] p1_start;

    // micro BTB
    bit                u_valid       [UBTB_ENTRIES];
    bit         [15:0] u_tag         [UBTB_ENTRIES];
    bit         [ 1:0] u_ctr         [UBTB_ENTRIES];
    bit         [ 3:0] u_offset      [UBTB_ENTRIES];
    bit         [ 2:0] u_cfi         [UBTB_ENTRIES];
    bit         [63:0] u_target      [UBTB_ENTRIES];
    int                u_victim;

    // main BTB and bimodal
    btb_entry_t        btb           [    BTB_SETS] [BTB_WAYS];
    bit         [ 1:0] bim           [    BIM_ROWS] [       2];
    btb_entry_t        read_ways     [    BTB_WAYS];
    bit         [ 1:0] read_ctr      [           2];
    int                btb_victim;

    // pipeline
    bit                p2_valid;
    bit         [ 6:0] p2_ptr;
    bit         [63:0] p2_start;
    bit                p2_sweep;
    exit_t             p2_p1;
    bit                p3_valid;
    bit                p3_loaded;
    bit         [ 6:0] p3_ptr;
    exit_t             p3_exit;
    meta_t             p3_meta;

    // checkpoints and metadata per FTQ entry
    ras_state_t        ckpt          [ FTQ_ENTRIES];
    meta_t             meta          [ FTQ_ENTRIES];

    // recovery
    bit                rec_pending;
    bit         [ 3:0] rec_kind;
    bit         [63:0] rec_return;
    ras_state_t        rec_state;

    // return stack
    ras_state_t        ras;
    bit         [ 5:0] bptr;
    bit         [63:0] node_addr     [   RAS_NODES];
    bit         [ 5:0] node_link     [   RAS_NODES];
    bit                node_link_live[   RAS_NODES];
    bit         [63:0] cstack        [   RAS_NODES];
    bit         [ 4:0] csp;

    // training
    bit                stage_valid;
    commit_t           stage;
    meta_t             stage_meta;
    typedef struct {
      bit [9:0]   set;
      bit [1:0]   way;
      btb_entry_t entry;
    } btb_write_t;
    typedef struct {
      bit [11:0] index;
      bit [1:0]  ctr[2];
    } bim_write_t;
    btb_write_t btb_queue[$];
    bim_write_t bim_queue[$];

    // statistics
    int         drops;

    function new();
      reset(64'h0);
      for (int s = 0; s < BTB_SETS; s++)
        for (int w = 0; w < BTB_WAYS; w++) btb[s][w] = '{default: 0};
      for (int r = 0; r < BIM_ROWS; r++) bim[r] = '{0, 0};
    endfunction

    function void reset(bit [63:0] boot);
      sweep_count = 0;
      p1_start = boot;
      foreach (u_valid[i]) u_valid[i] = 0;
      u_victim = 0;
      btb_victim = 0;
      p2_valid = 0;
      p3_valid = 0;
      p3_loaded = 0;
      rec_pending = 0;
      ras = '{default: 0};
      bptr = 0;
      foreach (node_link_live[i]) node_link_live[i] = 0;
      foreach (cstack[i]) cstack[i] = 0;
      csp = 0;
      stage_valid = 0;
      btb_queue.delete();
      bim_queue.delete();
    endfunction

    // RETURN STACK RULES
    function automatic bit live(bit [5:0] pointer, bit [5:0] bottom, bit [5:0] write);
      bit [5:0] distance = pointer - bottom;
      bit [5:0] length = write - bottom;
      return distance < length;
    endfunction

    function bit [63:0] ras_top();
      if (ras.top_live) return node_addr[ras.top[4:0]];
      return cstack[ras.sp];
    endfunction

    // Applies pop and push to a base state; returns 1 when a push is dropped.
    function automatic bit ras_apply(ras_state_t base, bit base_live, bit pop, bit push,
                                     bit [63:0] addr, bit [5:0] bptr_next);
      bit [5:0] top = base.top;
      bit top_live = base_live;
      bit [5:0] wptr = base.wptr;
      bit [4:0] sp = base.sp;
      bit dropped = 0;
      if (pop) begin
        if (top_live) begin
          top_live = node_link_live[top[4:0]];
          top = node_link[top[4:0]];
        end
        sp = sp - 1;
      end
      if (push) begin
        if (6'(wptr - bptr) == 6'd32) begin
          dropped  = 1;
          top_live = 0;
        end else begin
          node_addr[wptr[4:0]] = addr;
          node_link[wptr[4:0]] = top;
          node_link_live[wptr[4:0]] = top_live;
          top = wptr;
          top_live = 1;
          wptr = wptr + 1;
        end
        sp = sp + 1;
      end
      ras.top = top;
      ras.wptr = wptr;
      ras.sp = sp;
      ras.top_live = top_live && live(top, bptr_next, wptr);
      return dropped;
    endfunction

    // MICRO BTB RULES
    function automatic int ubtb_match(bit [63:0] start);
      for (int i = 0; i < UBTB_ENTRIES; i++)
      if (u_valid[i] && u_tag[i] == ubtb_tag(start)) return i;
      return -1;
    endfunction

    function void ubtb_train(commit_t c);
      int i = ubtb_match(c.start);
      if (i >= 0) begin
        if (c.taken) begin
          if (u_offset[i] == c.offset && u_cfi[i] == c.cfi && u_target[i][63:1] == c.target[63:1]) begin
            if (u_ctr[i] != 3) u_ctr[i]++;
          end else begin
            u_offset[i] = c.offset;
            u_cfi[i] = c.cfi;
            u_target[i] = {c.target[63:1], 1'b0};
            u_ctr[i] = 2;
          end
        end else if (u_ctr[i] != 0) begin
          u_ctr[i]--;
        end
      end else if (c.taken) begin
        i = u_victim;
        u_valid[i] = 1;
        u_tag[i] = ubtb_tag(c.start);
        u_offset[i] = c.offset;
        u_cfi[i] = c.cfi;
        u_target[i] = {c.target[63:1], 1'b0};
        u_ctr[i] = 2;
        u_victim = (u_victim + 1) % UBTB_ENTRIES;
      end
    endfunction

    function automatic bit same_entry(btb_entry_t a, btb_entry_t b);
      if (a.valid != b.valid || a.tag != b.tag || a.cut != b.cut) return 0;
      for (int s = 0; s < 2; s++)
      if (a.slot[s].valid != b.slot[s].valid || a.slot[s].offset != b.slot[s].offset ||
            a.slot[s].cfi != b.slot[s].cfi || a.slot[s].code != b.slot[s].code ||
            a.slot[s].low != b.slot[s].low)
        return 0;
      return 1;
    endfunction

    // BTB AND BIMODAL TRAINING RULES
    function void table_train(commit_t c, meta_t m);
      btb_entry_t fresh;
      bit [1:0] ctr[2];
      bit any_branch = 0;
      fresh = '{default: 0};
      ctr   = m.ctr;
      for (int s = 0; s < 2; s++) begin
        bit exit_here = c.taken && c.offset == c.br_offset[s];
        bit [63:0] target = c.br_target[s];
        bit has_target = 1;
        bit [42:0] tu, su;
        if (!c.br_valid[s]) continue;
        if (is_indirect(c.br_cfi[s])) begin
          target = c.target;
          has_target = exit_here;
        end else if (is_return(c.br_cfi[s])) begin
          has_target = 0;
        end
        fresh.slot[s].valid = 1;
        fresh.slot[s].offset = c.br_offset[s];
        fresh.slot[s].cfi = c.br_cfi[s];
        tu = target[63:21];
        su = c.start[63:21];
        if (!has_target) fresh.slot[s].code = CODE_NONE;
        else if (tu == su) fresh.slot[s].code = CODE_SAME;
        else if (tu == su + 1) fresh.slot[s].code = CODE_PLUS;
        else if (tu == su - 1) fresh.slot[s].code = CODE_MINUS;
        else fresh.slot[s].code = CODE_NONE;
        fresh.slot[s].low = fresh.slot[s].code == CODE_NONE ? 20'd0 : target[20:1];
        if (!has_target && m.hit && is_indirect(
                c.br_cfi[s]
            ) && m.entry.slot[s].valid && m.entry.slot[s].offset == c.br_offset[s] &&
                m.entry.slot[s].cfi == c.br_cfi[s]) begin
          fresh.slot[s].code = m.entry.slot[s].code;
          fresh.slot[s].low  = m.entry.slot[s].low;
        end
        if (c.br_cfi[s] == CFI_BRANCH) begin
          any_branch = 1;
          if (exit_here && ctr[s] != 3) ctr[s]++;
          else if (!exit_here && ctr[s] != 0) ctr[s]--;
        end
      end
      if (c.br_valid != 0) begin
        fresh.valid = 1;
        fresh.tag   = btb_tag(c.start);
        fresh.cut   = c.br_more;
      end else begin
        fresh = '{default: 0};
      end

      if ((fresh.valid || m.hit) && !(m.hit && same_entry(fresh, m.entry))) begin
        btb_write_t w;
        int way = -1;
        if (m.hit) way = m.way;
        else begin
          for (int i = 0; i < BTB_WAYS; i++)
          if (!m.way_valid[i]) begin
            way = i;
            break;
          end
          if (way < 0) begin
            way = btb_victim;
            btb_victim = (btb_victim + 1) % BTB_WAYS;
          end
        end
        w.set   = btb_set(c.start);
        w.way   = 2'(way);
        w.entry = fresh;
        btb_queue.push_back(w);
      end
      if (any_branch && (ctr[0] != m.ctr[0] || ctr[1] != m.ctr[1])) begin
        bim_write_t b;
        b.index = bim_index(c.start);
        b.ctr   = ctr;
        bim_queue.push_back(b);
      end
    endfunction

    // ONE CYCLE
    function outputs_t cycle(inputs_t in);
      outputs_t out;
      bit sweeping;
      exit_t p1;
      exit_t p2;
      bit [63:0] p1_next, p2_next;
      bit p2_fire, p1_fire, lookup_en;
      bit btb_hit;
      int hit_way;
      btb_entry_t e;
      meta_t p2_meta;
      ras_state_t ras_before;
      bit [5:0] bptr_next;
      bit cm_accept;

      out = '{default: 0};
      if (in.rst) begin
        reset(in.boot);
        return out;
      end
      sweeping = sweep_count < SWEEP_CYCLES;

      // P1
      begin
        int i = sweeping ? -1 : ubtb_match(p1_start);
        if (i >= 0 && u_ctr[i] >= 2) begin
          p1 = '{1, u_offset[i], u_cfi[i], u_target[i]};
          p1_next = u_target[i];
        end else begin
          p1_next = p1_start + 64'd32;
          p1 = '{0, 4'd15, CFI_NONE, p1_next};
        end
      end

      // P2
      p2 = p2_p1;
      hit_way = -1;
      for (int w = 0; w < BTB_WAYS; w++)
      if (hit_way < 0 && read_ways[w].valid && read_ways[w].tag == btb_tag(p2_start)) hit_way = w;
      btb_hit = hit_way >= 0 && !p2_sweep;
      e = btb_hit ? read_ways[hit_way] : '{default: 0};
      if (btb_hit) begin
        bit taken[2];
        for (int s = 0; s < 2; s++)
        taken[s] = e.slot[s].valid &&
                     (e.slot[s].cfi == CFI_BRANCH ? read_ctr[s][1] : e.slot[s].cfi != CFI_NONE) &&
                     (e.slot[s].code != CODE_NONE || is_return(e.slot[s].cfi));
        if (taken[0] || taken[1]) begin
          int s = taken[0] ? 0 : 1;
          p2.taken = 1;
          p2.offset = e.slot[s].offset;
          p2.cfi = e.slot[s].cfi;
          p2.target = is_return(e.slot[s].cfi) ? ras_top() :
              expand(p2_start, e.slot[s].code, e.slot[s].low);
        end else if (e.cut && e.slot[1].valid) begin
          p2 = '{0, e.slot[1].offset, e.slot[1].cfi, after(p2_start, e.slot[1].offset)};
        end else begin
          p2 = '{0, 4'd15, CFI_NONE, p2_start + 64'd32};
        end
      end else if (p2_p1.taken && is_return(p2_p1.cfi)) begin
        p2.target = ras_top();
      end
      p2_next = p2.taken ? p2.target : after(p2_start, p2.offset);
      p2.target = p2_next;
      p2_fire = p2_valid &&
                (p2.taken != p2_p1.taken || p2.offset != p2_p1.offset || p2.cfi != p2_p1.cfi ||
                 (p2.taken && p2.target != p2_p1.target));

      // OUTPUTS
      out.p1_valid = !p2_fire;
      out.p1_start = p1_start;
      out.p1 = p1;
      out.p1_sweep = sweeping;
      out.p2_valid = p2_fire;
      out.p2_ptr = p2_ptr;
      out.p2 = p2;
      out.p3_valid = p3_loaded;
      out.p3_ptr = p3_ptr;
      out.p3 = p3_exit;
      out.cm_ready = (btb_queue.size() + stage_valid < QUEUE_DEPTH) &&
                     (bim_queue.size() + stage_valid < QUEUE_DEPTH);
      p1_fire = out.p1_valid && in.alloc_ready;
      cm_accept = in.cm.valid && out.cm_ready;

      // P2 metadata snapshot (before any write of this cycle)
      p2_meta.entry = e;
      p2_meta.hit = btb_hit;
      p2_meta.way = btb_hit ? 2'(hit_way) : 2'd0;
      for (int w = 0; w < BTB_WAYS; w++) p2_meta.way_valid[w] = read_ways[w].valid;
      p2_meta.ctr = read_ctr;
      p2_meta.wptr = ras.wptr;

      // TABLE LOOKUP (read before the writes of this cycle)
      lookup_en = !sweeping && in.alloc_ready;
      if (lookup_en) begin
        read_ways = btb[btb_set(p1_start)];
        read_ctr  = bim[bim_index(p1_start)];
      end

      // TABLE WRITES
      if (btb_queue.size() > 0 && !(lookup_en && btb_queue[0].set[1:0] == btb_set(
              p1_start
          ) % 4)) begin
        btb[btb_queue[0].set][btb_queue[0].way] = btb_queue[0].entry;
        void'(btb_queue.pop_front());
      end
      if (bim_queue.size() > 0 && !(lookup_en && bim_queue[0].index[2:0] == bim_index(
              p1_start
          ) % 8)) begin
        bim[bim_queue[0].index] = bim_queue[0].ctr;
        void'(bim_queue.pop_front());
      end
      if (sweeping) begin
        for (int b = 0; b < 8; b++) bim[sweep_count*8+b] = '{0, 0};
        if (sweep_count < 256)
          for (int b = 0; b < 4; b++)
          for (int w = 0; w < BTB_WAYS; w++) btb[sweep_count*4+b][w] = '{default: 0};
      end

      // COMMIT STAGE
      bptr_next = bptr;
      if (stage_valid) begin
        bit except = stage.redirected && stage.kind == KIND_EXCEPT;
        if (!stage.sweep && !except) begin
          ubtb_train(stage);
          table_train(stage, stage_meta);
        end
        if (!except && stage.taken) begin
          if (is_return(stage.cfi)) csp = csp - 1;
          if (is_push(stage.cfi)) begin
            csp = csp + 1;
            cstack[csp] = after(stage.start, stage.offset);
          end
        end
        bptr_next = stage_meta.wptr;
      end

      // RETURN STACK
      ras_before = ras;
      if (rec_pending) begin
        bit base_live = rec_state.top_live && live(rec_state.top, bptr, rec_state.wptr);
        out.ras_drop = ras_apply(
            rec_state,
            base_live,
            rec_kind == KIND_RET || rec_kind == KIND_RETCALL,
            rec_kind == KIND_CALL || rec_kind == KIND_ICALL || rec_kind == KIND_RETCALL,
            rec_return,
            bptr_next
        );
      end else if (p2_valid && !in.rec_valid) begin
        out.ras_drop = ras_apply(
            ras,
            ras.top_live,
            p2.taken && is_return(
                p2.cfi
            ),
            p2.taken && is_push(
                p2.cfi
            ),
            after(
                p2_start, p2.offset
            ),
            bptr_next
        );
      end else begin
        ras.top_live = ras.top_live && live(ras.top, bptr_next, ras.wptr);
      end
      bptr = bptr_next;
      if (out.ras_drop) drops++;

      // CHECKPOINT AND METADATA WRITES, COMMIT READ
      if (cm_accept) begin
        stage = in.cm;
        stage_meta = meta[in.cm.ptr[5:0]];
      end
      stage_valid = cm_accept;
      if (p2_valid && !in.rec_valid) ckpt[p2_ptr[5:0]] = ras_before;
      if (p3_valid) meta[p3_ptr[5:0]] = p3_meta;

      // RECOVERY
      rec_pending = in.rec_valid;
      if (in.rec_valid) begin
        rec_kind   = in.rec_kind;
        rec_return = after(in.rec_start, in.rec_offset);
        rec_state  = ckpt[in.rec_ptr[5:0]];
      end

      // PIPELINE ADVANCE
      p3_valid = p2_valid && !in.rec_valid;
      if (p2_valid) begin
        p3_loaded = 1;
        p3_ptr = p2_ptr;
        p3_exit = p2;
        p3_meta = p2_meta;
      end
      p2_valid = p1_fire && !in.rec_valid;
      if (p1_fire) begin
        p2_ptr = in.alloc_ptr;
        p2_start = p1_start;
        p2_sweep = sweeping;
        p2_p1 = p1;
      end
      if (in.rec_valid) p1_start = in.rec_target;  // wins over an override
      else if (p2_fire) p1_start = p2_next;
      else if (p1_fire) p1_start = p1_next;
      if (sweeping) sweep_count++;
      return out;
    endfunction
  endclass

endpackage
