`include "dmi_defs.vh"

module tb_ic_plru;

  localparam int SET_W = `DMI_SET_W;
  localparam int WAY_W = `DMI_WAY_W;
  localparam int SETS = 1 << SET_W;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  int cycle = 0;
  int errors = 0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // DUT
  logic [SET_W-1:0] rd_set_a;
  logic [SET_W-1:0] rd_set_b;
  logic [SET_W-1:0] rd_set_c;
  wire [2:0] rd_tree_a;
  wire [2:0] rd_tree_b;
  wire [2:0] rd_tree_c;
  logic upd_a_valid = 1'b0;
  logic [SET_W-1:0] upd_a_set = '0;
  logic [WAY_W-1:0] upd_a_way = '0;
  logic upd_b_valid = 1'b0;
  logic [SET_W-1:0] upd_b_set = '0;
  logic [WAY_W-1:0] upd_b_way = '0;

  dmi_ic_plru dut (
      .clk        (clk),
      .rst        (rst),
      .rd_set_a   (rd_set_a),
      .rd_set_b   (rd_set_b),
      .rd_set_c   (rd_set_c),
      .rd_tree_a  (rd_tree_a),
      .rd_tree_b  (rd_tree_b),
      .rd_tree_c  (rd_tree_c),
      .upd_a_valid(upd_a_valid),
      .upd_a_set  (upd_a_set),
      .upd_a_way  (upd_a_way),
      .upd_b_valid(upd_b_valid),
      .upd_b_set  (upd_b_set),
      .upd_b_way  (upd_b_way)
  );

  // REFERENCE
  // The trees as the L1I note describes them: every touch takes effect at the
  // end of its cycle, port a's before port b's.
  logic [2:0] tree[SETS];

  function automatic logic [2:0] touched(input logic [2:0] value, input int way);
    logic [2:0] result = value;
    if (way < 2) begin
      result[0] = 1'b1;
      result[1] = (way == 0);
    end else begin
      result[0] = 1'b0;
      result[2] = (way == 2);
    end
    return result;
  endfunction

  // STIMULUS
  // Sets come from a small range so that both ports and the reads meet often.
  int same_set_cycles = 0;
  int same_set_ways_differ = 0;
  int checks = 0;

  task automatic check_read(input string port, input logic [SET_W-1:0] set, input logic [2:0] seen);
    checks++;
    if (seen !== tree[set])
      fail($sformatf("read %s of set %0d gives %b, expected %b", port, set, seen, tree[set]));
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    void'($urandom(seed));
    foreach (tree[s]) tree[s] = 3'b000;
    rd_set_a = '0;
    rd_set_b = '0;
    rd_set_c = '0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // inputs of this cycle
      @(negedge clk);
      rd_set_a = SET_W'($urandom_range(0, 3));
      rd_set_b = SET_W'($urandom_range(0, 3));
      rd_set_c = SET_W'($urandom_range(0, 3));
      upd_a_valid = $urandom_range(0, 99) < 60;
      upd_a_set = SET_W'($urandom_range(0, 3));
      upd_a_way = WAY_W'($urandom_range(0, 3));
      upd_b_valid = $urandom_range(0, 99) < 60;
      upd_b_set = ($urandom_range(0, 99) < 50) ? upd_a_set : SET_W'($urandom_range(0, 3));
      upd_b_way = WAY_W'($urandom_range(0, 3));

      // reads see every touch made before this cycle
      #1;
      check_read("a", rd_set_a, rd_tree_a);
      check_read("b", rd_set_b, rd_tree_b);
      check_read("c", rd_set_c, rd_tree_c);

      if (upd_a_valid && upd_b_valid && upd_a_set == upd_b_set) begin
        same_set_cycles++;
        if (upd_a_way[1] == upd_b_way[1] && upd_a_way != upd_b_way) same_set_ways_differ++;
      end
      if (upd_a_valid) tree[upd_a_set] = touched(tree[upd_a_set], int'(upd_a_way));
      if (upd_b_valid) tree[upd_b_set] = touched(tree[upd_b_set], int'(upd_b_way));

      // a short reset now and then clears every tree
      if ($urandom_range(0, 999) == 0) begin
        @(negedge clk);
        rst = 1'b1;
        upd_a_valid = 1'b0;
        upd_b_valid = 1'b0;
        @(negedge clk);
        rst = 1'b0;
        foreach (tree[s]) tree[s] = 3'b000;
      end
    end

    $display("plru: %0d reads checked, %0d cycles with both touches in one set (%0d in one pair)",
             checks, same_set_cycles, same_set_ways_differ);
    if (same_set_ways_differ == 0) fail("no cycle touched two ways of one pair in one set");
    if (errors == 0) $display("PASS icache_plru seed %0d", seed);
    else $display("FAIL icache_plru: %0d errors", errors);
    $finish;
  end

endmodule
