// SECDED check-matrix functions
//
// Included inside kl_lib_secded_enc and kl_lib_secded_dec after HAM_W and
// DATA_W are known, so both build the same matrix.

// Codeword position of a data bit, skipping powers of two
function integer data_pos;
  input integer bit_idx;
  integer pos;
  integer seen;
  begin
    data_pos = 0;
    seen = 0;
    for (pos = 3; pos < (1 << HAM_W); pos = pos + 1) begin
      if ((pos & (pos - 1)) != 0) begin
        if (seen == bit_idx) begin
          data_pos = pos;
        end
        seen = seen + 1;
      end
    end
  end
endfunction

// Data bits covered by one Hamming bit
function [DATA_W-1:0] cover_mask;
  input integer ham_idx;
  integer i;
  begin
    for (i = 0; i < DATA_W; i = i + 1) begin
      cover_mask[i] = ((data_pos(i) >> ham_idx) & 1) != 0;
    end
  end
endfunction
