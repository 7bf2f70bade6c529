// Macro choice for the RAM wrappers: smallest total outline, then fewest tiles.
// The including module defines NUM_MACROS, macro_depth, macro_width and macro_area.
function integer pick_macro;
  input integer depth;
  input integer width;
  integer index;
  integer tiles;
  integer cost;
  integer best_cost;
  integer best_tiles;
  begin
    pick_macro = 0;
    best_cost  = 0;
    best_tiles = 0;
    for (index = 0; index < NUM_MACROS; index = index + 1) begin
      tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
      cost = tiles * macro_area(index);
      if (index == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        pick_macro = index;
        best_cost  = cost;
        best_tiles = tiles;
      end
    end
  end
endfunction
