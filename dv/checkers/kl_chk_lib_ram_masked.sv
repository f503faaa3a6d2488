// Masked RAM checker

module kl_chk_lib_ram_masked #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input logic                                         clk,
    input logic                                         rd_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    input logic                                         wr_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input logic [                            WIDTH-1:0] wr_mask
);

  logic clocked;

  // Skip the first clock edge. The control in front of the RAM may take its
  // reset only at that edge, when its synchronized reset starts low.
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Refuse a read and a write of one address in one cycle
  a_no_same_addr :
  assert property (@(posedge clk) (clocked && rd_en && wr_en) |-> (rd_addr != wr_addr))
  else $error("kl_chk_lib_ram_masked: read and write of address %0d together in %m", rd_addr);

  // Keep addresses and the mask known and in range
  a_rd_addr_known :
  assert property (@(posedge clk) clocked && rd_en |-> (!$isunknown(rd_addr) && (rd_addr < DEPTH)))
  else $error("kl_chk_lib_ram_masked: bad read address in %m");

  a_wr_addr_known :
  assert property (@(posedge clk) clocked && wr_en |-> (!$isunknown(wr_addr) && (wr_addr < DEPTH)))
  else $error("kl_chk_lib_ram_masked: bad write address in %m");

  a_wr_mask_known :
  assert property (@(posedge clk) clocked && wr_en |-> !$isunknown(wr_mask))
  else $error("kl_chk_lib_ram_masked: unknown write mask in %m");

endmodule

// Bound here rather than in the library bind file, so that testbenches
// without this wrapper need not compile the checker
bind kl_lib_ram_masked kl_chk_lib_ram_masked #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk_lib_ram_masked (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_mask(wr_mask)
);
