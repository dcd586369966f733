// Fence port, register map, counters and the C header against a model.
`include "dmi_defs.vh"

module tb_fence_mon #(
    parameter VARIANT = 0
);

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic s_fence_valid;
  wire s_fence_ready;
  logic s_fence_kind;
  logic [63:0] s_fence_vaddr;
  logic [15:0] s_fence_asid;
  logic s_fence_vaddr_valid;
  logic s_fence_asid_valid;
  logic [63:0] csr_satp;
  wire fn_fencei;
  wire fn_sfence_valid;
  wire [63:0] fn_sfence_vaddr;
  wire [15:0] fn_sfence_asid;
  wire fn_sfence_vaddr_valid;
  wire fn_sfence_asid_valid;
  wire fn_satp_change;
  wire fn_flush;
  logic s_reg_req_valid;
  wire s_reg_req_ready;
  logic s_reg_req_write;
  logic [7:0] s_reg_req_addr;
  logic [63:0] s_reg_req_wdata;
  wire s_reg_resp_valid;
  wire [63:0] s_reg_resp_rdata;
  wire s_reg_resp_error;
  logic ic_demand_miss;
  logic ic_miss_parked;
  logic dl_ibuf_empty;
  logic bp_ras_drop;
  logic pf_issued;
  logic pf_used;
  logic pf_late;
  logic pf_unused;
  logic [5:0] pf_lead;
  wire ctrl_pf_enable;
  wire ctrl_hint_enable;
  wire [5:0] ctrl_lead_init;
  wire [5:0] ctrl_lead_min;
  wire [5:0] ctrl_lead_max;

  dmi_fence_mon #(
      .VARIANT(VARIANT)
  ) u_fence_mon (
      .clk                  (clk),
      .rst                  (rst),
      .s_fence_valid        (s_fence_valid),
      .s_fence_ready        (s_fence_ready),
      .s_fence_kind         (s_fence_kind),
      .s_fence_vaddr        (s_fence_vaddr),
      .s_fence_asid         (s_fence_asid),
      .s_fence_vaddr_valid  (s_fence_vaddr_valid),
      .s_fence_asid_valid   (s_fence_asid_valid),
      .csr_satp             (csr_satp),
      .fn_fencei            (fn_fencei),
      .fn_sfence_valid      (fn_sfence_valid),
      .fn_sfence_vaddr      (fn_sfence_vaddr),
      .fn_sfence_asid       (fn_sfence_asid),
      .fn_sfence_vaddr_valid(fn_sfence_vaddr_valid),
      .fn_sfence_asid_valid (fn_sfence_asid_valid),
      .fn_satp_change       (fn_satp_change),
      .fn_flush             (fn_flush),
      .s_reg_req_valid      (s_reg_req_valid),
      .s_reg_req_ready      (s_reg_req_ready),
      .s_reg_req_write      (s_reg_req_write),
      .s_reg_req_addr       (s_reg_req_addr),
      .s_reg_req_wdata      (s_reg_req_wdata),
      .s_reg_resp_valid     (s_reg_resp_valid),
      .s_reg_resp_rdata     (s_reg_resp_rdata),
      .s_reg_resp_error     (s_reg_resp_error),
      .ic_demand_miss       (ic_demand_miss),
      .ic_miss_parked       (ic_miss_parked),
      .dl_ibuf_empty        (dl_ibuf_empty),
      .bp_ras_drop          (bp_ras_drop),
      .pf_issued            (pf_issued),
      .pf_used              (pf_used),
      .pf_late              (pf_late),
      .pf_unused            (pf_unused),
      .pf_lead              (pf_lead),
      .ctrl_pf_enable       (ctrl_pf_enable),
      .ctrl_hint_enable     (ctrl_hint_enable),
      .ctrl_lead_init       (ctrl_lead_init),
      .ctrl_lead_min        (ctrl_lead_min),
      .ctrl_lead_max        (ctrl_lead_max)
  );

  // RANDOM NUMBERS
  longint unsigned rng_state = 64'h6a09_e667_f3bc_c908;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand64() % 100) < longint'(percent);
  endfunction

  int errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endfunction

  // REGISTER MAP FROM THE INTERFACE SPECIFICATION
  localparam int COUNTERS = 7;
  localparam logic [7:0] ADDR_CTRL = 8'h00;
  localparam logic [7:0] ADDR_LEAD = 8'h08;
  localparam logic [7:0] ADDR_STATUS = 8'h10;
  logic [7:0] counter_addr[COUNTERS] = '{8'h20, 8'h28, 8'h30, 8'h38, 8'h40, 8'h48, 8'h50};

  // HEADER CHECK
  // Every value the C header defines must be the one the map gives.
  longint unsigned header[string];

  task automatic check_header(string path);
    int file;
    string name;
    longint unsigned value;
    longint unsigned expect_value[string];
    expect_value["DMI_IFU_CTRL"] = 'h00;
    expect_value["DMI_IFU_LEAD"] = 'h08;
    expect_value["DMI_IFU_STATUS"] = 'h10;
    expect_value["DMI_IFU_DEMAND_MISS"] = 'h20;
    expect_value["DMI_IFU_MISS_STALL"] = 'h28;
    expect_value["DMI_IFU_PF_ISSUED"] = 'h30;
    expect_value["DMI_IFU_PF_USED"] = 'h38;
    expect_value["DMI_IFU_PF_LATE"] = 'h40;
    expect_value["DMI_IFU_PF_UNUSED"] = 'h48;
    expect_value["DMI_IFU_RAS_DROP"] = 'h50;
    expect_value["DMI_IFU_CTRL_PF_ENABLE_SHIFT"] = 0;
    expect_value["DMI_IFU_CTRL_PF_ENABLE_MASK"] = 'h1;
    expect_value["DMI_IFU_CTRL_HINT_ENABLE_SHIFT"] = 1;
    expect_value["DMI_IFU_CTRL_HINT_ENABLE_MASK"] = 'h2;
    expect_value["DMI_IFU_LEAD_INIT_SHIFT"] = 0;
    expect_value["DMI_IFU_LEAD_INIT_MASK"] = 'h3f;
    expect_value["DMI_IFU_LEAD_MIN_SHIFT"] = 8;
    expect_value["DMI_IFU_LEAD_MIN_MASK"] = 'h3f00;
    expect_value["DMI_IFU_LEAD_MAX_SHIFT"] = 16;
    expect_value["DMI_IFU_LEAD_MAX_MASK"] = 'h3f_0000;
    expect_value["DMI_IFU_LEAD_LIMIT"] = 32;
    expect_value["DMI_IFU_STATUS_VARIANT_SHIFT"] = 0;
    expect_value["DMI_IFU_STATUS_VARIANT_MASK"] = 'h1;
    expect_value["DMI_IFU_STATUS_LEAD_SHIFT"] = 8;
    expect_value["DMI_IFU_STATUS_LEAD_MASK"] = 'h3f00;
    expect_value["DMI_IFU_CTRL_RESET"] = 'h1;
    expect_value["DMI_IFU_LEAD_RESET"] = 'h20_0410;
    expect_value["DMI_IFU_COUNTER_RESET"] = 'h0;
    file = $fopen(path, "r");
    if (file == 0) begin
      error($sformatf("cannot open header values %s", path));
      return;
    end
    while ($fscanf(file, "%s %h\n", name, value) == 2) header[name] = value;
    $fclose(file);
    foreach (expect_value[key]) begin
      if (!header.exists(key)) error($sformatf("header lacks %s", key));
      else if (header[key] != expect_value[key])
        error($sformatf("header %s is %h, expected %h", key, header[key], expect_value[key]));
    end
    if (header.size() != expect_value.size())
      error($sformatf("header gave %0d values, expected %0d", header.size(), expect_value.size()));
  endtask

  // MODEL
  bit model_pf_enable;
  bit model_hint_enable;
  logic [5:0] model_lead[3];
  longint unsigned model_counter[COUNTERS];
  bit model_event[COUNTERS];  // events of the previous cycle, counted in this one
  logic [63:0] model_satp;
  bit expect_resp;
  logic [63:0] expect_rdata;
  bit expect_error;

  task automatic model_reset();
    model_pf_enable = 1'b1;
    model_hint_enable = 1'b0;
    model_lead = '{6'd16, 6'd4, 6'd32};
    foreach (model_counter[index]) model_counter[index] = 0;
    foreach (model_event[index]) model_event[index] = 1'b0;
    expect_resp = 1'b0;
  endtask

  function automatic logic [5:0] clamp(logic [5:0] value);
    return (value > 6'd32) ? 6'd32 : value;
  endfunction

  function automatic int counter_index(logic [7:0] address);
    foreach (counter_addr[index]) if (counter_addr[index] == address) return index;
    return -1;
  endfunction

  // Applies one clock edge to the model, with the inputs of that cycle
  task automatic model_clock();
    bit events[COUNTERS];
    int index;
    if (rst) begin
      model_reset();
      model_satp = csr_satp;
      return;
    end
    events = '{
        ic_demand_miss,
        ic_miss_parked && dl_ibuf_empty,
        pf_issued,
        pf_used,
        pf_late,
        pf_unused,
        bp_ras_drop
    };
    expect_resp = s_reg_req_valid;
    expect_rdata = 0;
    expect_error = 1'b0;
    index = counter_index(s_reg_req_addr);
    if (s_reg_req_valid) begin
      if (s_reg_req_addr == ADDR_CTRL) begin
        if (s_reg_req_write) begin
          model_pf_enable   = s_reg_req_wdata[0];
          model_hint_enable = s_reg_req_wdata[1] && VARIANT != 0;
        end else begin
          expect_rdata = {62'd0, model_hint_enable, model_pf_enable};
        end
      end else if (s_reg_req_addr == ADDR_LEAD) begin
        if (s_reg_req_write) begin
          model_lead[0] = clamp(s_reg_req_wdata[5:0]);
          model_lead[1] = clamp(s_reg_req_wdata[13:8]);
          model_lead[2] = clamp(s_reg_req_wdata[21:16]);
        end else begin
          expect_rdata = {42'd0, model_lead[2], 2'd0, model_lead[1], 2'd0, model_lead[0]};
        end
      end else if (s_reg_req_addr == ADDR_STATUS) begin
        if (s_reg_req_write) expect_error = 1'b1;
        else expect_rdata = {50'd0, pf_lead, 7'd0, 1'(VARIANT != 0)};
      end else if (index >= 0) begin
        if (!s_reg_req_write) expect_rdata = model_counter[index];
      end else begin
        expect_error = 1'b1;
      end
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (s_reg_req_valid && s_reg_req_write && counter == index)
        model_counter[counter] = s_reg_req_wdata;
      else if (model_event[counter]) model_counter[counter]++;
    end
    model_event = events;
    model_satp = csr_satp;
  endtask

  // CHECKS
  int responses = 0;
  int fences = 0;
  int satp_changes = 0;

  task automatic check_registered();
    if (rst) begin
      if (s_reg_resp_valid) error("response during reset");
      return;
    end
    if (s_reg_resp_valid !== expect_resp) begin
      error($sformatf("response valid %b, expected %b", s_reg_resp_valid, expect_resp));
    end else if (expect_resp) begin
      responses++;
      if (s_reg_resp_rdata !== expect_rdata || s_reg_resp_error !== expect_error)
        error($sformatf(
              "response %h error %b, expected %h error %b",
              s_reg_resp_rdata,
              s_reg_resp_error,
              expect_rdata,
              expect_error
              ));
    end
    if (ctrl_pf_enable !== model_pf_enable || ctrl_hint_enable !== model_hint_enable ||
        ctrl_lead_init !== model_lead[0] || ctrl_lead_min !== model_lead[1] ||
        ctrl_lead_max !== model_lead[2])
      error("control outputs differ from the registers");
  endtask

  task automatic check_fence();
    // Reset does not gate the unit's readies or pulses, because every register
    // behind them resets in the same cycle. The top level holds the ports low.
    bit accept = s_fence_valid;
    bit change = csr_satp != model_satp;
    if (s_fence_ready !== 1'b1 || s_reg_req_ready !== 1'b1) error("ready is not high");
    if (fn_flush !== accept || fn_fencei !== (accept && !s_fence_kind) ||
        fn_sfence_valid !== (accept && s_fence_kind))
      error("fence pulses differ");
    if (fn_sfence_valid && (fn_sfence_vaddr !== s_fence_vaddr || fn_sfence_asid !== s_fence_asid ||
        fn_sfence_vaddr_valid !== s_fence_vaddr_valid || fn_sfence_asid_valid !== s_fence_asid_valid))
      error("sfence.vma operands differ");
    if (fn_satp_change !== change) error("satp change pulse differs");
    if (accept) fences++;
    if (change) satp_changes++;
  endtask

  // STIMULUS
  int event_percent = 30;

  task automatic drive_random();
    logic [7:0] address;
    ic_demand_miss = chance(event_percent);
    ic_miss_parked = chance(50);
    dl_ibuf_empty = chance(50);
    bp_ras_drop = chance(event_percent);
    pf_issued = chance(event_percent);
    pf_used = chance(event_percent);
    pf_late = chance(event_percent);
    pf_unused = chance(event_percent);
    // the engine keeps its lead within the LEAD fields, which hold at most 32
    if (chance(10)) pf_lead = 6'(rand64() % 33);
    s_fence_valid = chance(15);
    s_fence_kind = 1'(rand64());
    s_fence_vaddr = rand64();
    s_fence_asid = 16'(rand64());
    s_fence_vaddr_valid = 1'(rand64());
    s_fence_asid_valid = 1'(rand64());
    if (chance(5)) csr_satp = rand64();
    s_reg_req_valid = chance(40);
    case (rand64() % 4)
      0: address = ADDR_CTRL + 8'((rand64() % 3) * 8);
      1: address = counter_addr[int'(rand64()%7)];
      2: address = 8'(rand64());
      default: address = counter_addr[int'(rand64()%7)];
    endcase
    s_reg_req_addr  = address;
    s_reg_req_write = chance(30);
    s_reg_req_wdata = chance(20) ? 64'hffff_ffff_ffff_fffe + (rand64() % 2) : rand64();
    if (address == ADDR_LEAD && chance(50)) s_reg_req_wdata = rand64() & 64'h1f_1f1f;
  endtask

  task automatic step(bit reset_level = 1'b0);
    @(negedge clk);
    check_registered();
    rst = reset_level;
    drive_random();
    #1;
    check_fence();
    @(posedge clk);
    model_clock();
  endtask

  // One access outside the random stream, checked in the next cycle
  task automatic access (bit write, logic [7:0] address, logic [63:0] wdata);
    @(negedge clk);
    check_registered();
    drive_random();
    s_reg_req_valid = 1'b1;
    s_reg_req_write = write;
    s_reg_req_addr  = address;
    s_reg_req_wdata = wdata;
    #1;
    check_fence();
    @(posedge clk);
    model_clock();
  endtask

  // DIRECTED CHECKS
  // Reset values come from the header, so the header and the RTL agree.
  task automatic reset_values();
    @(negedge clk);
    check_registered();
    rst = 1'b0;
    s_reg_req_valid = 1'b1;
    s_reg_req_write = 1'b0;
    s_reg_req_addr = 8'(header["DMI_IFU_RAS_DROP"]);
    #1;
    check_fence();
    @(posedge clk);
    model_clock();
    @(negedge clk);
    if (s_reg_resp_rdata !== header["DMI_IFU_COUNTER_RESET"]) error("counter reset value");
    check_registered();
    s_reg_req_addr = 8'(header["DMI_IFU_LEAD"]);
    @(posedge clk);
    model_clock();
    @(negedge clk);
    if (s_reg_resp_rdata !== header["DMI_IFU_LEAD_RESET"]) error("LEAD reset value");
    check_registered();
    s_reg_req_addr = 8'(header["DMI_IFU_CTRL"]);
    @(posedge clk);
    model_clock();
    @(negedge clk);
    if (s_reg_resp_rdata !== header["DMI_IFU_CTRL_RESET"]) error("CTRL reset value");
    check_registered();
    s_reg_req_valid = 1'b0;
    @(posedge clk);
    model_clock();
  endtask

  // MISS_STALL counts only cycles with both inputs high
  task automatic miss_stall();
    logic [1:0] pattern[4] = '{2'b00, 2'b01, 2'b10, 2'b11};
    access (1'b1, counter_addr[1], 64'd0);
    for (int index = 0; index < 40; index++) begin
      @(negedge clk);
      check_registered();
      drive_random();
      s_reg_req_valid = 1'b0;
      {ic_miss_parked, dl_ibuf_empty} = pattern[index%4];
      #1;
      check_fence();
      @(posedge clk);
      model_clock();
    end
    if (model_counter[1] + 64'(model_event[1]) != 10) error("MISS_STALL model count");
    access (1'b0, counter_addr[1], 64'd0);
  endtask

  // Counter wraps from all ones to zero
  task automatic counter_wrap();
    for (int counter = 0; counter < COUNTERS; counter++) begin
      access (1'b1, counter_addr[counter], 64'hffff_ffff_ffff_ffff);
    end
    event_percent = 100;
    repeat (3) step();
    event_percent = 30;
    for (int counter = 0; counter < COUNTERS; counter++) access (1'b0, counter_addr[counter], 0);
  endtask

  initial begin
    string path;
    int cycles;
    if (!$value$plusargs("header=%s", path)) path = "regs.txt";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    check_header(path);
    csr_satp = 64'h8000_0000_0000_1234;
    pf_lead  = 6'd16;
    drive_random();
    s_reg_req_valid = 1'b0;
    model_reset();
    repeat (3) @(posedge clk) model_clock();

    // reset ends: an access in the first cycle
    reset_values();
    miss_stall();
    counter_wrap();
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (chance(1)) begin
        // reset in mid-traffic for one to three cycles
        repeat (1 + int'(rand64() % 3)) step(1'b1);
        @(negedge clk);
        check_registered();
        rst = 1'b0;
        drive_random();
        s_reg_req_valid = 1'b1;
        #1;
        check_fence();
        @(posedge clk);
        model_clock();
      end
      step();
    end
    @(negedge clk);
    check_registered();

    $display("%0d responses, %0d fences, %0d satp changes", responses, fences, satp_changes);
    if (responses < cycles / 4 || fences < cycles / 10 || satp_changes < cycles / 50)
      error("too little traffic");
    if (errors == 0) $display("PASS fence_regs variant %0d", VARIANT);
    else begin
      $display("FAIL fence_regs variant %0d: %0d errors", VARIANT, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
