// Tracker request port

module kl_trk_port #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16,
    parameter WIDTH = 8,
    parameter SKID = 0
) (
    clk,
    rst_n,
    req,
    req_data,
    ready,
    valid,
    trk,
    data,
    grant
);

  `include "kl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRK_NUM-1:0] req;
  input wire [TRK_NUM*WIDTH-1:0] req_data;
  input wire ready;
  output reg valid;
  output reg [TRK_W-1:0] trk;
  output reg [WIDTH-1:0] data;
  output wire [TRK_NUM-1:0] grant;

  wire accept = valid & ready;
  wire out_free = ~valid | ready;

  // Keep the held trackers out of the next choice
  reg [TRK_NUM-1:0] held;
  wire skid_valid;
  wire [TRK_NUM-1:0] skid_held;
  wire [TRK_W-1:0] skid_trk;
  wire [WIDTH-1:0] skid_data;
  wire [TRK_NUM-1:0] arb_req = req & ~held & ~skid_held;

  // Search from the pointer first, then from zero
  reg [TRK_NUM-1:0] prio_mask;
  wire [TRK_NUM-1:0] masked_req = arb_req & prio_mask;
  wire masked_found;
  wire [TRK_W-1:0] masked_idx;
  wire [TRK_NUM-1:0] masked_onehot;
  wire arb_valid;
  wire [TRK_W-1:0] plain_idx;
  wire [TRK_NUM-1:0] plain_onehot;

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_masked_ffs (
      .req(masked_req),
      .found(masked_found),
      .idx(masked_idx),
      .onehot(masked_onehot)
  );

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_plain_ffs (
      .req(arb_req),
      .found(arb_valid),
      .idx(plain_idx),
      .onehot(plain_onehot)
  );

  wire [TRK_NUM-1:0] arb_grant = masked_found ? masked_onehot : plain_onehot;
  wire [TRK_W-1:0] arb_idx = masked_found ? masked_idx : plain_idx;

  // Without a skid register the choice waits for the output to be free. With
  // one, it is taken whenever the skid register is empty, so the ready of the
  // port only steers the output registers and never reaches the search.
  wire take = (SKID != 0) ? ~skid_valid : out_free;

  // Mark the requests above the first one of a vector
  function [TRK_NUM-1:0] above_first;
    input [TRK_NUM-1:0] vector;
    integer step;
    reg [TRK_NUM-1:0] seen;
    begin
      seen = vector;
      for (step = 1; step < TRK_NUM; step = step * 2) seen = seen | (seen << step);
      above_first = seen << 1;
    end
  endfunction

  // Move the pointer past the granted request. The new mask comes from
  // prefix ORs of the requests, which run beside the search, so the grant
  // does not feed a 64-bit decrement.
  wire [TRK_NUM-1:0] mask_next = masked_found ? above_first(masked_req) : above_first(arb_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_mask <= {TRK_NUM{1'b1}};
    end else if (take && arb_valid) begin
      prio_mask <= mask_next;
    end
  end

  assign grant = accept ? held : {TRK_NUM{1'b0}};

  // Select the payload through the one-hot grant, so that the index bits
  // do not each steer a 64-to-1 mux of the whole payload
  reg [WIDTH-1:0] arb_data;
  integer t;

  always @* begin
    arb_data = {WIDTH{1'b0}};
    for (t = 0; t < TRK_NUM; t = t + 1) begin
      arb_data = arb_data | ({WIDTH{arb_grant[t]}} & req_data[t*WIDTH+:WIDTH]);
    end
  end

  // Hold the chosen request until it is taken, the skid entry first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      held  <= {TRK_NUM{1'b0}};
      trk   <= {TRK_W{1'b0}};
      data  <= {WIDTH{1'b0}};
    end else if (out_free) begin
      if (skid_valid) begin
        valid <= 1'b1;
        held  <= skid_held;
        trk   <= skid_trk;
        data  <= skid_data;
      end else begin
        valid <= take & arb_valid;
        held  <= take ? arb_grant : {TRK_NUM{1'b0}};
        trk   <= arb_idx;
        data  <= arb_data;
      end
    end
  end

  // Park a choice made while the output waits
  generate
    if (SKID != 0) begin : g_skid
      reg skid_valid_q;
      reg [TRK_NUM-1:0] skid_held_q;
      reg [TRK_W-1:0] skid_trk_q;
      reg [WIDTH-1:0] skid_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          skid_valid_q <= 1'b0;
          skid_held_q  <= {TRK_NUM{1'b0}};
          skid_trk_q   <= {TRK_W{1'b0}};
          skid_data_q  <= {WIDTH{1'b0}};
        end else if (out_free) begin
          skid_valid_q <= 1'b0;
          skid_held_q  <= {TRK_NUM{1'b0}};
        end else if (take && arb_valid) begin
          skid_valid_q <= 1'b1;
          skid_held_q  <= arb_grant;
          skid_trk_q   <= arb_idx;
          skid_data_q  <= arb_data;
        end
      end

      assign skid_valid = skid_valid_q;
      assign skid_held  = skid_held_q;
      assign skid_trk   = skid_trk_q;
      assign skid_data  = skid_data_q;
    end else begin : g_no_skid
      assign skid_valid = 1'b0;
      assign skid_held  = {TRK_NUM{1'b0}};
      assign skid_trk   = {TRK_W{1'b0}};
      assign skid_data  = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
