// Block end compare, included inside a module body.

// The file has no include guard, because a Verilog-2005 function needs a copy
// in each module.

// The exit of a block of this start halfword and exit offset lies past its
// first line
function automatic past_line;
  input [4:0] start_hw;
  input [`DMI_HW_IDX_W-1:0] offset;
  begin
    past_line = ({1'b0, start_hw} + {2'b00, offset}) > 6'd31;
  end
endfunction

// A block may need the line after its first before its bytes are seen. One
// that starts in the line's last halfword needs it whatever its exit when a
// 32-bit instruction starts there.
function automatic may_need_next;
  input [4:0] start_hw;
  input [`DMI_HW_IDX_W-1:0] offset;
  begin
    may_need_next = (&start_hw) || past_line(start_hw, offset);
  end
endfunction
