// Slice maintenance walker

module kl_mnt_walk #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_scope,
    mnt_req_set,
    mnt_req_way,
    mnt_req_first,
    mnt_req_last,
    walk_req_valid,
    walk_req_op,
    walk_req_line,
    walk_req_way,
    walk_req_probe,
    walk_req_ready,
    snp_free,
    pipe_mnt_valid_p4,
    pipe_mnt_retry_p4,
    pipe_mnt_src_p4,
    pipe_mnt_line_p4,
    pipe_mnt_way_p4,
    trk_mnt_active,
    evb_busy,
    evb_free_valid,
    evb_free_idx,
    mnt_range_valid,
    mnt_range_first,
    mnt_range_last,
    walk_busy,
    slice_mnt_done
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"
  `include "kl_regmap.vh"

  localparam GROUP_W = LINE_W - SLICE_BITS;
  localparam integer LINES_INT = NUM_SETS * NUM_WAYS;
  localparam [GROUP_W-1:0] LINES = {{(GROUP_W - 32) {1'b0}}, LINES_INT[31:0]};
  localparam integer LAST_SET_INT = NUM_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INT[SET_W-1:0];
  localparam integer LAST_WAY_INT = NUM_WAYS - 1;
  localparam [WAY_W-1:0] LAST_WAY = LAST_WAY_INT[WAY_W-1:0];

  // Retry queue, sized for every probe that can be in flight
  localparam RQ_DEPTH = 8;
  localparam RQ_W = $clog2(RQ_DEPTH + 1);
  localparam RQ_ENTRY_W = LINE_W + WAY_W;

  localparam PH_W = 3;
  localparam [PH_W-1:0] PH_IDLE = 3'd0;
  localparam [PH_W-1:0] PH_SETUP = 3'd1;
  localparam [PH_W-1:0] PH_WALK = 3'd2;
  localparam [PH_W-1:0] PH_DRAIN = 3'd3;
  localparam [PH_W-1:0] PH_EVB = 3'd4;

  localparam MODE_W = 2;
  localparam [MODE_W-1:0] MODE_ONE = 2'd0;
  localparam [MODE_W-1:0] MODE_WAYS = 2'd1;
  localparam [MODE_W-1:0] MODE_LINES = 2'd2;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // Builds with fewer than eight slices use only the low bits
  input wire [2:0] cfg_slice_id;
  // verilator lint_on UNUSEDSIGNAL

  // Operation from the top-level engine
  input wire mnt_req_valid;
  input wire [MNT_OP_W-1:0] mnt_req_op;
  input wire [MNT_SCOPE_W-1:0] mnt_req_scope;
  input wire [SET_W-1:0] mnt_req_set;
  input wire [WAY_W-1:0] mnt_req_way;
  input wire [LINE_W-1:0] mnt_req_first;
  input wire [LINE_W-1:0] mnt_req_last;

  // Line operations toward ingress
  output wire walk_req_valid;
  output wire [OP_W-1:0] walk_req_op;
  output wire [LINE_W-1:0] walk_req_line;
  output wire [WAY_W-1:0] walk_req_way;
  output wire walk_req_probe;
  input wire walk_req_ready;
  input wire snp_free;

  // Probe results
  input wire pipe_mnt_valid_p4;
  input wire pipe_mnt_retry_p4;
  input wire [SRC_W-1:0] pipe_mnt_src_p4;
  input wire [LINE_W-1:0] pipe_mnt_line_p4;
  input wire [WAY_W-1:0] pipe_mnt_way_p4;

  // Completion
  input wire trk_mnt_active;
  input wire [EVB_NUM-1:0] evb_busy;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  output wire mnt_range_valid;
  output wire [LINE_W-1:0] mnt_range_first;
  output wire [LINE_W-1:0] mnt_range_last;
  output reg slice_mnt_done;
  output wire walk_busy;

  // Place a slice's line of an aligned group, as the slice hash folds it
  function [LINE_W-1:0] group_line;
    input [GROUP_W-1:0] group;
    input [SLICE_W-1:0] slice_id;
    reg [SLICE_W-1:0] fold;
    integer i;
    begin
      fold = slice_id;
      for (i = 0; i < GROUP_W; i = i + 1) begin
        fold[i%SLICE_W] = fold[i%SLICE_W] ^ group[i];
      end
      group_line = {LINE_W{1'b0}};
      for (i = 0; i < GROUP_W; i = i + 1) begin
        group_line[i+SLICE_BITS] = group[i];
      end
      for (i = 0; i < SLICE_BITS; i = i + 1) begin
        group_line[i] = fold[i];
      end
    end
  endfunction

  reg [PH_W-1:0] phase_q;
  reg [MODE_W-1:0] mode_q;
  reg [MNT_OP_W-1:0] op_q;
  reg [MNT_SCOPE_W-1:0] scope_q;
  reg [LINE_W-1:0] first_q;
  reg [LINE_W-1:0] last_q;
  reg [SET_W-1:0] set_q;
  reg [WAY_W-1:0] way_q;
  reg [GROUP_W-1:0] group_q;
  reg [GROUP_W-1:0] group_last_q;
  reg [GROUP_W-1:0] group_before_last_q;
  reg [LINE_W-1:0] cursor_line_q;
  reg [OP_W-1:0] walk_op_q;
  reg group_skip_q;
  reg last_skip_q;
  reg walk_end_q;
  reg [2:0] inflight_q;
  reg accept_q;
  reg [EVB_NUM-1:0] evb_wait_q;

  // Retry queue
  reg [RQ_DEPTH*RQ_ENTRY_W-1:0] rq_data_q;
  reg [RQ_W-1:0] rq_count_q;
  reg probe_room_q;

  // Operation codes of this walk
  reg [OP_W-1:0] sw_op;
  reg [OP_W-1:0] addr_op;
  always @* begin
    case (op_q)
      MNT_OP_CLEAN: begin
        sw_op   = OP_SW_CLEAN;
        addr_op = OP_MNT_CLEAN;
      end
      MNT_OP_INV: begin
        sw_op   = OP_SW_INV;
        addr_op = OP_MNT_INV;
      end
      default: begin
        sw_op   = OP_SW_CLEAN_INV;
        addr_op = OP_MNT_CLEAN_INV;
      end
    endcase
  end

  assign walk_busy = phase_q != PH_IDLE;

  wire by_line = mode_q == MODE_LINES;
  wire cursor_skip = by_line & group_skip_q;

  // Offer a retry when a snoop-pool tracker is free, else the next probe
  wire rq_head_valid = rq_count_q != {RQ_W{1'b0}};
  wire [RQ_ENTRY_W-1:0] rq_head = rq_data_q[0+:RQ_ENTRY_W];
  wire probe_room = probe_room_q;
  wire offer_retry = rq_head_valid & snp_free;
  wire offer_probe = (phase_q == PH_WALK) & ~walk_end_q & ~cursor_skip & probe_room & ~offer_retry;

  assign walk_req_valid = offer_retry | offer_probe;
  assign walk_req_op = walk_op_q;
  assign walk_req_line = offer_retry ? rq_head[WAY_W+:LINE_W] : cursor_line_q;
  assign walk_req_way = offer_retry ? rq_head[0+:WAY_W] : way_q;
  assign walk_req_probe = ~offer_retry;

  wire take_probe = walk_req_ready & offer_probe;
  wire take_retry = walk_req_ready & offer_retry;
  wire advance = (phase_q == PH_WALK) & ~walk_end_q & (take_probe | cursor_skip);
  wire result_here = pipe_mnt_valid_p4 & (pipe_mnt_src_p4 == SRC_MNT);
  wire push_retry = result_here & pipe_mnt_retry_p4;

  // Count an entry as free in the cycle of its free pulse, a cycle before its
  // busy flag drops, to keep done close to the last write response
  wire [EVB_NUM-1:0] evb_freeing = evb_free_valid ?
      ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << evb_free_idx) : {EVB_NUM{1'b0}};

  // Range walks over every set and way act only inside the range
  assign mnt_range_valid = (phase_q != PH_IDLE) & (mode_q == MODE_WAYS) &
      (scope_q == MNT_SCOPE_RANGE);
  assign mnt_range_first = first_q;
  assign mnt_range_last = last_q;

  // Choose the walk: one way, every set and way, or the slice's lines of a
  // range when there are no more of them than ways in the slice
  wire [GROUP_W-1:0] first_group = first_q[LINE_W-1:SLICE_BITS];
  wire [GROUP_W-1:0] last_group = last_q[LINE_W-1:SLICE_BITS];
  wire [GROUP_W-1:0] group_span = last_group - first_group;
  wire range_small = group_span < LINES;
  wire [MODE_W-1:0] setup_mode = (scope_q == MNT_SCOPE_SETWAY) ? MODE_ONE :
      (((scope_q == MNT_SCOPE_RANGE) && range_small) ? MODE_LINES : MODE_WAYS);

  // Form the operation and the next line of the walk a cycle ahead, so that
  // they leave the walker from registers. Only the first and the last group
  // of a range can hold a line outside it, so both are checked at setup and
  // the groups between them are never skipped.
  wire [LINE_W-1:0] first_line = group_line(first_group, cfg_slice_id[SLICE_W-1:0]);
  wire [LINE_W-1:0] last_line = group_line(last_group, cfg_slice_id[SLICE_W-1:0]);
  wire [LINE_W-1:0] next_line = group_line(group_q + 1'b1, cfg_slice_id[SLICE_W-1:0]);
  wire [LINE_W-1:0] set_line = {{(LINE_W - SET_W) {1'b0}}, set_q} << SLICE_BITS;
  wire [LINE_W-1:0] next_set_line = {{(LINE_W - SET_W) {1'b0}}, set_q + 1'b1} << SLICE_BITS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_op_q <= OP_SW_CLEAN;
      group_before_last_q <= {GROUP_W{1'b0}};
      cursor_line_q <= {LINE_W{1'b0}};
      group_skip_q <= 1'b0;
      last_skip_q <= 1'b0;
    end else if (phase_q == PH_SETUP) begin
      walk_op_q <= (setup_mode == MODE_LINES) ? addr_op : sw_op;
      group_before_last_q <= last_group - 1'b1;
      group_skip_q <= (first_line < first_q) | (first_line > last_q);
      last_skip_q <= (last_line < first_q) | (last_line > last_q);
      case (setup_mode)
        MODE_ONE: cursor_line_q <= set_line;
        MODE_LINES: cursor_line_q <= first_line;
        default: cursor_line_q <= {LINE_W{1'b0}};
      endcase
    end else if (advance) begin
      if (by_line) begin
        cursor_line_q <= next_line;
        group_skip_q  <= (group_q == group_before_last_q) & last_skip_q;
      end else begin
        cursor_line_q <= next_set_line;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      mode_q <= MODE_ONE;
      op_q <= MNT_OP_CLEAN;
      scope_q <= MNT_SCOPE_SETWAY;
      first_q <= {LINE_W{1'b0}};
      last_q <= {LINE_W{1'b0}};
      set_q <= {SET_W{1'b0}};
      way_q <= {WAY_W{1'b0}};
      group_q <= {GROUP_W{1'b0}};
      group_last_q <= {GROUP_W{1'b0}};
      walk_end_q <= 1'b0;
      evb_wait_q <= {EVB_NUM{1'b0}};
      slice_mnt_done <= 1'b0;
    end else begin
      slice_mnt_done <= 1'b0;
      case (phase_q)
        PH_IDLE: begin
          if (mnt_req_valid) begin
            phase_q <= PH_SETUP;
            op_q <= mnt_req_op;
            scope_q <= mnt_req_scope;
            first_q <= mnt_req_first;
            last_q <= mnt_req_last;
            set_q <= mnt_req_set;
            way_q <= mnt_req_way;
            walk_end_q <= 1'b0;
          end
        end
        PH_SETUP: begin
          phase_q <= PH_WALK;
          group_q <= first_group;
          group_last_q <= last_group;
          mode_q <= setup_mode;
          if (setup_mode == MODE_WAYS) begin
            set_q <= {SET_W{1'b0}};
            way_q <= {WAY_W{1'b0}};
          end
        end
        PH_WALK: begin
          if (walk_end_q) begin
            phase_q <= PH_DRAIN;
          end else if (advance) begin
            // Step through sets first, so that neighbouring lookups meet no
            // set interlock
            case (mode_q)
              MODE_ONE: walk_end_q <= 1'b1;
              MODE_LINES: begin
                group_q <= group_q + 1'b1;
                if (group_q == group_last_q) walk_end_q <= 1'b1;
              end
              default: begin
                set_q <= set_q + 1'b1;
                if (set_q == LAST_SET) begin
                  way_q <= way_q + 1'b1;
                  if (way_q == LAST_WAY) walk_end_q <= 1'b1;
                end
              end
            endcase
          end
        end
        PH_DRAIN: begin
          // Every line operation has retired: snapshot the eviction buffer
          if ((inflight_q == 3'd0) && !rq_head_valid && !trk_mnt_active && !accept_q) begin
            if (op_q == MNT_OP_INV) begin
              phase_q <= PH_IDLE;
              slice_mnt_done <= 1'b1;
            end else begin
              phase_q <= PH_EVB;
              evb_wait_q <= evb_busy;
            end
          end
        end
        default: begin
          if ((evb_wait_q & evb_busy & ~evb_freeing) == {EVB_NUM{1'b0}}) begin
            phase_q <= PH_IDLE;
            slice_mnt_done <= 1'b1;
          end
          evb_wait_q <= evb_wait_q & evb_busy;
        end
      endcase
    end
  end

  // Count probes between admission and their result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 3'd0;
      accept_q   <= 1'b0;
    end else begin
      inflight_q <= inflight_q + {2'd0, take_probe} - {2'd0, result_here};
      accept_q   <= take_probe | take_retry;
    end
  end

  // Keep the room test of the next cycle in a register, so that the offer
  // does not wait for an adder. Probes in flight and queued retries move by at
  // most one in a cycle, so the test is formed for each move and chosen by the
  // take signals, which settle late.
  localparam [RQ_W:0] ROOM_UP = RQ_DEPTH - 2;
  localparam [RQ_W:0] ROOM_SAME = RQ_DEPTH - 1;
  localparam [RQ_W:0] ROOM_DOWN = RQ_DEPTH;
  wire [RQ_W:0] room_base = {{(RQ_W - 2) {1'b0}}, inflight_q} + {1'b0, rq_count_q} -
      {{RQ_W{1'b0}}, result_here & ~push_retry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_room_q <= 1'b1;
    end else if (take_probe) begin
      probe_room_q <= room_base < ROOM_UP;
    end else if (take_retry) begin
      probe_room_q <= room_base < ROOM_DOWN;
    end else begin
      probe_room_q <= room_base < ROOM_SAME;
    end
  end

  // Queue probes that need a tracker or found their way owned
  wire [RQ_W-1:0] rq_kept = rq_count_q - {{(RQ_W - 1) {1'b0}}, take_retry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_count_q <= {RQ_W{1'b0}};
    end else begin
      rq_count_q <= rq_kept + {{(RQ_W - 1) {1'b0}}, push_retry};
    end
  end

  genvar k;
  generate
    for (k = 0; k < RQ_DEPTH; k = k + 1) begin : g_rq
      localparam [RQ_W-1:0] SLOT = k;
      wire [RQ_ENTRY_W-1:0] next_up = (k + 1 < RQ_DEPTH) ?
          rq_data_q[((k+1)%RQ_DEPTH)*RQ_ENTRY_W+:RQ_ENTRY_W] : {RQ_ENTRY_W{1'b0}};

      always @(posedge clk) begin
        if (push_retry && (rq_kept == SLOT)) begin
          rq_data_q[k*RQ_ENTRY_W+:RQ_ENTRY_W] <= {pipe_mnt_line_p4, pipe_mnt_way_p4};
        end else if (take_retry) begin
          rq_data_q[k*RQ_ENTRY_W+:RQ_ENTRY_W] <= next_up;
        end
      end
    end
  endgenerate

endmodule
