// FTQ pointer age compare of the flush checks, included inside a module body.

// The including module declares FTQ_ENTRIES, FTQ_IDX_W and PTR_W. The file has
// no include guard, because a Verilog-2005 function needs a copy in each module.

// A pointer is younger than the flush pointer when the flush index is below
// its own index, inverted when the wrap bits differ. The mask of lower
// indices is decoded from the pointer register, so the late flush pointer
// only selects a bit of it.
function [FTQ_ENTRIES-1:0] below;
  input [FTQ_IDX_W-1:0] index;
  begin
    below = ~({FTQ_ENTRIES{1'b1}} << index);
  end
endfunction

function flushed_by;
  input [FTQ_ENTRIES-1:0] below_ptr;
  input wrap;
  input flush_valid;
  input [PTR_W-1:0] flush_ptr;
  begin
    flushed_by = flush_valid && (below_ptr[flush_ptr[FTQ_IDX_W-1:0]] ^ flush_ptr[FTQ_IDX_W] ^ wrap);
  end
endfunction
