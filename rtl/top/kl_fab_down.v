// Fabric channel toward the cores

module kl_fab_down #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16,
    parameter FLIT_W = 48
) (
    input wire clk,
    input wire rst_n,

    input  wire [       NUM_SLICES-1:0] slice_valid,
    input  wire [     NUM_SLICES*4-1:0] slice_core,
    input  wire [NUM_SLICES*FLIT_W-1:0] slice_flit,
    output wire [       NUM_SLICES-1:0] fab_ready,

    output reg  [       NUM_CORES-1:0] core_valid,
    output reg  [NUM_CORES*FLIT_W-1:0] core_flit,
    input  wire [       NUM_CORES-1:0] core_credit
);

  `include "kl_params.vh"

  localparam ENTRY_W = FLIT_W + 4;
  localparam ARB_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam CREDIT_W = 4;

  wire [          NUM_SLICES-1:0] head_valid;
  wire [  NUM_SLICES*ENTRY_W-1:0] head;
  wire [NUM_CORES*NUM_SLICES-1:0] core_grant;

  genvar c;
  genvar s;

  generate
    // Register each slice's flit so ready never depends on the core side
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      wire                 empty;
      wire                 full;
      wire [          1:0] unused_count;
      wire [NUM_CORES-1:0] granted;

      kl_lib_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(2)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (slice_valid[s] && !full),
          .push_data({slice_core[s*4+:4], slice_flit[s*FLIT_W+:FLIT_W]}),
          .pop      (|granted),
          .pop_data (head[s*ENTRY_W+:ENTRY_W]),
          .full     (full),
          .empty    (empty),
          .count    (unused_count)
      );

      assign fab_ready[s]  = !full;
      assign head_valid[s] = !empty;

      for (c = 0; c < NUM_CORES; c = c + 1) begin : g_granted
        assign granted[c] = core_grant[c*NUM_SLICES+s];
      end
    end

    // Send one flit per core and cycle against its credits, round robin among slices
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      reg  [  CREDIT_W-1:0] credit_q;
      wire [NUM_SLICES-1:0] req;
      wire [     ARB_W-1:0] grant_idx;
      wire [     ARB_W-1:0] head_idx;
      wire                  grant_valid;
      wire                  has_credit;

      assign has_credit = (credit_q != {CREDIT_W{1'b0}});

      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_req
        assign req[s] = head_valid[s] && has_credit && (head[s*ENTRY_W+FLIT_W+:4] == c);
      end

      kl_lib_rr_arb #(
          .N(NUM_SLICES)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (req),
          .advance    (1'b1),
          .grant      (core_grant[c*NUM_SLICES+:NUM_SLICES]),
          .grant_idx  (grant_idx),
          .grant_valid(grant_valid)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q <= {CREDIT_W{1'b0}};
          core_valid[c] <= 1'b0;
        end else begin
          credit_q <= credit_q + {{(CREDIT_W - 1) {1'b0}}, core_credit[c]} -
              {{(CREDIT_W - 1) {1'b0}}, grant_valid};
          core_valid[c] <= grant_valid;
        end
      end

      // Hold the index at zero with one slice, because its one-bit grant
      // index would also name a head past the last
      assign head_idx = (NUM_SLICES > 1) ? grant_idx : {ARB_W{1'b0}};

      always @(posedge clk) begin
        core_flit[c*FLIT_W+:FLIT_W] <= head[head_idx*ENTRY_W+:FLIT_W];
      end
    end
  endgenerate

endmodule
