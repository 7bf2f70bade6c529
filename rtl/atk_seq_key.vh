// Order of two sequence keys taken modulo 2^33, so a session longer than 2^32 numbers still sorts.
// The including module defines K_W.
function automatic below_key;  // left < right
  input [K_W-1:0] left;
  input [K_W-1:0] right;
  reg [K_W-1:0] difference;
  begin
    difference = left - right;
    below_key  = difference[K_W-1];
  end
endfunction
