// APB register block

module kl_regs #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     apb_psel,
    input  wire                     apb_penable,
    input  wire                     apb_pwrite,
    input  wire [             15:0] apb_paddr,
    input  wire [             31:0] apb_pwdata,
    input  wire [              3:0] apb_pstrb,
    input  wire [              2:0] apb_pprot,
    output wire                     apb_pready,
    output wire [             31:0] apb_prdata,
    output wire                     apb_pslverr,
    output wire                     irq,
    output wire [  16*NUM_WAYS-1:0] cfg_way_mask,
    output wire [         16*7-1:0] cfg_quota,
    output wire [              3:0] cfg_stash_class,
    output wire [              4:0] cfg_epoch_log2,
    output wire                     cfg_scrub_enable,
    output wire [             15:0] cfg_scrub_interval,
    output wire [        16*15-1:0] cfg_mbw,
    output reg  [   NUM_SLICES-1:0] regs_req_valid,
    output reg                      regs_req_write,
    output reg  [              7:0] regs_req_addr,
    output reg  [             31:0] regs_req_wdata,
    input  wire [   NUM_SLICES-1:0] slice_regs_ack,
    input  wire [NUM_SLICES*32-1:0] slice_regs_rdata,
    input  wire [   NUM_SLICES-1:0] slice_regs_err,
    input  wire [   NUM_SLICES-1:0] slice_init_done,
    input  wire [   NUM_SLICES-1:0] slice_err_event,
    output wire [              1:0] regs_mnt_op,
    output wire [              1:0] regs_mnt_scope,
    output wire [             15:0] regs_mnt_set,
    output wire [              3:0] regs_mnt_way,
    output wire [              2:0] regs_mnt_slice,
    output wire [             37:0] regs_mnt_first,
    output wire [             37:0] regs_mnt_last,
    output wire                     regs_mnt_start,
    output wire                     regs_mnt_done_clear,
    output wire                     regs_init_done,
    input  wire                     mnt_refuse,
    input  wire                     mnt_busy,
    input  wire                     mnt_done,
    input  wire                     mnt_done_event
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"
  `include "kl_regmap.vh"

  // Transfer states
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_SLICE = 2'd1;
  localparam [ST_W-1:0] ST_DONE = 2'd2;

  // Slice answers that take longer than this end with an error
  localparam TIMEOUT_W = 4;
  localparam [TIMEOUT_W-1:0] TIMEOUT_LAST = 4'd14;

  localparam SLICE_IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam WINDOW_W = 6;
  localparam [WINDOW_W-1:0] WINDOW_FIRST = REG_SLICE_BASE[15:10];
  localparam integer WINDOW_COUNT_INT = NUM_SLICES;
  localparam [WINDOW_W-1:0] WINDOW_COUNT = WINDOW_COUNT_INT[WINDOW_W-1:0];
  localparam integer SETS_LOG2_INT = SET_W;
  localparam [7:0] SETS_LOG2 = SETS_LOG2_INT[7:0];
  localparam integer BUILD_SLICES_INT = NUM_SLICES;
  localparam [7:0] BUILD_SLICES = BUILD_SLICES_INT[7:0];
  localparam integer BUILD_WAYS_INT = NUM_WAYS;
  localparam [7:0] BUILD_WAYS = BUILD_WAYS_INT[7:0];
  localparam integer BUILD_CORES_INT = NUM_CORES;
  localparam [7:0] BUILD_CORES = BUILD_CORES_INT[7:0];
  localparam integer QUOTA_LOW_INT = QUOTA_MIN;
  localparam [6:0] QUOTA_LOW = QUOTA_LOW_INT[6:0];
  localparam integer QUOTA_HIGH_INT = QUOTA_MAX;
  localparam [6:0] QUOTA_HIGH = QUOTA_HIGH_INT[6:0];
  localparam integer QUOTA_INIT_INT = QUOTA_RESET;
  localparam [6:0] QUOTA_INIT = QUOTA_INIT_INT[6:0];
  localparam integer EPOCH_LOW_INT = EPOCH_LOG2_MIN;
  localparam [4:0] EPOCH_LOW = EPOCH_LOW_INT[4:0];
  localparam integer EPOCH_HIGH_INT = EPOCH_LOG2_MAX;
  localparam [4:0] EPOCH_HIGH = EPOCH_HIGH_INT[4:0];
  localparam integer EPOCH_INIT_INT = EPOCH_LOG2_RESET;
  localparam [4:0] EPOCH_INIT = EPOCH_INIT_INT[4:0];
  localparam integer STASH_INIT_INT = STASH_CLASS_RESET;
  localparam [3:0] STASH_INIT = STASH_INIT_INT[3:0];
  localparam [MBW_CFG_W-1:0] MBW_INIT = {
    MBW_RESET[MBW_EN_BIT],
    MBW_RESET[MBW_BURST_LSB+:MBW_BURST_W],
    MBW_RESET[MBW_RATE_LSB+:MBW_RATE_W]
  };

  reg  [                 ST_W-1:0] state_q;
  reg                              pready_q;
  reg                              pslverr_q;
  reg  [                     31:0] prdata_q;
  reg  [          SLICE_IDX_W-1:0] slice_sel_q;
  reg  [            TIMEOUT_W-1:0] wait_q;

  reg  [ NUM_CLASSES*NUM_WAYS-1:0] way_mask_q;
  reg  [  NUM_CLASSES*QUOTA_W-1:0] quota_q;
  reg  [                      3:0] stash_class_q;
  reg  [                      4:0] epoch_log2_q;
  reg                              scrub_enable_q;
  reg  [                     15:0] scrub_interval_q;
  reg  [                IRQ_W-1:0] irq_status_q;
  reg  [                IRQ_W-1:0] irq_enable_q;
  reg  [           NUM_SLICES-1:0] init_done_q;
  reg                              init_all_q;
  reg  [             MNT_OP_W-1:0] mnt_op_q;
  reg  [          MNT_SCOPE_W-1:0] mnt_scope_q;
  reg  [            MNT_SET_W-1:0] mnt_set_q;
  reg  [            MNT_WAY_W-1:0] mnt_way_q;
  reg  [          MNT_SLICE_W-1:0] mnt_slice_q;
  reg  [                     31:6] mnt_start_lo_q;
  reg  [                     11:0] mnt_start_hi_q;
  reg  [                     31:6] mnt_end_lo_q;
  reg  [                     11:0] mnt_end_hi_q;

  // Bandwidth settings, {EN, BURST, RATE} per class
  reg  [NUM_CLASSES*MBW_CFG_W-1:0] mbw_q;
  wire [            MBW_CFG_W-1:0] mbw_sel;
  wire                             mbw_hit;

  wire                             setup;
  wire [           NUM_SLICES-1:0] slice_onehot;
  wire                             finish;
  wire [                     15:0] addr;
  wire [                      3:0] cls;
  wire [             WINDOW_W-1:0] window;
  wire [             WINDOW_W-1:0] window_slice;
  wire                             in_window;
  wire [          SLICE_IDX_W-1:0] slice_idx;
  wire                             slice_ack;
  wire                             slice_err;
  wire [                     31:0] slice_rdata;
  wire                             init_all;
  wire [                IRQ_W-1:0] irq_set;
  reg                              global_hit;
  reg                              global_bad;
  reg  [                     31:0] global_rdata;

  genvar g;

  // Start on an access phase too, since its setup phase may have fallen in
  // the last cycles of reset
  assign setup = apb_psel & (state_q == ST_IDLE);
  assign finish = pready_q & apb_psel & apb_penable;
  assign addr = {apb_paddr[15:2], 2'b00};
  assign cls = apb_paddr[5:2];
  assign mbw_sel = mbw_q[cls*MBW_CFG_W+:MBW_CFG_W];
  assign mbw_hit = (addr[15:8] == 8'h00) && (addr[7:6] == REG_MBW_BASE[7:6]);

  // Decode the slice windows
  assign window = apb_paddr[15:10];
  assign window_slice = window - WINDOW_FIRST;
  assign in_window = (window >= WINDOW_FIRST) && (window_slice < WINDOW_COUNT);
  assign slice_idx = window_slice[SLICE_IDX_W-1:0];

  generate
    for (g = 0; g < NUM_SLICES; g = g + 1) begin : g_onehot
      assign slice_onehot[g] = (slice_idx == g);
    end
  endgenerate

  // Read and check global registers
  always @(*) begin
    global_hit   = 1'b1;
    global_bad   = 1'b0;
    global_rdata = 32'd0;
    if (addr[15:8] == 8'h00 && addr[7:6] == 2'b01) begin
      global_rdata[NUM_WAYS-1:0] = way_mask_q[cls*NUM_WAYS+:NUM_WAYS];
      global_bad = (apb_pwdata[NUM_WAYS-1:0] == {NUM_WAYS{1'b0}});
    end else if (addr[15:8] == 8'h00 && addr[7:6] == 2'b10) begin
      global_rdata[QUOTA_W-1:0] = quota_q[cls*QUOTA_W+:QUOTA_W];
      global_bad = (apb_pwdata[6:0] < QUOTA_LOW) || (apb_pwdata[6:0] > QUOTA_HIGH);
    end else if (mbw_hit) begin
      global_rdata[MBW_RATE_LSB+:MBW_RATE_W] = mbw_sel[MBW_RATE_W-1:0];
      global_rdata[MBW_BURST_LSB+:MBW_BURST_W] = mbw_sel[MBW_RATE_W+:MBW_BURST_W];
      global_rdata[MBW_EN_BIT] = mbw_sel[MBW_CFG_W-1];
    end else begin
      case (addr)
        REG_ID: global_rdata = REG_ID_VALUE;
        REG_VERSION: global_rdata = REG_VERSION_VALUE;
        REG_BUILD: begin
          global_rdata[REG_BUILD_SLICES_LSB+:REG_BUILD_FIELD_W] = BUILD_SLICES;
          global_rdata[REG_BUILD_WAYS_LSB+:REG_BUILD_FIELD_W] = BUILD_WAYS;
          global_rdata[REG_BUILD_CORES_LSB+:REG_BUILD_FIELD_W] = BUILD_CORES;
          global_rdata[REG_BUILD_SETS_LOG2_LSB+:REG_BUILD_FIELD_W] = SETS_LOG2;
        end
        REG_INIT_STATUS: begin
          global_rdata[REG_INIT_SLICE_LSB+:NUM_SLICES] = init_done_q;
          global_rdata[REG_INIT_ALL_BIT] = init_all_q;
        end
        REG_IRQ_STATUS: global_rdata[IRQ_W-1:0] = irq_status_q;
        REG_IRQ_ENABLE: global_rdata[IRQ_W-1:0] = irq_enable_q;
        REG_STASH_CLASS: global_rdata[3:0] = stash_class_q;
        REG_EPOCH_LOG2: begin
          global_rdata[4:0] = epoch_log2_q;
          global_bad = (apb_pwdata[4:0] < EPOCH_LOW) || (apb_pwdata[4:0] > EPOCH_HIGH);
        end
        REG_SCRUB_CTRL: global_rdata[0] = scrub_enable_q;
        REG_SCRUB_INTERVAL: global_rdata[15:0] = scrub_interval_q;
        REG_MNT_CTRL: begin
          global_rdata[MNT_OP_LSB+:MNT_OP_W] = mnt_op_q;
          global_rdata[MNT_SCOPE_LSB+:MNT_SCOPE_W] = mnt_scope_q;
          global_bad = apb_pwdata[MNT_START_BIT] & mnt_refuse;
        end
        REG_MNT_STATUS: begin
          global_rdata[MNT_BUSY_BIT] = mnt_busy;
          global_rdata[MNT_DONE_BIT] = mnt_done;
        end
        REG_MNT_SETWAY: begin
          global_rdata[MNT_SET_LSB+:MNT_SET_W] = mnt_set_q;
          global_rdata[MNT_WAY_LSB+:MNT_WAY_W] = mnt_way_q;
          global_rdata[MNT_SLICE_LSB+:MNT_SLICE_W] = mnt_slice_q;
        end
        REG_MNT_START_LO: global_rdata[31:6] = mnt_start_lo_q;
        REG_MNT_START_HI: global_rdata[11:0] = mnt_start_hi_q;
        REG_MNT_END_LO: global_rdata[31:6] = mnt_end_lo_q;
        REG_MNT_END_HI: global_rdata[11:0] = mnt_end_hi_q;
        default: global_hit = 1'b0;
      endcase
    end
  end

  // Run the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= 32'd0;
      slice_sel_q    <= {SLICE_IDX_W{1'b0}};
      wait_q         <= {TIMEOUT_W{1'b0}};
      regs_req_valid <= {NUM_SLICES{1'b0}};
      regs_req_write <= 1'b0;
      regs_req_addr  <= 8'd0;
      regs_req_wdata <= 32'd0;
    end else begin
      regs_req_valid <= {NUM_SLICES{1'b0}};
      case (state_q)
        ST_IDLE: begin
          if (setup && in_window) begin
            state_q        <= ST_SLICE;
            slice_sel_q    <= slice_idx;
            wait_q         <= {TIMEOUT_W{1'b0}};
            regs_req_valid <= slice_onehot;
            regs_req_write <= apb_pwrite;
            regs_req_addr  <= apb_paddr[9:2];
            regs_req_wdata <= apb_pwdata;
          end else if (setup) begin
            state_q   <= ST_DONE;
            pready_q  <= 1'b1;
            pslverr_q <= ~global_hit | (apb_pwrite & global_bad);
            prdata_q  <= (apb_pwrite || !global_hit) ? 32'd0 : global_rdata;
          end
        end
        ST_SLICE: begin
          wait_q <= wait_q + 1'b1;
          if (slice_ack || wait_q == TIMEOUT_LAST) begin
            state_q   <= ST_DONE;
            pready_q  <= 1'b1;
            pslverr_q <= ~slice_ack | slice_err;
            prdata_q  <= (regs_req_write || !slice_ack) ? 32'd0 : slice_rdata;
          end
        end
        default: begin
          if (finish || !apb_psel) begin
            state_q   <= ST_IDLE;
            pready_q  <= 1'b0;
            pslverr_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Select the answering slice
  generate
    if (NUM_SLICES == 1) begin : g_one_slice
      assign slice_ack   = slice_regs_ack[0];
      assign slice_err   = slice_regs_err[0];
      assign slice_rdata = slice_regs_rdata;
    end else begin : g_slices
      assign slice_ack   = slice_regs_ack[slice_sel_q];
      assign slice_err   = slice_regs_err[slice_sel_q];
      assign slice_rdata = slice_regs_rdata[slice_sel_q*32+:32];
    end
  endgenerate

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q & pslverr_q;
  assign apb_prdata  = prdata_q;

  wire global_write;
  assign global_write = finish & apb_pwrite & ~pslverr_q & (state_q == ST_DONE) & ~in_window;

  // Write configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_mask_q       <= {(NUM_CLASSES * NUM_WAYS) {1'b1}};
      quota_q          <= {NUM_CLASSES{QUOTA_INIT}};
      stash_class_q    <= STASH_INIT;
      epoch_log2_q     <= EPOCH_INIT;
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      mbw_q            <= {NUM_CLASSES{MBW_INIT}};
      irq_enable_q     <= {IRQ_W{1'b0}};
      mnt_op_q         <= {MNT_OP_W{1'b0}};
      mnt_scope_q      <= {MNT_SCOPE_W{1'b0}};
      mnt_set_q        <= {MNT_SET_W{1'b0}};
      mnt_way_q        <= {MNT_WAY_W{1'b0}};
      mnt_slice_q      <= {MNT_SLICE_W{1'b0}};
      mnt_start_lo_q   <= 26'd0;
      mnt_start_hi_q   <= 12'd0;
      mnt_end_lo_q     <= 26'd0;
      mnt_end_hi_q     <= 12'd0;
    end else if (global_write) begin
      if (addr[15:8] == 8'h00 && addr[7:6] == 2'b01) begin
        way_mask_q[cls*NUM_WAYS+:NUM_WAYS] <= apb_pwdata[NUM_WAYS-1:0];
      end
      if (addr[15:8] == 8'h00 && addr[7:6] == 2'b10) begin
        quota_q[cls*QUOTA_W+:QUOTA_W] <= apb_pwdata[QUOTA_W-1:0];
      end
      if (mbw_hit) begin
        mbw_q[cls*MBW_CFG_W+:MBW_CFG_W] <= {
          apb_pwdata[MBW_EN_BIT],
          apb_pwdata[MBW_BURST_LSB+:MBW_BURST_W],
          apb_pwdata[MBW_RATE_LSB+:MBW_RATE_W]
        };
      end
      case (addr)
        REG_IRQ_ENABLE: irq_enable_q <= apb_pwdata[IRQ_W-1:0];
        REG_STASH_CLASS: stash_class_q <= apb_pwdata[3:0];
        REG_EPOCH_LOG2: epoch_log2_q <= apb_pwdata[4:0];
        REG_SCRUB_CTRL: scrub_enable_q <= apb_pwdata[0];
        REG_SCRUB_INTERVAL: scrub_interval_q <= apb_pwdata[15:0];
        REG_MNT_CTRL: begin
          mnt_op_q    <= apb_pwdata[MNT_OP_LSB+:MNT_OP_W];
          mnt_scope_q <= apb_pwdata[MNT_SCOPE_LSB+:MNT_SCOPE_W];
        end
        REG_MNT_SETWAY: begin
          mnt_set_q   <= apb_pwdata[MNT_SET_LSB+:MNT_SET_W];
          mnt_way_q   <= apb_pwdata[MNT_WAY_LSB+:MNT_WAY_W];
          mnt_slice_q <= apb_pwdata[MNT_SLICE_LSB+:MNT_SLICE_W];
        end
        REG_MNT_START_LO: mnt_start_lo_q <= apb_pwdata[31:6];
        REG_MNT_START_HI: mnt_start_hi_q <= apb_pwdata[11:0];
        REG_MNT_END_LO: mnt_end_lo_q <= apb_pwdata[31:6];
        REG_MNT_END_HI: mnt_end_hi_q <= apb_pwdata[11:0];
        default: ;
      endcase
    end
  end

  // Collect interrupt sources
  assign init_all = &init_done_q;
  assign irq_set[IRQ_INIT_DONE_BIT] = init_all & ~init_all_q;
  assign irq_set[IRQ_MNT_DONE_BIT] = mnt_done_event;
  assign irq_set[IRQ_ERR_BIT] = |slice_err_event;

  // Clear status by writing ones; a new event in that cycle wins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= {NUM_SLICES{1'b0}};
      init_all_q   <= 1'b0;
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      init_done_q <= slice_init_done;
      init_all_q  <= init_all;
      if (global_write && addr == REG_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~apb_pwdata[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Maintenance start and its fields; op and scope come with the start
  assign regs_mnt_op = apb_pwdata[MNT_OP_LSB+:MNT_OP_W];
  assign regs_mnt_scope = apb_pwdata[MNT_SCOPE_LSB+:MNT_SCOPE_W];
  assign regs_mnt_set = mnt_set_q;
  assign regs_mnt_way = mnt_way_q;
  assign regs_mnt_slice = mnt_slice_q;
  assign regs_mnt_first = {mnt_start_hi_q, mnt_start_lo_q};
  assign regs_mnt_last = {mnt_end_hi_q, mnt_end_lo_q};
  assign regs_mnt_start = global_write & (addr == REG_MNT_CTRL) & apb_pwdata[MNT_START_BIT];
  assign regs_mnt_done_clear = global_write & (addr == REG_MNT_STATUS) & apb_pwdata[MNT_DONE_BIT];
  assign regs_init_done = init_all_q;

  assign cfg_way_mask = way_mask_q;
  assign cfg_quota = quota_q;
  assign cfg_stash_class = stash_class_q;
  assign cfg_epoch_log2 = epoch_log2_q;
  assign cfg_scrub_enable = scrub_enable_q;
  assign cfg_scrub_interval = scrub_interval_q;
  assign cfg_mbw = mbw_q;

endmodule
