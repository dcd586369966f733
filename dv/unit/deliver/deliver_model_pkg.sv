package deliver_model_pkg;
  import deliver_ref_pkg::*;

  typedef struct {
    logic [31:0] inst;
    bit rvc;
    logic [15:0] raw;
    logic [63:0] pc;
    int offset;
    int cfi;
    bit pred_taken;
    logic [63:0] pred_target;
    int fault;
    bit upper;
  } lane_t;

  typedef struct {
    bit taken;
    int offset;
    int cfi;
    logic [63:0] target;
  } exit_t;

  typedef struct {
    int count;
    int offset[2];
    int cfi[2];
    logic [63:0] target[2];
    bit more;
  } records_t;

  // One instruction found by the walk through a block.
  typedef struct {
    logic [63:0] pc;
    int last;  // offset of its last halfword
    bit rvc;
    logic [15:0] raw;
    logic [31:0] inst;
    int cfi;
    logic [63:0] target;
  } found_t;

  typedef struct {
    lane_t lanes[$];
    bit corrected;
    exit_t final_exit;
    logic [63:0] next_start;
    bit pend;
    logic [15:0] pend_parcel;
    records_t records;
  } result_t;

  function automatic logic [15:0] parcel_at(logic [255:0] data, int index);
    return data[16*index+:16];
  endfunction

  function automatic found_t make_found(logic [63:0] pc, int last, logic [31:0] word);
    found_t f;
    bit illegal;
    f.pc   = pc;
    f.last = last;
    f.rvc  = word[1:0] != 2'b11;
    f.raw  = f.rvc ? word[15:0] : 16'd0;
    if (f.rvc) expand(word[15:0], f.inst, illegal);
    else f.inst = word;
    f.cfi = classify(f.inst);
    f.target = direct(f.cfi) ? direct_target(f.inst, pc) : 64'd0;
    return f;
  endfunction

  // Delivery of one block from the rules of the decode port and of early
  // correction. The pending half, when given, is the first half of an
  // instruction that ends in parcel 0. A packet that is not whole and crosses
  // a line holds defined bytes only up to its first line's end, and the block
  // ends there at the latest.
  function automatic result_t run_block(logic [63:0] start, logic [255:0] data, int fault_lo,
                                        int fault_hi, bit whole, bit pend_in,
                                        logic [15:0] pend_parcel, exit_t predicted);
    result_t r;
    found_t found[$];
    int pos;
    bit tail = 0;
    bit fault_here = 0;
    int fault_kind = 0;
    logic [63:0] fault_addr;
    bit fault_lane = 0;
    logic [63:0] fault_pc;
    bit fault_upper = 0;
    int fault_offset = 16;
    found_t jump;
    bit jump_found = 0;
    bit at_exit = 0;
    found_t exit_inst;
    exit_t x;
    int line_room = 64 - int'(start[5:0]);
    bit short_block;
    int last = 15;
    logic [63:0] block_end = start + 32;

    // Where the faulting line begins, if any byte of the block lies in it.
    if (fault_lo != 0) begin
      fault_here = 1;
      fault_kind = fault_lo;
      fault_addr = start;
    end else if (fault_hi != 0 && line_room < 32) begin
      fault_here = 1;
      fault_kind = fault_hi;
      fault_addr = start + line_room;
    end

    short_block = !whole && line_room < 32 && !fault_here;
    if (short_block) begin
      last = line_room / 2 - 1;
      block_end = start + line_room;
    end

    // Walk the instructions, never reading a parcel of the faulting line.
    pos = 0;
    if (pend_in) begin
      if (fault_here && fault_addr == start) begin
        fault_lane = 1;
        fault_pc = start - 2;
        fault_upper = 1;
      end else begin
        found.push_back(make_found(start - 2, 0, {parcel_at(data, 0), pend_parcel}));
        pos = 1;
      end
    end
    while (!fault_lane && pos <= last) begin
      logic [63:0] pc = start + 2 * pos;
      logic [15:0] low;
      if (fault_here && pc >= fault_addr) begin
        fault_lane = 1;
        fault_pc   = pc;
        break;
      end
      low = parcel_at(data, pos);
      if (low[1:0] != 2'b11) begin
        found.push_back(make_found(pc, pos, {16'd0, low}));
        pos += 1;
      end else if (pos == last) begin
        tail = 1;
        break;
      end else if (fault_here && pc + 2 >= fault_addr) begin
        fault_lane = 1;
        fault_pc = pc;
        fault_upper = 1;
        break;
      end else begin
        found.push_back(make_found(pc, pos + 1, {parcel_at(data, pos + 1), low}));
        pos += 2;
      end
    end
    if (fault_lane) fault_offset = int'((fault_addr - start) >> 1);

    // EXIT CHECK
    foreach (found[n]) begin
      if (!jump_found && (found[n].cfi == CFI_JUMP || found[n].cfi == CFI_CALL)) begin
        jump = found[n];
        jump_found = 1;
      end
      if (found[n].last == predicted.offset) begin
        at_exit   = 1;
        exit_inst = found[n];
      end
    end

    x = predicted;
    r.corrected = 0;
    if (jump_found && (jump.last < predicted.offset ||
                       (jump.last == predicted.offset && !predicted.taken))) begin
      r.corrected = 1;
      x = '{1, jump.last, jump.cfi, jump.target};
    end else if (predicted.offset < fault_offset &&
                 (predicted.taken ? !(at_exit && exit_inst.cfi != CFI_NONE) :
                                    (predicted.offset != last && !at_exit))) begin
      r.corrected = 1;
      if (jump_found) x = '{1, jump.last, jump.cfi, jump.target};
      else x = '{0, last, CFI_NONE, block_end};
    end else if (predicted.taken && at_exit && direct(
            exit_inst.cfi
        ) && exit_inst.target != predicted.target) begin
      r.corrected = 1;
      x = '{1, predicted.offset, exit_inst.cfi, exit_inst.target};
    end else begin
      x.cfi = at_exit ? exit_inst.cfi : CFI_NONE;
    end
    if (!x.taken) x.target = block_end;
    r.final_exit = x;
    r.next_start = x.taken ? x.target : start + 2 * (x.offset + 1);

    // LANES
    r.records.count = 0;
    r.records.more = 0;
    r.records.offset = '{0, 0};
    r.records.cfi = '{0, 0};
    r.records.target = '{0, 0};
    foreach (found[n]) begin
      lane_t l;
      if (found[n].last > x.offset) break;
      l.inst = found[n].inst;
      l.rvc = found[n].rvc;
      l.raw = found[n].raw;
      l.pc = found[n].pc;
      l.offset = found[n].last;
      l.cfi = found[n].cfi;
      l.pred_taken = x.taken && found[n].last == x.offset;
      l.pred_target = l.pred_taken ? x.target : 64'd0;
      l.fault = 0;
      l.upper = 0;
      r.lanes.push_back(l);
      if (found[n].cfi != CFI_NONE) begin
        if (r.records.count == 2) r.records.more = 1;
        else begin
          r.records.offset[r.records.count] = found[n].last;
          r.records.cfi[r.records.count] = found[n].cfi;
          r.records.target[r.records.count] = found[n].target;
          r.records.count++;
        end
      end
    end
    if (fault_lane && fault_offset <= x.offset) begin
      lane_t l;
      l.inst = 0;
      l.rvc = 0;
      l.raw = 0;
      l.pc = fault_pc;
      l.offset = fault_offset;
      l.cfi = CFI_NONE;
      l.pred_taken = 0;
      l.pred_target = 0;
      l.fault = fault_kind;
      l.upper = fault_upper;
      r.lanes.push_back(l);
    end

    r.pend = tail && x.offset == last && !fault_lane;
    r.pend_parcel = parcel_at(data, last);
    return r;
  endfunction

endpackage
