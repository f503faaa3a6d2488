// Slice stash port, driven straight by a test

interface kl_stq_if (
    input logic clk
);
  `include "kl_msg.vh"

  logic              valid;
  logic [ STQ_W-1:0] flit;
  logic              ready;
  logic              stc_valid;
  logic [ STC_W-1:0] stc_flit;
  logic              ddat_valid;
  logic [DDAT_W-1:0] ddat_flit;
  logic              ddat_credit;
endinterface

// Handles of the slice stash ports, set by the driver bound into the testbench
package kl_stq_pkg;
  virtual kl_stq_if vifs[8];
endpackage
