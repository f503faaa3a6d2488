// Slice hash and line fields

class kl_addr_map;
  int num_slices;
  int num_sets;
  int slice_bits;
  int set_bits;

  function new(int num_slices, int num_sets);
    this.num_slices = num_slices;
    this.num_sets = num_sets;
    slice_bits = $clog2(num_slices);
    set_bits = $clog2(num_sets);
  endfunction

  // Fold the bits above the slice field in slice-sized chunks
  function int fold(longint upper);
    longint mask;
    int result;
    if (slice_bits == 0) return 0;
    mask   = (longint'(1) << slice_bits) - 1;
    result = 0;
    while (upper != 0) begin
      result ^= int'(upper & mask);
      upper = upper >> slice_bits;
    end
    return result;
  endfunction

  function int slice_of(longint line);
    longint mask;
    if (slice_bits == 0) return 0;
    mask = (longint'(1) << slice_bits) - 1;
    return int'(line & mask) ^ fold(line >> slice_bits);
  endfunction

  function int set_of(longint line);
    return int'((line >> slice_bits) & longint'(num_sets - 1));
  endfunction

  function longint tag_of(longint line);
    return line >> (slice_bits + set_bits);
  endfunction

  // Build the line that lands in the given slice, set and tag
  function longint make_line(int slice, int set, longint tag);
    longint upper;
    upper = (tag << set_bits) | longint'(set);
    return (upper << slice_bits) | longint'(slice ^ fold(upper));
  endfunction
endclass
