// Number difference to held-index key, for any SEQ_W.

  function automatic [IDX_W-1:0] index_key;
    input [SEQ_W-1:0] difference;
    integer b;
    begin
      for (b = 0; b < IDX_W; b = b + 1) index_key[b] = (b < SEQ_W) ? difference[b%SEQ_W] : 1'b0;
    end
  endfunction
