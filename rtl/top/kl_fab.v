// Core-to-slice fabric

module kl_fab #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    slice_init_done,
    core_req_valid,
    core_req_flit,
    core_req_credit,
    core_ursp_valid,
    core_ursp_flit,
    core_ursp_credit,
    core_udat_valid,
    core_udat_flit,
    core_udat_credit,
    core_snp_valid,
    core_snp_flit,
    core_snp_credit,
    core_drsp_valid,
    core_drsp_flit,
    core_drsp_credit,
    core_ddat_valid,
    core_ddat_flit,
    core_ddat_credit,
    stash_ddat_valid,
    stash_ddat_flit,
    stash_ddat_credit,
    fab_req_valid,
    fab_req_flit,
    slice_req_ready,
    fab_ursp_valid,
    fab_ursp_flit,
    fab_ursp_core,
    fab_ursp_bad_slice,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    fab_udat_bad_slice,
    slice_snp_valid,
    slice_snp_core,
    slice_snp_flit,
    fab_snp_ready,
    slice_drsp_valid,
    slice_drsp_core,
    slice_drsp_flit,
    fab_drsp_ready,
    slice_dout_req,
    fab_dout_gnt,
    slice_dout_valid,
    slice_dout_dest,
    slice_dout_flit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_SLICES-1:0] slice_init_done;

  // Core ports
  input wire [NUM_CORES-1:0] core_req_valid;
  input wire [NUM_CORES*REQ_W-1:0] core_req_flit;
  output wire [NUM_CORES-1:0] core_req_credit;
  input wire [NUM_CORES-1:0] core_ursp_valid;
  input wire [NUM_CORES*URSP_W-1:0] core_ursp_flit;
  output wire [NUM_CORES-1:0] core_ursp_credit;
  input wire [NUM_CORES-1:0] core_udat_valid;
  input wire [NUM_CORES*UDAT_W-1:0] core_udat_flit;
  output wire [NUM_CORES-1:0] core_udat_credit;
  output wire [NUM_CORES-1:0] core_snp_valid;
  output wire [NUM_CORES*SNP_W-1:0] core_snp_flit;
  input wire [NUM_CORES-1:0] core_snp_credit;
  output wire [NUM_CORES-1:0] core_drsp_valid;
  output wire [NUM_CORES*DRSP_W-1:0] core_drsp_flit;
  input wire [NUM_CORES-1:0] core_drsp_credit;
  output wire [NUM_CORES-1:0] core_ddat_valid;
  output wire [NUM_CORES*DDAT_W-1:0] core_ddat_flit;
  input wire [NUM_CORES-1:0] core_ddat_credit;

  // Data toward the stash unit
  output wire stash_ddat_valid;
  output wire [DDAT_W-1:0] stash_ddat_flit;
  input wire stash_ddat_credit;

  // Slice side, slice s at [s*W +: W]
  output wire [NUM_SLICES*NUM_CORES-1:0] fab_req_valid;
  output wire [NUM_CORES*REQ_W-1:0] fab_req_flit;
  input wire [NUM_SLICES*NUM_CORES-1:0] slice_req_ready;
  output wire [NUM_SLICES-1:0] fab_ursp_valid;
  output wire [NUM_SLICES*URSP_W-1:0] fab_ursp_flit;
  output wire [NUM_SLICES*MSG_CORE_W-1:0] fab_ursp_core;
  output wire [NUM_SLICES-1:0] fab_ursp_bad_slice;
  output wire [NUM_SLICES-1:0] fab_udat_valid;
  output wire [NUM_SLICES*UDAT_W-1:0] fab_udat_flit;
  output wire [NUM_SLICES*MSG_CORE_W-1:0] fab_udat_core;
  output wire [NUM_SLICES-1:0] fab_udat_bad_slice;
  input wire [NUM_SLICES-1:0] slice_snp_valid;
  input wire [NUM_SLICES*MSG_CORE_W-1:0] slice_snp_core;
  input wire [NUM_SLICES*SNP_W-1:0] slice_snp_flit;
  output wire [NUM_SLICES-1:0] fab_snp_ready;
  input wire [NUM_SLICES-1:0] slice_drsp_valid;
  input wire [NUM_SLICES*MSG_CORE_W-1:0] slice_drsp_core;
  input wire [NUM_SLICES*DRSP_W-1:0] slice_drsp_flit;
  output wire [NUM_SLICES-1:0] fab_drsp_ready;
  input wire [NUM_SLICES*NUM_DEST-1:0] slice_dout_req;
  output wire [NUM_SLICES*NUM_DEST-1:0] fab_dout_gnt;
  input wire [NUM_SLICES-1:0] slice_dout_valid;
  input wire [NUM_SLICES*DOUT_DEST_W-1:0] slice_dout_dest;
  input wire [NUM_SLICES*DDAT_W-1:0] slice_dout_flit;

  reg fab_init_done_q;

  // Hold the initial credits until every slice has swept its tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_init_done_q <= 1'b0;
    end else begin
      fab_init_done_q <= &slice_init_done;
    end
  end

  // Channels toward the slices
  kl_fab_req #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .fab_init_done  (fab_init_done_q),
      .core_req_valid (core_req_valid),
      .core_req_flit  (core_req_flit),
      .core_req_credit(core_req_credit),
      .fab_req_valid  (fab_req_valid),
      .fab_req_flit   (fab_req_flit),
      .slice_req_ready(slice_req_ready)
  );

  kl_fab_ursp #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_ursp (
      .clk               (clk),
      .rst_n             (rst_n),
      .fab_init_done     (fab_init_done_q),
      .core_ursp_valid   (core_ursp_valid),
      .core_ursp_flit    (core_ursp_flit),
      .core_ursp_credit  (core_ursp_credit),
      .fab_ursp_valid    (fab_ursp_valid),
      .fab_ursp_flit     (fab_ursp_flit),
      .fab_ursp_core     (fab_ursp_core),
      .fab_ursp_bad_slice(fab_ursp_bad_slice)
  );

  kl_fab_udat #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_udat (
      .clk               (clk),
      .rst_n             (rst_n),
      .fab_init_done     (fab_init_done_q),
      .core_udat_valid   (core_udat_valid),
      .core_udat_flit    (core_udat_flit),
      .core_udat_credit  (core_udat_credit),
      .fab_udat_valid    (fab_udat_valid),
      .fab_udat_flit     (fab_udat_flit),
      .fab_udat_core     (fab_udat_core),
      .fab_udat_bad_slice(fab_udat_bad_slice)
  );

  // Channels toward the cores
  kl_fab_down #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES),
      .FLIT_W    (SNP_W)
  ) u_snp (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_valid(slice_snp_valid),
      .slice_core (slice_snp_core),
      .slice_flit (slice_snp_flit),
      .fab_ready  (fab_snp_ready),
      .core_valid (core_snp_valid),
      .core_flit  (core_snp_flit),
      .core_credit(core_snp_credit)
  );

  kl_fab_down #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES),
      .FLIT_W    (DRSP_W)
  ) u_drsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_valid(slice_drsp_valid),
      .slice_core (slice_drsp_core),
      .slice_flit (slice_drsp_flit),
      .fab_ready  (fab_drsp_ready),
      .core_valid (core_drsp_valid),
      .core_flit  (core_drsp_flit),
      .core_credit(core_drsp_credit)
  );

  kl_fab_ddat #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_ddat (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_dout_req  (slice_dout_req),
      .fab_dout_gnt    (fab_dout_gnt),
      .slice_dout_valid(slice_dout_valid),
      .slice_dout_dest (slice_dout_dest),
      .slice_dout_flit (slice_dout_flit),
      .dest_valid      ({stash_ddat_valid, core_ddat_valid}),
      .dest_flit       ({stash_ddat_flit, core_ddat_flit}),
      .dest_credit     ({stash_ddat_credit, core_ddat_credit})
  );

endmodule
