// Slice patrol scrub

module kl_scrub #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_scrub_enable,
    cfg_scrub_interval,
    scrub_req_valid,
    scrub_req_op,
    scrub_req_line,
    scrub_req_way,
    scrub_req_probe,
    scrub_req_ready,
    snp_free,
    trk_scrub_active,
    walk_busy,
    pipe_mnt_valid_p4,
    pipe_mnt_retry_p4,
    pipe_mnt_src_p4
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  localparam INTERVAL_W = 16;
  localparam integer LAST_SET_INT = NUM_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INT[SET_W-1:0];

  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_PROBE = 2'd1;
  localparam [ST_W-1:0] ST_LOOKUP = 2'd2;
  localparam [ST_W-1:0] ST_RETRY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire cfg_scrub_enable;
  input wire [INTERVAL_W-1:0] cfg_scrub_interval;

  // Line operations toward ingress
  output wire scrub_req_valid;
  output wire [OP_W-1:0] scrub_req_op;
  output wire [LINE_W-1:0] scrub_req_line;
  output wire [WAY_W-1:0] scrub_req_way;
  output wire scrub_req_probe;
  input wire scrub_req_ready;
  input wire snp_free;
  input wire trk_scrub_active;
  input wire walk_busy;

  // Probe results
  input wire pipe_mnt_valid_p4;
  input wire pipe_mnt_retry_p4;
  input wire [SRC_W-1:0] pipe_mnt_src_p4;

  reg [ST_W-1:0] state_q;
  reg [INTERVAL_W-1:0] wait_q;
  reg [SET_W-1:0] set_q;
  reg [WAY_W-1:0] way_q;

  wire result_here = pipe_mnt_valid_p4 & (pipe_mnt_src_p4 == SRC_SCRUB);
  wire interval_over = wait_q >= cfg_scrub_interval;

  // Keep one scrub tracker at a time, so one correction is in flight. Take
  // none while maintenance runs, which then keeps both snoop-driven trackers.
  assign scrub_req_valid = (state_q == ST_PROBE) |
      ((state_q == ST_RETRY) & snp_free & ~trk_scrub_active & ~walk_busy);
  assign scrub_req_op = OP_SCRUB;
  assign scrub_req_line = {{(LINE_W - SET_W) {1'b0}}, set_q} << SLICE_BITS;
  assign scrub_req_way = way_q;
  assign scrub_req_probe = state_q == ST_PROBE;

  wire step_done = ((state_q == ST_LOOKUP) & result_here & ~pipe_mnt_retry_p4) |
      ((state_q == ST_RETRY) & scrub_req_ready);

  // Walk sets first, then ways
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      wait_q  <= {INTERVAL_W{1'b0}};
      set_q   <= {SET_W{1'b0}};
      way_q   <= {WAY_W{1'b0}};
    end else begin
      if (state_q == ST_IDLE && cfg_scrub_enable && interval_over) begin
        wait_q <= {INTERVAL_W{1'b0}};
      end else if (!interval_over) begin
        wait_q <= wait_q + 1'b1;
      end
      case (state_q)
        ST_IDLE:   if (cfg_scrub_enable && interval_over) state_q <= ST_PROBE;
        ST_PROBE:  if (scrub_req_ready) state_q <= ST_LOOKUP;
        ST_LOOKUP: if (result_here) state_q <= pipe_mnt_retry_p4 ? ST_RETRY : ST_IDLE;
        default:   if (scrub_req_ready) state_q <= ST_IDLE;
      endcase
      if (step_done) begin
        set_q <= set_q + 1'b1;
        if (set_q == LAST_SET) way_q <= way_q + 1'b1;
      end
    end
  end

endmodule
