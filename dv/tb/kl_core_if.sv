// Core port signals

interface kl_core_if (
    input logic clk
);
  `include "kl_msg.vh"

  // Toward the block
  logic              req_valid;
  logic [ REQ_W-1:0] req_flit;
  logic              req_credit;
  logic              ursp_valid;
  logic [URSP_W-1:0] ursp_flit;
  logic              ursp_credit;
  logic              udat_valid;
  logic [UDAT_W-1:0] udat_flit;
  logic              udat_credit;

  // Toward the core
  logic              snp_valid;
  logic [ SNP_W-1:0] snp_flit;
  logic              snp_credit;
  logic              drsp_valid;
  logic [DRSP_W-1:0] drsp_flit;
  logic              drsp_credit;
  logic              ddat_valid;
  logic [DDAT_W-1:0] ddat_flit;
  logic              ddat_credit;
endinterface
