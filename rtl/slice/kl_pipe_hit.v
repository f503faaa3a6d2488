// Hit and miss actions at P3

module kl_pipe_hit #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    hp_op_p3,
    hp_src_p3,
    hp_core_p3,
    hp_demand_p3,
    hp_dev_rd_p3,
    hp_hit_p3,
    hp_entry_p3,
    hp_kind_p3,
    hp_act_p3,
    hp_data_op_p3,
    hp_snp_p3,
    hp_wr_p3,
    hp_wr_entry_p3,
    hp_alloc_p3
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire [OP_W-1:0] hp_op_p3;
  input wire [SRC_W-1:0] hp_src_p3;
  input wire [CORE_W-1:0] hp_core_p3;
  input wire hp_demand_p3;
  input wire hp_dev_rd_p3;
  input wire hp_hit_p3;
  input wire [TE_DATA_W-1:0] hp_entry_p3;
  output reg [RES_W-1:0] hp_kind_p3;
  output reg [ACT_W-1:0] hp_act_p3;
  output reg [DDAT_OP_W-1:0] hp_data_op_p3;
  output reg [NUM_CORES-1:0] hp_snp_p3;
  output reg hp_wr_p3;
  output reg [TE_DATA_W-1:0] hp_wr_entry_p3;
  output reg hp_alloc_p3;

  wire stash_p3 = (hp_src_p3 == SRC_STASH);

  // Read out the directory of the hit way
  wire [NUM_CORES-1:0] req_mask_p3 = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << hp_core_p3;
  wire [NUM_CORES-1:0] hit_cv_p3 = hp_entry_p3[TE_CV_LSB+:NUM_CORES];
  wire [NUM_CORES-1:0] others_p3 = hit_cv_p3 & ~req_mask_p3;
  wire has_others_p3 = |others_p3;
  wire req_in_cv_p3 = |(hit_cv_p3 & req_mask_p3);
  wire hit_excl_p3 = hp_entry_p3[TE_EXCL_BIT];

  // Decide the action of a hit, or mark a read miss for victim choice
  always @* begin
    hp_kind_p3 = hp_hit_p3 ? RES_HIT : RES_NOALLOC_MISS;
    hp_act_p3 = ACT_NONE;
    hp_data_op_p3 = DDAT_DATA_E;
    hp_snp_p3 = {NUM_CORES{1'b0}};
    hp_wr_p3 = 1'b0;
    hp_alloc_p3 = 1'b0;
    if (hp_demand_p3 && (hp_op_p3 == OP_ATOMIC)) begin
      // Atomic: every holder is invalidated, the requester included
      if (hp_hit_p3) begin
        hp_act_p3 = ACT_AT_HIT;
        hp_snp_p3 = hit_cv_p3;
      end else begin
        hp_kind_p3  = RES_MISS;
        hp_act_p3   = ACT_AT_FILL;
        hp_alloc_p3 = 1'b1;
      end
    end else if (hp_demand_p3 && !hp_hit_p3) begin
      hp_kind_p3  = RES_MISS;
      hp_act_p3   = ACT_FILL;
      hp_alloc_p3 = 1'b1;
    end else if (hp_demand_p3 && (hp_op_p3 == OP_RD_SHARED)) begin
      if (hit_excl_p3 && has_others_p3) begin
        hp_act_p3 = ACT_SNP_SHARED;
        hp_data_op_p3 = DDAT_DATA_S;
        hp_snp_p3 = others_p3;
      end else begin
        hp_act_p3 = ACT_DATA;
        hp_data_op_p3 = has_others_p3 ? DDAT_DATA_S : DDAT_DATA_E;
        hp_wr_p3 = 1'b1;
      end
    end else if (hp_demand_p3) begin
      if (has_others_p3) begin
        hp_act_p3 = ACT_SNP_INV;
        hp_snp_p3 = others_p3;
      end else begin
        hp_act_p3 = ((hp_op_p3 == OP_UPGRADE) && req_in_cv_p3) ? ACT_COMP : ACT_DATA;
        hp_wr_p3  = 1'b1;
      end
    end else if ((hp_src_p3 == SRC_CORE) && (hp_op_p3 == OP_WRITEBACK)) begin
      hp_act_p3 = (hp_hit_p3 && hit_excl_p3 && req_in_cv_p3 && !has_others_p3) ? ACT_WB_GO : ACT_WB_STALE;
    end else if ((hp_src_p3 == SRC_CORE) && (hp_op_p3 == OP_EVICT)) begin
      hp_act_p3 = ACT_EVICT;
      hp_wr_p3  = hp_hit_p3;
    end else if (hp_dev_rd_p3) begin
      // Device read: snoop an E or M holder, never allocate
      hp_act_p3 = ACT_DEV_RD;
      hp_snp_p3 = (hp_hit_p3 && hit_excl_p3) ? hit_cv_p3 : {NUM_CORES{1'b0}};
    end else if (stash_p3 && hp_hit_p3) begin
      // Device write into a resident line: invalidate every core copy
      hp_act_p3 = ACT_STASH_HIT;
      hp_snp_p3 = hit_cv_p3;
    end else if (stash_p3 && (hp_op_p3 == OP_STASH_WR)) begin
      hp_kind_p3  = RES_MISS;
      hp_act_p3   = ACT_STASH_FILL;
      hp_alloc_p3 = 1'b1;
    end else if (stash_p3) begin
      hp_act_p3 = ACT_DEV_MEM;
    end
  end

  // Rewrite the hit entry with its new holders. The entry is written only
  // with hp_wr_p3, by a shared read, another demand read or an evict, so the
  // request alone picks the new holders and the late hit entry passes one
  // select.
  wire shared_p3 = hp_demand_p3 & (hp_op_p3 == OP_RD_SHARED);
  wire evict_p3 = ~hp_demand_p3 & (hp_src_p3 == SRC_CORE) & (hp_op_p3 == OP_EVICT);

  always @* begin
    hp_wr_entry_p3 = hp_entry_p3;
    if (shared_p3) begin
      hp_wr_entry_p3[TE_EXCL_BIT] = ~has_others_p3;
      hp_wr_entry_p3[TE_CV_LSB+:NUM_CORES] = hit_cv_p3 | req_mask_p3;
    end else if (evict_p3) begin
      hp_wr_entry_p3[TE_EXCL_BIT] = hit_excl_p3 & ~req_in_cv_p3;
      hp_wr_entry_p3[TE_CV_LSB+:NUM_CORES] = others_p3;
    end else begin
      hp_wr_entry_p3[TE_EXCL_BIT] = 1'b1;
      hp_wr_entry_p3[TE_CV_LSB+:NUM_CORES] = req_mask_p3;
    end
  end

endmodule
