// Tracker data buffer

module kl_trk_buf #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    axim_r_valid,
    axim_r_id,
    axim_r_beat,
    axim_r_data,
    axim_r_err,
    axim_r_resp,
    fwd_ok_all,
    arr_ok_all,
    dout_tag_all,
    trk_fwd_pre,
    trk_fwd_valid,
    trk_fwd_tag,
    trk_fwd_data,
    trk_fwd_err,
    dout_fwd_take,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    udat_expect,
    udat_mask_all,
    udat_evb,
    udat_arr,
    evb_idx_all,
    set_all,
    own_way_all,
    buf_wr_valid,
    buf_wr_trk,
    buf_wr_r,
    buf_wr_fwd,
    buf_wr_arr,
    buf_wr_err,
    mem_err_valid,
    mem_err_trk,
    mem_err_resp,
    udat_err_valid,
    udat_err_trk,
    udat_err_core,
    trk_evb_wr_valid,
    trk_evb_wr_idx,
    trk_evb_wr_data,
    evb_trk_wr_ready,
    evb_wr_done_valid,
    evb_wr_done_trk,
    wq_take_valid,
    wq_take_trk,
    evb_fifo_busy,
    rd_valid,
    rd_trk,
    rd_to_arr,
    rd_to_dout,
    rd_err,
    rd_set,
    rd_way,
    rd_dtag,
    rd_ready,
    trk_dat_wr_valid,
    trk_dat_wr_set,
    trk_dat_wr_way,
    trk_dat_wr_trk,
    trk_dat_wr_data,
    dat_trk_wr_ready,
    trk_dout_valid,
    trk_dout_tag,
    trk_dout_data,
    trk_dout_err,
    dout_trk_ready,
    out_release_valid,
    out_release_trk,
    dout_acc_valid
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Memory read data
  input wire axim_r_valid;
  input wire [TRK_W-1:0] axim_r_id;
  input wire axim_r_beat;
  input wire [BEAT_BITS-1:0] axim_r_data;
  input wire axim_r_err;
  input wire [1:0] axim_r_resp;

  // Fill lines forwarded to data out
  input wire [TRK_NUM-1:0] fwd_ok_all;
  input wire [TRK_NUM-1:0] arr_ok_all;
  input wire [TRK_NUM*DTAG_W-1:0] dout_tag_all;
  output wire trk_fwd_pre;
  output wire trk_fwd_valid;
  output wire [DTAG_W-1:0] trk_fwd_tag;
  output wire [LINE_BITS-1:0] trk_fwd_data;
  output wire trk_fwd_err;
  input wire dout_fwd_take;

  // DAT up
  input wire fab_udat_valid;
  input wire [UDAT_W-1:0] fab_udat_flit;
  input wire [CORE_W-1:0] fab_udat_core;
  input wire [TRK_NUM-1:0] udat_expect;
  input wire [TRK_NUM*NUM_CORES-1:0] udat_mask_all;
  input wire [TRK_NUM-1:0] udat_evb;
  input wire [TRK_NUM-1:0] udat_arr;
  input wire [TRK_NUM*EVB_W-1:0] evb_idx_all;
  input wire [TRK_NUM*SET_W-1:0] set_all;
  input wire [TRK_NUM*WAY_W-1:0] own_way_all;

  // Line arrivals
  output reg buf_wr_valid;
  output reg [TRK_W-1:0] buf_wr_trk;
  output reg buf_wr_r;
  output reg buf_wr_fwd;
  output reg buf_wr_arr;
  output reg buf_wr_err;
  output reg mem_err_valid;
  output reg [TRK_W-1:0] mem_err_trk;
  output reg [1:0] mem_err_resp;
  output reg udat_err_valid;
  output reg [TRK_W-1:0] udat_err_trk;
  output reg [CORE_W-1:0] udat_err_core;

  // Victim lines to the eviction buffer
  output wire trk_evb_wr_valid;
  output wire [EVB_W-1:0] trk_evb_wr_idx;
  output wire [LINE_BITS-1:0] trk_evb_wr_data;
  input wire evb_trk_wr_ready;
  output wire evb_wr_done_valid;
  output wire [TRK_W-1:0] evb_wr_done_trk;
  output reg wq_take_valid;
  output reg [TRK_W-1:0] wq_take_trk;
  output reg evb_fifo_busy;

  // Buffer read
  input wire rd_valid;
  input wire [TRK_W-1:0] rd_trk;
  input wire rd_to_arr;
  input wire rd_to_dout;
  input wire rd_err;
  input wire [SET_W-1:0] rd_set;
  input wire [WAY_W-1:0] rd_way;
  input wire [DTAG_W-1:0] rd_dtag;
  output wire rd_ready;

  // Line out to the array and data out
  output wire trk_dat_wr_valid;
  output wire [SET_W-1:0] trk_dat_wr_set;
  output wire [WAY_W-1:0] trk_dat_wr_way;
  output wire [TRK_W-1:0] trk_dat_wr_trk;
  output wire [LINE_BITS-1:0] trk_dat_wr_data;
  input wire dat_trk_wr_ready;
  output wire trk_dout_valid;
  output reg [DTAG_W-1:0] trk_dout_tag;
  output wire [LINE_BITS-1:0] trk_dout_data;
  output reg trk_dout_err;
  input wire dout_trk_ready;
  output wire out_release_valid;
  output wire [TRK_W-1:0] out_release_trk;
  output wire dout_acc_valid;

  localparam VQ_W = EVB_W + TRK_W + LINE_BITS;
  localparam VQ_DEPTH = 4;
  localparam WQ_W = SET_W + WAY_W + TRK_W + LINE_BITS;
  localparam WQ_DEPTH = 2;

  // Assemble memory read beats
  reg [BEAT_BITS-1:0] r_low;
  reg r_low_err;
  reg [1:0] r_low_resp;
  reg r_line_valid;
  reg [TRK_W-1:0] r_line_trk;
  reg [LINE_BITS-1:0] r_line;
  reg r_line_err;
  reg r_line_fwd;
  reg r_line_arr;
  reg [SET_W-1:0] r_line_set;
  reg [WAY_W-1:0] r_line_way;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_low <= {BEAT_BITS{1'b0}};
      r_low_err <= 1'b0;
      r_low_resp <= 2'd0;
      r_line_valid <= 1'b0;
      r_line_trk <= {TRK_W{1'b0}};
      r_line <= {LINE_BITS{1'b0}};
      r_line_err <= 1'b0;
      r_line_fwd <= 1'b0;
      r_line_arr <= 1'b0;
      r_line_set <= {SET_W{1'b0}};
      r_line_way <= {WAY_W{1'b0}};
      mem_err_valid <= 1'b0;
      mem_err_trk <= {TRK_W{1'b0}};
      mem_err_resp <= 2'd0;
    end else begin
      r_line_valid  <= 1'b0;
      mem_err_valid <= 1'b0;
      if (axim_r_valid & ~axim_r_beat) begin
        r_low <= axim_r_data;
        r_low_err <= axim_r_err;
        r_low_resp <= axim_r_resp;
      end
      if (axim_r_valid & axim_r_beat) begin
        r_line_valid <= 1'b1;
        r_line_trk <= axim_r_id;
        r_line <= {axim_r_data, r_low};
        r_line_err <= axim_r_err | r_low_err;
        r_line_fwd <= dout_fwd_take;
        r_line_arr <= arr_ok_all[axim_r_id] & ~axim_r_err & ~r_low_err;
        r_line_set <= set_all[axim_r_id*SET_W+:SET_W];
        r_line_way <= own_way_all[axim_r_id*WAY_W+:WAY_W];
        mem_err_valid <= axim_r_err | r_low_err;
        mem_err_trk <= axim_r_id;
        mem_err_resp <= r_low_err ? r_low_resp : axim_r_resp;
      end
    end
  end

  // Offer a fill line to data out in the cycle its last beat arrives. Data
  // out takes it when it has room, and the line then goes to the buffer for
  // the array write alone.
  assign trk_fwd_pre   = axim_r_valid & ~axim_r_beat & fwd_ok_all[axim_r_id];
  assign trk_fwd_valid = axim_r_valid & axim_r_beat & fwd_ok_all[axim_r_id];
  assign trk_fwd_tag   = dout_tag_all[axim_r_id*DTAG_W+:DTAG_W];
  assign trk_fwd_data  = {axim_r_data, r_low};
  assign trk_fwd_err   = axim_r_err | r_low_err;

  // Assemble DAT up beats
  wire udat_beat = fab_udat_flit[UDAT_BEAT_BIT];
  wire [TRK_W-1:0] udat_trk = fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W];
  wire [BEAT_BITS-1:0] udat_data = fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W];
  wire udat_ok = udat_expect[udat_trk] & udat_mask_all[{udat_trk, fab_udat_core}];

  reg u_half;
  reg [TRK_W-1:0] u_trk;
  reg [CORE_W-1:0] u_core;
  reg [BEAT_BITS-1:0] u_low;
  reg u_line_valid;
  reg [TRK_W-1:0] u_line_trk;
  reg [LINE_BITS-1:0] u_line;
  reg u_line_evb;
  reg [EVB_W-1:0] u_line_idx;
  reg u_line_arr;
  reg [SET_W-1:0] u_line_set;
  reg [WAY_W-1:0] u_line_way;

  wire u_first = fab_udat_valid & ~udat_beat & udat_ok;
  wire u_second = fab_udat_valid & udat_beat & u_half & (udat_trk == u_trk) &
      (fab_udat_core == u_core);
  wire u_stray = fab_udat_valid & ~u_first & ~u_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_half <= 1'b0;
      u_trk <= {TRK_W{1'b0}};
      u_core <= {CORE_W{1'b0}};
      u_low <= {BEAT_BITS{1'b0}};
      u_line_valid <= 1'b0;
      u_line_trk <= {TRK_W{1'b0}};
      u_line <= {LINE_BITS{1'b0}};
      u_line_evb <= 1'b0;
      u_line_idx <= {EVB_W{1'b0}};
      u_line_arr <= 1'b0;
      u_line_set <= {SET_W{1'b0}};
      u_line_way <= {WAY_W{1'b0}};
      udat_err_valid <= 1'b0;
      udat_err_trk <= {TRK_W{1'b0}};
      udat_err_core <= {CORE_W{1'b0}};
    end else begin
      u_line_valid <= u_second;
      u_half <= u_first;
      udat_err_valid <= u_stray;
      if (u_stray) begin
        udat_err_trk  <= udat_trk;
        udat_err_core <= fab_udat_core;
      end
      if (u_first) begin
        u_trk  <= udat_trk;
        u_core <= fab_udat_core;
        u_low  <= udat_data;
      end
      if (u_second) begin
        u_line_trk <= u_trk;
        u_line <= {udat_data, u_low};
        u_line_evb <= udat_evb[u_trk];
        u_line_idx <= evb_idx_all[u_trk*EVB_W+:EVB_W];
        u_line_arr <= udat_arr[u_trk];
        u_line_set <= set_all[u_trk*SET_W+:SET_W];
        u_line_way <= own_way_all[u_trk*WAY_W+:WAY_W];
      end
    end
  end

  // Write-back lines, and fill lines whose victim is out of the way, go to
  // the array through their own queue. A line that finds the queue full, or
  // taken by the other source, uses the buffer and a buffer read instead.
  wire wq_full;
  wire wq_empty;
  wire wq_push_r = r_line_valid & r_line_arr & ~wq_full;
  wire wq_push_u = u_line_valid & u_line_arr & ~u_line_evb & ~wq_full & ~wq_push_r;
  wire wq_push = wq_push_r | wq_push_u;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_take_valid <= 1'b0;
      wq_take_trk   <= {TRK_W{1'b0}};
    end else begin
      wq_take_valid <= wq_push_u;
      wq_take_trk   <= u_line_trk;
    end
  end

  // Share the buffer write port. R lines go straight in, and a DAT up line
  // that meets one waits a cycle in the skid. Each assembler completes a line
  // at most every other cycle, so the skid is empty again before it is needed.
  reg skid_valid;
  reg [TRK_W-1:0] skid_trk;
  reg [LINE_BITS-1:0] skid_line;

  wire u_to_buf = u_line_valid & ~u_line_evb & ~wq_push_u;
  wire u_waits = u_to_buf & (r_line_valid | skid_valid);
  wire wr_en = r_line_valid | skid_valid | u_to_buf;
  reg [TRK_W-1:0] wr_trk;
  reg [LINE_BITS-1:0] wr_line;

  always @* begin
    if (r_line_valid) begin
      wr_trk  = r_line_trk;
      wr_line = r_line;
    end else if (skid_valid) begin
      wr_trk  = skid_trk;
      wr_line = skid_line;
    end else begin
      wr_trk  = u_line_trk;
      wr_line = u_line;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
      skid_trk   <= {TRK_W{1'b0}};
      skid_line  <= {LINE_BITS{1'b0}};
    end else begin
      skid_valid <= u_waits;
      if (u_waits) begin
        skid_trk  <= u_line_trk;
        skid_line <= u_line;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_valid <= 1'b0;
      buf_wr_trk <= {TRK_W{1'b0}};
      buf_wr_r <= 1'b0;
      buf_wr_fwd <= 1'b0;
      buf_wr_arr <= 1'b0;
      buf_wr_err <= 1'b0;
    end else begin
      buf_wr_valid <= wr_en;
      buf_wr_trk <= wr_trk;
      buf_wr_r <= r_line_valid;
      buf_wr_fwd <= r_line_valid & r_line_fwd;
      buf_wr_arr <= wq_push_r;
      buf_wr_err <= r_line_valid & r_line_err;
    end
  end

  // Victim lines wait here for the eviction buffer
  wire vq_push = u_line_valid & u_line_evb;
  wire vq_empty;
  wire vq_full;
  wire [VQ_W-1:0] vq_head;
  wire [$clog2(VQ_DEPTH+1)-1:0] vq_count;
  reg vq_valid;
  wire vq_pop = vq_valid & evb_trk_wr_ready;

  kl_lib_fifo #(
      .WIDTH(VQ_W),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk(clk),
      .rst_n(rst_n),
      .push(vq_push),
      .push_data({u_line_idx, u_line_trk, u_line}),
      .pop(vq_pop),
      .pop_data(vq_head),
      .full(vq_full),
      .empty(vq_empty),
      .count(vq_count)
  );

  assign trk_evb_wr_valid = vq_valid;
  assign trk_evb_wr_idx = vq_head[TRK_W+LINE_BITS+:EVB_W];
  assign trk_evb_wr_data = vq_head[LINE_BITS-1:0];
  assign evb_wr_done_valid = vq_pop;
  assign evb_wr_done_trk = vq_head[LINE_BITS+:TRK_W];

  // Register the victim-read pause and the queue's own valid from the next
  // queue state, so that a flop gates the 64 read requests and a flop
  // selects the eviction-buffer write between a victim and a device line
  wire vq_stays = (vq_push & ~vq_full) | (vq_count > 1) | ((vq_count == 1) & ~vq_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evb_fifo_busy <= 1'b0;
      vq_valid <= 1'b0;
    end else begin
      evb_fifo_busy <= vq_stays | u_second | u_first;
      vq_valid <= vq_stays;
    end
  end

  // The empty flag of the victim queue is checked against vq_valid only
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_vq_empty = vq_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer RAM
  wire [LINE_BITS-1:0] ram_rd_data;
  wire rd_fire = rd_valid & rd_ready;

  kl_lib_ram_1r1w #(
      .DEPTH(TRK_NUM),
      .WIDTH(LINE_BITS)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_fire),
      .rd_addr(rd_trk),
      .rd_data(ram_rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_trk),
      .wr_data(wr_line)
  );

  // One read feeds both the array write and data out
  reg rd_pend;
  reg [TRK_W-1:0] rd_pend_trk;
  reg rd_pend_arr;
  reg rd_pend_dout;
  reg rd_pend_err;
  reg [SET_W-1:0] rd_pend_set;
  reg [WAY_W-1:0] rd_pend_way;
  reg [DTAG_W-1:0] rd_pend_dtag;

  reg out_valid;
  reg [LINE_BITS-1:0] out_line;
  reg [SET_W-1:0] out_set;
  reg [WAY_W-1:0] out_way;
  reg [TRK_W-1:0] out_trk;
  reg out_arr_left;
  reg out_dout_left;

  // The buffer line goes to the array first, a queued line when the buffer
  // has none. A queued line offered and not taken keeps the port, so the
  // offer never changes before it is taken.
  wire out_arr = out_valid & out_arr_left;
  wire [WQ_W-1:0] wq_head;
  wire [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  reg wq_hold;
  wire wq_sel = ~wq_empty & (wq_hold | ~out_arr);
  wire wq_pop = wq_sel & dat_trk_wr_ready;
  wire arr_fire = out_arr & ~wq_sel & dat_trk_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_hold <= 1'b0;
    end else begin
      wq_hold <= wq_sel & ~dat_trk_wr_ready;
    end
  end
  wire dout_fire = trk_dout_valid & dout_trk_ready;
  wire out_ends = out_valid & (~out_arr_left | arr_fire) & (~out_dout_left | dout_fire);

  kl_lib_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .push(wq_push),
      .push_data(wq_push_r ? {r_line_set, r_line_way, r_line_trk, r_line} :
                 {u_line_set, u_line_way, u_line_trk, u_line}),
      .pop(wq_pop),
      .pop_data(wq_head),
      .full(wq_full),
      .empty(wq_empty),
      .count(wq_count)
  );

  // Only the full and empty flags of the array-write queue are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wq_count = ^wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_ready = ~rd_pend & (~out_valid | out_ends);
  assign trk_dat_wr_valid = out_arr | ~wq_empty;
  assign trk_dat_wr_set = wq_sel ? wq_head[WAY_W+TRK_W+LINE_BITS+:SET_W] : out_set;
  assign trk_dat_wr_way = wq_sel ? wq_head[TRK_W+LINE_BITS+:WAY_W] : out_way;
  assign trk_dat_wr_trk = wq_sel ? wq_head[LINE_BITS+:TRK_W] : out_trk;
  assign trk_dat_wr_data = wq_sel ? wq_head[LINE_BITS-1:0] : out_line;
  assign trk_dout_valid = out_valid & out_dout_left;
  assign trk_dout_data = out_line;
  assign out_release_valid = out_ends;
  assign out_release_trk = out_trk;
  assign dout_acc_valid = dout_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend <= 1'b0;
      rd_pend_trk <= {TRK_W{1'b0}};
      rd_pend_arr <= 1'b0;
      rd_pend_dout <= 1'b0;
      rd_pend_err <= 1'b0;
      rd_pend_set <= {SET_W{1'b0}};
      rd_pend_way <= {WAY_W{1'b0}};
      rd_pend_dtag <= {DTAG_W{1'b0}};
    end else begin
      rd_pend <= rd_fire;
      if (rd_fire) begin
        rd_pend_trk  <= rd_trk;
        rd_pend_arr  <= rd_to_arr;
        rd_pend_dout <= rd_to_dout;
        rd_pend_err  <= rd_err;
        rd_pend_set  <= rd_set;
        rd_pend_way  <= rd_way;
        rd_pend_dtag <= rd_dtag;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_line <= {LINE_BITS{1'b0}};
      out_arr_left <= 1'b0;
      out_dout_left <= 1'b0;
      out_set <= {SET_W{1'b0}};
      out_way <= {WAY_W{1'b0}};
      out_trk <= {TRK_W{1'b0}};
      trk_dout_tag <= {DTAG_W{1'b0}};
      trk_dout_err <= 1'b0;
    end else if (rd_pend) begin
      out_valid <= 1'b1;
      out_line <= ram_rd_data;
      out_arr_left <= rd_pend_arr;
      out_dout_left <= rd_pend_dout;
      out_set <= rd_pend_set;
      out_way <= rd_pend_way;
      out_trk <= rd_pend_trk;
      trk_dout_tag <= rd_pend_dtag;
      trk_dout_err <= rd_pend_err;
    end else begin
      if (arr_fire) out_arr_left <= 1'b0;
      if (dout_fire) out_dout_left <= 1'b0;
      if (out_ends) out_valid <= 1'b0;
    end
  end

endmodule
