// Maintenance and scrub actions at P3

module kl_pipe_mnt #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    m_op_p3,
    m_src_p3,
    m_sw_p3,
    m_req_way_p3,
    m_busy_ways_p3,
    m_ways_p3,
    m_double_p3,
    m_hit_p3,
    m_hit_way_p3,
    m_hit_entry_p3,
    m_set_p3,
    m_slice,
    mnt_range_valid,
    mnt_range_first,
    mnt_range_last,
    m_lookup_p3,
    m_found_p3,
    m_busy_p3,
    m_act_p3,
    m_drop_p3,
    m_way_p3,
    m_entry_p3,
    m_mask_p3,
    m_evb_p3,
    m_line_p3,
    m_in_range_p3
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire [OP_W-1:0] m_op_p3;
  input wire [SRC_W-1:0] m_src_p3;
  input wire m_sw_p3;
  input wire [WAY_W-1:0] m_req_way_p3;
  input wire [NUM_WAYS-1:0] m_busy_ways_p3;
  input wire [NUM_WAYS*TE_DATA_W-1:0] m_ways_p3;
  input wire [NUM_WAYS-1:0] m_double_p3;
  input wire m_hit_p3;
  input wire [WAY_W-1:0] m_hit_way_p3;
  input wire [TE_DATA_W-1:0] m_hit_entry_p3;
  input wire [SET_W-1:0] m_set_p3;
  input wire [SLICE_W-1:0] m_slice;

  // Line range of a walk over every set and way
  input wire mnt_range_valid;
  input wire [LINE_W-1:0] mnt_range_first;
  input wire [LINE_W-1:0] mnt_range_last;

  output wire m_lookup_p3;
  output wire m_found_p3;
  output wire m_busy_p3;
  output reg [ACT_W-1:0] m_act_p3;
  output wire m_drop_p3;
  output wire [WAY_W-1:0] m_way_p3;
  output wire [TE_DATA_W-1:0] m_entry_p3;
  output reg [NUM_CORES-1:0] m_mask_p3;
  output reg m_evb_p3;
  output wire [LINE_W-1:0] m_line_p3;
  output wire m_in_range_p3;

  // Take the hit way, or the named way of a set and way operation
  wire mnt_p3 = (m_src_p3 == SRC_MNT);
  wire scrub_p3 = (m_src_p3 == SRC_SCRUB);
  wire [TE_DATA_W-1:0] sw_entry_p3 = m_ways_p3[m_req_way_p3*TE_DATA_W+:TE_DATA_W];
  wire sw_used_p3 = (sw_entry_p3[TE_STATE_LSB+:ST_W] == ST_VALID) & ~m_double_p3[m_req_way_p3];

  assign m_lookup_p3 = mnt_p3 | scrub_p3;
  assign m_entry_p3 = m_sw_p3 ? sw_entry_p3 : m_hit_entry_p3;
  assign m_way_p3 = m_sw_p3 ? m_req_way_p3 : m_hit_way_p3;
  assign m_found_p3 = m_sw_p3 ? sw_used_p3 : m_hit_p3;
  assign m_busy_p3 = m_sw_p3 ? m_busy_ways_p3[m_req_way_p3] :
      (m_hit_p3 & m_busy_ways_p3[m_hit_way_p3]);

  // Rebuild the line that a tracker takes as its victim line
  kl_pipe_line #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_line (
      .line_tag  (m_entry_p3[TE_TAG_LSB+:TAG_W]),
      .line_set  (m_set_p3),
      .line_slice(m_slice),
      .line_addr (m_line_p3)
  );

  // A walk over every set and way acts only on lines inside its range. The
  // range is held for the whole walk, so it is compared here, a cycle ahead.
  wire [LINE_W-1:0] sw_line_p3;

  kl_pipe_line #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_sw_line (
      .line_tag  (sw_entry_p3[TE_TAG_LSB+:TAG_W]),
      .line_set  (m_set_p3),
      .line_slice(m_slice),
      .line_addr (sw_line_p3)
  );

  assign m_in_range_p3 = ~(mnt_p3 & m_sw_p3 & mnt_range_valid) |
      ((sw_line_p3 >= mnt_range_first) & (sw_line_p3 <= mnt_range_last));

  // Decide what the line needs
  wire [NUM_CORES-1:0] m_cv_p3 = m_entry_p3[TE_CV_LSB+:NUM_CORES];
  wire m_dirty_p3 = m_entry_p3[TE_DIRTY_BIT];
  wire m_holder_excl_p3 = m_entry_p3[TE_EXCL_BIT] & (|m_cv_p3);
  wire m_clean_p3 = (m_op_p3 == OP_MNT_CLEAN) || (m_op_p3 == OP_SW_CLEAN);
  wire m_inv_p3 = (m_op_p3 == OP_MNT_INV) || (m_op_p3 == OP_SW_INV);

  assign m_drop_p3 = ~m_clean_p3 & ~scrub_p3;

  always @* begin
    if (scrub_p3) begin
      m_act_p3  = ACT_SCRUB;
      m_mask_p3 = {NUM_CORES{1'b0}};
      m_evb_p3  = 1'b0;
    end else if (m_clean_p3) begin
      m_act_p3  = (m_holder_excl_p3 | m_dirty_p3) ? ACT_MNT_CLEAN : ACT_NONE;
      m_mask_p3 = m_holder_excl_p3 ? m_cv_p3 : {NUM_CORES{1'b0}};
      m_evb_p3  = 1'b0;
    end else if (m_inv_p3) begin
      m_act_p3  = (|m_cv_p3) ? ACT_MNT_INV : ACT_NONE;
      m_mask_p3 = m_cv_p3;
      m_evb_p3  = 1'b0;
    end else begin
      m_act_p3  = ((|m_cv_p3) | m_dirty_p3) ? ACT_MNT_FLUSH : ACT_NONE;
      m_mask_p3 = m_cv_p3;
      m_evb_p3  = m_dirty_p3 | m_holder_excl_p3;
    end
  end

endmodule
