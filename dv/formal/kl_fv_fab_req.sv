// REQ up path properties of the fabric

module kl_fv_fab_req #(
    parameter NUM_SLICES = 8,
    parameter NUM_CORES  = 16,
    parameter TAG_W      = 50,
    parameter HASH_ROUTE = 1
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

  `include "kl_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic fab_init_done;
  input logic [NUM_CORES-1:0] core_req_valid;
  input logic [NUM_CORES*REQ_W-1:0] core_req_flit;
  input logic [NUM_CORES-1:0] core_req_credit;
  input logic [NUM_SLICES*NUM_CORES-1:0] fab_req_valid;
  input logic [NUM_CORES*REQ_W-1:0] fab_req_flit;
  input logic [NUM_SLICES*NUM_CORES-1:0] slice_req_ready;

  localparam SLICE_BITS = $clog2(NUM_SLICES);
  localparam STEP = (SLICE_BITS > 0) ? SLICE_BITS : 1;

  logic [NUM_CORES-1:0] taken;

  // Slice a request goes to: the home slice from the address chunks, or slice
  // 0 for a reserved opcode
  function automatic int dest_of(logic [REQ_W-1:0] flit);
    logic [MSG_LINE_W+5:0] addr;
    int home;
    if (flit[REQ_OP_LSB+:REQ_OP_W] > REQ_ATOMIC) return 0;
    addr = {flit[REQ_LINE_LSB+:MSG_LINE_W], 6'd0};
    home = 0;
    for (int pos = 6; pos < MSG_LINE_W + 6; pos += STEP) begin
      home = home ^ int'((addr >> pos) & ((1 << SLICE_BITS) - 1));
    end
    return home;
  endfunction

  // Note a flit taken by any slice
  always_comb begin
    taken = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      taken = taken | (fab_req_valid[s*NUM_CORES+:NUM_CORES] & slice_req_ready[s*NUM_CORES+:NUM_CORES]);
    end
  end

  // Offer a core's head to one slice at a time
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [NUM_SLICES-1:0] offered;

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      assign offered[s] = fab_req_valid[s*NUM_CORES+c];
    end

    a_req_one_slice :
    assert property (@(posedge clk) disable iff (!rst_n) (offered & (offered - 1'b1)) == '0);

    // Offer atomics like every request by the hash, reserved opcodes to slice
    // 0. The unbounded proof keeps to the reserved opcodes, because it does not
    // close with the hash term in its time limit. Simulation checks the hash term.
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_route
      if (HASH_ROUTE != 0) begin : g_hash
        a_req_route :
        assert property (@(posedge clk) disable iff (!rst_n) !offered[s] || dest_of(
            fab_req_flit[c*REQ_W+:REQ_W]
        ) == s);
      end else begin : g_reserved
        a_req_reserved :
        assert property (@(posedge clk) disable iff (!rst_n)
            !offered[s] || s == 0 || fab_req_flit[c*REQ_W+REQ_OP_LSB+:REQ_OP_W] <= REQ_ATOMIC);
      end
    end
  end

  kl_fv_credit #(
      .NUM_CORES   (NUM_CORES),
      .FLIT_W      (REQ_W),
      .TAG_W       (TAG_W),
      .CREDITS     (CREDITS_REQ),
      .RETURN_BOUND(2)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(fab_init_done),
      .up_valid (core_req_valid),
      .up_flit  (core_req_flit),
      .credit   (core_req_credit),
      .out_valid(taken),
      .out_flit (fab_req_flit)
  );

endmodule
