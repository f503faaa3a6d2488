// Two-port RAM stand-in with free read data

module kl_lib_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                                         clk,
    input  wire                                         rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [                            WIDTH-1:0] rd_data,
    input  wire                                         wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  wire [                            WIDTH-1:0] wr_data
);

  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
