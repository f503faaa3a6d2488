// Ownership of one line at the core ports

module kl_fv_own #(
    parameter NUM_CORES = 16,
    parameter PICK_CORE = 0
) (
    clk,
    rst_n,
    pick,
    core_req_valid,
    core_req_flit,
    core_ursp_valid,
    core_ursp_flit,
    core_snp_valid,
    core_snp_flit,
    core_drsp_valid,
    core_drsp_flit,
    core_ddat_valid,
    core_ddat_flit
);

  `include "kl_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic pick;
  input logic [NUM_CORES-1:0] core_req_valid;
  input logic [NUM_CORES*REQ_W-1:0] core_req_flit;
  input logic [NUM_CORES-1:0] core_ursp_valid;
  input logic [NUM_CORES*URSP_W-1:0] core_ursp_flit;
  input logic [NUM_CORES-1:0] core_snp_valid;
  input logic [NUM_CORES*SNP_W-1:0] core_snp_flit;
  input logic [NUM_CORES-1:0] core_drsp_valid;
  input logic [NUM_CORES*DRSP_W-1:0] core_drsp_flit;
  input logic [NUM_CORES-1:0] core_ddat_valid;
  input logic [NUM_CORES*DDAT_W-1:0] core_ddat_flit;

  localparam TAG_W = MSG_SLICE_W + MSG_TRK_W;
  localparam NUM_RIDS = 1 << MSG_RID_W;

  logic                  watch_valid;
  logic [MSG_LINE_W-1:0] watch_line;
  logic                  watch_now;
  logic [MSG_LINE_W-1:0] watch_now_line;
  logic [ NUM_CORES-1:0] unique_held;
  logic [ NUM_CORES-1:0] unique_next;
  logic [ NUM_CORES-1:0] grant_unique;
  logic [ NUM_CORES-1:0] grant_shared;
  logic [ NUM_CORES-1:0] snoop_pending;
  logic [ NUM_CORES-1:0] ack_owed;
  logic [ NUM_CORES-1:0] snoop_sent;
  logic [ NUM_CORES-1:0] snoop_answered;
  logic [ NUM_CORES-1:0] ack_sent;

  // Pick the line of the first request of one core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
      watch_line  <= '0;
    end else if (!watch_valid && pick && core_req_valid[PICK_CORE]) begin
      watch_valid <= 1'b1;
      watch_line  <= core_req_flit[PICK_CORE*REQ_W+REQ_LINE_LSB+:MSG_LINE_W];
    end
  end

  // Match the picking request itself too
  assign watch_now = watch_valid || (pick && core_req_valid[PICK_CORE]);
  assign watch_now_line = watch_valid ? watch_line
      : core_req_flit[PICK_CORE*REQ_W+REQ_LINE_LSB+:MSG_LINE_W];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [    REQ_W-1:0] req;
    logic [   URSP_W-1:0] ursp;
    logic [    SNP_W-1:0] snp;
    logic [   DRSP_W-1:0] drsp;
    logic [   DDAT_W-1:0] ddat;
    logic                 req_watched;
    logic [ NUM_RIDS-1:0] rid_watched;
    logic [ NUM_RIDS-1:0] rid_upgrade;
    logic [    TAG_W-1:0] snoop_tag;
    logic [    TAG_W-1:0] ack_tag;
    logic                 beat0_err;
    logic [MSG_RID_W-1:0] drsp_rid;
    logic [MSG_RID_W-1:0] ddat_rid;
    logic                 comp_grant;
    logic                 data_grant;
    logic                 pending;
    logic                 owed;

    assign snoop_pending[c] = pending;
    assign ack_owed[c] = owed;

    assign req = core_req_flit[c*REQ_W+:REQ_W];
    assign ursp = core_ursp_flit[c*URSP_W+:URSP_W];
    assign snp = core_snp_flit[c*SNP_W+:SNP_W];
    assign drsp = core_drsp_flit[c*DRSP_W+:DRSP_W];
    assign ddat = core_ddat_flit[c*DDAT_W+:DDAT_W];

    assign drsp_rid = drsp[DRSP_RID_LSB+:MSG_RID_W];
    assign ddat_rid = ddat[DDAT_RID_LSB+:MSG_RID_W];

    // Decode the messages of the watched line
    assign req_watched = core_req_valid[c] && watch_now
        && req[REQ_LINE_LSB+:MSG_LINE_W] == watch_now_line;
    assign snoop_sent[c] = core_snp_valid[c] && watch_valid
        && snp[SNP_LINE_LSB+:MSG_LINE_W] == watch_line;
    assign snoop_answered[c] = core_ursp_valid[c] && snoop_pending[c]
        && ursp[URSP_OP_LSB+:URSP_OP_W] == URSP_SNP_RESP
        && ursp[URSP_SLICE_LSB+:TAG_W] == snoop_tag;
    assign ack_sent[c] = core_ursp_valid[c] && ack_owed[c]
        && ursp[URSP_OP_LSB+:URSP_OP_W] == URSP_COMP_ACK
        && ursp[URSP_SLICE_LSB+:TAG_W] == ack_tag;
    assign comp_grant = core_drsp_valid[c] && drsp[DRSP_OP_LSB+:DRSP_OP_W] == DRSP_COMP
        && rid_watched[drsp_rid] && rid_upgrade[drsp_rid];

    // DATA_AT gives no copy and is not answered by COMP_ACK
    assign data_grant = core_ddat_valid[c] && ddat[DDAT_BEAT_BIT] && rid_watched[ddat_rid]
        && ddat[DDAT_OP_LSB+:DDAT_OP_W] != DDAT_DATA_AT;
    assign grant_unique[c] = comp_grant
        || (data_grant && !beat0_err && !ddat[DDAT_ERR_BIT]
            && ddat[DDAT_OP_LSB+:DDAT_OP_W] == DDAT_DATA_E);
    assign grant_shared[c] = data_grant && !beat0_err && !ddat[DDAT_ERR_BIT]
        && ddat[DDAT_OP_LSB+:DDAT_OP_W] == DDAT_DATA_S;

    // Give up ownership on a request, a snoop answer or a grant elsewhere
    assign unique_next[c] = grant_unique[c] || (unique_held[c] && !req_watched && !snoop_answered[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rid_watched <= '0;
        rid_upgrade <= '0;
        pending     <= 1'b0;
        snoop_tag   <= '0;
        owed        <= 1'b0;
        ack_tag     <= '0;
        beat0_err   <= 1'b0;
      end else begin
        if (core_req_valid[c]) begin
          rid_watched[req[REQ_RID_LSB+:MSG_RID_W]] <= req_watched;
          rid_upgrade[req[REQ_RID_LSB+:MSG_RID_W]] <= req[REQ_OP_LSB+:REQ_OP_W] == REQ_UPGRADE;
        end

        if (snoop_sent[c]) begin
          pending   <= 1'b1;
          snoop_tag <= snp[SNP_SLICE_LSB+:TAG_W];
        end else if (snoop_answered[c]) begin
          pending <= 1'b0;
        end

        if (comp_grant) begin
          owed    <= 1'b1;
          ack_tag <= drsp[DRSP_SLICE_LSB+:TAG_W];
        end else if (data_grant) begin
          owed    <= 1'b1;
          ack_tag <= ddat[DDAT_SLICE_LSB+:TAG_W];
        end else if (ack_sent[c]) begin
          owed <= 1'b0;
        end

        if (core_ddat_valid[c]) beat0_err <= !ddat[DDAT_BEAT_BIT] && ddat[DDAT_ERR_BIT];
      end
    end

    // One snoop of the line at a core at a time, and none while it owes COMP_ACK
    a_own_one_snoop :
    assert property (@(posedge clk) disable iff (!rst_n) !snoop_sent[c] || !snoop_pending[c]);

    a_own_no_snoop_before_ack :
    assert property (@(posedge clk) disable iff (!rst_n) !snoop_sent[c] || !ack_owed[c]);

    // Share the line only once no other core holds it in E or M
    a_own_shared_after_snoop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !grant_shared[c] || (unique_held & ~(NUM_CORES'(1) << c)) == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unique_held <= '0;
    else unique_held <= unique_next;
  end

  // Never two cores in E or M at once
  a_own_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (unique_held & (unique_held - 1'b1)) == '0);

endmodule
