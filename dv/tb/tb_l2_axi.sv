// AXI4 L2 read model with random latency, stalls, interleaving and error injection.
module tb_l2_axi
  import tb_pkg::*;
(
    input wire clk,
    input wire rst,

    input  wire         m_axi_arvalid,
    output logic        m_axi_arready,
    input  wire [  3:0] m_axi_arid,
    input  wire [ 55:0] m_axi_araddr,
    input  wire [  7:0] m_axi_arlen,
    input  wire [  2:0] m_axi_arsize,
    input  wire [  1:0] m_axi_arburst,
    input  wire [  3:0] m_axi_arcache,
    input  wire [  2:0] m_axi_arprot,
    output logic        m_axi_rvalid,
    input  wire         m_axi_rready,
    output logic [  3:0] m_axi_rid,
    output logic [255:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic        m_axi_rlast,

    input wire redirect_pending,  // the backend will present a redirect soon
    input wire redirect_valid,
    input wire [15:0] discard_ids  // IDs whose outstanding bursts the IFU now discards
);

  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    longint unsigned line;
    longint unsigned due;
    longint unsigned epoch;
    int beat;
    longint unsigned first_beat;  // cycle its first beat was taken
    bit cacheable;
    bit failed;
    bit reclaimed;  // reclaimed or re-armed away from its request, so the IFU discards it
    logic [255:0] data[2];
    logic [1:0] resp[2];
  } burst_t;

  burst_t bursts[$];

  // SETTINGS
  int unsigned latency_min = 14;
  int unsigned latency_max = 40;
  int unsigned arready_pct = 70;
  int unsigned rvalid_pct = 80;
  int unsigned error_permille = 0;
  bit align_beats = 0;  // hold beats for the next redirect cycle
  bit align_prefetch = 0;  // at a redirect, prefer a burst of a prefetch MSHR
  int unsigned prefetch_extra = 0;  // added latency for the bursts of prefetch MSHRs
  int unsigned fence_hold = 0;  // cycles a last beat waits for a fence.i window
  bit verbose = 0;
  longint unsigned seed = 1;
  tb_random random;

  // AR HOLD CHECK STATE
  bit ar_waiting;
  logic [3:0] held_id;
  logic [55:0] held_addr;
  logic [7:0] held_len;
  logic [2:0] held_size;
  logic [1:0] held_burst;
  logic [3:0] held_cache;
  logic [2:0] held_prot;
  bit ar_presented;
  int align_hold;

  // R HOLD STATE
  int active;  // index of the burst whose beat is on the channel, or -1

  // STATISTICS
  longint unsigned ar_count = 0;
  longint unsigned error_count_injected = 0;
  int max_outstanding = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("axi_latency_min=%d", latency_min));
    void'($value$plusargs("axi_latency_max=%d", latency_max));
    void'($value$plusargs("axi_arready_pct=%d", arready_pct));
    void'($value$plusargs("axi_rvalid_pct=%d", rvalid_pct));
    void'($value$plusargs("axi_error_permille=%d", error_permille));
    if ($test$plusargs("axi_align_beats")) align_beats = 1;
    if ($test$plusargs("axi_align_prefetch")) align_prefetch = 1;
    void'($value$plusargs("axi_prefetch_extra=%d", prefetch_extra));
    void'($value$plusargs("axi_fence_hold=%d", fence_hold));
    if ($test$plusargs("verbose")) verbose = 1;
    random = new(seed, 1);
    m_axi_arready = 0;
    m_axi_rvalid = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    active = -1;
    ar_waiting = 0;
    ar_presented = 0;
    align_hold = 0;
  end

  function automatic logic [255:0] read_half(longint unsigned addr);
    logic [255:0] data;
    for (int i = 0; i < 4; i++) data[64*i+:64] = mem_read64(addr + 8 * i);
    return data;
  endfunction

  // AXI4 returns the bursts of one ID in order, so only the oldest of each ID may go
  function automatic bit oldest_of_id(int index);
    for (int i = 0; i < index; i++) if (bursts[i].id == bursts[index].id) return 0;
    return 1;
  endfunction

  // A last beat held for a fence.i window: of an L1I refill (kind 1), a prefetch MSHR (2)
  // or either (3)
  function automatic bit held_last(int index, int kind);
    if (bursts[index].beat != 1 || index == active) return 0;
    if (kind == 1 && axi_id_buffer[bursts[index].id]) return 0;
    if (kind == 2 && !axi_id_buffer[bursts[index].id]) return 0;
    return 1;
  endfunction

  function automatic int find_ready_burst();
    int candidates[$];
    if (fence_hold != 0 && fence_push_kind != 0)
      for (int i = 0; i < bursts.size(); i++)
        if (held_last(i, fence_push_kind)) candidates.push_back(i);
    // In the window a held last beat of the wanted kind goes out when F2 is about to miss or
    // is parked, or one of either kind when L1I beats are not being kept.
    if (fence_hold != 0 && fence_window_open && f2_miss_soon && candidates.size() == 0)
      for (int i = 0; i < bursts.size(); i++)
        if (held_last(i, fence_soon_kind)) candidates.push_back(i);
    if (fence_hold != 0 && fence_window_open && f2_miss_soon && fence_soon_kind == 1
        && candidates.size() == 0)
      for (int i = 0; i < bursts.size(); i++) if (held_last(i, 3)) candidates.push_back(i);
    if (candidates.size() != 0) return candidates[random.range(0, candidates.size() - 1)];
    if (align_prefetch && redirect_valid)
      for (int i = 0; i < bursts.size(); i++)
        if (bursts[i].due <= cycle && mshr_prefetch_live[bursts[i].id] && oldest_of_id(i))
          candidates.push_back(i);
    if (candidates.size() != 0) return candidates[random.range(0, candidates.size() - 1)];
    for (int i = 0; i < bursts.size(); i++)
      if (bursts[i].due <= cycle && oldest_of_id(i)
          && !(fence_hold != 0 && bursts[i].beat == 1 && cycle < bursts[i].first_beat + fence_hold))
        candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[random.range(0, candidates.size() - 1)];
  endfunction

  // AR CHANNEL CHECKS
  task automatic check_ar();
    longint unsigned line;
    logic [2:0] attr;
    if (m_axi_arlen != 8'd1) tb_error($sformatf("AXI ARLEN %0d, expected 1", m_axi_arlen));
    if (m_axi_arsize != 3'd5) tb_error($sformatf("AXI ARSIZE %0d, expected 5", m_axi_arsize));
    if (m_axi_arburst != 2'b10)
      tb_error($sformatf("AXI ARBURST %0d, expected WRAP", m_axi_arburst));
    if (m_axi_araddr[4:0] != 0)
      tb_error($sformatf("AXI ARADDR %h not 32-byte aligned", m_axi_araddr));
    if (m_axi_arprot != 3'b100)
      tb_error($sformatf("AXI ARPROT %b, expected 100", m_axi_arprot));
    attr = pma_lookup(longint'(m_axi_araddr));
    if (!attr[1])
      tb_error($sformatf("AXI AR to %h, which no executable PMA region holds", m_axi_araddr));
    else if (m_axi_arcache != (attr[2] ? 4'b1111 : 4'b0010))
      tb_error($sformatf("AXI ARCACHE %b for %h, region cacheable %0d", m_axi_arcache,
                         m_axi_araddr, attr[2]));
    // an ID reused while outstanding belongs to a reclaimed request
    foreach (bursts[i]) if (bursts[i].id == m_axi_arid) bursts[i].reclaimed = 1;
    line = longint'(m_axi_araddr) >> 6;
    foreach (bursts[i])
      if (bursts[i].line == line && !bursts[i].reclaimed)
        tb_error($sformatf("AXI second AR for line %h while one is outstanding", line << 6));
  endtask

  task automatic accept_ar();
    burst_t burst;
    int error_beat;
    burst.id = m_axi_arid;
    burst.addr = longint'(m_axi_araddr) & ~64'h1f;
    burst.line = burst.addr >> 6;
    burst.due = cycle + random.range(latency_min, latency_max);
    if (mshr_prefetch_live[m_axi_arid]) burst.due += prefetch_extra;
    burst.epoch = axi_epoch;
    burst.beat = 0;
    burst.cacheable = m_axi_arcache == 4'b1111;
    burst.failed = 0;
    burst.reclaimed = 0;
    // data is taken when the AR is accepted, so a stale miss carries the old code
    burst.data[0] = read_half(burst.addr);
    burst.data[1] = read_half(burst.addr ^ 64'h20);
    burst.resp[0] = 2'b00;
    burst.resp[1] = 2'b00;
    if (error_permille != 0 && random.range(0, 999) < error_permille) begin
      error_beat = random.range(0, 1);
      burst.resp[error_beat] = random.chance(50) ? 2'b10 : 2'b11;
      burst.failed = 1;
      error_count_injected++;
    end
    bursts.push_back(burst);
    if (!line_outstanding.exists(burst.line)) line_outstanding[burst.line] = 0;
    line_outstanding[burst.line]++;
    line_last_ar[burst.line] = cycle;
    line_ar_epoch[burst.line] = axi_epoch;
    axi_outstanding = bursts.size();
    if (bursts.size() > max_outstanding) max_outstanding = bursts.size();
    ar_count++;
    if (verbose)
      $display("@%0d AR id %0d address %h cache %b due %0d%s", cycle, burst.id, burst.addr,
               m_axi_arcache, burst.due, burst.failed ? " (error injected)" : "");
  endtask

  task automatic finish_burst(int index);
    burst_t burst;
    burst = bursts[index];
    if (verbose)
      $display("@%0d R done id %0d line %h%s", cycle, burst.id, burst.line << 6,
               burst.epoch != axi_epoch ? " (stale)" : "");
    line_outstanding[burst.line]--;
    // a failed line stays marked, because the block that missed on it may take its fault
    // after a later fill of the same line has succeeded
    if (burst.reclaimed) begin
      // discarded by the IFU, so it leaves neither a fault nor a line
    end else if (burst.failed) line_failed[burst.line] = 1;
    else if (burst.cacheable && burst.epoch == axi_epoch) line_resident[burst.line] = cycle;
    bursts.delete(index);
    axi_outstanding = bursts.size();
  endtask

  always @(posedge clk) begin
    int pick;
    longint unsigned line;
    if (rst) begin
      bursts.delete();
      active = -1;
      ar_waiting = 0;
      ar_presented = 0;
      m_axi_rvalid <= 0;
      m_axi_rlast <= 0;
      m_axi_arready <= random.chance(arready_pct);
    end else begin
      // A reclaim or re-arm that a dropped lookup then frees reuses no ID, so the port alone
      // cannot tell that the IFU discards the bursts still outstanding on it.
      foreach (bursts[i]) if (discard_ids[bursts[i].id]) bursts[i].reclaimed = 1;

      // AR held until ARREADY with stable fields
      if (ar_waiting) begin
        if (!m_axi_arvalid)
          tb_error($sformatf("AXI ARVALID dropped before ARREADY (address %h)", held_addr));
        else if (m_axi_arid != held_id || m_axi_araddr != held_addr || m_axi_arlen != held_len
                 || m_axi_arsize != held_size || m_axi_arburst != held_burst
                 || m_axi_arcache != held_cache || m_axi_arprot != held_prot)
          tb_error($sformatf("AXI AR fields changed while waiting for ARREADY (%h to %h)",
                             held_addr, m_axi_araddr));
      end
      if (m_axi_arvalid && !ar_presented) begin
        line = longint'(m_axi_araddr) >> 6;
        line_first_arvalid[line] = cycle;
        line_blocked_snapshot[line] = ar_blocked_cycles;
      end
      if (m_axi_arvalid && !m_axi_arready) ar_blocked_cycles++;
      ar_presented = m_axi_arvalid && !m_axi_arready;
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      held_id = m_axi_arid;
      held_addr = m_axi_araddr;
      held_len = m_axi_arlen;
      held_size = m_axi_arsize;
      held_burst = m_axi_arburst;
      held_cache = m_axi_arcache;
      held_prot = m_axi_arprot;
      if (m_axi_arvalid && m_axi_arready) begin
        check_ar();
        accept_ar();
      end

      // R beat taken
      if (m_axi_rvalid && m_axi_rready && active >= 0) begin
        bursts[active].beat++;
        bursts[active].first_beat = cycle;
        if (bursts[active].beat == 2) finish_burst(active);
        active = -1;
      end

      // next R beat, held until RREADY once offered
      if (active < 0) begin
        pick = find_ready_burst();
        if (align_beats && redirect_pending && !redirect_valid && align_hold < 40) begin
          pick = -1;
          align_hold++;
        end else if (!redirect_pending) begin
          align_hold = 0;
        end
        if (pick >= 0 && (random.chance(rvalid_pct) || (align_beats && redirect_valid)
                          || (fence_hold != 0 && bursts[pick].beat == 1
                              && ((fence_window_open && f2_miss_soon && held_last(pick, 3))
                                  || fence_push_kind != 0)))) begin
          active = pick;
          m_axi_rvalid <= 1;
          m_axi_rid <= bursts[pick].id;
          m_axi_rdata <= bursts[pick].data[bursts[pick].beat];
          m_axi_rresp <= bursts[pick].resp[bursts[pick].beat];
          m_axi_rlast <= bursts[pick].beat == 1;
        end else begin
          m_axi_rvalid <= 0;
          m_axi_rlast <= 0;
        end
      end
      m_axi_arready <= random.chance(arready_pct);
      fence_push_kind = 0;
      l2_l1i_bursts = 0;
      foreach (bursts[i]) if (!axi_id_buffer[bursts[i].id]) l2_l1i_bursts++;
      for (int kind = 1; kind < 4; kind++) begin
        l2_last_ready[kind] = 0;
        foreach (bursts[i]) if (held_last(i, kind)) l2_last_ready[kind] = 1;
      end
    end
  end

endmodule
