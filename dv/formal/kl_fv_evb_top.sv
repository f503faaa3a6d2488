// Eviction buffer with its tracker and memory sides free

module kl_fv_evb_top #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    clk,
    rst_n,
    trk_evb_alloc_valid,
    trk_evb_alloc_line,
    trk_evb_wr_valid,
    trk_evb_wr_idx,
    trk_evb_wr_data,
    trk_evb_wr_strb,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_data_d4,
    trk_evb_commit_valid,
    trk_evb_commit_idx,
    trk_evb_commit_drop,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    axim_aw_ready,
    axim_w_ready,
    axim_b_valid,
    axim_b_id,
    axim_b_err,
    axim_b_resp
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire trk_evb_alloc_valid;
  input wire [LINE_W-1:0] trk_evb_alloc_line;
  input wire trk_evb_wr_valid;
  input wire [EVB_W-1:0] trk_evb_wr_idx;
  input wire [LINE_BITS-1:0] trk_evb_wr_data;
  input wire [LINE_BYTES-1:0] trk_evb_wr_strb;
  input wire dat_rsp_valid_d4;
  input wire [DTAG_W-1:0] dat_rsp_tag_d4;
  input wire [LINE_BITS-1:0] dat_rsp_data_d4;
  input wire trk_evb_commit_valid;
  input wire [EVB_W-1:0] trk_evb_commit_idx;
  input wire trk_evb_commit_drop;
  input wire pipe_cmp_valid_p1;
  input wire [LINE_W-1:0] pipe_cmp_line_p1;
  input wire axim_aw_ready;
  input wire axim_w_ready;
  input wire axim_b_valid;
  input wire [EVB_W-1:0] axim_b_id;
  input wire axim_b_err;
  input wire [1:0] axim_b_resp;

  wire evb_alloc_ready;
  wire [EVB_W-1:0] evb_alloc_idx;
  wire evb_trk_wr_ready;
  wire evb_free_valid;
  wire [EVB_W-1:0] evb_free_idx;
  wire evb_free_err;
  wire evb_cmp_hit_p2;
  wire [EVB_W-1:0] evb_cmp_idx_p2;
  wire [EVB_NUM-1:0] evb_busy;
  wire evb_aw_valid;
  wire [EVB_W-1:0] evb_aw_idx;
  wire [LINE_W-1:0] evb_aw_line;
  wire evb_w_valid;
  wire [BEAT_BITS-1:0] evb_w_data;
  wire [BEAT_BYTES-1:0] evb_w_strb;
  wire evb_w_last;
  wire evb_ev_writeback;
  wire evb_err_valid;
  wire [ERR_TYPE_W-1:0] evb_err_type;
  wire [SET_W-1:0] evb_err_set;
  wire [WAY_W-1:0] evb_err_way;
  wire [LINE_W-1:0] evb_err_line;
  wire [ERR_SYN_W-1:0] evb_err_syn;
  wire [EVB_NUM-1:0] own;
  wire [EVB_NUM-1:0] data;
  wire [EVB_NUM-1:0] commit;
  wire [EVB_NUM-1:0] drop;
  wire [EVB_NUM-1:0] sent;
  wire [EVB_NUM-1:0] resp;

  kl_evb #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_evb (
      .*
  );

  kl_fv_evb #(
      .NUM_SLICES  (NUM_SLICES),
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .NUM_CORES   (NUM_CORES),
      .STRAY_WRITES(1)
  ) u_fv_evb (
      .*
  );

  kl_fv_evb_env #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fv_env (
      .*
  );

  kl_fv_start u_fv_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Send to memory only lines that the owner of the entry wrote, which
  // carry bit 0 set
  a_evb_line_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(evb_w_valid && !evb_w_last) || evb_w_data[0]);

  // Remember the last tracker write taken, which the skid holds while the
  // write port is not ready
  logic             last_stray;
  logic [EVB_W-1:0] last_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_stray <= 1'b0;
      last_idx   <= '0;
    end else if (trk_evb_wr_valid && evb_trk_wr_ready) begin
      last_stray <= drop[trk_evb_wr_idx];
      last_idx   <= trk_evb_wr_idx;
    end
  end

  // Show a stray line parked while its entry is reserved again
  c_evb_stray_reused :
  cover property (@(posedge clk) disable iff (!rst_n)
      !evb_trk_wr_ready && last_stray && trk_evb_alloc_valid && evb_alloc_ready &&
      evb_alloc_idx == last_idx);

endmodule
