// Flop FIFO with first-word fall-through

module kl_lib_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         push,
    input  wire [            WIDTH-1:0] push_data,
    input  wire                         pop,
    output wire [            WIDTH-1:0] pop_data,
    output wire                         full,
    output wire                         empty,
    output reg  [$clog2(DEPTH + 1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_IDX = DEPTH - 1;
  localparam integer FULL_CNT = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_IDX[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = FULL_CNT[CNT_W-1:0];

  reg  [WIDTH-1:0] mem     [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr;
  reg  [PTR_W-1:0] rd_ptr;
  wire             do_push;
  wire             do_pop;

  assign full = (count == CNT_FULL);
  assign empty = (count == {CNT_W{1'b0}});
  assign do_push = push & ~full;
  assign do_pop = pop & ~empty;

  // Read the head entry
  generate
    if (DEPTH == (1 << PTR_W)) begin : g_read_index
      assign pop_data = mem[rd_ptr];
    end else begin : g_read_select
      reg     [WIDTH-1:0] head_data;
      integer             entry;

      // Serve pointer codes past the array from the last entry, because a
      // read by index leaves them x in simulation and free in the netlist
      always @(*) begin
        head_data = mem[LAST_IDX];
        for (entry = 0; entry < LAST_IDX; entry = entry + 1) begin
          if (rd_ptr == entry[PTR_W-1:0]) begin
            head_data = mem[entry];
          end
        end
      end

      assign pop_data = head_data;
    end
  endgenerate

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr <= (wr_ptr == LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (do_pop) begin
        rd_ptr <= (rd_ptr == LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Store entries
  always @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr] <= push_data;
    end
  end

endmodule
