// Slice counters and error log

module kl_sregs #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          regs_req_valid,
    input  wire                          regs_req_write,
    input  wire [                   7:0] regs_req_addr,
    input  wire [                  31:0] regs_req_wdata,
    output reg                           slice_regs_ack,
    output reg  [                  31:0] slice_regs_rdata,
    output reg                           slice_regs_err,
    input  wire                          ev_lookup,
    input  wire                          ev_hit,
    input  wire                          ev_miss,
    input  wire                          ev_fill,
    input  wire                          ev_evict,
    input  wire                          ev_writeback,
    input  wire                          ev_snoop,
    input  wire                          ev_backinv,
    input  wire [                  15:0] ev_cls_hit,
    input  wire [                  15:0] ev_cls_miss,
    input  wire [             16*16-1:0] occ_count,
    input  wire [               3*4-1:0] repl_escape_points,
    input  wire [              16*2-1:0] repl_winners,
    input  wire                          trk_atom_done,
    input  wire                          trk_atom_err,
    input  wire                          mbw_gnt_valid,
    input  wire [                   3:0] mbw_gnt_cls,
    input  wire                          mbw_gnt_rd,
    input  wire                          mbw_gnt_wr,
    input  wire [                  15:0] mbw_ask_cls,
    input  wire [                  15:0] mbw_allow,
    input  wire [                   8:0] err_valid,
    input  wire [               9*4-1:0] err_type,
    input  wire [9*$clog2(NUM_SETS)-1:0] err_set,
    input  wire [9*$clog2(NUM_WAYS)-1:0] err_way,
    input  wire [              9*38-1:0] err_line,
    input  wire [               9*8-1:0] err_syn,
    output reg                           slice_err_event
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"
  `include "kl_regmap.vh"

  localparam NUM_EVENTS = 8;
  localparam CNT_W = 32;
  localparam NUM_SRC = ERR_SRC_NUM;
  localparam NUM_ERR_TYPES = SREG_ERR_CNT_NUM;
  localparam SRC_CNT_W = 4;
  localparam ERR_IDX_W = 4;
  localparam ERR_CNT_SLOTS = 1 << ERR_IDX_W;
  localparam [ERR_IDX_W-1:0] ERR_CNT_FIRST = SREG_ERR_CNT_BASE[ERR_IDX_W-1:0];

  // Event inputs, registered before counting
  reg     [             NUM_EVENTS-1:0] ev_q;
  reg     [            NUM_CLASSES-1:0] ev_cls_hit_q;
  reg     [            NUM_CLASSES-1:0] ev_cls_miss_q;
  reg     [       NUM_EVENTS*CNT_W-1:0] event_cnt_q;
  reg     [      NUM_CLASSES*CNT_W-1:0] cls_hit_cnt_q;
  reg     [      NUM_CLASSES*CNT_W-1:0] cls_miss_cnt_q;
  reg                                   atom_done_q;
  reg                                   atom_err_q;
  reg     [                  CNT_W-1:0] atom_done_cnt_q;
  reg     [                  CNT_W-1:0] atom_err_cnt_q;

  // Bandwidth grants and held classes, registered before counting
  reg                                   mbw_gnt_valid_q;
  reg     [                  CLS_W-1:0] mbw_gnt_cls_q;
  reg                                   mbw_gnt_rd_q;
  reg                                   mbw_gnt_wr_q;
  reg     [            NUM_CLASSES-1:0] mbw_held_q;
  reg     [      NUM_CLASSES*CNT_W-1:0] mbw_rd_cnt_q;
  reg     [      NUM_CLASSES*CNT_W-1:0] mbw_wr_cnt_q;
  reg     [      NUM_CLASSES*CNT_W-1:0] mbw_held_cnt_q;

  // Error inputs, registered before logging
  reg     [                NUM_SRC-1:0] err_valid_q;
  reg     [     NUM_SRC*ERR_TYPE_W-1:0] err_type_q;
  reg     [          NUM_SRC*SET_W-1:0] err_set_q;
  reg     [          NUM_SRC*WAY_W-1:0] err_way_q;
  reg     [         NUM_SRC*LINE_W-1:0] err_line_q;
  reg     [      NUM_SRC*ERR_SYN_W-1:0] err_syn_q;

  // Error log
  reg                                   log_valid_q;
  reg                                   log_overflow_q;
  reg     [             ERR_TYPE_W-1:0] log_type_q;
  reg     [              ERR_SYN_W-1:0] log_syn_q;
  reg     [                  SET_W-1:0] log_set_q;
  reg     [                  WAY_W-1:0] log_way_q;
  reg     [                 LINE_W-1:0] log_line_q;
  reg     [    NUM_ERR_TYPES*CNT_W-1:0] err_cnt_q;

  // Register request, registered on arrival
  reg                                   req_valid_q;
  reg                                   req_write_q;
  reg     [                        7:0] req_addr_q;
  reg                                   req_clear_q;

  wire                                  cnt_clear;
  wire                                  err_clear;
  wire    [                NUM_SRC-1:0] src_known;
  wire    [  NUM_ERR_TYPES*NUM_SRC-1:0] type_match;
  reg     [NUM_ERR_TYPES*SRC_CNT_W-1:0] type_count;
  reg                                   pick_found;
  reg     [             ERR_TYPE_W-1:0] pick_type;
  reg     [              ERR_SYN_W-1:0] pick_syn;
  reg     [                  SET_W-1:0] pick_set;
  reg     [                  WAY_W-1:0] pick_way;
  reg     [                 LINE_W-1:0] pick_line;
  reg                                   pick_many;
  reg     [                       31:0] read_data;
  wire    [              ERR_IDX_W-1:0] err_idx;
  wire    [    ERR_CNT_SLOTS*CNT_W-1:0] err_cnt_pad;
  reg                                   read_hit;

  integer                               s;
  integer                               t;
  genvar g;
  genvar k;

  // Take the register request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q  <= 8'd0;
      req_clear_q <= 1'b0;
    end else begin
      req_valid_q <= regs_req_valid;
      if (regs_req_valid) begin
        req_write_q <= regs_req_write;
        req_addr_q  <= regs_req_addr;
        req_clear_q <= regs_req_wdata[0];
      end
    end
  end

  assign cnt_clear = req_valid_q & req_write_q & req_clear_q & (req_addr_q == SREG_CNT_CLEAR);
  assign err_clear = req_valid_q & req_write_q & req_clear_q & (req_addr_q == SREG_ERR_CLEAR);

  // Register the events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_q          <= {NUM_EVENTS{1'b0}};
      ev_cls_hit_q  <= {NUM_CLASSES{1'b0}};
      ev_cls_miss_q <= {NUM_CLASSES{1'b0}};
      atom_done_q   <= 1'b0;
      atom_err_q    <= 1'b0;
    end else begin
      ev_q <= {ev_backinv, ev_snoop, ev_writeback, ev_evict, ev_fill, ev_miss, ev_hit, ev_lookup};
      ev_cls_hit_q <= ev_cls_hit;
      ev_cls_miss_q <= ev_cls_miss;
      atom_done_q <= trk_atom_done;
      atom_err_q <= trk_atom_err;
    end
  end

  // Count events; a clear in the same cycle wins
  generate
    for (g = 0; g < NUM_EVENTS; g = g + 1) begin : g_event_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          event_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (cnt_clear) begin
          event_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (ev_q[g]) begin
          event_cnt_q[g*CNT_W+:CNT_W] <= event_cnt_q[g*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end

    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_cls_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cls_hit_cnt_q[g*CNT_W+:CNT_W]  <= {CNT_W{1'b0}};
          cls_miss_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (cnt_clear) begin
          cls_hit_cnt_q[g*CNT_W+:CNT_W]  <= {CNT_W{1'b0}};
          cls_miss_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else begin
          if (ev_cls_hit_q[g]) begin
            cls_hit_cnt_q[g*CNT_W+:CNT_W] <= cls_hit_cnt_q[g*CNT_W+:CNT_W] + 1'b1;
          end
          if (ev_cls_miss_q[g]) begin
            cls_miss_cnt_q[g*CNT_W+:CNT_W] <= cls_miss_cnt_q[g*CNT_W+:CNT_W] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // Count atomics answered with and without error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_done_cnt_q <= {CNT_W{1'b0}};
      atom_err_cnt_q  <= {CNT_W{1'b0}};
    end else if (cnt_clear) begin
      atom_done_cnt_q <= {CNT_W{1'b0}};
      atom_err_cnt_q  <= {CNT_W{1'b0}};
    end else begin
      if (atom_done_q) begin
        atom_done_cnt_q <= atom_done_cnt_q + 1'b1;
      end
      if (atom_err_q) begin
        atom_err_cnt_q <= atom_err_cnt_q + 1'b1;
      end
    end
  end

  // Register the bandwidth grant and the classes held with asks waiting
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbw_gnt_valid_q <= 1'b0;
      mbw_gnt_cls_q   <= {CLS_W{1'b0}};
      mbw_gnt_rd_q    <= 1'b0;
      mbw_gnt_wr_q    <= 1'b0;
      mbw_held_q      <= {NUM_CLASSES{1'b0}};
    end else begin
      mbw_gnt_valid_q <= mbw_gnt_valid;
      mbw_gnt_cls_q   <= mbw_gnt_cls;
      mbw_gnt_rd_q    <= mbw_gnt_rd;
      mbw_gnt_wr_q    <= mbw_gnt_wr;
      mbw_held_q      <= mbw_ask_cls & ~mbw_allow;
    end
  end

  // Count charged lines and held cycles per class
  generate
    for (g = 0; g < NUM_CLASSES; g = g + 1) begin : g_mbw_cnt
      wire granted = mbw_gnt_valid_q && (mbw_gnt_cls_q == g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbw_rd_cnt_q[g*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
          mbw_wr_cnt_q[g*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
          mbw_held_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (cnt_clear) begin
          mbw_rd_cnt_q[g*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
          mbw_wr_cnt_q[g*CNT_W+:CNT_W]   <= {CNT_W{1'b0}};
          mbw_held_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else begin
          if (granted && mbw_gnt_rd_q) begin
            mbw_rd_cnt_q[g*CNT_W+:CNT_W] <= mbw_rd_cnt_q[g*CNT_W+:CNT_W] + 1'b1;
          end
          if (granted && mbw_gnt_wr_q) begin
            mbw_wr_cnt_q[g*CNT_W+:CNT_W] <= mbw_wr_cnt_q[g*CNT_W+:CNT_W] + 1'b1;
          end
          if (mbw_held_q[g]) begin
            mbw_held_cnt_q[g*CNT_W+:CNT_W] <= mbw_held_cnt_q[g*CNT_W+:CNT_W] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // Register the error reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= {NUM_SRC{1'b0}};
    end else begin
      err_valid_q <= err_valid;
    end
  end

  always @(posedge clk) begin
    err_type_q <= err_type;
    err_set_q  <= err_set;
    err_way_q  <= err_way;
    err_line_q <= err_line;
    err_syn_q  <= err_syn;
  end

  // Match each report against the logged types
  generate
    for (g = 0; g < NUM_ERR_TYPES; g = g + 1) begin : g_type
      for (k = 0; k < NUM_SRC; k = k + 1) begin : g_src
        assign type_match[g*NUM_SRC+k] = err_valid_q[k] &&
            (err_type_q[k*ERR_TYPE_W+:ERR_TYPE_W] == g + 1);
      end
    end
  endgenerate

  generate
    for (k = 0; k < NUM_SRC; k = k + 1) begin : g_known
      assign src_known[k] = err_valid_q[k] && (err_type_q[k*ERR_TYPE_W+:ERR_TYPE_W] != ERR_NONE) &&
          (err_type_q[k*ERR_TYPE_W+:ERR_TYPE_W] <= NUM_ERR_TYPES);
    end
  endgenerate

  // Count reports per type
  always @(*) begin
    type_count = {(NUM_ERR_TYPES * SRC_CNT_W) {1'b0}};
    for (t = 0; t < NUM_ERR_TYPES; t = t + 1) begin
      for (s = 0; s < NUM_SRC; s = s + 1) begin
        type_count[t*SRC_CNT_W+:SRC_CNT_W] = type_count[t*SRC_CNT_W+:SRC_CNT_W] +
            {{(SRC_CNT_W - 1) {1'b0}}, type_match[t*NUM_SRC+s]};
      end
    end
  end

  // Pick the report with the lowest type, then the lowest source
  always @(*) begin
    pick_found = 1'b0;
    pick_type  = ERR_NONE;
    pick_syn   = {ERR_SYN_W{1'b0}};
    pick_set   = {SET_W{1'b0}};
    pick_way   = {WAY_W{1'b0}};
    pick_line  = {LINE_W{1'b0}};
    for (t = NUM_ERR_TYPES - 1; t >= 0; t = t - 1) begin
      for (s = NUM_SRC - 1; s >= 0; s = s - 1) begin
        if (type_match[t*NUM_SRC+s]) begin
          pick_found = 1'b1;
          pick_type  = err_type_q[s*ERR_TYPE_W+:ERR_TYPE_W];
          pick_syn   = err_syn_q[s*ERR_SYN_W+:ERR_SYN_W];
          pick_set   = err_set_q[s*SET_W+:SET_W];
          pick_way   = err_way_q[s*WAY_W+:WAY_W];
          pick_line  = err_line_q[s*LINE_W+:LINE_W];
        end
      end
    end
    pick_many = (src_known & (src_known - 1'b1)) != {NUM_SRC{1'b0}};
  end

  // Keep the first error and count every one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q     <= 1'b0;
      log_overflow_q  <= 1'b0;
      log_type_q      <= ERR_NONE;
      log_syn_q       <= {ERR_SYN_W{1'b0}};
      log_set_q       <= {SET_W{1'b0}};
      log_way_q       <= {WAY_W{1'b0}};
      log_line_q      <= {LINE_W{1'b0}};
      slice_err_event <= 1'b0;
    end else begin
      slice_err_event <= pick_found;
      if (err_clear) begin
        log_valid_q    <= 1'b0;
        log_overflow_q <= 1'b0;
        log_type_q     <= ERR_NONE;
        log_syn_q      <= {ERR_SYN_W{1'b0}};
        log_set_q      <= {SET_W{1'b0}};
        log_way_q      <= {WAY_W{1'b0}};
        log_line_q     <= {LINE_W{1'b0}};
      end else if (pick_found && !log_valid_q) begin
        log_valid_q    <= 1'b1;
        log_overflow_q <= pick_many;
        log_type_q     <= pick_type;
        log_syn_q      <= pick_syn;
        log_set_q      <= pick_set;
        log_way_q      <= pick_way;
        log_line_q     <= pick_line;
      end else if (pick_found) begin
        log_overflow_q <= 1'b1;
      end
    end
  end

  generate
    for (g = 0; g < NUM_ERR_TYPES; g = g + 1) begin : g_err_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (err_clear) begin
          err_cnt_q[g*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else begin
          err_cnt_q[g*CNT_W+:CNT_W] <= err_cnt_q[g*CNT_W+:CNT_W] +
              {{(CNT_W - SRC_CNT_W) {1'b0}}, type_count[g*SRC_CNT_W+:SRC_CNT_W]};
        end
      end
    end
  endgenerate

  // Pad the error counters to a power of two for the read index
  assign err_idx = req_addr_q[ERR_IDX_W-1:0] - ERR_CNT_FIRST;
  assign err_cnt_pad = {{((ERR_CNT_SLOTS - NUM_ERR_TYPES) * CNT_W) {1'b0}}, err_cnt_q};

  // Select the word to read
  always @(*) begin
    read_hit  = 1'b1;
    read_data = 32'd0;
    if (req_addr_q >= SREG_OCC_BASE && req_addr_q < SREG_OCC_BASE + NUM_CLASSES) begin
      read_data[OCC_W-1:0] = occ_count[req_addr_q[3:0]*OCC_W+:OCC_W];
    end else if (req_addr_q >= SREG_CLS_HITS_BASE &&
                 req_addr_q < SREG_CLS_HITS_BASE + NUM_CLASSES) begin
      read_data = cls_hit_cnt_q[req_addr_q[3:0]*CNT_W+:CNT_W];
    end else if (req_addr_q >= SREG_CLS_MISSES_BASE &&
                 req_addr_q < SREG_CLS_MISSES_BASE + NUM_CLASSES) begin
      read_data = cls_miss_cnt_q[req_addr_q[3:0]*CNT_W+:CNT_W];
    end else if (req_addr_q >= SREG_MBW_RD_BASE &&
                 req_addr_q < SREG_MBW_RD_BASE + NUM_CLASSES) begin
      read_data = mbw_rd_cnt_q[req_addr_q[3:0]*CNT_W+:CNT_W];
    end else if (req_addr_q >= SREG_MBW_WR_BASE &&
                 req_addr_q < SREG_MBW_WR_BASE + NUM_CLASSES) begin
      read_data = mbw_wr_cnt_q[req_addr_q[3:0]*CNT_W+:CNT_W];
    end else if (req_addr_q >= SREG_MBW_HELD_BASE &&
                 req_addr_q < SREG_MBW_HELD_BASE + NUM_CLASSES) begin
      read_data = mbw_held_cnt_q[req_addr_q[3:0]*CNT_W+:CNT_W];
    end else if (req_addr_q >= SREG_ERR_CNT_BASE &&
                 req_addr_q < SREG_ERR_CNT_BASE + NUM_ERR_TYPES) begin
      read_data = err_cnt_pad[err_idx*CNT_W+:CNT_W];
    end else if (req_addr_q < SREG_ESCAPE) begin
      read_data = event_cnt_q[req_addr_q[2:0]*CNT_W+:CNT_W];
    end else begin
      case (req_addr_q)
        SREG_ESCAPE: read_data[3*SREG_ESCAPE_EP_W-1:0] = repl_escape_points;
        SREG_WINNERS: read_data[NUM_CLASSES*SREG_WINNER_W-1:0] = repl_winners;
        SREG_ATOMICS: read_data = atom_done_cnt_q;
        SREG_ATOMIC_ERRORS: read_data = atom_err_cnt_q;
        SREG_CNT_CLEAR: read_data = 32'd0;
        SREG_ERR_INFO: begin
          read_data[SREG_ERR_TYPE_LSB+:ERR_TYPE_W] = log_type_q;
          read_data[SREG_ERR_SYN_LSB+:ERR_SYN_W] = log_syn_q;
          read_data[SREG_ERR_OVERFLOW_BIT] = log_overflow_q;
        end
        SREG_ERR_LOC: begin
          read_data[SREG_ERR_SET_LSB+:SET_W] = log_set_q;
          read_data[SREG_ERR_WAY_LSB+:WAY_W] = log_way_q;
        end
        SREG_ERR_LINE_LO: read_data = log_line_q[31:0];
        SREG_ERR_LINE_HI: read_data[LINE_W-33:0] = log_line_q[LINE_W-1:32];
        SREG_ERR_CLEAR: read_data = 32'd0;
        default: read_hit = 1'b0;
      endcase
    end
  end

  // Answer one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_regs_ack   <= 1'b0;
      slice_regs_rdata <= 32'd0;
      slice_regs_err   <= 1'b0;
    end else begin
      slice_regs_ack   <= req_valid_q;
      slice_regs_rdata <= (req_valid_q && !req_write_q && read_hit) ? read_data : 32'd0;
      slice_regs_err   <= req_valid_q & ~read_hit;
    end
  end

endmodule
