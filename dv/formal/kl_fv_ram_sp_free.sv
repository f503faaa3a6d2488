// One-port RAM stand-in with free read data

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

  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
