// Macro choice of the RAM wrappers
//
// Included inside the RAM wrappers after DEPTH, WIDTH,
// NUM_KINDS, SHALLOW_DEPTH, kind_depth and kind_width are declared.

// Macros needed by one kind
function integer kind_tiles;
  input integer kind;
  begin
    kind_tiles = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  end
endfunction

// The kind with the fewest macros is chosen, and a tie goes to the
// earlier kind. A kind deeper than the array is skipped, except the
// kinds of SHALLOW_DEPTH words, which also serve shallower arrays.
function integer pick_kind;
  input integer depth;
  integer kind;
  integer best;
  begin
    best = NUM_KINDS - 1;
    for (kind = NUM_KINDS - 1; kind >= 0; kind = kind - 1) begin
      if ((kind_depth(
              kind
          ) <= depth || kind_depth(
              kind
          ) == SHALLOW_DEPTH) && kind_tiles(
              kind
          ) <= kind_tiles(
              best
          )) begin
        best = kind;
      end
    end
    pick_kind = best;
  end
endfunction
