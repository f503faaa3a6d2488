// Tracker finish write

module kl_trk_fin #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    act,
    entry,
    line_tag,
    cls,
    core,
    stash,
    r_err,
    snp_data,
    snp_keep,
    snp_mask,
    st_fail,
    data_bad,
    at_wrote,
    refetch,
    fin_entry
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire [ACT_W-1:0] act;
  input wire [TE_DATA_W-1:0] entry;
  input wire [TAG_W-1:0] line_tag;
  input wire [CLS_W-1:0] cls;
  input wire [CORE_W-1:0] core;
  input wire stash;
  input wire r_err;
  input wire snp_data;
  input wire [NUM_CORES-1:0] snp_keep;
  input wire [NUM_CORES-1:0] snp_mask;
  input wire st_fail;
  input wire data_bad;
  input wire at_wrote;
  input wire refetch;
  output wire [TE_DATA_W-1:0] fin_entry;

  wire [NUM_CORES-1:0] core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core;
  wire [NUM_CORES-1:0] entry_cv = entry[TE_CV_LSB+:NUM_CORES];
  wire kept_other = |(snp_keep & ~core_bit);

  reg [TE_DATA_W-1:0] fin;
  always @* begin
    fin = entry;
    case (act)
      ACT_FILL: begin
        fin = {TE_DATA_W{1'b0}};
        fin[TE_TAG_LSB+:TAG_W] = line_tag;
        fin[TE_STATE_LSB+:ST_W] = r_err ? ST_INVALID : ST_VALID;
        fin[TE_EXCL_BIT] = ~r_err;
        fin[TE_CLS_LSB+:CLS_W] = cls;
        fin[TE_CV_LSB+:NUM_CORES] = r_err ? {NUM_CORES{1'b0}} : core_bit;
      end
      ACT_SNP_SHARED: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data;
        fin[TE_EXCL_BIT] = ~kept_other;
        fin[TE_CV_LSB+:NUM_CORES] = snp_keep | core_bit;
      end
      ACT_SNP_INV: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data;
        fin[TE_EXCL_BIT] = 1'b1;
        fin[TE_CV_LSB+:NUM_CORES] = core_bit;
      end
      ACT_MNT_CLEAN: begin
        fin[TE_DIRTY_BIT] = 1'b0;
        if (|snp_mask) begin
          fin[TE_EXCL_BIT] = 1'b0;
          fin[TE_CV_LSB+:NUM_CORES] = snp_keep;
        end
      end
      ACT_MNT_INV, ACT_MNT_FLUSH: fin = {TE_DATA_W{1'b0}};
      ACT_WB_GO: begin
        fin[TE_DIRTY_BIT] = 1'b1;
        fin[TE_EXCL_BIT] = 1'b0;
        fin[TE_CV_LSB+:NUM_CORES] = entry_cv & ~core_bit;
      end
      ACT_DEV_RD: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data;
        if (|snp_mask) begin
          fin[TE_EXCL_BIT] = 1'b0;
          fin[TE_CV_LSB+:NUM_CORES] = snp_keep;
        end
      end
      ACT_STASH_HIT: begin
        fin[TE_DIRTY_BIT] = 1'b1;
        fin[TE_EXCL_BIT] = 1'b0;
        fin[TE_CV_LSB+:NUM_CORES] = {NUM_CORES{1'b0}};
      end
      ACT_STASH_FILL: begin
        fin = {TE_DATA_W{1'b0}};
        fin[TE_TAG_LSB+:TAG_W] = line_tag;
        fin[TE_STATE_LSB+:ST_W] = st_fail ? ST_INVALID : ST_VALID;
        fin[TE_DIRTY_BIT] = ~st_fail;
        fin[TE_CLS_LSB+:CLS_W] = cls;
      end

      // An atomic leaves the line with no holder. Only its own write or
      // dirty snoop data makes the line dirty.
      ACT_AT_HIT: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data | at_wrote;
        fin[TE_EXCL_BIT] = 1'b0;
        fin[TE_CV_LSB+:NUM_CORES] = {NUM_CORES{1'b0}};
      end
      ACT_AT_FILL: begin
        fin = {TE_DATA_W{1'b0}};
        fin[TE_TAG_LSB+:TAG_W] = line_tag;
        fin[TE_STATE_LSB+:ST_W] = r_err ? ST_INVALID : ST_VALID;
        fin[TE_DIRTY_BIT] = ~r_err & at_wrote;
        fin[TE_CLS_LSB+:CLS_W] = cls;
      end
      default: fin = entry;
    endcase

    // Leave out a requester whose data had an uncorrectable word. A device
    // read has no requester in the vector.
    if (data_bad & ~stash) fin[TE_CV_LSB+:NUM_CORES] = fin[TE_CV_LSB+:NUM_CORES] & ~core_bit;

    // Invalidate a line whose merge found an uncorrectable word in clean data
    if (refetch) fin = {TE_DATA_W{1'b0}};
  end
  assign fin_entry = fin;

endmodule
