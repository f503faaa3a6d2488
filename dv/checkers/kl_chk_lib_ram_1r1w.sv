// One-read one-write RAM checker

module kl_chk_lib_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input logic                                         clk,
    input logic                                         rd_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    input logic                                         wr_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr
);

  logic clocked;

  // Skip the first clock edge. The control in front of the RAM may take its
  // reset only at that edge, when its synchronized reset starts low.
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Refuse a read and a write of one address in one cycle
  a_no_same_addr :
  assert property (@(posedge clk) (clocked && rd_en && wr_en) |-> (rd_addr != wr_addr))
  else $error("kl_chk_lib_ram_1r1w: read and write of address %0d together in %m", rd_addr);

  // Keep addresses known and in range
  a_rd_addr_known :
  assert property (@(posedge clk) clocked && rd_en |-> (!$isunknown(rd_addr) && (rd_addr < DEPTH)))
  else $error("kl_chk_lib_ram_1r1w: bad read address in %m");

  a_wr_addr_known :
  assert property (@(posedge clk) clocked && wr_en |-> (!$isunknown(wr_addr) && (wr_addr < DEPTH)))
  else $error("kl_chk_lib_ram_1r1w: bad write address in %m");

endmodule
