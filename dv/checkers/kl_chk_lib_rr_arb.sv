// Round-robin arbiter checker

module kl_chk_lib_rr_arb #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic         grant_valid
);

  // Grant exactly one requester when any requests
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("kl_chk_lib_rr_arb: grant not one-hot in %m");

  a_grant_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("kl_chk_lib_rr_arb: grant without request in %m");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (req != '0))
  else $error("kl_chk_lib_rr_arb: grant_valid disagrees with requests in %m");

  a_grant_present :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> (grant != '0))
  else $error("kl_chk_lib_rr_arb: requests but no grant in %m");

  a_advance_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(advance))
  else $error("kl_chk_lib_rr_arb: unknown advance in %m");

endmodule
