// Fabric response-up channel

module kl_fab_ursp #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    fab_init_done,
    core_ursp_valid,
    core_ursp_flit,
    core_ursp_credit,
    fab_ursp_valid,
    fab_ursp_flit,
    fab_ursp_core,
    fab_ursp_bad_slice
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire fab_init_done;

  input wire [NUM_CORES-1:0] core_ursp_valid;
  input wire [NUM_CORES*URSP_W-1:0] core_ursp_flit;
  output wire [NUM_CORES-1:0] core_ursp_credit;

  output reg [NUM_SLICES-1:0] fab_ursp_valid;
  output reg [NUM_SLICES*URSP_W-1:0] fab_ursp_flit;
  output reg [NUM_SLICES*MSG_CORE_W-1:0] fab_ursp_core;
  output reg [NUM_SLICES-1:0] fab_ursp_bad_slice;

  localparam ARB_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam [MSG_SLICE_W:0] SLICE_LIMIT = NUM_SLICES[MSG_SLICE_W:0];

  wire [            NUM_CORES-1:0] head_valid;
  wire [     NUM_CORES*URSP_W-1:0] head_flit;
  wire [NUM_CORES*MSG_SLICE_W-1:0] head_slice;
  wire [ NUM_SLICES*NUM_CORES-1:0] slice_grant;
  wire [     NUM_SLICES*ARB_W-1:0] slice_grant_idx;
  wire [           NUM_SLICES-1:0] slice_grant_valid;

  genvar c;
  genvar s;

  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      wire [           MSG_SLICE_W-1:0] flit_slice;
      wire                              empty;
      wire                              unused_full;
      wire [$clog2(CREDITS_URSP+1)-1:0] unused_count;
      wire [            NUM_SLICES-1:0] granted;
      wire                              pop;

      kl_lib_fifo #(
          .WIDTH(URSP_W),
          .DEPTH(CREDITS_URSP)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (core_ursp_valid[c]),
          .push_data(core_ursp_flit[c*URSP_W+:URSP_W]),
          .pop      (pop),
          .pop_data (head_flit[c*URSP_W+:URSP_W]),
          .full     (unused_full),
          .empty    (empty),
          .count    (unused_count)
      );

      // Route a slice ID out of range to slice 0, which logs it
      assign flit_slice = head_flit[c*URSP_W+URSP_SLICE_LSB+:MSG_SLICE_W];
      assign head_slice[c*MSG_SLICE_W+:MSG_SLICE_W] =
          ({1'b0, flit_slice} < SLICE_LIMIT) ? flit_slice : {MSG_SLICE_W{1'b0}};
      assign head_valid[c] = !empty;

      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_granted
        assign granted[s] = slice_grant[s*NUM_CORES+c];
      end

      assign pop = |granted;

      kl_fab_credit #(
          .INIT_CREDITS(CREDITS_URSP)
      ) u_credit (
          .clk          (clk),
          .rst_n        (rst_n),
          .fab_init_done(fab_init_done),
          .buf_freed    (pop),
          .credit       (core_ursp_credit[c])
      );
    end

    // Take one response per slice and cycle, round robin among cores
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      wire [ NUM_CORES-1:0] req;
      reg  [MSG_CORE_W-1:0] core_idx;

      for (c = 0; c < NUM_CORES; c = c + 1) begin : g_req
        assign req[c] = head_valid[c] && (head_slice[c*MSG_SLICE_W+:MSG_SLICE_W] == s);
      end

      kl_lib_rr_arb #(
          .N(NUM_CORES)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (req),
          .advance    (1'b1),
          .grant      (slice_grant[s*NUM_CORES+:NUM_CORES]),
          .grant_idx  (slice_grant_idx[s*ARB_W+:ARB_W]),
          .grant_valid(slice_grant_valid[s])
      );

      // Pass a flit whose slice ID is out of range to slice 0 as an error only
      wire [NUM_CORES-1:0] out_of_range;
      wire grant_out_of_range = |(slice_grant[s*NUM_CORES+:NUM_CORES] & out_of_range);

      for (c = 0; c < NUM_CORES; c = c + 1) begin : g_range
        assign out_of_range[c] = (s == 0) &&
            ({1'b0, head_flit[c*URSP_W+URSP_SLICE_LSB+:MSG_SLICE_W]} >= SLICE_LIMIT);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fab_ursp_valid[s] <= 1'b0;
          fab_ursp_bad_slice[s] <= 1'b0;
        end else begin
          fab_ursp_valid[s] <= slice_grant_valid[s] && !grant_out_of_range;
          fab_ursp_bad_slice[s] <= slice_grant_valid[s] && grant_out_of_range;
        end
      end

      always @(*) begin
        core_idx = {MSG_CORE_W{1'b0}};
        core_idx[ARB_W-1:0] = slice_grant_idx[s*ARB_W+:ARB_W];
      end

      always @(posedge clk) begin
        fab_ursp_flit[s*URSP_W+:URSP_W] <= head_flit[core_idx*URSP_W+:URSP_W];
        fab_ursp_core[s*MSG_CORE_W+:MSG_CORE_W] <= core_idx;
      end
    end
  endgenerate

endmodule
