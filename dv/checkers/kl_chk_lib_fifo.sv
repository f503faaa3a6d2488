// FIFO checker

module kl_chk_lib_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic                       full,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // Refuse overflow and underflow
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("kl_chk_lib_fifo: push while full in %m");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("kl_chk_lib_fifo: pop while empty in %m");

  // Keep the flags consistent with the count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("kl_chk_lib_fifo: count %0d above depth in %m", count);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == DEPTH))
  else $error("kl_chk_lib_fifo: full flag disagrees with count in %m");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0))
  else $error("kl_chk_lib_fifo: empty flag disagrees with count in %m");

  // Check the count moves by at most one
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) (push && !pop && !full) |=> (count == $past(
      count
  ) + 1))
  else $error("kl_chk_lib_fifo: count did not rise on push in %m");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("kl_chk_lib_fifo: unknown push or pop in %m");

endmodule
