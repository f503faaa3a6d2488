// Single-port RAM checker

module kl_chk_lib_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input logic                                         clk,
    input logic                                         en,
    input logic                                         we,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr
);

  logic clocked;

  // Skip the first clock edge. The control in front of the RAM may take its
  // reset only at that edge, when its synchronized reset starts low.
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Keep the access known; there is no reset here, so an unknown enable
  // before reset is left alone
  a_access_known :
  assert property (@(posedge clk) clocked && en |-> !$isunknown({we, addr}))
  else $error("kl_chk_lib_ram_sp: unknown write enable or address in %m");

  a_addr_range :
  assert property (@(posedge clk) clocked && en |-> (addr < DEPTH))
  else $error("kl_chk_lib_ram_sp: address %0d beyond depth in %m", addr);

endmodule
