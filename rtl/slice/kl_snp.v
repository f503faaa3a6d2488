// Snoop engine

module kl_snp #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    trk_snp_job_valid,
    trk_snp_job_trk,
    trk_snp_job_op,
    trk_snp_job_line,
    trk_snp_job_mask,
    trk_snp_job_backinv,
    snp_job_ready,
    slice_snp_valid,
    slice_snp_core,
    slice_snp_flit,
    fab_snp_ready,
    ursp_snp_valid,
    ursp_flit,
    ursp_core,
    snp_done_valid,
    snp_done_trk,
    snp_done_data,
    snp_done_keep,
    snp_ev_snoop,
    snp_ev_backinv,
    snp_err_valid,
    snp_err_type,
    snp_err_set,
    snp_err_way,
    snp_err_line,
    snp_err_syn
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_err_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2:0] cfg_slice_id;

  // Jobs from the trackers
  input wire trk_snp_job_valid;
  input wire [TRK_W-1:0] trk_snp_job_trk;
  input wire [SNP_OP_W-1:0] trk_snp_job_op;
  input wire [LINE_W-1:0] trk_snp_job_line;
  input wire [NUM_CORES-1:0] trk_snp_job_mask;
  input wire trk_snp_job_backinv;
  output wire snp_job_ready;

  // SNP down
  output wire slice_snp_valid;
  output wire [3:0] slice_snp_core;
  output wire [SNP_W-1:0] slice_snp_flit;
  input wire fab_snp_ready;

  // Snoop responses
  input wire ursp_snp_valid;
  input wire [URSP_W-1:0] ursp_flit;
  input wire [CORE_W-1:0] ursp_core;
  output reg snp_done_valid;
  output reg [TRK_W-1:0] snp_done_trk;
  output reg snp_done_data;
  output reg [NUM_CORES-1:0] snp_done_keep;

  // Events and errors
  output reg snp_ev_snoop;
  output reg snp_ev_backinv;
  output reg snp_err_valid;
  output reg [ERR_TYPE_W-1:0] snp_err_type;
  output reg [SET_W-1:0] snp_err_set;
  output reg [WAY_W-1:0] snp_err_way;
  output reg [LINE_W-1:0] snp_err_line;
  output reg [ERR_SYN_W-1:0] snp_err_syn;

  localparam [NUM_CORES-1:0] CORE_ONE = {{(NUM_CORES - 1) {1'b0}}, 1'b1};

  integer i;

  // Job table, one job per tracker
  reg [LINE_W-1:0] job_line[0:TRK_NUM-1];
  reg [SNP_OP_W-1:0] job_op[0:TRK_NUM-1];
  reg [TRK_NUM-1:0] job_backinv;
  reg [NUM_CORES-1:0] job_mask[0:TRK_NUM-1];
  reg [NUM_CORES-1:0] job_left[0:TRK_NUM-1];
  reg [NUM_CORES-1:0] job_keep[0:TRK_NUM-1];
  reg [TRK_NUM-1:0] job_data;
  reg [TRK_NUM-1:0] job_busy;
  reg [TRK_NUM-1:0] job_empty;

  // Trackers waiting for their snoops to be sent
  wire queue_full;
  wire queue_empty;
  wire [TRK_W-1:0] queue_head;
  wire [$clog2(TRK_NUM+1)-1:0] queue_count;
  wire job_take = trk_snp_job_valid & snp_job_ready;
  wire job_none = ~|trk_snp_job_mask;
  wire queue_push = job_take & ~job_none;
  reg queue_pop;

  assign snp_job_ready = ~queue_full;

  kl_lib_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(TRK_NUM)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(trk_snp_job_trk),
      .pop(queue_pop),
      .pop_data(queue_head),
      .full(queue_full),
      .empty(queue_empty),
      .count(queue_count)
  );

  // Snoop being sent
  reg cur_valid;
  reg [TRK_W-1:0] cur_trk;
  reg [NUM_CORES-1:0] cur_mask;
  reg [LINE_W-1:0] cur_line;
  reg [SNP_OP_W-1:0] cur_op;
  reg cur_backinv;

  wire cur_found;
  wire [CORE_W-1:0] cur_core;
  wire [NUM_CORES-1:0] cur_bit;

  kl_lib_ffs #(
      .N(NUM_CORES)
  ) u_core_ffs (
      .req(cur_mask),
      .found(cur_found),
      .idx(cur_core),
      .onehot(cur_bit)
  );

  wire snp_fire = cur_valid & fab_snp_ready;
  wire cur_last = (cur_mask & ~cur_bit) == {NUM_CORES{1'b0}};

  always @* queue_pop = ~queue_empty & (~cur_valid | (snp_fire & cur_last));

  assign slice_snp_valid = cur_valid;
  assign slice_snp_core = {{(4 - CORE_W) {1'b0}}, cur_core};
  assign slice_snp_flit[SNP_OP_LSB+:SNP_OP_W] = cur_op;
  assign slice_snp_flit[SNP_SLICE_LSB+:MSG_SLICE_W] = cfg_slice_id;
  assign slice_snp_flit[SNP_TRK_LSB+:MSG_TRK_W] = cur_trk;
  assign slice_snp_flit[SNP_LINE_LSB+:MSG_LINE_W] = cur_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_trk <= {TRK_W{1'b0}};
      cur_mask <= {NUM_CORES{1'b0}};
      cur_line <= {LINE_W{1'b0}};
      cur_op <= {SNP_OP_W{1'b0}};
      cur_backinv <= 1'b0;
    end else if (queue_pop) begin
      cur_valid <= 1'b1;
      cur_trk <= queue_head;
      cur_mask <= job_mask[queue_head];
      cur_line <= job_line[queue_head];
      cur_op <= job_op[queue_head];
      cur_backinv <= job_backinv[queue_head];
    end else if (snp_fire) begin
      cur_mask <= cur_mask & ~cur_bit;
      if (cur_last) cur_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ev_snoop   <= 1'b0;
      snp_ev_backinv <= 1'b0;
    end else begin
      snp_ev_snoop   <= snp_fire;
      snp_ev_backinv <= snp_fire & cur_backinv;
    end
  end

  // Register each response before the job lookup, which costs a cycle of
  // snoop latency but keeps the fabric input off the 64-job match. A job is
  // busy until its last response has been taken, so no job is taken for the
  // tracker of a response held here.
  reg rsp_valid_q;
  reg [TRK_W-1:0] rsp_trk_q;
  reg [CORE_W-1:0] rsp_core_q;
  reg [NUM_CORES-1:0] rsp_bit_q;
  reg rsp_data_q;
  reg rsp_shared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q  <= 1'b0;
      rsp_trk_q    <= {TRK_W{1'b0}};
      rsp_core_q   <= {CORE_W{1'b0}};
      rsp_bit_q    <= {NUM_CORES{1'b0}};
      rsp_data_q   <= 1'b0;
      rsp_shared_q <= 1'b0;
    end else begin
      rsp_valid_q  <= ursp_snp_valid;
      rsp_trk_q    <= ursp_flit[URSP_TRK_LSB+:MSG_TRK_W];
      rsp_core_q   <= ursp_core;
      rsp_bit_q    <= CORE_ONE << ursp_core;
      rsp_data_q   <= ursp_flit[URSP_DATA_BIT];
      rsp_shared_q <= ursp_flit[URSP_SHARED_BIT];
    end
  end

  // Match responses against the cores still owing one
  wire rsp_ok = rsp_valid_q & job_busy[rsp_trk_q] & |(job_left[rsp_trk_q] & rsp_bit_q);
  wire rsp_bad = rsp_valid_q & ~rsp_ok;
  wire rsp_last = rsp_ok & ((job_left[rsp_trk_q] & ~rsp_bit_q) == {NUM_CORES{1'b0}});

  // A job without cores completes when no response completes one
  wire empty_found;
  wire [TRK_W-1:0] empty_idx;
  wire [TRK_NUM-1:0] empty_bit;

  // The completion of an empty job waits on the response of the cycle, so
  // its flag is cleared one cycle later from a register. The search already
  // leaves the cleared job out in that cycle.
  reg empty_done_q;
  reg [TRK_NUM-1:0] empty_bit_q;
  wire [TRK_NUM-1:0] job_empty_now = job_empty & ~(empty_done_q ? empty_bit_q : {TRK_NUM{1'b0}});

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_empty_ffs (
      .req(job_empty_now),
      .found(empty_found),
      .idx(empty_idx),
      .onehot(empty_bit)
  );

  wire empty_done = empty_found & ~rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_done_q <= 1'b0;
      empty_bit_q  <= {TRK_NUM{1'b0}};
    end else begin
      empty_done_q <= empty_done;
      empty_bit_q  <= empty_bit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_backinv <= {TRK_NUM{1'b0}};
      job_data <= {TRK_NUM{1'b0}};
      job_busy <= {TRK_NUM{1'b0}};
      job_empty <= {TRK_NUM{1'b0}};
      for (i = 0; i < TRK_NUM; i = i + 1) begin
        job_line[i] <= {LINE_W{1'b0}};
        job_op[i]   <= {SNP_OP_W{1'b0}};
        job_mask[i] <= {NUM_CORES{1'b0}};
        job_left[i] <= {NUM_CORES{1'b0}};
        job_keep[i] <= {NUM_CORES{1'b0}};
      end
    end else begin
      job_empty <= job_empty_now;
      if (job_take) begin
        job_line[trk_snp_job_trk] <= trk_snp_job_line;
        job_op[trk_snp_job_trk] <= trk_snp_job_op;
        job_backinv[trk_snp_job_trk] <= trk_snp_job_backinv;
        job_mask[trk_snp_job_trk] <= trk_snp_job_mask;
        job_left[trk_snp_job_trk] <= trk_snp_job_mask;
        job_keep[trk_snp_job_trk] <= {NUM_CORES{1'b0}};
        job_data[trk_snp_job_trk] <= 1'b0;
        job_busy[trk_snp_job_trk] <= ~job_none;
        job_empty[trk_snp_job_trk] <= job_none;
      end
      if (rsp_ok) begin
        job_left[rsp_trk_q] <= job_left[rsp_trk_q] & ~rsp_bit_q;
        if (rsp_shared_q) job_keep[rsp_trk_q] <= job_keep[rsp_trk_q] | rsp_bit_q;
        if (rsp_data_q) job_data[rsp_trk_q] <= 1'b1;
        if (rsp_last) job_busy[rsp_trk_q] <= 1'b0;
      end
    end
  end

  // Completion to the tracker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_done_valid <= 1'b0;
      snp_done_trk   <= {TRK_W{1'b0}};
      snp_done_data  <= 1'b0;
      snp_done_keep  <= {NUM_CORES{1'b0}};
    end else begin
      snp_done_valid <= rsp_last | empty_done;
      if (rsp_last) begin
        snp_done_trk  <= rsp_trk_q;
        snp_done_data <= job_data[rsp_trk_q] | rsp_data_q;
        snp_done_keep <= job_keep[rsp_trk_q] | (rsp_shared_q ? rsp_bit_q : {NUM_CORES{1'b0}});
      end else begin
        snp_done_trk  <= empty_idx;
        snp_done_data <= 1'b0;
        snp_done_keep <= {NUM_CORES{1'b0}};
      end
    end
  end

  // Unexpected responses, logged with the core and the protocol kind
  localparam [3:0] PROTO_SNP_RESP = 4'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_err_valid <= 1'b0;
      snp_err_type  <= ERR_NONE;
      snp_err_set   <= {SET_W{1'b0}};
      snp_err_way   <= {WAY_W{1'b0}};
      snp_err_line  <= {LINE_W{1'b0}};
      snp_err_syn   <= {ERR_SYN_W{1'b0}};
    end else begin
      snp_err_valid <= rsp_bad;
      snp_err_type  <= ERR_PROTOCOL;
      snp_err_set   <= {SET_W{1'b0}};
      snp_err_way   <= {WAY_W{1'b0}};
      snp_err_line  <= {LINE_W{1'b0}};
      snp_err_syn   <= {{(4 - CORE_W) {1'b0}}, rsp_core_q, PROTO_SNP_RESP};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = ^{queue_count, cur_found, ursp_flit[URSP_OP_LSB],
                          ursp_flit[URSP_SLICE_LSB+:MSG_SLICE_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
