// Tracker flow start

module kl_trk_start #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    res_kind,
    res_act,
    res_snp_mask,
    res_vic_valid,
    res_vic_evb,
    res_vic_mask,
    start_ack_open,
    start_drsp,
    start_drsp_op,
    start_snp,
    start_hit_snp,
    start_snp_mask,
    start_backinv,
    start_udat_open,
    start_udat_evb,
    start_mem_rd,
    start_mem_partial,
    start_mem_wr,
    start_ealloc,
    start_vic_pend,
    start_srd,
    start_merge_full,
    start_merge_vic
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  // Lookup result
  input wire [RES_W-1:0] res_kind;
  input wire [ACT_W-1:0] res_act;
  input wire [NUM_CORES-1:0] res_snp_mask;
  input wire res_vic_valid;
  input wire res_vic_evb;
  input wire [NUM_CORES-1:0] res_vic_mask;

  // Flow flags that the result loads into its tracker
  output reg start_ack_open;
  output reg start_drsp;
  output reg [DRSP_OP_W-1:0] start_drsp_op;
  output reg start_snp;
  output wire start_hit_snp;
  output reg [NUM_CORES-1:0] start_snp_mask;
  output reg start_backinv;
  output reg start_udat_open;
  output reg start_udat_evb;
  output reg start_mem_rd;
  output reg start_mem_partial;
  output reg start_mem_wr;
  output reg start_ealloc;
  output reg start_vic_pend;
  output reg start_srd;
  output reg start_merge_full;
  output wire start_merge_vic;

  wire snp_any = |res_snp_mask;
  wire vic_evb = res_vic_valid & res_vic_evb;
  wire vic_snp = res_vic_valid & (|res_vic_mask);

  // Give the snoop flag of a hit apart from the shared decode, which also
  // carries the victim's holders. The atomic step reads it with the result.
  assign start_hit_snp   = snp_any;

  // A whole-line stash fill merges at once unless its victim needs an
  // eviction-buffer entry. The tracker applies that condition last, because
  // the victim's entry follows the victim choice and settles late.
  assign start_merge_vic = res_act == ACT_STASH_FILL;

  // Decode the action once for every tracker. Flags that an action leaves
  // alone start at zero, and the snoop and data-up masks, the response
  // opcode and the data-up route are only read while their flags are set.
  always @* begin
    start_ack_open = 1'b0;
    start_drsp = 1'b0;
    start_drsp_op = DRSP_COMP;
    start_snp = 1'b0;
    start_snp_mask = res_snp_mask;
    start_backinv = 1'b0;
    start_udat_open = 1'b0;
    start_udat_evb = 1'b0;
    start_mem_rd = 1'b0;
    start_mem_partial = 1'b0;
    start_mem_wr = 1'b0;
    start_ealloc = 1'b0;
    start_vic_pend = 1'b0;
    start_srd = 1'b0;
    start_merge_full = 1'b0;
    case (res_act)
      ACT_DATA:  start_ack_open = 1'b1;
      ACT_COMP:  start_drsp = 1'b1;
      ACT_SNP_SHARED, ACT_SNP_INV: begin
        start_snp = 1'b1;
        start_udat_open = 1'b1;
      end
      ACT_FILL, ACT_AT_FILL: begin
        start_mem_rd = 1'b1;
        start_mem_wr = vic_evb;
        start_ealloc = vic_evb;
        start_vic_pend = vic_evb;
        start_snp = vic_snp;
        start_snp_mask = res_vic_mask;
        start_backinv = 1'b1;
        start_udat_open = vic_evb & (|res_vic_mask);
        start_udat_evb = 1'b1;
      end
      ACT_SCRUB: start_srd = 1'b1;
      ACT_MNT_CLEAN, ACT_MNT_INV: begin
        start_snp = snp_any;
        start_udat_open = snp_any;
      end
      ACT_MNT_FLUSH: begin
        start_ealloc = res_vic_evb;
        start_vic_pend = res_vic_evb;
        start_snp = snp_any;
        start_udat_open = snp_any;
        start_udat_evb = res_vic_evb;
      end
      ACT_WB_GO: begin
        start_drsp = 1'b1;
        start_drsp_op = DRSP_WB_GO;
      end
      ACT_WB_STALE: begin
        start_drsp = 1'b1;
        start_drsp_op = DRSP_WB_STALE;
      end

      // Stash line operations
      ACT_DEV_RD: begin
        start_mem_rd = res_kind != RES_HIT;
        start_snp = snp_any;
        start_udat_open = snp_any;
      end
      ACT_DEV_MEM: begin
        start_ealloc = 1'b1;
        start_mem_wr = 1'b1;
      end
      ACT_AT_HIT: begin
        start_snp = snp_any;
        start_udat_open = snp_any;
      end
      ACT_STASH_HIT: begin
        start_snp = snp_any;
        start_udat_open = snp_any;
        start_merge_full = ~snp_any;
      end
      ACT_STASH_FILL: begin
        start_mem_partial = 1'b1;
        start_mem_wr = vic_evb;
        start_ealloc = vic_evb;
        start_vic_pend = vic_evb;
        start_snp = vic_snp;
        start_snp_mask = res_vic_mask;
        start_backinv = 1'b1;
        start_udat_open = vic_evb & (|res_vic_mask);
        start_udat_evb = 1'b1;
        start_merge_full = 1'b1;
      end
      default: ;
    endcase
  end

endmodule
