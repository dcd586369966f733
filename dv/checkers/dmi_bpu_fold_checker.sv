// Every folded history equals the fold of the history buffer behind the pointer.
module dmi_bpu_fold_checker (
    input logic          clk,
    input logic          rst,
    input logic          restore,
    input logic [1023:0] buffer_reg,
    input logic [   9:0] pointer_reg,
    input logic [ 197:0] tage_folds,
    input logic [ 129:0] ittage_folds
);

  localparam int LENGTHS[6] = '{8, 19, 46, 111, 266, 640};

  function automatic logic [11:0] fold(input logic [1023:0] buffer, input logic [9:0] pointer,
                                       input int length, input int width);
    logic [11:0] result;
    result = '0;
    for (int position = 0; position < length; position++) begin
      result[position%width] ^= buffer[10'(pointer-10'd1-10'(position))];
    end
    return result;
  endfunction

  logic started;

  always_ff @(posedge clk) begin
    started <= !rst;
  end

  // The registers are checked outside the restore cycle, where P1 sees the
  // restored state instead of them.
  always_ff @(posedge clk) begin
    if (!rst && started && !restore) begin
      for (int table_index = 0; table_index < 6; table_index++) begin
        assert ((tage_folds[33*table_index+:10] == fold(
            buffer_reg, pointer_reg, LENGTHS[table_index], 10
        )) && (tage_folds[33*table_index+10+:12] == fold(
            buffer_reg, pointer_reg, LENGTHS[table_index], 12
        )) && (tage_folds[33*table_index+22+:11] == fold(
            buffer_reg, pointer_reg, LENGTHS[table_index], 11
        )))
        else $error("TAGE table %0d folds differ from the history buffer", table_index + 1);
      end
      for (int table_index = 0; table_index < 5; table_index++) begin
        assert ((ittage_folds[26*table_index+:9] == fold(
            buffer_reg, pointer_reg, LENGTHS[table_index], 9
        )) && (ittage_folds[26*table_index+9+:9] == fold(
            buffer_reg, pointer_reg, LENGTHS[table_index], 9
        )) && (ittage_folds[26*table_index+18+:8] == fold(
            buffer_reg, pointer_reg, LENGTHS[table_index], 8
        )))
        else $error("ITTAGE table %0d folds differ from the history buffer", table_index + 1);
      end
    end
  end

endmodule

bind dmi_bpu_hist dmi_bpu_fold_checker u_fold_checker (
    .clk         (clk),
    .rst         (rst),
    .restore     (restore),
    .buffer_reg  (buffer_reg),
    .pointer_reg (pointer_reg),
    .tage_folds  (tage_folds),
    .ittage_folds(ittage_folds)
);
