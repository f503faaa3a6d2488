// Stash candidate queue

module kl_stash_cq #(
    parameter META_W = 8,
    parameter DATA_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire [META_W-1:0] push_meta,
    input  wire [DATA_W-1:0] ram_data,
    input  wire              pop,
    output wire              full,
    output reg               head_valid,
    output reg  [META_W-1:0] head_meta,
    output wire [DATA_W-1:0] head_data
);

  reg              head_pend;
  reg [DATA_W-1:0] head_store;
  reg              tail_valid;
  reg              tail_pend;
  reg [META_W-1:0] tail_meta;
  reg [DATA_W-1:0] tail_store;

  // The entry pushed last has its data on the RAM output for one cycle and
  // takes it into its store at the end of that cycle
  assign full = tail_valid;
  assign head_data = head_pend ? ram_data : head_store;

  // Move the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_pend  <= 1'b0;
      tail_valid <= 1'b0;
      tail_pend  <= 1'b0;
    end else if (pop) begin
      head_valid <= tail_valid || push;
      head_pend  <= !tail_valid && push;
      tail_valid <= tail_valid && push;
      tail_pend  <= tail_valid && push;
    end else begin
      head_valid <= head_valid || push;
      head_pend  <= !head_valid && push;
      tail_valid <= tail_valid || (head_valid && push);
      tail_pend  <= head_valid && push;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      head_meta  <= tail_valid ? tail_meta : push_meta;
      head_store <= tail_pend ? ram_data : tail_store;
      tail_meta  <= push_meta;
    end else begin
      if (!head_valid) begin
        head_meta <= push_meta;
      end
      if (head_pend) begin
        head_store <= ram_data;
      end
      if (head_valid && !tail_valid) begin
        tail_meta <= push_meta;
      end
      if (tail_pend) begin
        tail_store <= ram_data;
      end
    end
  end

endmodule
