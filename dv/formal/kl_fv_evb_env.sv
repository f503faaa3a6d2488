// Tracker and memory sides of the eviction buffer

module kl_fv_evb_env #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    trk_evb_wr_valid,
    trk_evb_wr_idx,
    trk_evb_wr_data,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_data_d4,
    trk_evb_commit_valid,
    trk_evb_commit_idx,
    trk_evb_commit_drop,
    axim_b_valid,
    axim_b_id,
    own,
    data,
    commit,
    drop,
    sent,
    resp
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic trk_evb_wr_valid;
  input logic [EVB_W-1:0] trk_evb_wr_idx;
  input logic [LINE_BITS-1:0] trk_evb_wr_data;
  input logic dat_rsp_valid_d4;
  input logic [DTAG_W-1:0] dat_rsp_tag_d4;
  input logic [LINE_BITS-1:0] dat_rsp_data_d4;
  input logic trk_evb_commit_valid;
  input logic [EVB_W-1:0] trk_evb_commit_idx;
  input logic trk_evb_commit_drop;
  input logic axim_b_valid;
  input logic [EVB_W-1:0] axim_b_id;
  input logic [EVB_NUM-1:0] own;
  input logic [EVB_NUM-1:0] data;
  input logic [EVB_NUM-1:0] commit;
  input logic [EVB_NUM-1:0] drop;
  input logic [EVB_NUM-1:0] sent;
  input logic [EVB_NUM-1:0] resp;

  logic [EVB_W-1:0] d4_idx;
  logic d4_write;

  assign d4_idx   = dat_rsp_tag_d4[DT_EVB_LSB+:EVB_W];
  assign d4_write = dat_rsp_valid_d4 && dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_EVB;

  // Write a reserved entry once, from the trackers or from D4. A tracker
  // may also write an entry after it dropped it, until the entry is freed.
  // Bit 0 of the data tells the entry's own line (1) from such a stray one.
  // Commit each entry once.
  m_write_own :
  assume property (@(posedge clk) disable iff (!rst_n)
      !trk_evb_wr_valid || (own[trk_evb_wr_idx] && !data[trk_evb_wr_idx]));

  m_write_mark :
  assume property (@(posedge clk) disable iff (!rst_n)
      !trk_evb_wr_valid || (trk_evb_wr_data[0] == !drop[trk_evb_wr_idx]));

  m_d4_mark :
  assume property (@(posedge clk) disable iff (!rst_n) !d4_write || dat_rsp_data_d4[0]);

  m_d4_own :
  assume property (@(posedge clk) disable iff (!rst_n)
      !d4_write || (own[d4_idx] && !data[d4_idx] && !drop[d4_idx]));

  m_write_one_source :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(d4_write && trk_evb_wr_valid && trk_evb_wr_idx == d4_idx));

  m_commit_once :
  assume property (@(posedge clk) disable iff (!rst_n)
      !trk_evb_commit_valid ||
      (own[trk_evb_commit_idx] && !commit[trk_evb_commit_idx] && !drop[trk_evb_commit_idx]));

  // Drop only an entry that was never written, and not while it is written
  m_drop_unwritten :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(trk_evb_commit_valid && trk_evb_commit_drop) || (!data[trk_evb_commit_idx] &&
      !(trk_evb_wr_valid && trk_evb_wr_idx == trk_evb_commit_idx) &&
      !(d4_write && d4_idx == trk_evb_commit_idx)));

  // Answer only a write that memory has taken, once
  m_resp_sent :
  assume property (@(posedge clk) disable iff (!rst_n)
      !axim_b_valid || (sent[axim_b_id] && !resp[axim_b_id]));

endmodule
