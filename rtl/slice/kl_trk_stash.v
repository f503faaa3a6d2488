// Tracker stash store

module kl_trk_stash #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    adm_valid,
    adm_trk,
    adm_handle,
    adm_strb,
    adm_data,
    handle_all,
    rq_sdat,
    sdat_to_evb,
    sdat_evb_idx,
    sdat_set,
    sdat_way,
    sdat_atomic,
    sdat_dirty,
    gnt_sdat,
    at_wr_valid,
    at_wr_trk,
    at_wr_data,
    at_mrg_room,
    at_mrg_fire,
    fast_valid,
    fast_trk,
    trk_mrg_valid,
    trk_mrg_set,
    trk_mrg_way,
    trk_mrg_trk,
    trk_mrg_full,
    trk_mrg_strb,
    trk_mrg_data,
    trk_mrg_atomic,
    trk_mrg_at,
    trk_mrg_dirty,
    dat_mrg_ready,
    sdat_evb_valid,
    sdat_evb_idx_out,
    sdat_evb_trk,
    sdat_evb_strb,
    sdat_evb_data,
    sdat_evb_ready,
    rq_stc,
    stc_resp_all,
    gnt_stc,
    slice_stc_valid,
    slice_stc_flit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  localparam STORE_W = LINE_BYTES + LINE_BITS;
  localparam SDAT_PW = 3 + EVB_W + WAY_W + SET_W;
  localparam STC_PW = 2 + STQ_HANDLE_W;

  input wire clk;
  input wire rst_n;

  // Admission of a stash operation
  input wire adm_valid;
  input wire [TRK_W-1:0] adm_trk;
  input wire [STQ_HANDLE_W-1:0] adm_handle;
  input wire [LINE_BYTES-1:0] adm_strb;
  input wire [LINE_BITS-1:0] adm_data;
  output wire [TRK_NUM*STQ_HANDLE_W-1:0] handle_all;

  // Device line reads by trackers
  input wire [TRK_NUM-1:0] rq_sdat;
  input wire [TRK_NUM-1:0] sdat_to_evb;
  input wire [TRK_NUM*EVB_W-1:0] sdat_evb_idx;
  input wire [TRK_NUM*SET_W-1:0] sdat_set;
  input wire [TRK_NUM*WAY_W-1:0] sdat_way;
  input wire [TRK_NUM-1:0] sdat_atomic;
  input wire [TRK_NUM-1:0] sdat_dirty;
  output wire [TRK_NUM-1:0] gnt_sdat;

  // Atomic operands, written as they arrive and read for the merge
  input wire at_wr_valid;
  input wire [TRK_W-1:0] at_wr_trk;
  input wire [AT_W-1:0] at_wr_data;
  input wire at_mrg_room;
  output wire at_mrg_fire;

  // An unheld atomic hit whose operand is in, a cycle after its result
  input wire fast_valid;
  input wire [TRK_W-1:0] fast_trk;

  // Merge write into the data array
  output wire trk_mrg_valid;
  output wire [SET_W-1:0] trk_mrg_set;
  output wire [WAY_W-1:0] trk_mrg_way;
  output wire [TRK_W-1:0] trk_mrg_trk;
  output wire trk_mrg_full;
  output wire [LINE_BYTES-1:0] trk_mrg_strb;
  output wire [LINE_BITS-1:0] trk_mrg_data;
  output wire trk_mrg_atomic;
  output wire [AT_W-1:0] trk_mrg_at;
  output wire trk_mrg_dirty;
  input wire dat_mrg_ready;

  // Device line into the eviction buffer
  output wire sdat_evb_valid;
  output reg [EVB_W-1:0] sdat_evb_idx_out;
  output wire [TRK_W-1:0] sdat_evb_trk;
  output wire [LINE_BYTES-1:0] sdat_evb_strb;
  output wire [LINE_BITS-1:0] sdat_evb_data;
  input wire sdat_evb_ready;

  // Write completions
  input wire [TRK_NUM-1:0] rq_stc;
  input wire [TRK_NUM*2-1:0] stc_resp_all;
  output wire [TRK_NUM-1:0] gnt_stc;
  output wire slice_stc_valid;
  output wire [STC_W-1:0] slice_stc_flit;

  // Handles in flops, strobes and data in a RAM
  reg [STQ_HANDLE_W-1:0] handle_q[0:TRK_NUM-1];
  reg adm_pend_q;
  reg [TRK_W-1:0] adm_trk_q;
  reg [STQ_HANDLE_W-1:0] adm_handle_q;
  integer i;

  // Write a handle a cycle after admission, and pass it on from the holding
  // register in between. The admission decision comes late in the cycle, too
  // late for the decode of every handle register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_pend_q <= 1'b0;
      adm_trk_q <= {TRK_W{1'b0}};
      adm_handle_q <= {STQ_HANDLE_W{1'b0}};
    end else begin
      adm_pend_q <= adm_valid;
      adm_trk_q <= adm_trk;
      adm_handle_q <= adm_handle;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TRK_NUM; i = i + 1) handle_q[i] <= {STQ_HANDLE_W{1'b0}};
    end else if (adm_pend_q) begin
      handle_q[adm_trk_q] <= adm_handle_q;
    end
  end

  genvar t;
  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_pay
      localparam [TRK_W-1:0] TRK_ID = t;
      assign handle_all[t*STQ_HANDLE_W+:STQ_HANDLE_W] =
          (adm_pend_q && (adm_trk_q == TRK_ID)) ? adm_handle_q : handle_q[t];
    end
  endgenerate

  // Pick one device line read per cycle
  wire [TRK_NUM*SDAT_PW-1:0] sdat_pay;
  wire [ TRK_NUM*STC_PW-1:0] stc_pay;

  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_req
      assign sdat_pay[t*SDAT_PW+:SDAT_PW] = {
        sdat_atomic[t],
        sdat_dirty[t],
        sdat_to_evb[t],
        sdat_evb_idx[t*EVB_W+:EVB_W],
        sdat_way[t*WAY_W+:WAY_W],
        sdat_set[t*SET_W+:SET_W]
      };
      assign stc_pay[t*STC_PW+:STC_PW] = {stc_resp_all[t*2+:2], handle_q[t]};
    end
  endgenerate

  wire rd_valid;
  wire rd_ready;
  wire [TRK_W-1:0] port_trk;
  wire [SDAT_PW-1:0] port_pay;
  wire [TRK_NUM-1:0] port_grant;
  wire fast_try;
  wire fast_fire;
  wire [TRK_NUM-1:0] fast_onehot = {{(TRK_NUM - 1) {1'b0}}, 1'b1} << fast_trk;
  wire [TRK_NUM-1:0] fast_mask = fast_try ? fast_onehot : {TRK_NUM{1'b0}};

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(SDAT_PW)
  ) u_sdat (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_sdat & ~fast_mask),
      .req_data(sdat_pay),
      .ready(rd_ready),
      .valid(rd_valid),
      .trk(port_trk),
      .data(port_pay),
      .grant(port_grant)
  );

  // Read an unheld atomic hit's operand a cycle after its lookup result,
  // past the port, when the port offers nothing and the stage is free. Its
  // request is kept from the port in that cycle, so it is taken once. The
  // request is kept out whether or not the stage is free, because the stage
  // settles late, after the eviction-buffer ready, and must not reach the
  // port search. A request kept out but not read joins the port a cycle
  // later.
  wire stage_free;
  assign fast_try  = fast_valid & ~rd_valid & at_mrg_room;
  assign fast_fire = fast_try & stage_free;
  assign gnt_sdat  = port_grant | (fast_fire ? fast_onehot : {TRK_NUM{1'b0}});
  wire [TRK_W-1:0] rd_trk = fast_fire ? fast_trk : port_trk;
  wire [SDAT_PW-1:0] rd_pay = fast_fire ? sdat_pay[fast_trk*SDAT_PW+:SDAT_PW] : port_pay;
  wire rd_fire = (rd_valid & rd_ready) | fast_fire;
  wire [STORE_W-1:0] ram_rd_data;
  wire [AT_W-1:0] at_rd_data;
  wire rd_atomic = rd_pay[SDAT_PW-1];
  assign at_mrg_fire = rd_fire & rd_atomic;

  // Operand store beside the line store
  kl_lib_ram_1r1w #(
      .DEPTH(TRK_NUM),
      .WIDTH(AT_W)
  ) u_at_ram (
      .clk(clk),
      .rd_en(rd_fire & rd_atomic),
      .rd_addr(rd_trk),
      .rd_data(at_rd_data),
      .wr_en(at_wr_valid),
      .wr_addr(at_wr_trk),
      .wr_data(at_wr_data)
  );

  kl_lib_ram_1r1w #(
      .DEPTH(TRK_NUM),
      .WIDTH(STORE_W)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_fire),
      .rd_addr(rd_trk),
      .rd_data(ram_rd_data),
      .wr_en(adm_valid),
      .wr_addr(adm_trk),
      .wr_data({adm_strb, adm_data})
  );

  // Hold the line read until its destination takes it
  reg rd_pend;
  reg rd_pend_atomic;
  reg rd_pend_dirty;
  reg [AT_W-1:0] out_at;
  reg rd_pend_evb;
  reg [EVB_W-1:0] rd_pend_idx;
  reg [SET_W-1:0] rd_pend_set;
  reg [WAY_W-1:0] rd_pend_way;
  reg [TRK_W-1:0] rd_pend_trk;
  reg out_valid;
  reg out_evb;
  reg [STORE_W-1:0] out_line;
  reg [SET_W-1:0] out_set;
  reg [WAY_W-1:0] out_way;
  reg [TRK_W-1:0] out_trk;
  reg out_full;
  reg out_atomic;
  reg out_dirty;

  // Offer an atomic's operand to the merge slot straight from its store,
  // which saves a cycle on a hot line. It is registered only when the slot
  // is busy. The operand store is small, and the slot registers what it
  // takes.
  wire bypass = rd_pend & rd_pend_atomic;
  wire bypass_take = bypass & dat_mrg_ready;

  wire out_fire = out_valid & (out_evb ? sdat_evb_ready : dat_mrg_ready);
  // An atomic merge also waits for room for its answer
  assign stage_free = ~rd_pend & (~out_valid | out_fire);
  assign rd_ready   = stage_free & (~port_pay[SDAT_PW-1] | at_mrg_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend <= 1'b0;
      rd_pend_atomic <= 1'b0;
      rd_pend_dirty <= 1'b0;
      rd_pend_evb <= 1'b0;
      rd_pend_idx <= {EVB_W{1'b0}};
      rd_pend_set <= {SET_W{1'b0}};
      rd_pend_way <= {WAY_W{1'b0}};
      rd_pend_trk <= {TRK_W{1'b0}};
    end else begin
      rd_pend <= rd_fire;
      if (rd_fire) begin
        {rd_pend_atomic, rd_pend_dirty, rd_pend_evb, rd_pend_idx, rd_pend_way, rd_pend_set} <= rd_pay;
        rd_pend_trk <= rd_trk;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_evb <= 1'b0;
      out_line <= {STORE_W{1'b0}};
      out_set <= {SET_W{1'b0}};
      out_way <= {WAY_W{1'b0}};
      out_trk <= {TRK_W{1'b0}};
      out_full <= 1'b0;
      out_atomic <= 1'b0;
      out_dirty <= 1'b0;
      out_at <= {AT_W{1'b0}};
      sdat_evb_idx_out <= {EVB_W{1'b0}};
    end else if (rd_pend) begin
      // The line store of an atomic tracker holds whatever was offered to it
      out_full <= ~rd_pend_atomic & (&ram_rd_data[LINE_BITS+:LINE_BYTES]);
      out_atomic <= rd_pend_atomic;
      out_dirty <= rd_pend_dirty;
      out_at <= at_rd_data;
      out_valid <= ~bypass_take;
      out_evb <= rd_pend_evb;
      out_line <= ram_rd_data;
      out_set <= rd_pend_set;
      out_way <= rd_pend_way;
      out_trk <= rd_pend_trk;
      sdat_evb_idx_out <= rd_pend_idx;
    end else if (out_fire) begin
      out_valid <= 1'b0;
    end
  end

  assign trk_mrg_valid  = (out_valid & ~out_evb) | bypass;
  assign trk_mrg_set    = bypass ? rd_pend_set : out_set;
  assign trk_mrg_way    = bypass ? rd_pend_way : out_way;
  assign trk_mrg_trk    = bypass ? rd_pend_trk : out_trk;
  assign trk_mrg_full   = ~bypass & out_full;
  assign trk_mrg_atomic = bypass | out_atomic;
  assign trk_mrg_dirty  = bypass ? rd_pend_dirty : out_dirty;
  assign trk_mrg_at     = bypass ? at_rd_data : out_at;
  assign trk_mrg_strb   = out_line[LINE_BITS+:LINE_BYTES];
  assign trk_mrg_data   = out_line[LINE_BITS-1:0];
  assign sdat_evb_valid = out_valid & out_evb;
  assign sdat_evb_trk   = out_trk;
  assign sdat_evb_strb  = out_line[LINE_BITS+:LINE_BYTES];
  assign sdat_evb_data  = out_line[LINE_BITS-1:0];

  // Send one completion per cycle; the stash unit always takes it
  wire [STC_PW-1:0] stc_out;
  wire [ TRK_W-1:0] unused_stc_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(STC_PW)
  ) u_stc (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_stc),
      .req_data(stc_pay),
      .ready(1'b1),
      .valid(slice_stc_valid),
      .trk(unused_stc_trk),
      .data(stc_out),
      .grant(gnt_stc)
  );

  assign slice_stc_flit[STC_HANDLE_LSB+:STQ_HANDLE_W] = stc_out[0+:STQ_HANDLE_W];
  assign slice_stc_flit[STC_RESP_LSB+:2] = stc_out[STQ_HANDLE_W+:2];

endmodule
