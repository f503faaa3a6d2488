// Eviction buffer entry properties

module kl_fv_evb #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16,
    parameter STRAY_WRITES = 0
) (
    clk,
    rst_n,
    trk_evb_alloc_valid,
    evb_alloc_ready,
    evb_alloc_idx,
    trk_evb_wr_valid,
    trk_evb_wr_idx,
    evb_trk_wr_ready,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    trk_evb_commit_valid,
    trk_evb_commit_idx,
    trk_evb_commit_drop,
    evb_free_valid,
    evb_free_idx,
    evb_aw_valid,
    evb_aw_idx,
    axim_aw_ready,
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
  input logic trk_evb_alloc_valid;
  input logic evb_alloc_ready;
  input logic [EVB_W-1:0] evb_alloc_idx;
  input logic trk_evb_wr_valid;
  input logic [EVB_W-1:0] trk_evb_wr_idx;
  input logic evb_trk_wr_ready;
  input logic dat_rsp_valid_d4;
  input logic [DTAG_W-1:0] dat_rsp_tag_d4;
  input logic trk_evb_commit_valid;
  input logic [EVB_W-1:0] trk_evb_commit_idx;
  input logic trk_evb_commit_drop;
  input logic evb_free_valid;
  input logic [EVB_W-1:0] evb_free_idx;
  input logic evb_aw_valid;
  input logic [EVB_W-1:0] evb_aw_idx;
  input logic axim_aw_ready;
  input logic axim_b_valid;
  input logic [EVB_W-1:0] axim_b_id;
  output logic [EVB_NUM-1:0] own;
  output logic [EVB_NUM-1:0] data;
  output logic [EVB_NUM-1:0] commit;
  output logic [EVB_NUM-1:0] drop;
  output logic [EVB_NUM-1:0] sent;
  output logic [EVB_NUM-1:0] resp;

  logic d4_write;
  logic free_sent;
  logic [EVB_NUM-1:0] reused;

  assign free_sent = evb_free_valid && sent[evb_free_idx];
  assign d4_write  = dat_rsp_valid_d4 && dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_EVB;

  for (genvar e = 0; e < EVB_NUM; e++) begin : g_entry
    logic take;
    logic write;
    logic write_trk;
    logic write_d4;
    logic push;
    logic gone;
    logic aw;
    logic b;
    logic free;

    assign take = trk_evb_alloc_valid && evb_alloc_ready && evb_alloc_idx == EVB_W'(e);
    assign write_trk = trk_evb_wr_valid && evb_trk_wr_ready && trk_evb_wr_idx == EVB_W'(e) &&
        !(STRAY_WRITES != 0 && drop[e]);
    assign write_d4 = d4_write && dat_rsp_tag_d4[DT_EVB_LSB+:EVB_W] == EVB_W'(e);
    assign write = write_trk || write_d4;
    assign push = trk_evb_commit_valid && !trk_evb_commit_drop && trk_evb_commit_idx == EVB_W'(e);
    assign gone = trk_evb_commit_valid && trk_evb_commit_drop && trk_evb_commit_idx == EVB_W'(e);
    assign aw = evb_aw_valid && axim_aw_ready && evb_aw_idx == EVB_W'(e);
    assign b = axim_b_valid && axim_b_id == EVB_W'(e);
    assign free = evb_free_valid && evb_free_idx == EVB_W'(e);

    // Follow the entry from its reservation to its free pulse
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own[e] <= 1'b0;
        data[e] <= 1'b0;
        commit[e] <= 1'b0;
        drop[e] <= 1'b0;
        sent[e] <= 1'b0;
        resp[e] <= 1'b0;
      end else if (take) begin
        own[e] <= 1'b1;
        data[e] <= 1'b0;
        commit[e] <= 1'b0;
        drop[e] <= 1'b0;
        sent[e] <= 1'b0;
        resp[e] <= 1'b0;
      end else begin
        if (free) own[e] <= 1'b0;
        if (write) data[e] <= 1'b1;
        if (push) commit[e] <= 1'b1;
        if (gone) drop[e] <= 1'b1;
        if (aw) sent[e] <= 1'b1;
        if (b) resp[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) reused[e] <= 1'b0;
      else if (free && sent[e]) reused[e] <= 1'b1;
    end

    // Offer only an entry that is free
    a_evb_take_free :
    assert property (@(posedge clk) disable iff (!rst_n) !take || !own[e]);

    // Send a committed entry once, and only with its line written
    a_evb_send_once :
    assert property (@(posedge clk) disable iff (!rst_n) !aw || (commit[e] && !sent[e] && data[e]));

    // Write each reserved entry once, and drop only an entry that holds no
    // line. With STRAY_WRITES the environment may also write an entry after
    // dropping it, and such a line does not count as the entry's own.
    a_evb_write_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !write || (!data[e] && !(write_trk && write_d4)));

    a_evb_drop_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n) !gone || (!data[e] && !write));

    a_evb_write_kept :
    assert property (@(posedge clk) disable iff (!rst_n) !write || !drop[e]);

    // Free an entry only after its write response, or when its commit drops it
    a_evb_free_after_resp :
    assert property (@(posedge clk) disable iff (!rst_n)
        !free || (own[e] && (drop[e] || (commit[e] && sent[e] && resp[e]))));
  end

  // Show that a line is written back, its entry freed, and the entry used
  // for a second line
  c_evb_free_sent :
  cover property (@(posedge clk) disable iff (!rst_n) free_sent);

  c_evb_resend :
  cover property (@(posedge clk) disable iff (!rst_n)
      evb_aw_valid && axim_aw_ready && reused[evb_aw_idx]);

endmodule
