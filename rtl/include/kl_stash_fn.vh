// Stash burst functions
//
// Included after kl_stash_defs.vh.

// A burst the unit refuses with SLVERR
function burst_refused;
  input [1:0] burst;
  input [2:0] size;
  input [AXI_LEN_W-1:0] len;
  begin
    burst_refused = (size != AXI_SIZE_BEAT) || (burst == AXI_BURST_FIXED) || (burst == 2'd3) ||
        ((burst == AXI_BURST_WRAP) && (len != 8'd1) && (len != 8'd3) && (len != 8'd7) &&
         (len != 8'd15));
  end
endfunction

// Address of the next beat, in 32-byte units; a WRAP burst only turns its
// low four bits, because its length is at most 16 beats
function [BEAT_ADDR_W-1:0] beat_step;
  input [BEAT_ADDR_W-1:0] addr;
  input [3:0] wrap_mask;
  input wrap;
  reg [3:0] turned;
  begin
    turned = addr[3:0] + 4'd1;
    if (wrap) begin
      beat_step = {addr[BEAT_ADDR_W-1:4], (addr[3:0] & ~wrap_mask) | (turned & wrap_mask)};
    end else begin
      beat_step = addr + 1'b1;
    end
  end
endfunction

// Line after the one split, in 64-byte units. Only the last line of a burst
// can end on its first half, so every other step lands on a line start. A
// WRAP burst turns only the line bits under bits [3:1] of its length. Step
// the second beat of the line, whose carry always moves the line bits.
function [BEAT_ADDR_W-2:0] line_step;
  input [BEAT_ADDR_W-2:0] line;
  input [2:0] wrap_mask;
  input wrap;
  // Only the line bits of the stepped beat are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BEAT_ADDR_W-1:0] beat;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    beat = beat_step({line, 1'b1}, {wrap_mask, 1'b1}, wrap);
    line_step = beat[BEAT_ADDR_W-1:1];
  end
endfunction

// Room flag of the slice that a slot is bound for
function slice_room;
  input [NUM_SLICES-1:0] room;
  input [SLICE_W-1:0] slice;
  integer n;
  begin
    slice_room = 1'b0;
    for (n = 0; n < NUM_SLICES; n = n + 1) begin
      slice_room = slice_room | (room[n] && (slice == n[SLICE_W-1:0]));
    end
  end
endfunction
