// Maintenance engine control

module kl_mnt #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    init_done,
    regs_mnt_op,
    regs_mnt_scope,
    regs_mnt_set,
    regs_mnt_way,
    regs_mnt_slice,
    regs_mnt_first,
    regs_mnt_last,
    regs_mnt_start,
    regs_mnt_done_clear,
    mnt_refuse,
    mnt_busy,
    mnt_done,
    mnt_done_event,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_scope,
    mnt_req_set,
    mnt_req_way,
    mnt_req_first,
    mnt_req_last,
    slice_mnt_done
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_regmap.vh"

  localparam integer SLICES_INT = NUM_SLICES;
  localparam integer SETS_INT = NUM_SETS;
  localparam integer WAYS_INT = NUM_WAYS;
  localparam [MNT_SLICE_W:0] SLICE_LIMIT = SLICES_INT[MNT_SLICE_W:0];
  localparam [MNT_SET_W:0] SET_LIMIT = SETS_INT[MNT_SET_W:0];
  localparam [MNT_WAY_W:0] WAY_LIMIT = WAYS_INT[MNT_WAY_W:0];
  localparam SLICE_IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // Fields of the start, checked while its APB transfer is decoded
  input wire [MNT_OP_W-1:0] regs_mnt_op;
  input wire [MNT_SCOPE_W-1:0] regs_mnt_scope;
  input wire [MNT_SET_W-1:0] regs_mnt_set;
  input wire [MNT_WAY_W-1:0] regs_mnt_way;
  input wire [MNT_SLICE_W-1:0] regs_mnt_slice;
  input wire [LINE_W-1:0] regs_mnt_first;
  input wire [LINE_W-1:0] regs_mnt_last;
  input wire regs_mnt_start;
  input wire regs_mnt_done_clear;
  output wire mnt_refuse;

  // Status
  output reg mnt_busy;
  output reg mnt_done;
  output reg mnt_done_event;

  // Operation to the slices
  output reg [NUM_SLICES-1:0] mnt_req_valid;
  output reg [MNT_OP_W-1:0] mnt_req_op;
  output reg [MNT_SCOPE_W-1:0] mnt_req_scope;
  output reg [SET_W-1:0] mnt_req_set;
  output reg [WAY_W-1:0] mnt_req_way;
  output reg [LINE_W-1:0] mnt_req_first;
  output reg [LINE_W-1:0] mnt_req_last;
  input wire [NUM_SLICES-1:0] slice_mnt_done;

  reg [NUM_SLICES-1:0] pending_q;
  wire [NUM_SLICES-1:0] pending_next = pending_q & ~slice_mnt_done;

  // Refuse a start that cannot run
  wire op_reserved = regs_mnt_op == {MNT_OP_W{1'b0}};
  wire scope_reserved = regs_mnt_scope == {MNT_SCOPE_W{1'b1}};
  wire setway_bad = (regs_mnt_scope == MNT_SCOPE_SETWAY) &&
      (({1'b0, regs_mnt_slice} >= SLICE_LIMIT) || ({1'b0, regs_mnt_set} >= SET_LIMIT) ||
       ({1'b0, regs_mnt_way} >= WAY_LIMIT));
  wire range_bad = (regs_mnt_scope == MNT_SCOPE_RANGE) && (regs_mnt_last < regs_mnt_first);

  assign mnt_refuse = mnt_busy | ~init_done | op_reserved | scope_reserved | setway_bad | range_bad;

  // Slices that take part
  wire [SLICE_IDX_W-1:0] named_slice = regs_mnt_slice[SLICE_IDX_W-1:0];
  wire [NUM_SLICES-1:0] named_onehot = {{(NUM_SLICES - 1) {1'b0}}, 1'b1} << named_slice;
  wire [NUM_SLICES-1:0] start_slices = (regs_mnt_scope == MNT_SCOPE_SETWAY) ? named_onehot :
      {NUM_SLICES{1'b1}};

  // Start, collect the slices' finishes and report done. Done is judged on
  // the pending set after this cycle's finishes, to report it a cycle sooner.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_busy <= 1'b0;
      mnt_done <= 1'b0;
      mnt_done_event <= 1'b0;
      mnt_req_valid <= {NUM_SLICES{1'b0}};
      pending_q <= {NUM_SLICES{1'b0}};
    end else begin
      mnt_req_valid  <= {NUM_SLICES{1'b0}};
      mnt_done_event <= 1'b0;
      if (regs_mnt_start) begin
        mnt_busy <= 1'b1;
        mnt_done <= 1'b0;
        mnt_req_valid <= start_slices;
        pending_q <= start_slices;
      end else if (mnt_busy) begin
        pending_q <= pending_next;
        if (pending_next == {NUM_SLICES{1'b0}}) begin
          mnt_busy <= 1'b0;
          mnt_done <= 1'b1;
          mnt_done_event <= 1'b1;
        end
      end else if (regs_mnt_done_clear) begin
        mnt_done <= 1'b0;
      end
    end
  end

  // Hold the operation's fields for the slices
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_req_op <= {MNT_OP_W{1'b0}};
      mnt_req_scope <= {MNT_SCOPE_W{1'b0}};
      mnt_req_set <= {SET_W{1'b0}};
      mnt_req_way <= {WAY_W{1'b0}};
      mnt_req_first <= {LINE_W{1'b0}};
      mnt_req_last <= {LINE_W{1'b0}};
    end else if (regs_mnt_start) begin
      mnt_req_op <= regs_mnt_op;
      mnt_req_scope <= regs_mnt_scope;
      mnt_req_set <= regs_mnt_set[SET_W-1:0];
      mnt_req_way <= regs_mnt_way[WAY_W-1:0];
      mnt_req_first <= regs_mnt_first;
      mnt_req_last <= regs_mnt_last;
    end
  end

endmodule
