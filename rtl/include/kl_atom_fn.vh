// Far atomic field functions
//
// Included after kl_msg.vh.

// Mask of the field that an operand size covers
function [AT_OPND_W-1:0] atom_size_mask;
  input [AT_SIZE_W-1:0] size;
  begin
    case (size)
      2'd0: atom_size_mask = 64'h0000_0000_0000_00ff;
      2'd1: atom_size_mask = 64'h0000_0000_0000_ffff;
      2'd2: atom_size_mask = 64'h0000_0000_ffff_ffff;
      default: atom_size_mask = 64'hffff_ffff_ffff_ffff;
    endcase
  end
endfunction

// Sign bit of the field that an operand size covers
function [AT_OPND_W-1:0] atom_sign_mask;
  input [AT_SIZE_W-1:0] size;
  begin
    atom_sign_mask = atom_size_mask(size) ^ (atom_size_mask(size) >> 1);
  end
endfunction
