// Stash slave port

interface kl_stash_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [  7:0] awid;
  logic [ 43:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awuser;
  logic         wvalid;
  logic         wready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  7:0] arid;
  logic [ 43:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  7:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface
