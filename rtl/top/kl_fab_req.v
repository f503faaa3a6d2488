// Fabric request channel

module kl_fab_req #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    fab_init_done,
    core_req_valid,
    core_req_flit,
    core_req_credit,
    fab_req_valid,
    fab_req_flit,
    slice_req_ready
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  input wire clk;
  input wire rst_n;
  input wire fab_init_done;

  input wire [NUM_CORES-1:0] core_req_valid;
  input wire [NUM_CORES*REQ_W-1:0] core_req_flit;
  output wire [NUM_CORES-1:0] core_req_credit;

  output wire [NUM_SLICES*NUM_CORES-1:0] fab_req_valid;
  output wire [NUM_CORES*REQ_W-1:0] fab_req_flit;
  input wire [NUM_SLICES*NUM_CORES-1:0] slice_req_ready;

  localparam ENTRY_W = REQ_W + MSG_SLICE_W;

  genvar c;
  genvar s;

  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      wire [                REQ_W-1:0] in_flit = core_req_flit[c*REQ_W+:REQ_W];
      wire [          MSG_SLICE_W-1:0] in_home;
      wire [          MSG_SLICE_W-1:0] in_slice;
      wire [              ENTRY_W-1:0] head;
      wire [          MSG_SLICE_W-1:0] head_slice;
      wire [           NUM_SLICES-1:0] head_ready;
      wire                             head_valid;
      wire                             empty;
      wire                             unused_full;
      wire [$clog2(CREDITS_REQ+1)-1:0] unused_count;
      wire                             pop;

      // Hash on entry so the head already knows its slice
      kl_hash #(
          .NUM_SLICES(NUM_SLICES)
      ) u_hash (
          .line (in_flit[REQ_LINE_LSB+:MSG_LINE_W]),
          .slice(in_home)
      );

      // Send a reserved opcode to slice 0, which logs it
      assign in_slice = (in_flit[REQ_OP_LSB+:REQ_OP_W] > REQ_ATOMIC) ? {MSG_SLICE_W{1'b0}} : in_home;

      kl_lib_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(CREDITS_REQ)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (core_req_valid[c]),
          .push_data({in_slice, in_flit}),
          .pop      (pop),
          .pop_data (head),
          .full     (unused_full),
          .empty    (empty),
          .count    (unused_count)
      );

      assign head_slice = head[REQ_W+:MSG_SLICE_W];
      assign head_valid = !empty;

      // Offer the head to its home slice only
      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
        assign fab_req_valid[s*NUM_CORES+c] = head_valid && (head_slice == s);
        assign head_ready[s] = slice_req_ready[s*NUM_CORES+c] && (head_slice == s);
      end

      assign fab_req_flit[c*REQ_W+:REQ_W] = head[REQ_W-1:0];
      assign pop = head_valid && (|head_ready);

      // Return a credit for every flit the slice takes
      kl_fab_credit #(
          .INIT_CREDITS(CREDITS_REQ)
      ) u_credit (
          .clk          (clk),
          .rst_n        (rst_n),
          .fab_init_done(fab_init_done),
          .buf_freed    (pop),
          .credit       (core_req_credit[c])
      );
    end
  endgenerate

endmodule
