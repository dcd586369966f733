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
    input logic [               `DMI_VA_W-1:0] ftq_d2_start,
    input logic                                d2_valid,
    input logic [               `DMI_VA_W-1:0] d2_start,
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
      d2_valid |-> ftq_d2_start == d2_start)
  else $error("FTQ start differs from the block in D2");

endmodule

bind dmi_deliver dmi_deliver_checker #(
    .FTQ_IDX_W(FTQ_IDX_W)
) u_deliver_checker (
    .clk              (clk),
    .rst              (rst),
    .dl_pkt_ready     (dl_pkt_ready),
    .ftq_flush_all    (ftq_flush_all),
    .ftq_partial_flush(ftq_partial_flush),
    .flush_all_reg    (flush_all_reg),
    .ic_pkt_valid     (ic_pkt_valid),
    .ftq_d2_start     (ftq_d2_start),
    .d2_valid         (u_d2.u_exit.valid_reg),
    .d2_start         (u_d2.u_exit.start_reg),
    .dl_pd_valid      (dl_pd_valid),
    .dl_pdr_valid     (dl_pdr_valid),
    .ftq_pdr_ready    (ftq_pdr_ready),
    .dl_pdr_ptr       (dl_pdr_ptr),
    .dl_pdr_taken     (dl_pdr_taken),
    .dl_pdr_offset    (dl_pdr_offset),
    .dl_pdr_target    (dl_pdr_target),
    .dl_ibuf_empty    (dl_ibuf_empty),
    .m_dec_valid      (m_dec_valid),
    .m_dec_ready      (m_dec_ready),
    .m_dec_lane_valid (m_dec_lane_valid),
    .m_dec_inst       (m_dec_inst),
    .m_dec_pc         (m_dec_pc),
    .m_dec_offset     (m_dec_offset),
    .m_dec_pred_taken (m_dec_pred_taken),
    .m_dec_fault      (m_dec_fault)
);
