// Assertions on the decode port, the correction request and the stage flow of delivery.
`include "dmi_defs.vh"

module dmi_deliver_checker #(
    parameter FTQ_IDX_W = 6
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                dl_pkt_ready,
    input logic                                ftq_flush_all,
    input logic                                ftq_partial_flush,
    input logic                                flush_all_reg,
    input logic                                ic_pkt_valid,
    input logic [               `DMI_VA_W-1:0] ftq_d1_start,
    input logic [                 FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic [                 FTQ_IDX_W:0] ic_pkt_ptr,
    input logic [       `DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [               `DMI_VA_W-1:0] ic_pkt_start,
    input logic                                ic_pkt_whole,
    input logic [            `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input logic [            `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input logic                                d1_valid,
    input logic [                 FTQ_IDX_W:0] d1_ptr,
    input logic [               `DMI_VA_W-1:0] d1_start,
    input logic [       `DMI_BLOCK_DATA_W-1:0] d1_data,
    input logic                                d1_move,
    input logic                                skid_valid,
    input logic [                 FTQ_IDX_W:0] skid_ptr,
    input logic [       `DMI_BLOCK_DATA_W-1:0] skid_data,
    input logic                                d2_valid,
    input logic                                d2_second,
    input logic                                d2_correct,
    input logic                                d2_need_second,
    input logic                                d2_hold,
    input logic                                d2_load,
    input logic [                 FTQ_IDX_W:0] d2_ptr,
    input logic [                         3:0] d2_lane_count,
    input logic [`DMI_LANES*`DMI_HW_IDX_W-1:0] d2_lane_offset,
    input logic [ `DMI_LANES*`DMI_FAULT_W-1:0] d2_lane_fault,
    input logic                                dl_pd_valid,
    input logic                                dl_pdr_valid,
    input logic                                ftq_pdr_ready,
    input logic [                 FTQ_IDX_W:0] dl_pdr_ptr,
    input logic                                dl_pdr_taken,
    input logic [           `DMI_HW_IDX_W-1:0] dl_pdr_offset,
    input logic [               `DMI_VA_W-1:0] dl_pdr_target,
    input logic                                dl_ibuf_empty,
    input logic                                m_dec_valid,
    input logic                                m_dec_ready,
    input logic [              `DMI_LANES-1:0] m_dec_lane_valid,
    input logic [  `DMI_LANES*`DMI_INST_W-1:0] m_dec_inst,
    input logic [    `DMI_LANES*`DMI_VA_W-1:0] m_dec_pc,
    input logic [`DMI_LANES*`DMI_HW_IDX_W-1:0] m_dec_offset,
    input logic [              `DMI_LANES-1:0] m_dec_pred_taken,
    input logic [ `DMI_LANES*`DMI_FAULT_W-1:0] m_dec_fault
);

  // RESET
  // The valid outputs are registered, so they are low once a reset edge has passed.
  logic reset_edge_reg = 1'b0;
  always_ff @(posedge clk) reset_edge_reg <= rst;

  assert property (@(posedge clk) rst && reset_edge_reg |-> !m_dec_valid && !dl_pdr_valid && !dl_pd_valid)
  else $error("delivery offers a transfer after the first reset cycle");

  // DECODE PORT
  assert property (@(posedge clk) disable iff (rst)
      m_dec_valid && !m_dec_ready && !ftq_flush_all |=>
      m_dec_valid && $stable(
      m_dec_lane_valid
  ) && $stable(
      m_dec_inst
  ) && $stable(
      m_dec_pc
  ) && $stable(
      m_dec_offset
  ) && $stable(
      m_dec_pred_taken
  ) && $stable(
      m_dec_fault
  ))
  else $error("decode bundle changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) m_dec_valid |-> m_dec_lane_valid[0])
  else $error("decode bundle without lane 0");

  assert property (@(posedge clk) disable iff (rst)
      ((m_dec_lane_valid + 1'b1) & m_dec_lane_valid) == '0)
  else $error("decode lanes have a gap");

  assert property (@(posedge clk) disable iff (rst) !m_dec_valid |-> m_dec_lane_valid == '0)
  else $error("lane valid without a bundle");

  // BUFFER STATE
  assert property (@(posedge clk) disable iff (rst) m_dec_valid |-> !dl_ibuf_empty)
  else $error("buffer reported empty with a bundle on the port");

  assert property (@(posedge clk) disable iff (rst) ftq_flush_all |=> dl_ibuf_empty)
  else $error("buffer not empty after a flush");

  // CORRECTION REQUEST
  assert property (@(posedge clk) disable iff (rst)
      dl_pdr_valid && !ftq_pdr_ready && !ftq_flush_all && !ftq_partial_flush |=>
      dl_pdr_valid && $stable(
      dl_pdr_ptr
  ) && $stable(
      dl_pdr_taken
  ) && $stable(
      dl_pdr_offset
  ) && $stable(
      dl_pdr_target
  ))
  else $error("correction request dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (rst) dl_pdr_valid |-> !dl_pkt_ready)
  else $error("packet accepted while a correction waits");

  // The registered flush drops a packet of its cycle, so none may be offered then
  assert property (@(posedge clk) disable iff (rst) flush_all_reg |-> !ic_pkt_valid)
  else $error("packet offered in the cycle of the registered flush");

  // FTQ CONTRACT
  // LATE FLUSH
  // In the cycle after ftq_flush_all the ports show what the flush would have
  // shown in its own cycle, and no old-path bundle reaches decode before the
  // target's, which the redirect chain puts on the port in cycle 5 at the
  // earliest
  a_late_flush_quiet :
  assert property (@(posedge clk) disable iff (rst)
                   flush_all_reg |-> !m_dec_valid && (m_dec_lane_valid == '0) && !dl_pdr_valid &&
                   !dl_pd_valid && dl_ibuf_empty)
  else $error("decode, correction or record valid in the cycle of the registered flush");
  a_no_old_path :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_flush_all |=> !m_dec_valid ##1 !m_dec_valid ##1 !m_dec_valid ##1 !m_dec_valid)
  else $error("decode bundle within four cycles of a flush of every block");

  assert property (@(posedge clk) disable iff (rst || ftq_flush_all || flush_all_reg)
      d2_load |-> ftq_d1_start == d1_start)
  else $error("FTQ start differs from the block that enters D2");

  // SKID ENTRY
  function automatic logic younger(logic [FTQ_IDX_W:0] a, logic [FTQ_IDX_W:0] b);
    logic [FTQ_IDX_W:0] diff;
    diff = a - b;
    return (diff != '0) && (!diff[FTQ_IDX_W] || (diff[FTQ_IDX_W-1:0] == '0));
  endfunction

  logic clear;
  logic pkt_fire;
  logic pkt_kept;
  logic skid_kept;
  assign clear = flush_all_reg || d2_correct;
  assign pkt_fire = ic_pkt_valid && dl_pkt_ready;
  assign pkt_kept = !(ftq_partial_flush && younger(ic_pkt_ptr, ftq_partial_flush_ptr));
  assign skid_kept = !(ftq_partial_flush && younger(skid_ptr, ftq_partial_flush_ptr));

  // The ready is a function of the skid and correction registers, so no
  // same-cycle term of D2, the FTQ or the buffer reaches the L1I.
  a_pkt_ready_registered :
  assert property (@(posedge clk) disable iff (rst) dl_pkt_ready == (!skid_valid && !d2_hold))
  else $error("packet ready is not a function of the skid and correction registers");

  a_skid_no_overwrite :
  assert property (@(posedge clk) disable iff (rst) skid_valid |-> !dl_pkt_ready)
  else $error("packet accepted over a full skid entry");

  a_skid_capture :
  assert property (@(posedge clk) disable iff (rst)
                   pkt_fire && !d1_move && !clear && pkt_kept |=>
                   skid_valid && skid_ptr == $past(
      ic_pkt_ptr
  ) && skid_data == $past(
      ic_pkt_data
  ))
  else $error("packet lost on its way into the skid entry");

  a_skid_pass_through :
  assert property (@(posedge clk) disable iff (rst)
                   pkt_fire && d1_move && !clear && pkt_kept |=>
                   d1_valid && !skid_valid && d1_ptr == $past(
      ic_pkt_ptr
  ) && d1_data == $past(
      ic_pkt_data
  ))
  else $error("packet lost on its way through the empty skid entry");

  a_skid_hold :
  assert property (@(posedge clk) disable iff (rst)
                   skid_valid && !d1_move && !clear && skid_kept |=>
                   skid_valid && $stable(
      skid_ptr
  ) && $stable(
      skid_data
  ))
  else $error("skid entry lost or changed while D1 is held");

  a_skid_drain :
  assert property (@(posedge clk) disable iff (rst)
                   skid_valid && d1_move && !clear && skid_kept |=>
                   !skid_valid && d1_valid && d1_ptr == $past(
      skid_ptr
  ) && d1_data == $past(
      skid_data
  ))
  else $error("skid entry not moved into D1 exactly once");

  a_skid_order :
  assert property (@(posedge clk) disable iff (rst || ftq_flush_all || flush_all_reg)
                   skid_valid && d1_valid |-> younger(
      skid_ptr, d1_ptr
  ))
  else $error("skid entry holds a block older than D1's");

  // Every flush that empties D1 empties the skid entry in the same cycle.
  a_skid_clear :
  assert property (@(posedge clk) disable iff (rst) clear |=> !skid_valid && !d1_valid)
  else $error("skid entry or D1 kept through a flush of every block or a correction");

  a_skid_partial_flush :
  assert property (@(posedge clk) disable iff (rst) skid_valid && !skid_kept |=> !skid_valid)
  else $error("skid entry kept through a partial flush that names it");

  // SHORT PACKETS
  // A packet handed over without its second line delivers only instructions
  // that end in its first line, and the fault lane when its second line
  // faults. That lane sits at the faulting line's first halfword and is the
  // last of its cycle. The record is kept per pointer from the packet port,
  // apart from the stages.
  localparam PTRS = 2 << FTQ_IDX_W;

  logic [PTRS-1:0] short_by_ptr;
  logic [`DMI_HW_IDX_W-1:0] last_by_ptr[PTRS];
  logic [`DMI_FAULT_W-1:0] fault_hi_by_ptr[PTRS];
  logic short_in;
  logic [`DMI_LANES-1:0] lane_past_line;
  logic [`DMI_LANES-1:0] lane_fault_allowed;

  assign short_in = !ic_pkt_whole && ic_pkt_start[5] && (ic_pkt_start[4:1] != '0);

  always_ff @(posedge clk) begin
    if (pkt_fire) begin
      short_by_ptr[ic_pkt_ptr] <= short_in;
      last_by_ptr[ic_pkt_ptr] <= ~ic_pkt_start[4:1];
      fault_hi_by_ptr[ic_pkt_ptr] <= (ic_pkt_fault_lo == `DMI_FAULT_NONE) ? ic_pkt_fault_hi :
          `DMI_FAULT_NONE;
    end
  end

  always_comb begin
    for (int n = 0; n < `DMI_LANES; n++) begin
      lane_past_line[n] = (n < d2_lane_count) &&
          (d2_lane_offset[`DMI_HW_IDX_W*n+:`DMI_HW_IDX_W] > last_by_ptr[d2_ptr]);
      lane_fault_allowed[n] = (fault_hi_by_ptr[d2_ptr] != `DMI_FAULT_NONE) &&
          (n == d2_lane_count - 1) &&
          (d2_lane_offset[`DMI_HW_IDX_W*n+:`DMI_HW_IDX_W] == last_by_ptr[d2_ptr] + 1'b1) &&
          (d2_lane_fault[`DMI_FAULT_W*n+:`DMI_FAULT_W] == fault_hi_by_ptr[d2_ptr]);
    end
  end

  a_short_first_line :
  assert property (@(posedge clk) disable iff (rst || flush_all_reg)
                   (d2_lane_count != '0) && short_by_ptr[d2_ptr] |->
                   (lane_past_line & ~lane_fault_allowed) == '0)
  else $error("lane of a packet without its second line delivered from that line");

  c_short_delivered :
  cover property (@(posedge clk) disable iff (rst) (d2_lane_count != '0) && short_by_ptr[d2_ptr]);
  c_short_fault_lane :
  cover property (@(posedge clk) disable iff (rst || flush_all_reg)
                  (d2_lane_count != '0) && short_by_ptr[d2_ptr] &&
                  ((lane_past_line & lane_fault_allowed) != '0));

  // COVERS
  c_skid_full_at_correction :
  cover property (@(posedge clk) disable iff (rst) skid_valid && d2_correct);
  c_skid_full_at_flush_all :
  cover property (@(posedge clk) disable iff (rst) skid_valid && flush_all_reg);
  c_skid_full_at_override_flush :
  cover property (@(posedge clk) disable iff (rst) skid_valid && ftq_partial_flush && !dl_pdr_valid);
  c_skid_drain :
  cover property (@(posedge clk) disable iff (rst) skid_valid && d1_move && !clear);
  c_correct_first_of_two :
  cover property (@(posedge clk) disable iff (rst) d2_correct && !d2_second && d2_need_second);

endmodule

bind dmi_deliver dmi_deliver_checker #(
    .FTQ_IDX_W(FTQ_IDX_W)
) u_deliver_checker (
    .clk                  (clk),
    .rst                  (rst),
    .dl_pkt_ready         (dl_pkt_ready),
    .ftq_flush_all        (ftq_flush_all),
    .ftq_partial_flush    (ftq_partial_flush),
    .flush_all_reg        (flush_all_reg),
    .ic_pkt_valid         (ic_pkt_valid),
    .ftq_d1_start         (ftq_d1_start),
    .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
    .ic_pkt_ptr           (ic_pkt_ptr),
    .ic_pkt_data          (ic_pkt_data),
    .ic_pkt_start         (ic_pkt_start),
    .ic_pkt_whole         (ic_pkt_whole),
    .ic_pkt_fault_lo      (ic_pkt_fault_lo),
    .ic_pkt_fault_hi      (ic_pkt_fault_hi),
    .d1_valid             (u_d1.valid_reg),
    .d1_ptr               (u_d1.ptr_reg),
    .d1_start             (u_d1.start_reg),
    .d1_data              (u_d1.data_reg),
    .d1_move              (u_d1.move),
    .skid_valid           (u_d1.skid_valid_reg),
    .skid_ptr             (u_d1.skid_ptr_reg),
    .skid_data            (u_d1.skid_data_reg),
    .d2_valid             (u_d2.u_exit.valid_reg),
    .d2_second            (u_d2.u_exit.second_reg),
    .d2_correct           (d2_correct),
    .d2_need_second       (u_d2.u_exit.need_second),
    .d2_hold              (d2_hold),
    .d2_load              (u_d2.block_load),
    .d2_ptr               (u_d2.u_exit.ptr_reg),
    .d2_lane_count        (u_d2.u_exit.lane_count),
    .d2_lane_offset       (u_d2.u_exit.lane_offset),
    .d2_lane_fault        (u_d2.u_exit.lane_fault),
    .dl_pd_valid          (dl_pd_valid),
    .dl_pdr_valid         (dl_pdr_valid),
    .ftq_pdr_ready        (ftq_pdr_ready),
    .dl_pdr_ptr           (dl_pdr_ptr),
    .dl_pdr_taken         (dl_pdr_taken),
    .dl_pdr_offset        (dl_pdr_offset),
    .dl_pdr_target        (dl_pdr_target),
    .dl_ibuf_empty        (dl_ibuf_empty),
    .m_dec_valid          (m_dec_valid),
    .m_dec_ready          (m_dec_ready),
    .m_dec_lane_valid     (m_dec_lane_valid),
    .m_dec_inst           (m_dec_inst),
    .m_dec_pc             (m_dec_pc),
    .m_dec_offset         (m_dec_offset),
    .m_dec_pred_taken     (m_dec_pred_taken),
    .m_dec_fault          (m_dec_fault)
);
