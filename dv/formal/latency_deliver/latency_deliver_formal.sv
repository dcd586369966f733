// Proof harness for the delivery step of the redirect chain at eight FTQ entries.
`include "dmi_defs.vh"

module latency_deliver_formal (
    input logic clk,
    input logic rst,

    // FREE INPUTS
    input logic                         ic_pkt_valid,
    input logic [                  3:0] ic_pkt_ptr,
    input logic [        `DMI_VA_W-1:0] ic_pkt_start,
    input logic [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input logic [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input logic                         ic_pkt_whole,
    input logic                         ftq_flush_all,
    input logic                         ftq_partial_flush,
    input logic [                  3:0] ftq_partial_flush_ptr,
    input logic [        `DMI_VA_W-1:0] ftq_d1_start,
    input logic                         ftq_d1_taken,
    input logic [   `DMI_HW_IDX_W-1:0] ftq_d1_offset,
    input logic [        `DMI_VA_W-1:0] ftq_d1_target,
    input logic [        `DMI_VA_W-1:0] ftq_d2_target,
    input logic                         ftq_pdr_ready,
    input logic                         m_dec_ready
);

  localparam ENTRIES = 8;
  localparam IDX_W = 3;
  localparam PTR_W = IDX_W + 1;
  localparam LANES = `DMI_LANES;
  localparam VA_W = `DMI_VA_W;

  // OUTPUTS
  logic                                dl_pkt_ready;
  logic [                   PTR_W-1:0] dl_d1_ptr;
  logic                                dl_d2_load;
  logic                                dl_pd_valid;
  logic [                   PTR_W-1:0] dl_pd_ptr;
  logic [                         1:0] dl_pd_br_valid;
  logic [       2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset;
  logic [          2*`DMI_CFI_W-1:0] dl_pd_br_cfi;
  logic [           2*`DMI_VA_W-1:0] dl_pd_br_target;
  logic                                dl_pd_br_more;
  logic                                dl_pdr_valid;
  logic [                   PTR_W-1:0] dl_pdr_ptr;
  logic                                dl_pdr_taken;
  logic [         `DMI_HW_IDX_W-1:0] dl_pdr_offset;
  logic [            `DMI_CFI_W-1:0] dl_pdr_cfi;
  logic [             `DMI_VA_W-1:0] dl_pdr_target;
  logic                                dl_ibuf_empty;
  logic                                m_dec_valid;
  logic [                  LANES-1:0] m_dec_lane_valid;
  logic [      LANES*`DMI_INST_W-1:0] m_dec_inst;
  logic [                  LANES-1:0] m_dec_rvc;
  logic [               LANES*16-1:0] m_dec_raw;
  logic [             LANES*VA_W-1:0] m_dec_pc;
  logic [            LANES*IDX_W-1:0] m_dec_ftq_idx;
  logic [    LANES*`DMI_HW_IDX_W-1:0] m_dec_offset;
  logic [       LANES*`DMI_CFI_W-1:0] m_dec_cfi;
  logic [                  LANES-1:0] m_dec_pred_taken;
  logic [             LANES*VA_W-1:0] m_dec_pred_target;
  logic [     LANES*`DMI_FAULT_W-1:0] m_dec_fault;
  logic [                  LANES-1:0] m_dec_fault_upper;

  dmi_deliver #(
      .FTQ_ENTRIES(ENTRIES),
      .FTQ_IDX_W  (IDX_W)
  ) u_deliver (
      .*
  );

  // Start in reset, after which reset may come in any cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

  function automatic logic younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(ENTRIES);
  endfunction

  // TRACKED REDIRECT
  // The flush of the redirect is cycle t. Which flush is tracked is a free
  // choice, left undriven and made free by setundef.
  wire pick;
  logic [5:1] track_reg;  // bit n is cycle t+n
  logic [PTR_W-1:0] track_ptr_reg;
  logic [VA_W-1:0] track_start_reg;
  logic long_seen_reg;

  wire start = !rst && ftq_flush_all && pick;
  wire packet_drop = ftq_partial_flush && younger(ic_pkt_ptr, ftq_partial_flush_ptr);
  wire held_drop = ftq_partial_flush && younger(track_ptr_reg, ftq_partial_flush_ptr);

  always_ff @(posedge clk) begin
    if (rst) begin
      track_reg <= '0;
    end else begin
      track_reg <= {track_reg[4:1], start};
    end
    if (track_reg[2]) begin
      track_ptr_reg <= ic_pkt_ptr;
      track_start_reg <= ic_pkt_start;
    end
    long_seen_reg <= track_reg[4] && u_deliver.u_ibuf.in_count == 4'd8;
  end

  // ENVIRONMENT OF THE TRACKED REDIRECT
  // No packet in t+1 and the target's packet in t+2, as the L1I proof
  // guarantees, and no later flush that drops the block.
  always_comb begin
    if (|track_reg) begin
      assume (!rst && !ftq_flush_all);
    end
    if (track_reg[1]) begin
      assume (!ic_pkt_valid);
    end
    if (track_reg[2]) begin
      assume (ic_pkt_valid && !packet_drop);
      // The L1I hands a block with a 32-bit instruction in its line's last
      // halfword over whole or with a faulting first line
      // (a_last_halfword_whole). Without its second line that instruction
      // would reach decode with the next block only.
      assume (ic_pkt_whole || (ic_pkt_fault_lo != `DMI_FAULT_NONE) ||
              (ic_pkt_start[5:1] != 5'h1f) || (ic_pkt_data[1:0] != 2'b11));
    end
    if (track_reg[3] || track_reg[4]) begin
      assume (!held_drop);
    end
  end

  // PROPERTIES
  always_comb begin
    if (track_reg[2]) begin
      p_packet_taken : assert (dl_pkt_ready);
    end
    if (|track_reg[4:1]) begin
      p_port_quiet : assert (!m_dec_valid);
    end
    if (track_reg[5]) begin
      p_first_lane_t5 :
      assert (m_dec_valid && m_dec_lane_valid[0] && m_dec_pc[0+:VA_W] == track_start_reg &&
              m_dec_ftq_idx[0+:IDX_W] == track_ptr_reg[IDX_W-1:0]);
    end
  end

  // REACHABILITY
  always_comb begin
    if (track_reg[5]) begin
      c_delivered : cover (m_dec_valid);
      c_delivered_full : cover (m_dec_valid && long_seen_reg && m_dec_lane_valid[LANES-1]);
      c_delivered_stalled : cover (m_dec_valid && !m_dec_ready);
    end
  end

endmodule
