// Kithara-LLC reference model

package kl_ref_pkg;

  // The shared include files expect build parameters in scope. These are the
  // default build's values, and only the size-independent names are used
  // here. The model takes its real sizes from its constructors.
  localparam NUM_SLICES = 8;
  localparam NUM_SETS = 2048;
  localparam NUM_WAYS = 16;
  localparam NUM_CORES = 16;
  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  // Replacement engine constants
  localparam int KL_NUM_CLASSES = NUM_CLASSES;
  localparam int KL_POLICY_LRU = int'(POLICY_LRU);
  localparam int KL_EPOCH_LOG2_RESET = 12;
  localparam int KL_SEL_BITS = 10;
  localparam longint KL_HIST_MAX = 65535;
  localparam int KL_LEADER_SLOT[4] = '{0, 21, 42, 63};
  localparam bit [15:0] KL_RELEASE_RESET = 16'hACE1;
  localparam bit [15:0] KL_RELEASE_TAPS = 16'hB400;

  // An eviction-buffer entry may still match a lookup at P1 this many cycles
  // after its write response, because the specification does not say when
  // the buffer sees the response.
  localparam longint KL_EVB_FREE_LAG = 4;

  // Memory bandwidth regulator: register offsets, fields and reset value
  localparam int KL_REG_MBW_BASE = 'h0C0;
  localparam int KL_REG_SLICE_BASE = 'h1000;
  localparam int KL_REG_SLICE_STRIDE = 'h400;
  localparam int KL_SREG_CNT_CLEAR = 'h0F;
  localparam int KL_SREG_MBW_RD = 'h60;
  localparam int KL_SREG_MBW_WR = 'h70;
  localparam int KL_SREG_MBW_HELD = 'h80;
  localparam int KL_MBW_RATE_LSB = 0;
  localparam int KL_MBW_BURST_LSB = 8;
  localparam int KL_MBW_EN_BIT = 16;
  localparam int KL_MBW_RESET = 'h0000_3FFF;
  localparam int KL_MAX_SLICES = 8;

  // Initial memory content of a line never written
  function automatic bit [511:0] kl_mem_init(longint line);
    bit [511:0] data;
    for (int word = 0; word < 8; word++) begin
      data[word*64+:64] = {line[31:0], 8'(word), 24'hC0FFEE};
    end
    return data;
  endfunction

  // Home slice of a line
  function automatic int kl_line_slice(longint line, int num_slices);
    int slice_bits;
    longint rest;
    int slice;
    slice_bits = $clog2(num_slices);
    if (slice_bits == 0) return 0;
    slice = int'(line & ((longint'(1) << slice_bits) - 1));
    rest  = (line & ((longint'(1) << MSG_LINE_W) - 1)) >> slice_bits;
    for (int chunk = 0; chunk * slice_bits < MSG_LINE_W - slice_bits; chunk++) begin
      slice ^= int'((rest >> (chunk * slice_bits)) & ((longint'(1) << slice_bits) - 1));
    end
    return slice;
  endfunction

  // Set of a line inside its slice
  function automatic int kl_line_set(longint line, int num_slices, int num_sets);
    return int'((line >> $clog2(num_slices)) & (num_sets - 1));
  endfunction

  `include "kl_at_model.svh"
  `include "kl_repl_model.svh"
  `include "kl_loop_trace.svh"
  `include "kl_stash_types.svh"
  `include "kl_sb_types.svh"
  typedef class kl_stash_sb;
  `include "kl_scoreboard.svh"
  `include "kl_stash_sb.svh"

endpackage
