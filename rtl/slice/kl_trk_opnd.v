// Atomic operand arrival

module kl_trk_opnd #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    at_expect_all,
    core_all,
    at_in_valid,
    at_in_trk,
    at_in_bad,
    at_wr_valid,
    at_wr_trk,
    at_wr_data,
    at_err_valid,
    at_err_kind,
    at_err_core,
    at_err_trk
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  input wire clk;
  input wire rst_n;

  // AT_DATA beats from DAT up
  input wire fab_udat_valid;
  input wire [UDAT_W-1:0] fab_udat_flit;
  input wire [CORE_W-1:0] fab_udat_core;

  // Trackers waiting for their operand
  input wire [TRK_NUM-1:0] at_expect_all;
  input wire [TRK_NUM*CORE_W-1:0] core_all;

  // Accepted operand, and its write to the store at its tracker
  output wire at_in_valid;
  output wire [TRK_W-1:0] at_in_trk;
  output wire at_in_bad;
  output reg at_wr_valid;
  output reg [TRK_W-1:0] at_wr_trk;
  output reg [AT_W-1:0] at_wr_data;

  // Dropped beat or bad operand, for the error log
  output wire at_err_valid;
  output wire [3:0] at_err_kind;
  output wire [CORE_W-1:0] at_err_core;
  output wire [TRK_W-1:0] at_err_trk;

  localparam [3:0] PROTO_DAT_UP = 4'd4;
  localparam [3:0] PROTO_AT_OPND = 4'd6;

  wire in_valid = fab_udat_valid & fab_udat_flit[UDAT_KIND_BIT];
  wire in_beat = fab_udat_flit[UDAT_BEAT_BIT];
  wire [TRK_W-1:0] in_trk = fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W];
  wire [AT_W-1:0] in_data = fab_udat_flit[UDAT_DATA_LSB+:AT_W];

  // Take the operand only from the requester of a tracker that sent AT_GO
  // and has no operand yet. The tracker counts it in the cycle it arrives.
  wire in_match = at_expect_all[in_trk] & (core_all[in_trk*CORE_W+:CORE_W] == fab_udat_core) &
      ~in_beat;

  // Check the operation and the natural alignment of the operand
  wire [AT_FUNC_W-1:0] in_func = in_data[AT_FUNC_LSB+:AT_FUNC_W];
  wire [AT_SIZE_W-1:0] in_size = in_data[AT_SIZE_LSB+:AT_SIZE_W];
  wire [AT_OFFSET_W-1:0] in_offset = in_data[AT_OFFSET_LSB+:AT_OFFSET_W];
  wire [AT_OFFSET_W-1:0] size_mask = ~({AT_OFFSET_W{1'b1}} << in_size);
  wire in_bad = (in_func > AT_FUNC_LAST) | (|(in_offset & size_mask));

  assign at_in_valid = in_valid & in_match;
  assign at_in_trk = in_trk;
  assign at_in_bad = in_bad;

  assign at_err_valid = in_valid & (~in_match | in_bad);
  assign at_err_kind = in_match ? PROTO_AT_OPND : PROTO_DAT_UP;
  assign at_err_core = fab_udat_core;
  assign at_err_trk = in_trk;

  // Write the operand store a cycle later, from registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_wr_valid <= 1'b0;
    end else begin
      at_wr_valid <= at_in_valid;
    end
  end

  always @(posedge clk) begin
    if (at_in_valid) begin
      at_wr_trk  <= in_trk;
      at_wr_data <= in_data;
    end
  end

endmodule
