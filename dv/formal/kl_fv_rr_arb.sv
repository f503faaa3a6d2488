// Round-robin arbiter progress properties

module kl_fv_rr_arb #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic         grant_valid
);

  localparam CNT_W = $clog2(N + 1);

  logic [N-1:0][CNT_W-1:0] passed;

  // Count the grants taken by others while a requester waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) passed[i] <= '0;
        else if (advance && grant_valid && passed[i] != CNT_W'(N)) passed[i] <= passed[i] + 1'b1;
      end
    end
  end

  // Serve a waiting requester before N - 1 others have been served
  for (genvar i = 0; i < N; i++) begin : g_req
    a_arb_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed[i] < CNT_W'(N));
  end

endmodule
