// Fence handling, control registers and event counters.
`include "dmi_defs.vh"

module dmi_fence_mon #(
    parameter VARIANT = 0
) (
    input wire clk,
    input wire rst,

    // FENCE PORT
    input  wire                    s_fence_valid,
    output wire                    s_fence_ready,
    input  wire [`DMI_FENCE_W-1:0] s_fence_kind,
    input  wire [   `DMI_VA_W-1:0] s_fence_vaddr,
    input  wire [ `DMI_ASID_W-1:0] s_fence_asid,
    input  wire                    s_fence_vaddr_valid,
    input  wire                    s_fence_asid_valid,

    input wire [`DMI_SATP_W-1:0] csr_satp,

    // FENCE ACTIONS
    output wire                   fn_fencei,
    output wire                   fn_sfence_valid,
    output wire [  `DMI_VA_W-1:0] fn_sfence_vaddr,
    output wire [`DMI_ASID_W-1:0] fn_sfence_asid,
    output wire                   fn_sfence_vaddr_valid,
    output wire                   fn_sfence_asid_valid,
    output wire                   fn_satp_change,
    output wire                   fn_flush,

    // REGISTER PORT
    input  wire                       s_reg_req_valid,
    output wire                       s_reg_req_ready,
    input  wire                       s_reg_req_write,
    input  wire [`DMI_REG_ADDR_W-1:0] s_reg_req_addr,
    input  wire [`DMI_REG_DATA_W-1:0] s_reg_req_wdata,
    output wire                       s_reg_resp_valid,
    output wire [`DMI_REG_DATA_W-1:0] s_reg_resp_rdata,
    output wire                       s_reg_resp_error,

    // EVENTS
    input wire ic_demand_miss,
    input wire ic_miss_parked,
    input wire dl_ibuf_empty,
    input wire bp_ras_drop,
    input wire pf_issued,
    input wire pf_used,
    input wire pf_late,
    input wire pf_unused,
    input wire [`DMI_LEAD_W-1:0] pf_lead,

    // CONTROL
    output wire                   ctrl_pf_enable,
    output wire                   ctrl_hint_enable,
    output wire [`DMI_LEAD_W-1:0] ctrl_lead_init,
    output wire [`DMI_LEAD_W-1:0] ctrl_lead_min,
    output wire [`DMI_LEAD_W-1:0] ctrl_lead_max
);


  localparam DATA_W = `DMI_REG_DATA_W;
  localparam LEAD_W = `DMI_LEAD_W;
  localparam [LEAD_W-1:0] LEAD_LIMIT = 6'd32;
  localparam COUNTERS = 7;

  // REGISTER FIELDS
  localparam CTRL_PF_ENABLE = 0;
  localparam CTRL_HINT_ENABLE = 1;
  localparam LEAD_INIT_LO = 0;
  localparam LEAD_MIN_LO = 8;
  localparam LEAD_MAX_LO = 16;
  localparam STATUS_VARIANT = 0;
  localparam STATUS_LEAD_LO = 8;
  localparam [LEAD_W-1:0] LEAD_INIT_RESET = 6'd16;
  localparam [LEAD_W-1:0] LEAD_MIN_RESET = 6'd4;
  localparam [LEAD_W-1:0] LEAD_MAX_RESET = 6'd32;

  // COUNTER INDICES
  localparam DEMAND_MISS = 0;
  localparam MISS_STALL = 1;
  localparam PF_ISSUED = 2;
  localparam PF_USED = 3;
  localparam PF_LATE = 4;
  localparam PF_UNUSED = 5;
  localparam RAS_DROP = 6;

  // FENCES
  // A fence or register access in a reset cycle meets registers that reset
  // in the same cycle, so the ports are held low only at the top level.
  wire fence_accept = s_fence_valid;

  assign s_fence_ready = 1'b1;
  assign fn_fencei = fence_accept && (s_fence_kind == `DMI_FENCE_I);
  assign fn_sfence_valid = fence_accept && (s_fence_kind == `DMI_FENCE_SFENCE_VMA);
  assign fn_sfence_vaddr = s_fence_vaddr;
  assign fn_sfence_asid = s_fence_asid;
  assign fn_sfence_vaddr_valid = s_fence_vaddr_valid;
  assign fn_sfence_asid_valid = s_fence_asid_valid;
  assign fn_flush = fence_accept;

  // SATP CHANGE
  // The previous value also loads during reset, so leaving reset never
  // looks like a change.
  reg [`DMI_SATP_W-1:0] satp_reg;

  always @(posedge clk) begin
    satp_reg <= csr_satp;
  end

  assign fn_satp_change = csr_satp != satp_reg;

  // REGISTER DECODE
  wire reg_accept = s_reg_req_valid;
  wire reg_write = reg_accept && s_reg_req_write;
  wire select_ctrl = (s_reg_req_addr == `DMI_REG_CTRL);
  wire select_lead = (s_reg_req_addr == `DMI_REG_LEAD);
  wire select_status = (s_reg_req_addr == `DMI_REG_STATUS);
  wire [COUNTERS-1:0] select_counter;

  assign select_counter[DEMAND_MISS] = (s_reg_req_addr == `DMI_REG_DEMAND_MISS);
  assign select_counter[MISS_STALL] = (s_reg_req_addr == `DMI_REG_MISS_STALL);
  assign select_counter[PF_ISSUED] = (s_reg_req_addr == `DMI_REG_PF_ISSUED);
  assign select_counter[PF_USED] = (s_reg_req_addr == `DMI_REG_PF_USED);
  assign select_counter[PF_LATE] = (s_reg_req_addr == `DMI_REG_PF_LATE);
  assign select_counter[PF_UNUSED] = (s_reg_req_addr == `DMI_REG_PF_UNUSED);
  assign select_counter[RAS_DROP] = (s_reg_req_addr == `DMI_REG_RAS_DROP);

  wire mapped = select_ctrl || select_lead || select_status || (|select_counter);
  wire req_error = !mapped || (select_status && s_reg_req_write);

  // CONTROL REGISTERS
  reg pf_enable_reg;
  reg pf_enable_next;
  reg hint_enable_reg;
  reg hint_enable_next;
  reg [LEAD_W-1:0] lead_init_reg;
  reg [LEAD_W-1:0] lead_init_next;
  reg [LEAD_W-1:0] lead_min_reg;
  reg [LEAD_W-1:0] lead_min_next;
  reg [LEAD_W-1:0] lead_max_reg;
  reg [LEAD_W-1:0] lead_max_next;

  // Lead fields above 32 blocks are written as 32
  wire [LEAD_W-1:0] write_init = s_reg_req_wdata[LEAD_INIT_LO+:LEAD_W];
  wire [LEAD_W-1:0] write_min = s_reg_req_wdata[LEAD_MIN_LO+:LEAD_W];
  wire [LEAD_W-1:0] write_max = s_reg_req_wdata[LEAD_MAX_LO+:LEAD_W];

  always @(*) begin
    pf_enable_next   = pf_enable_reg;
    hint_enable_next = hint_enable_reg;
    lead_init_next   = lead_init_reg;
    lead_min_next    = lead_min_reg;
    lead_max_next    = lead_max_reg;
    if (reg_write && select_ctrl) begin
      pf_enable_next   = s_reg_req_wdata[CTRL_PF_ENABLE];
      hint_enable_next = s_reg_req_wdata[CTRL_HINT_ENABLE] && (VARIANT != 0);
    end
    if (reg_write && select_lead) begin
      lead_init_next = (write_init > LEAD_LIMIT) ? LEAD_LIMIT : write_init;
      lead_min_next  = (write_min > LEAD_LIMIT) ? LEAD_LIMIT : write_min;
      lead_max_next  = (write_max > LEAD_LIMIT) ? LEAD_LIMIT : write_max;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pf_enable_reg   <= 1'b1;
      hint_enable_reg <= 1'b0;
      lead_init_reg   <= LEAD_INIT_RESET;
      lead_min_reg    <= LEAD_MIN_RESET;
      lead_max_reg    <= LEAD_MAX_RESET;
    end else begin
      pf_enable_reg   <= pf_enable_next;
      hint_enable_reg <= hint_enable_next;
      lead_init_reg   <= lead_init_next;
      lead_min_reg    <= lead_min_next;
      lead_max_reg    <= lead_max_next;
    end
  end

  assign ctrl_pf_enable   = pf_enable_reg;
  assign ctrl_hint_enable = hint_enable_reg;
  assign ctrl_lead_init   = lead_init_reg;
  assign ctrl_lead_min    = lead_min_reg;
  assign ctrl_lead_max    = lead_max_reg;

  // COUNTERS
  wire [COUNTERS-1:0] counter_event;

  assign counter_event[DEMAND_MISS] = ic_demand_miss;
  assign counter_event[MISS_STALL] = ic_miss_parked && dl_ibuf_empty;
  assign counter_event[PF_ISSUED] = pf_issued;
  assign counter_event[PF_USED] = pf_used;
  assign counter_event[PF_LATE] = pf_late;
  assign counter_event[PF_UNUSED] = pf_unused;
  assign counter_event[RAS_DROP] = bp_ras_drop;

  wire [COUNTERS*DATA_W-1:0] counter_value;

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      dmi_event_counter #(
          .WIDTH(DATA_W)
      ) u_counter (
          .clk        (clk),
          .rst        (rst),
          .event_pulse(counter_event[counter]),
          .load       (reg_write && select_counter[counter]),
          .load_value (s_reg_req_wdata),
          .count      (counter_value[counter*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // READ DATA
  reg [DATA_W-1:0] read_data;
  integer index;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    if (select_ctrl) begin
      read_data[CTRL_PF_ENABLE]   = pf_enable_reg;
      read_data[CTRL_HINT_ENABLE] = hint_enable_reg;
    end
    if (select_lead) begin
      read_data[LEAD_INIT_LO+:LEAD_W] = lead_init_reg;
      read_data[LEAD_MIN_LO+:LEAD_W]  = lead_min_reg;
      read_data[LEAD_MAX_LO+:LEAD_W]  = lead_max_reg;
    end
    if (select_status) begin
      read_data[STATUS_VARIANT] = (VARIANT != 0);
      read_data[STATUS_LEAD_LO+:LEAD_W] = pf_lead;
    end
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (select_counter[index]) begin
        read_data = counter_value[index*DATA_W+:DATA_W];
      end
    end
  end

  // RESPONSE
  reg resp_valid_reg;
  reg resp_valid_next;
  reg [DATA_W-1:0] resp_rdata_reg;
  reg [DATA_W-1:0] resp_rdata_next;
  reg resp_error_reg;
  reg resp_error_next;

  always @(*) begin
    resp_valid_next = reg_accept;
    resp_error_next = reg_accept && req_error;
    resp_rdata_next = {DATA_W{1'b0}};
    if (reg_accept && !s_reg_req_write && !req_error) begin
      resp_rdata_next = read_data;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      resp_valid_reg <= 1'b0;
      resp_rdata_reg <= {DATA_W{1'b0}};
      resp_error_reg <= 1'b0;
    end else begin
      resp_valid_reg <= resp_valid_next;
      resp_rdata_reg <= resp_rdata_next;
      resp_error_reg <= resp_error_next;
    end
  end

  assign s_reg_req_ready  = 1'b1;
  assign s_reg_resp_valid = resp_valid_reg;
  assign s_reg_resp_rdata = resp_rdata_reg;
  assign s_reg_resp_error = resp_error_reg;

endmodule
