// L2 prefetch hint receiver with handshake checks, ready stretches and a record of hints.
module tb_l2_hint
  import tb_pkg::*;
(
    input wire clk,
    input wire rst,
    input wire withdraw_ok,  // a clearing event in the cycle before

    input  wire        m_hint_valid,
    output logic       m_hint_ready,
    input  wire [55:0] m_hint_addr
);

  // SETTINGS
  int unsigned ready_pct = 100;
  int unsigned low_permille = 0;  // chance per cycle that a long low stretch starts
  int unsigned low_min = 500;
  int unsigned low_max = 3000;
  bit verbose = 0;
  longint unsigned seed = 1;
  tb_random random;

  // STATE
  bit waiting;
  logic [55:0] held_addr;
  int unsigned low_left;

  // RECORD
  longint unsigned hint_count = 0;
  longint unsigned held_cycles = 0;  // cycles with a hint offered and ready low
  longint unsigned longest_hold = 0;
  longint unsigned hold_now = 0;
  longint unsigned stretches = 0;
  longint unsigned hint_cycle[longint unsigned];  // line to cycle of its latest hint

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("hint_ready_pct=%d", ready_pct));
    void'($value$plusargs("hint_low_permille=%d", low_permille));
    void'($value$plusargs("hint_low_min=%d", low_min));
    void'($value$plusargs("hint_low_max=%d", low_max));
    if ($test$plusargs("verbose")) verbose = 1;
    random = new(seed, 5);
    m_hint_ready = 0;
    waiting = 0;
    low_left = 0;
  end

  always @(posedge clk) begin
    longint unsigned line;
    logic [2:0] attr;
    if (rst) begin
      waiting = 0;
      low_left = 0;
      hold_now = 0;
      m_hint_ready <= 0;
    end else begin
      // valid held until ready, address stable, unless the queue was emptied
      if (waiting && !withdraw_ok) begin
        if (!m_hint_valid)
          tb_error($sformatf("hint valid dropped before ready (address %h)", held_addr));
        else if (m_hint_addr != held_addr)
          tb_error($sformatf("hint address changed while waiting for ready (%h to %h)",
                             held_addr, m_hint_addr));
      end

      if (m_hint_valid && !m_hint_ready) begin
        held_cycles++;
        hold_now++;
        if (hold_now > longest_hold) longest_hold = hold_now;
      end else begin
        hold_now = 0;
      end

      if (m_hint_valid && m_hint_ready) begin
        line = longint'(m_hint_addr) >> 6;
        attr = pma_lookup(longint'(m_hint_addr));
        if (m_hint_addr[5:0] != 0) tb_error($sformatf("hint address %h not line aligned", m_hint_addr));
        if (!attr[0] || !attr[1] || !attr[2])
          tb_error($sformatf("hint to %h, which is not in an executable cacheable PMA region",
                             m_hint_addr));
        hint_count++;
        hint_cycle[line] = cycle;
        if (verbose) $display("@%0d hint %h", cycle, m_hint_addr);
      end
      waiting = m_hint_valid && !m_hint_ready;
      held_addr = m_hint_addr;

      // ready, with long low stretches when asked for
      if (low_left > 0) begin
        low_left--;
        m_hint_ready <= 0;
      end else if (low_permille != 0 && random.range(0, 999) < low_permille) begin
        low_left = random.range(low_min, low_max);
        stretches++;
        m_hint_ready <= 0;
      end else begin
        m_hint_ready <= random.chance(ready_pct);
      end
    end
  end

  // Hinted lines that an AR asked for after their hint.
  function automatic longint unsigned requested_after_hint();
    longint unsigned count = 0;
    foreach (hint_cycle[line])
      if (line_last_ar.exists(line) && line_last_ar[line] > hint_cycle[line]) count++;
    return count;
  endfunction

endmodule
