// Block end compare, included inside a module body.

// The file has no include guard, because a Verilog-2005 function needs a copy
// in each module.

// A block of this start halfword and exit offset needs the line after its
// first. A block that starts in the line's last halfword needs it whatever
// its exit, because a 32-bit instruction there ends in the next line.
function automatic past_line;
  input [4:0] start_hw;
  input [`DMI_HW_IDX_W-1:0] offset;
  begin
    past_line = (&start_hw) || (({1'b0, start_hw} + {2'b00, offset}) > 6'd31);
  end
endfunction
