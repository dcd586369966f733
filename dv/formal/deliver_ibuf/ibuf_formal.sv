// Proof harness of the instruction buffer: order kept, nothing lost or duplicated.
`include "dmi_defs.vh"

module ibuf_formal (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       in_write,
    input logic [3:0] in_count,
    input logic       m_dec_ready
);

  localparam LANES = `DMI_LANES;
  localparam VA_W = `DMI_VA_W;
  localparam TAG_W = 7;
  localparam IDX_W = 3;
  localparam DEPTH = 48;

  // Each lane carries its sequence number in the low PC bits.
  logic [TAG_W-1:0] write_seq;
  logic [TAG_W-1:0] read_seq;
  logic [LANES*VA_W-1:0] in_pc;

  always @(*) begin
    for (int i = 0; i < LANES; i++) in_pc[VA_W*i+:VA_W] = VA_W'(write_seq + TAG_W'(i));
  end

  logic space_ok;
  logic empty;
  logic m_dec_valid;
  logic [LANES-1:0] m_dec_lane_valid;
  logic [LANES*VA_W-1:0] m_dec_pc;

  dmi_ibuf #(
      .FTQ_IDX_W(IDX_W)
  ) u_ibuf (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush),
      .in_write         (in_write),
      .in_count         (in_count),
      .in_inst          ('0),
      .in_rvc           ('0),
      .in_raw           ('0),
      .in_pc            (in_pc),
      .in_ftq_idx       ('0),
      .in_offset        ('0),
      .in_cfi           ('0),
      .in_pred_taken    ('0),
      .in_pred_target   ('0),
      .in_fault         ('0),
      .in_fault_upper   ('0),
      .space_ok         (space_ok),
      .empty            (empty),
      .m_dec_valid      (m_dec_valid),
      .m_dec_ready      (m_dec_ready),
      .m_dec_lane_valid (m_dec_lane_valid),
      .m_dec_inst       (),
      .m_dec_rvc        (),
      .m_dec_raw        (),
      .m_dec_pc         (m_dec_pc),
      .m_dec_ftq_idx    (),
      .m_dec_offset     (),
      .m_dec_cfi        (),
      .m_dec_pred_taken (),
      .m_dec_pred_target(),
      .m_dec_fault      (),
      .m_dec_fault_upper()
  );

  // ENVIRONMENT
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (rst);
    assume (in_count <= 4'd8);
    if (!space_ok) assume (!in_write);
    if (!in_write) assume (in_count == 4'd0);
  end

  // SEQUENCE NUMBERS
  logic [3:0] taken;

  always @(*) begin
    taken = 4'd0;
    for (int i = 0; i < LANES; i++) taken = taken + 4'(m_dec_lane_valid[i]);
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      write_seq <= '0;
      read_seq  <= '0;
    end else begin
      write_seq <= write_seq + TAG_W'(in_count);
      if (m_dec_valid && m_dec_ready) read_seq <= read_seq + TAG_W'(taken);
    end
  end

  // PROPERTIES
  function automatic logic [5:0] distance(logic [5:0] from, logic [5:0] to);
    return (to >= from) ? to - from : to + 6'(DEPTH) - from;
  endfunction

  wire [6:0] count = u_ibuf.count_reg;
  wire [5:0] head = u_ibuf.head_reg;
  wire [5:0] tail = u_ibuf.tail_reg;
  wire [3:0] held = m_dec_valid ? taken : 4'd0;

  always @(posedge clk) begin
    if (started && !rst) begin
      for (int i = 0; i < LANES; i++) begin
        assert (!m_dec_lane_valid[i] || m_dec_pc[VA_W*i+:TAG_W] == TAG_W'(read_seq + TAG_W'(i)));
      end
      assert (((m_dec_lane_valid + 1'b1) & m_dec_lane_valid) == '0);
      assert (!m_dec_valid || m_dec_lane_valid[0]);
      assert (count <= DEPTH);
      assert (head < DEPTH && tail < DEPTH);
      assert (distance(head, tail) == ((count == DEPTH) ? 6'd0 : count[5:0]));
      assert (TAG_W'(write_seq - read_seq) == TAG_W'(count) + TAG_W'(held));
      assert (empty == (count == 0 && !m_dec_valid));
    end
  end

  always @(posedge clk) begin
    if (started && !rst) cover (count == DEPTH && m_dec_valid);
  end

endmodule
