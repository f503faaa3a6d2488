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

  // Search from the pointer first, then from zero. Each group of 16
  // trackers finds its first masked and first plain request and selects
  // their payloads, and the first group that has one picks among them, so
  // that no 64-bit search feeds the payload select.
  localparam GROUP = 16;
  localparam GROUP_W = 4;
  localparam GROUPS = TRK_NUM / GROUP;

  reg [TRK_NUM-1:0] prio_mask;
  wire [TRK_NUM-1:0] masked_req = arb_req & prio_mask;
  wire masked_found = |masked_req;
  wire arb_valid = |arb_req;
  wire [GROUPS-1:0] group_masked;
  wire [GROUPS-1:0] group_plain;
  wire [GROUPS-1:0] pick_masked;
  wire [GROUPS-1:0] pick_plain;
  wire [TRK_NUM-1:0] masked_onehot;
  wire [TRK_NUM-1:0] plain_onehot;
  wire [GROUPS*GROUP_W-1:0] masked_local;
  wire [GROUPS*GROUP_W-1:0] plain_local;
  wire [GROUPS*WIDTH-1:0] masked_data;
  wire [GROUPS*WIDTH-1:0] plain_data;
  reg [TRK_NUM-1:0] arb_grant;
  reg [TRK_W-1:0] arb_idx;
  reg [WIDTH-1:0] arb_data;

  genvar g;
  integer t;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GROUP-1:0] group_masked_req = masked_req[g*GROUP+:GROUP];
      wire [GROUP-1:0] group_plain_req = arb_req[g*GROUP+:GROUP];
      wire [GROUP-1:0] masked_first;
      wire [GROUP-1:0] plain_first;
      reg [WIDTH-1:0] masked_pick;
      reg [WIDTH-1:0] plain_pick;
      integer m;

      kl_lib_ffs #(
          .N(GROUP)
      ) u_masked_ffs (
          .req(group_masked_req),
          .found(group_masked[g]),
          .idx(masked_local[g*GROUP_W+:GROUP_W]),
          .onehot(masked_first)
      );

      kl_lib_ffs #(
          .N(GROUP)
      ) u_plain_ffs (
          .req(group_plain_req),
          .found(group_plain[g]),
          .idx(plain_local[g*GROUP_W+:GROUP_W]),
          .onehot(plain_first)
      );

      // Select both payloads through their one-hot results
      always @* begin
        masked_pick = {WIDTH{1'b0}};
        plain_pick  = {WIDTH{1'b0}};
        for (m = 0; m < GROUP; m = m + 1) begin
          masked_pick = masked_pick | ({WIDTH{masked_first[m]}} & req_data[(g*GROUP+m)*WIDTH+:WIDTH]);
          plain_pick = plain_pick | ({WIDTH{plain_first[m]}} & req_data[(g*GROUP+m)*WIDTH+:WIDTH]);
        end
      end

      assign masked_onehot[g*GROUP+:GROUP] = masked_first;
      assign plain_onehot[g*GROUP+:GROUP] = plain_first;
      assign masked_data[g*WIDTH+:WIDTH] = masked_pick;
      assign plain_data[g*WIDTH+:WIDTH] = plain_pick;

      // Pick the first group with a masked request, else with a plain one
      if (g == 0) begin : g_first
        assign pick_masked[g] = group_masked[g];
        assign pick_plain[g]  = ~masked_found & group_plain[g];
      end else begin : g_later
        assign pick_masked[g] = group_masked[g] & ~|group_masked[g-1:0];
        assign pick_plain[g]  = ~masked_found & group_plain[g] & ~|group_plain[g-1:0];
      end
    end
  endgenerate

  // Combine the chosen group's grant, index and payload
  always @* begin
    arb_grant = {TRK_NUM{1'b0}};
    arb_idx   = {TRK_W{1'b0}};
    arb_data  = {WIDTH{1'b0}};
    for (t = 0; t < GROUPS; t = t + 1) begin
      arb_grant[t*GROUP+:GROUP] = ({GROUP{pick_masked[t]}} & masked_onehot[t*GROUP+:GROUP]) |
          ({GROUP{pick_plain[t]}} & plain_onehot[t*GROUP+:GROUP]);
      arb_idx = arb_idx | ({TRK_W{pick_masked[t]}} & {t[TRK_W-GROUP_W-1:0], masked_local[t*GROUP_W+:GROUP_W]}) |
          ({TRK_W{pick_plain[t]}} & {t[TRK_W-GROUP_W-1:0], plain_local[t*GROUP_W+:GROUP_W]});
      arb_data = arb_data | ({WIDTH{pick_masked[t]}} & masked_data[t*WIDTH+:WIDTH]) |
          ({WIDTH{pick_plain[t]}} & plain_data[t*WIDTH+:WIDTH]);
    end
  end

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
