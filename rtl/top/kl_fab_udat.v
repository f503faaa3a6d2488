// Fabric data-up channel

module kl_fab_udat #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    fab_init_done,
    core_udat_valid,
    core_udat_flit,
    core_udat_credit,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    fab_udat_bad_slice
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire fab_init_done;

  input wire [NUM_CORES-1:0] core_udat_valid;
  input wire [NUM_CORES*UDAT_W-1:0] core_udat_flit;
  output wire [NUM_CORES-1:0] core_udat_credit;

  output reg [NUM_SLICES-1:0] fab_udat_valid;
  output reg [NUM_SLICES*UDAT_W-1:0] fab_udat_flit;
  output reg [NUM_SLICES*MSG_CORE_W-1:0] fab_udat_core;
  output reg [NUM_SLICES-1:0] fab_udat_bad_slice;

  localparam ARB_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam CNT_W = $clog2(CREDITS_UDAT + 1);
  localparam [MSG_SLICE_W:0] SLICE_LIMIT = NUM_SLICES[MSG_SLICE_W:0];
  localparam [CNT_W-1:0] CNT_PAIR = 2;

  wire [            NUM_CORES-1:0] head_valid;
  wire [     NUM_CORES*UDAT_W-1:0] head_flit;
  wire [NUM_CORES*MSG_SLICE_W-1:0] head_slice;
  wire [            NUM_CORES-1:0] core_second;
  wire [ NUM_SLICES*NUM_CORES-1:0] slice_grant;
  wire [     NUM_SLICES*ARB_W-1:0] slice_grant_idx;
  wire [           NUM_SLICES-1:0] slice_grant_valid;
  reg  [           NUM_SLICES-1:0] second_q;
  reg  [     NUM_SLICES*ARB_W-1:0] second_core_q;

  genvar c;
  genvar s;

  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      wire [MSG_SLICE_W-1:0] flit_slice;
      wire [      CNT_W-1:0] count;
      wire                   empty;
      wire                   unused_full;
      wire [ NUM_SLICES-1:0] granted;
      wire [ NUM_SLICES-1:0] taking_second;
      wire                   head_beat;
      wire                   head_whole;
      wire                   pop;

      kl_lib_fifo #(
          .WIDTH(UDAT_W),
          .DEPTH(CREDITS_UDAT)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (core_udat_valid[c]),
          .push_data(core_udat_flit[c*UDAT_W+:UDAT_W]),
          .pop      (pop),
          .pop_data (head_flit[c*UDAT_W+:UDAT_W]),
          .full     (unused_full),
          .empty    (empty),
          .count    (count)
      );

      assign flit_slice = head_flit[c*UDAT_W+UDAT_SLICE_LSB+:MSG_SLICE_W];
      assign head_slice[c*MSG_SLICE_W+:MSG_SLICE_W] =
          ({1'b0, flit_slice} < SLICE_LIMIT) ? flit_slice : {MSG_SLICE_W{1'b0}};
      assign head_beat = head_flit[c*UDAT_W+UDAT_BEAT_BIT];
      assign head_whole = head_beat || (head_flit[c*UDAT_W+UDAT_KIND_BIT] == UDAT_KIND_AT);

      // Offer a line once both beats are here, an AT_DATA flit or a stray beat 1 alone
      assign head_valid[c] = !empty && (head_whole || (count >= CNT_PAIR)) && !core_second[c];

      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_granted
        assign granted[s] = slice_grant[s*NUM_CORES+c];
        assign taking_second[s] = second_q[s] && (second_core_q[s*ARB_W+:ARB_W] == c);
      end

      assign core_second[c] = |taking_second;
      assign pop = (|granted) || core_second[c];

      kl_fab_credit #(
          .INIT_CREDITS(CREDITS_UDAT)
      ) u_credit (
          .clk          (clk),
          .rst_n        (rst_n),
          .fab_init_done(fab_init_done),
          .buf_freed    (pop),
          .credit       (core_udat_credit[c])
      );
    end

    // Move one line per slice at a time, its beats in consecutive cycles
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      wire [ NUM_CORES-1:0] req;
      wire [     ARB_W-1:0] send_idx;
      wire                  first_beat;
      reg  [MSG_CORE_W-1:0] core_idx;

      for (c = 0; c < NUM_CORES; c = c + 1) begin : g_req
        assign req[c] = head_valid[c] && !second_q[s] &&
            (head_slice[c*MSG_SLICE_W+:MSG_SLICE_W] == s);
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

      assign send_idx = second_q[s] ? second_core_q[s*ARB_W+:ARB_W] : slice_grant_idx[s*ARB_W+:ARB_W];
      assign first_beat = !head_flit[send_idx*UDAT_W+UDAT_BEAT_BIT] &&
          (head_flit[send_idx*UDAT_W+UDAT_KIND_BIT] == UDAT_KIND_LINE);

      always @(*) begin
        core_idx = {MSG_CORE_W{1'b0}};
        core_idx[ARB_W-1:0] = send_idx;
      end

      // Pass a beat whose slice ID is out of range as an error only. Beat 0
      // of such a line reaches slice 0 alone, and beat 1 is checked at the
      // slice that took beat 0.
      wire [NUM_CORES-1:0] out_of_range;
      wire send_out_of_range = out_of_range[send_idx];

      for (c = 0; c < NUM_CORES; c = c + 1) begin : g_range
        assign out_of_range[c] =
            ({1'b0, head_flit[c*UDAT_W+UDAT_SLICE_LSB+:MSG_SLICE_W]} >= SLICE_LIMIT);
      end

      // Hold the slice for the second beat of a line
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          second_q[s] <= 1'b0;
          second_core_q[s*ARB_W+:ARB_W] <= {ARB_W{1'b0}};
          fab_udat_valid[s] <= 1'b0;
          fab_udat_bad_slice[s] <= 1'b0;
        end else begin
          second_q[s] <= slice_grant_valid[s] && first_beat;
          if (slice_grant_valid[s]) begin
            second_core_q[s*ARB_W+:ARB_W] <= slice_grant_idx[s*ARB_W+:ARB_W];
          end
          fab_udat_valid[s] <= (slice_grant_valid[s] || second_q[s]) && !send_out_of_range;
          fab_udat_bad_slice[s] <= (slice_grant_valid[s] || second_q[s]) && send_out_of_range;
        end
      end

      always @(posedge clk) begin
        fab_udat_flit[s*UDAT_W+:UDAT_W] <= head_flit[send_idx*UDAT_W+:UDAT_W];
        fab_udat_core[s*MSG_CORE_W+:MSG_CORE_W] <= core_idx;
      end
    end
  endgenerate

endmodule
