// Register-file macro kinds of the 1R1W RAM wrappers
//
// Included inside kl_lib_ram_1r1w and kl_lib_ram_masked. The kind numbers
// are the ones kl_lib_ram_1r1w_macro takes.

localparam NUM_KINDS = 3;
localparam SHALLOW_DEPTH = 32;

// Macro depth by kind
function integer kind_depth;
  input integer kind;
  begin
    case (kind)
      0: kind_depth = 128;
      1: kind_depth = 64;
      default: kind_depth = 32;
    endcase
  end
endfunction

// Macro width by kind
function integer kind_width;
  input integer kind;
  begin
    case (kind)
      0: kind_width = 64;
      1: kind_width = 64;
      default: kind_width = 46;
    endcase
  end
endfunction
