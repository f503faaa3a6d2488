// Round-robin arbiter

module kl_lib_rr_arb #(
    parameter N = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                        N-1:0] req,
    input  wire                                 advance,
    output wire [                        N-1:0] grant,
    output wire [((N > 1) ? $clog2(N) : 1)-1:0] grant_idx,
    output wire                                 grant_valid
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  reg  [    N-1:0] prio_mask;
  wire [    N-1:0] masked_req;
  wire             masked_found;
  wire [IDX_W-1:0] masked_idx;
  wire [    N-1:0] masked_onehot;
  wire             plain_found;
  wire [IDX_W-1:0] plain_idx;
  wire [    N-1:0] plain_onehot;

  // Search from the pointer first, then from zero
  assign masked_req = req & prio_mask;

  kl_lib_ffs #(
      .N(N)
  ) u_masked_ffs (
      .req   (masked_req),
      .found (masked_found),
      .idx   (masked_idx),
      .onehot(masked_onehot)
  );

  kl_lib_ffs #(
      .N(N)
  ) u_plain_ffs (
      .req   (req),
      .found (plain_found),
      .idx   (plain_idx),
      .onehot(plain_onehot)
  );

  assign grant = masked_found ? masked_onehot : plain_onehot;
  assign grant_idx = masked_found ? masked_idx : plain_idx;
  assign grant_valid = plain_found;

  // Move the pointer past the granted requester
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_mask <= {N{1'b1}};
    end else if (advance && plain_found) begin
      prio_mask <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
