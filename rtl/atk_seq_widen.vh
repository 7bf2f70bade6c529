// Signed distance and unsigned count widened to the decision's working width.

  function automatic signed [WIDE_W-1:0] widen;
    input signed [REL_W-1:0] value;
    begin
      widen = {{(WIDE_W - REL_W) {value[REL_W-1]}}, value};
    end
  endfunction

  function automatic signed [WIDE_W-1:0] widen_count;
    input [CNT_W:0] value;
    begin
      widen_count = {{(WIDE_W - CNT_W - 1) {1'b0}}, value};
    end
  endfunction
