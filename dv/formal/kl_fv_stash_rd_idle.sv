// Idle stash read path for write proofs

module kl_stash_rd #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    stash_open,
    stash_arvalid,
    stash_arready,
    stash_arid,
    stash_araddr,
    stash_arlen,
    stash_arsize,
    stash_arburst,
    stash_rvalid,
    stash_rready,
    stash_rid,
    stash_rdata,
    stash_rresp,
    stash_rlast,
    sti_room_next,
    str_cand_valid,
    str_cand_slot,
    str_cand_line,
    str_cand_slice,
    sti_rd_take,
    stash_ddat_valid,
    stash_ddat_flit,
    stash_ddat_credit
);

  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic stash_open;
  input logic stash_arvalid;
  output logic stash_arready;
  input logic [7:0] stash_arid;
  input logic [43:0] stash_araddr;
  input logic [7:0] stash_arlen;
  input logic [2:0] stash_arsize;
  input logic [1:0] stash_arburst;
  output logic stash_rvalid;
  input logic stash_rready;
  output logic [7:0] stash_rid;
  output logic [255:0] stash_rdata;
  output logic [1:0] stash_rresp;
  output logic stash_rlast;
  input logic [NUM_SLICES-1:0] sti_room_next;
  output logic str_cand_valid;
  output logic [STR_SLOT_W-1:0] str_cand_slot;
  output logic [MSG_LINE_W-1:0] str_cand_line;
  output logic [MSG_SLICE_W-1:0] str_cand_slice;
  input logic sti_rd_take;
  input logic stash_ddat_valid;
  input logic [DDAT_W-1:0] stash_ddat_flit;
  output logic stash_ddat_credit;

  // Take no read burst, so no line read is ever offered
  assign stash_arready     = 1'b0;
  assign stash_rvalid      = 1'b0;
  assign stash_rid         = '0;
  assign stash_rdata       = '0;
  assign stash_rresp       = '0;
  assign stash_rlast       = 1'b0;
  assign str_cand_valid    = 1'b0;
  assign str_cand_slot     = '0;
  assign str_cand_line     = '0;
  assign str_cand_slice    = '0;
  assign stash_ddat_credit = 1'b0;

endmodule
