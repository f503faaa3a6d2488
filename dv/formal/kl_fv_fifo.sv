// FIFO order properties

module kl_fv_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push,
    input logic [            WIDTH-1:0] push_data,
    input logic                         pop,
    input logic [            WIDTH-1:0] pop_data,
    input logic                         full,
    input logic                         empty,
    input logic [$clog2(DEPTH + 1)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0][WIDTH-1:0] shadow;
  logic [            CNT_W-1:0] shadow_count;
  logic                        take_push;
  logic                        take_pop;

  assign take_pop  = pop && (shadow_count != '0);
  assign take_push = push && (take_pop || (shadow_count != CNT_W'(DEPTH)));

  // Keep a shift-register copy with its head in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      shadow_count <= shadow_count + CNT_W'(take_push) - CNT_W'(take_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (take_pop && i + 1 < DEPTH) shadow[i] <= shadow[i+1];
      if (take_push && CNT_W'(i) == shadow_count - CNT_W'(take_pop)) shadow[i] <= push_data;
    end
  end

  // Hold exactly the entries pushed and not yet popped
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == shadow_count);

  a_fifo_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (shadow_count == '0));

  a_fifo_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (shadow_count == CNT_W'(DEPTH)));

  // Show the oldest entry at the head
  a_fifo_head :
  assert property (@(posedge clk) disable iff (!rst_n) empty || pop_data == shadow[0]);

endmodule
