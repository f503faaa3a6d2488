// Arbiter and find-first-set unit testbench

`timescale 1ns / 1ps

module tb_kl_lib_arb;

  parameter N = 5;
  parameter CYCLES = 20000;

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             clk;
  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;
  logic             ffs_found;
  logic [IDX_W-1:0] ffs_idx;
  logic [    N-1:0] ffs_onehot;

  // Reference arbiter: scan upward from the pointer
  class arb_model;
    int pointer;
    int errors;

    function int pick(logic [N-1:0] requests);
      for (int step = 0; step < N; step++) begin
        int candidate = (pointer + step) % N;
        if (requests[candidate]) return candidate;
      end
      return -1;
    endfunction

    function void check(logic [N-1:0] requests, logic [N-1:0] got, logic [IDX_W-1:0] got_idx,
                        logic got_valid);
      int expected = pick(requests);
      if (got_valid !== (expected >= 0)) begin
        $error("grant_valid %0b for requests %b", got_valid, requests);
        errors++;
      end else if (expected >= 0 && (got !== (N'(1) << expected) || got_idx !== IDX_W'(expected))) begin
        $error("grant %b idx %0d, model %0d for requests %b pointer %0d", got, got_idx, expected,
               requests, pointer);
        errors++;
      end
    endfunction

    function void update(logic [N-1:0] requests, logic adv);
      int granted = pick(requests);
      if (adv && granted >= 0) pointer = (granted + 1) % N;
    endfunction
  endclass

  // Reference lowest set bit
  function automatic int lowest(logic [N-1:0] value);
    for (int i = 0; i < N; i++) if (value[i]) return i;
    return -1;
  endfunction

  kl_lib_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  kl_lib_ffs #(
      .N(N)
  ) u_ffs (
      .req   (req),
      .found (ffs_found),
      .idx   (ffs_idx),
      .onehot(ffs_onehot)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  arb_model model;
  int ffs_errors;
  int served[N];
  int density;

  initial begin
    model = new();
    $display("tb_kl_lib_arb: %0d requesters", N);
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Vary the request density in phases
      density = ((cycle / 500) % 4) * 30 + 10;
      for (int i = 0; i < N; i++) req[i] = ($urandom_range(99) < density);
      advance = ($urandom_range(99) < 70);
      #1;
      model.check(req, grant, grant_idx, grant_valid);
      if (ffs_found !== (req != 0) || (req != 0 && (ffs_idx !== IDX_W'(lowest(
              req
          )) || ffs_onehot !== (N'(1) << lowest(
              req
          ))))) begin
        $error("ffs of %b gave found %0b idx %0d onehot %b", req, ffs_found, ffs_idx, ffs_onehot);
        ffs_errors++;
      end
      if (grant_valid && advance) served[grant_idx]++;
      @(posedge clk);
      model.update(req, advance);
      #1;
      if (cycle % 5000 == 0) begin
        $display("tb_kl_lib_arb: cycle %0d, %0d errors", cycle, model.errors + ffs_errors);
      end
    end

    // Every requester must have been served
    for (int i = 0; i < N; i++) begin
      $display("tb_kl_lib_arb: requester %0d served %0d times", i, served[i]);
      if (served[i] == 0) begin
        $error("requester %0d never served", i);
        ffs_errors++;
      end
    end

    if (model.errors + ffs_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", model.errors + ffs_errors);
    $finish;
  end

endmodule
