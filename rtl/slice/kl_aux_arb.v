// Aux source arbiter

module kl_aux_arb #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_line,
    mnt_req_way,
    mnt_req_probe,
    arb_mnt_ready,
    stash_req_valid,
    stash_req_op,
    stash_req_line,
    stash_req_cls,
    arb_stash_ready,
    scrub_req_valid,
    scrub_req_op,
    scrub_req_line,
    scrub_req_way,
    scrub_req_probe,
    arb_scrub_ready,
    aux_req_valid,
    aux_req_src,
    aux_req_op,
    aux_req_line,
    aux_req_cls,
    aux_req_way,
    aux_req_probe,
    aux_req_urgent,
    ing_aux_ready
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  // Cycles scrub may wait before it goes ahead of core requests
  localparam AGE_W = 8;
  localparam [AGE_W-1:0] SCRUB_AGE_LIMIT = 8'd128;

  input wire clk;
  input wire rst_n;

  // Maintenance walker
  input wire mnt_req_valid;
  input wire [OP_W-1:0] mnt_req_op;
  input wire [LINE_W-1:0] mnt_req_line;
  input wire [WAY_W-1:0] mnt_req_way;
  input wire mnt_req_probe;
  output wire arb_mnt_ready;

  // Stash queue
  input wire stash_req_valid;
  input wire [OP_W-1:0] stash_req_op;
  input wire [LINE_W-1:0] stash_req_line;
  input wire [CLS_W-1:0] stash_req_cls;
  output wire arb_stash_ready;

  // Patrol scrub
  input wire scrub_req_valid;
  input wire [OP_W-1:0] scrub_req_op;
  input wire [LINE_W-1:0] scrub_req_line;
  input wire [WAY_W-1:0] scrub_req_way;
  input wire scrub_req_probe;
  output wire arb_scrub_ready;

  // Ingress aux slot
  output wire aux_req_valid;
  output wire [SRC_W-1:0] aux_req_src;
  output wire [OP_W-1:0] aux_req_op;
  output wire [LINE_W-1:0] aux_req_line;
  output wire [CLS_W-1:0] aux_req_cls;
  output wire [WAY_W-1:0] aux_req_way;
  output wire aux_req_probe;
  output wire aux_req_urgent;
  input wire ing_aux_ready;

  reg stash_turn_q;
  reg [AGE_W-1:0] scrub_age_q;

  // Alternate maintenance and stash; scrub goes first only once it has aged
  wire scrub_urgent = scrub_req_valid & (scrub_age_q >= SCRUB_AGE_LIMIT);
  wire pick_stash = ~scrub_urgent & stash_req_valid & (stash_turn_q | ~mnt_req_valid);
  wire pick_mnt = ~scrub_urgent & mnt_req_valid & ~pick_stash;
  wire pick_scrub = scrub_req_valid & ~pick_stash & ~pick_mnt;

  assign aux_req_valid = pick_stash | pick_mnt | pick_scrub;
  assign aux_req_src = pick_stash ? SRC_STASH : (pick_mnt ? SRC_MNT : SRC_SCRUB);
  assign aux_req_op = pick_stash ? stash_req_op : (pick_mnt ? mnt_req_op : scrub_req_op);
  assign aux_req_line = pick_stash ? stash_req_line : (pick_mnt ? mnt_req_line : scrub_req_line);
  assign aux_req_cls = pick_stash ? stash_req_cls : {CLS_W{1'b0}};
  assign aux_req_way = pick_mnt ? mnt_req_way : (pick_scrub ? scrub_req_way : {WAY_W{1'b0}});
  assign aux_req_probe = (pick_mnt & mnt_req_probe) | (pick_scrub & scrub_req_probe);
  assign aux_req_urgent = scrub_urgent;

  assign arb_mnt_ready = ing_aux_ready & pick_mnt;
  assign arb_stash_ready = ing_aux_ready & pick_stash;
  assign arb_scrub_ready = ing_aux_ready & pick_scrub;

  // Track the turn and how long scrub has waited
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_turn_q <= 1'b0;
      scrub_age_q  <= {AGE_W{1'b0}};
    end else begin
      if (arb_stash_ready) begin
        stash_turn_q <= 1'b0;
      end else if (arb_mnt_ready) begin
        stash_turn_q <= 1'b1;
      end
      if (!scrub_req_valid || arb_scrub_ready) begin
        scrub_age_q <= {AGE_W{1'b0}};
      end else if (!scrub_urgent) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
    end
  end

endmodule
