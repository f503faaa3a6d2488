// One-port RAM stand-in keeping bit 0 of each word

module kl_lib_ram_sp #(
    parameter DEPTH    = 64,
    parameter WIDTH    = 32,
    parameter CTRL_REG = 0
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output wire [                            WIDTH-1:0] rdata
);

  (* anyseq *)reg [WIDTH-1:0] free_data;
  reg [DEPTH-1:0] mark_q;
  reg             rd_mark_q;

  // Store bit 0 of every write and return it a cycle after a read, with the
  // other bits free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q    <= {DEPTH{1'b0}};
      rd_mark_q <= 1'b0;
    end else if (en && we) begin
      mark_q[addr] <= wdata[0];
    end else if (en) begin
      rd_mark_q <= mark_q[addr];
    end
  end

  assign rdata = {free_data[WIDTH-1:1], rd_mark_q};

endmodule
