// Memory-grant arbiter

module kl_trk_mgnt #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    rq_mem,
    mem_rd_all,
    mem_wr_all,
    cls_all,
    line_all,
    mbw_allow,
    axim_ar_ready,
    gnt_mem,
    trk_ar_valid,
    trk_ar_id,
    trk_ar_line,
    mbw_gnt_valid,
    mbw_gnt_cls,
    mbw_gnt_rd,
    mbw_gnt_wr,
    mbw_gnt_trk,
    mbw_ask_cls
);

  `include "kl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRK_NUM-1:0] rq_mem;
  input wire [TRK_NUM-1:0] mem_rd_all;
  input wire [TRK_NUM-1:0] mem_wr_all;
  input wire [TRK_NUM*CLS_W-1:0] cls_all;
  input wire [TRK_NUM*LINE_W-1:0] line_all;
  input wire [NUM_CLASSES-1:0] mbw_allow;
  input wire axim_ar_ready;
  output wire [TRK_NUM-1:0] gnt_mem;
  output wire trk_ar_valid;
  output wire [TRK_W-1:0] trk_ar_id;
  output wire [LINE_W-1:0] trk_ar_line;
  output wire mbw_gnt_valid;
  output wire [CLS_W-1:0] mbw_gnt_cls;
  output wire mbw_gnt_rd;
  output wire mbw_gnt_wr;
  output wire [TRK_W-1:0] mbw_gnt_trk;
  output wire [NUM_CLASSES-1:0] mbw_ask_cls;

  localparam GROUP = (TRK_NUM < 16) ? TRK_NUM : 16;
  localparam GROUP_W = $clog2(GROUP);
  localparam GROUPS = TRK_NUM / GROUP;
  localparam PAY_W = LINE_W + 2;
  localparam [CLS_W-1:0] LAST_CLASS = {CLS_W{1'b1}};
  localparam [TRK_W-1:0] LAST_TRK = {TRK_W{1'b1}};

  // Trackers above a pointer, which a search takes first
  function [TRK_NUM-1:0] trk_above;
    input [TRK_W-1:0] ptr;
    integer i;
    begin
      for (i = 0; i < TRK_NUM; i = i + 1) trk_above[i] = i > ptr;
    end
  endfunction

  function [NUM_CLASSES-1:0] cls_above;
    input [CLS_W-1:0] ptr;
    integer i;
    begin
      for (i = 0; i < NUM_CLASSES; i = i + 1) cls_above[i] = i > ptr;
    end
  endfunction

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

  // The offer: the tracker chosen a cycle ahead of its grant
  reg offer_valid_q;
  reg [TRK_NUM-1:0] offer_onehot_q;
  reg [TRK_W-1:0] offer_trk_q;
  reg [CLS_W-1:0] offer_cls_q;
  reg offer_rd_q;
  reg offer_wr_q;
  reg [LINE_W-1:0] offer_line_q;

  // The class chosen a cycle ahead of the tracker search, with its trackers,
  // the trackers after its pointer, and whether the offer is of that class
  reg [CLS_W-1:0] pick_cls_q;
  reg [TRK_NUM-1:0] pick_match_q;
  reg [TRK_NUM-1:0] pick_above_q;
  reg pick_same_q;

  // Round-robin pointers: the class last searched and each class's tracker
  // last granted
  reg [CLS_W-1:0] cls_last_q;
  reg [NUM_CLASSES*TRK_W-1:0] trk_last_q;

  reg [NUM_CLASSES-1:0] ask_q;

  // Grant the offer while its class is allowed. A read also needs the
  // memory master, and its grant is the AR handshake. An offer whose class
  // has just lost its allow to the grant before it is dropped and found
  // again later, because holding it would stall every other class.
  wire offer_allow = mbw_allow[offer_cls_q];
  wire grant = offer_valid_q & offer_allow & (~offer_rd_q | axim_ar_ready);
  wire offer_drop = offer_valid_q & ~offer_allow;
  wire offer_free = ~offer_valid_q | grant | offer_drop;

  assign gnt_mem = grant ? offer_onehot_q : {TRK_NUM{1'b0}};
  assign trk_ar_valid = offer_valid_q & offer_rd_q & offer_allow;
  assign trk_ar_id = offer_trk_q;
  assign trk_ar_line = offer_line_q;
  assign mbw_gnt_valid = grant;
  assign mbw_gnt_cls = offer_cls_q;
  assign mbw_gnt_rd = offer_rd_q;
  assign mbw_gnt_wr = offer_wr_q;
  assign mbw_gnt_trk = offer_trk_q;
  assign mbw_ask_cls = ask_q;

  // Search the chosen class for an ask, leaving out the offered tracker.
  // While the offer is of the same class, the search starts after it,
  // because its grant moves that class's pointer there in this cycle.
  wire [TRK_NUM*PAY_W-1:0] pay_all;

  genvar t;
  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_pay
      assign pay_all[t*PAY_W+:PAY_W] = {line_all[t*LINE_W+:LINE_W], mem_wr_all[t], mem_rd_all[t]};
    end
  endgenerate

  wire pick_allow = mbw_allow[pick_cls_q];
  wire [TRK_NUM-1:0] search_mask = pick_same_q ? trk_above(offer_trk_q) : pick_above_q;
  wire [TRK_NUM-1:0] cand = rq_mem & pick_match_q & ~offer_onehot_q;
  wire [TRK_NUM-1:0] masked_req = cand & search_mask;
  wire masked_found = |masked_req;

  // Apply the class's allow only to the load, which keeps it off the search
  wire cand_found = pick_allow & (|cand);
  wire load = offer_free & cand_found;

  // Each group of trackers finds its first masked and first plain ask and
  // selects their payloads, and the first group that has one picks among
  // them, so that no search over every tracker feeds the payload select
  wire [GROUPS-1:0] group_masked;
  wire [GROUPS-1:0] group_plain;
  wire [GROUPS-1:0] pick_masked;
  wire [GROUPS-1:0] pick_plain;
  wire [TRK_NUM-1:0] masked_onehot;
  wire [TRK_NUM-1:0] plain_onehot;
  wire [GROUPS*TRK_W-1:0] masked_idx;
  wire [GROUPS*TRK_W-1:0] plain_idx;
  wire [GROUPS*PAY_W-1:0] masked_pay;
  wire [GROUPS*PAY_W-1:0] plain_pay;
  reg [TRK_NUM-1:0] found_onehot;
  reg [TRK_W-1:0] found_idx;
  reg [PAY_W-1:0] found_pay;

  genvar g;
  integer k;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GROUP-1:0] group_masked_req = masked_req[g*GROUP+:GROUP];
      wire [GROUP-1:0] group_plain_req = cand[g*GROUP+:GROUP];
      wire [GROUP-1:0] masked_first;
      wire [GROUP-1:0] plain_first;
      wire [GROUP_W-1:0] masked_local;
      wire [GROUP_W-1:0] plain_local;
      reg [PAY_W-1:0] masked_pick;
      reg [PAY_W-1:0] plain_pick;
      integer m;

      kl_lib_ffs #(
          .N(GROUP)
      ) u_masked_ffs (
          .req(group_masked_req),
          .found(group_masked[g]),
          .idx(masked_local),
          .onehot(masked_first)
      );

      kl_lib_ffs #(
          .N(GROUP)
      ) u_plain_ffs (
          .req(group_plain_req),
          .found(group_plain[g]),
          .idx(plain_local),
          .onehot(plain_first)
      );

      // Select both payloads through their one-hot results
      always @* begin
        masked_pick = {PAY_W{1'b0}};
        plain_pick  = {PAY_W{1'b0}};
        for (m = 0; m < GROUP; m = m + 1) begin
          masked_pick = masked_pick | ({PAY_W{masked_first[m]}} & pay_all[(g*GROUP+m)*PAY_W+:PAY_W]);
          plain_pick = plain_pick | ({PAY_W{plain_first[m]}} & pay_all[(g*GROUP+m)*PAY_W+:PAY_W]);
        end
      end

      // Put the group number above the index inside the group
      if (GROUPS > 1) begin : g_wide
        localparam [TRK_W-GROUP_W-1:0] GROUP_NUM = g;
        assign masked_idx[g*TRK_W+:TRK_W] = {GROUP_NUM, masked_local};
        assign plain_idx[g*TRK_W+:TRK_W]  = {GROUP_NUM, plain_local};
      end else begin : g_single
        assign masked_idx[g*TRK_W+:TRK_W] = masked_local;
        assign plain_idx[g*TRK_W+:TRK_W]  = plain_local;
      end

      assign masked_onehot[g*GROUP+:GROUP] = masked_first;
      assign plain_onehot[g*GROUP+:GROUP] = plain_first;
      assign masked_pay[g*PAY_W+:PAY_W] = masked_pick;
      assign plain_pay[g*PAY_W+:PAY_W] = plain_pick;

      // Pick the first group with a masked ask, else with a plain one
      if (g == 0) begin : g_first
        assign pick_masked[g] = group_masked[g];
        assign pick_plain[g]  = ~masked_found & group_plain[g];
      end else begin : g_later
        assign pick_masked[g] = group_masked[g] & ~|group_masked[g-1:0];
        assign pick_plain[g]  = ~masked_found & group_plain[g] & ~|group_plain[g-1:0];
      end
    end
  endgenerate

  // Combine the chosen group's tracker, index and payload
  always @* begin
    found_onehot = {TRK_NUM{1'b0}};
    found_idx = {TRK_W{1'b0}};
    found_pay = {PAY_W{1'b0}};
    for (k = 0; k < GROUPS; k = k + 1) begin
      found_onehot[k*GROUP+:GROUP] = ({GROUP{pick_masked[k]}} & masked_onehot[k*GROUP+:GROUP]) |
          ({GROUP{pick_plain[k]}} & plain_onehot[k*GROUP+:GROUP]);
      found_idx = found_idx | ({TRK_W{pick_masked[k]}} & masked_idx[k*TRK_W+:TRK_W]) |
          ({TRK_W{pick_plain[k]}} & plain_idx[k*TRK_W+:TRK_W]);
      found_pay = found_pay | ({PAY_W{pick_masked[k]}} & masked_pay[k*PAY_W+:PAY_W]) |
          ({PAY_W{pick_plain[k]}} & plain_pay[k*PAY_W+:PAY_W]);
    end
  end

  // Load the found ask into the offer whenever the offer is free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_onehot_q <= {TRK_NUM{1'b0}};
      offer_trk_q <= {TRK_W{1'b0}};
      offer_cls_q <= {CLS_W{1'b0}};
      offer_rd_q <= 1'b0;
      offer_wr_q <= 1'b0;
      offer_line_q <= {LINE_W{1'b0}};
    end else if (offer_free) begin
      offer_valid_q <= cand_found;
      offer_onehot_q <= {TRK_NUM{pick_allow}} & found_onehot;
      offer_trk_q <= found_idx;
      offer_cls_q <= pick_cls_q;
      offer_rd_q <= found_pay[0];
      offer_wr_q <= found_pay[1];
      offer_line_q <= found_pay[2+:LINE_W];
    end
  end

  // Note the classes that have asks, each class by an OR of its own, since
  // an update through the class index would build a chain over the trackers
  wire [NUM_CLASSES-1:0] ask_d;

  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_ask
      wire [TRK_NUM-1:0] ask_of_class;

      for (t = 0; t < TRK_NUM; t = t + 1) begin : g_trk
        assign ask_of_class[t] = rq_mem[t] && (cls_all[t*CLS_W+:CLS_W] == c);
      end

      assign ask_d[c] = |ask_of_class;
    end
  endgenerate

  // Choose the next class among the allowed classes with asks, both from
  // the pointer as it is and from the pointer moved past the class that the
  // search takes in this cycle, so that the search result only selects
  wire [NUM_CLASSES-1:0] eligible = ask_q & mbw_allow;
  wire [NUM_CLASSES-1:0] stay_masked = eligible & cls_above(cls_last_q);
  wire [NUM_CLASSES-1:0] move_masked = eligible & cls_above(pick_cls_q);
  wire stay_masked_found;
  wire move_masked_found;
  wire eligible_found;
  wire [CLS_W-1:0] stay_masked_cls;
  wire [CLS_W-1:0] move_masked_cls;
  wire [CLS_W-1:0] plain_cls;
  wire [NUM_CLASSES-1:0] unused_stay_onehot;
  wire [NUM_CLASSES-1:0] unused_move_onehot;
  wire [NUM_CLASSES-1:0] unused_plain_onehot;

  kl_lib_ffs #(
      .N(NUM_CLASSES)
  ) u_stay_ffs (
      .req(stay_masked),
      .found(stay_masked_found),
      .idx(stay_masked_cls),
      .onehot(unused_stay_onehot)
  );

  kl_lib_ffs #(
      .N(NUM_CLASSES)
  ) u_move_ffs (
      .req(move_masked),
      .found(move_masked_found),
      .idx(move_masked_cls),
      .onehot(unused_move_onehot)
  );

  kl_lib_ffs #(
      .N(NUM_CLASSES)
  ) u_plain_cls_ffs (
      .req(eligible),
      .found(eligible_found),
      .idx(plain_cls),
      .onehot(unused_plain_onehot)
  );

  wire [CLS_W-1:0] stay_cls = stay_masked_found ? stay_masked_cls : plain_cls;
  wire [CLS_W-1:0] move_cls = move_masked_found ? move_masked_cls : plain_cls;
  wire [CLS_W-1:0] next_cls = load ? move_cls : stay_cls;

  // Take each class's tracker pointer with this cycle's grant applied
  reg [NUM_CLASSES*TRK_W-1:0] trk_last_now;

  always @* begin
    trk_last_now = trk_last_q;
    if (grant) trk_last_now[offer_cls_q*TRK_W+:TRK_W] = offer_trk_q;
  end

  wire [  TRK_W-1:0] stay_ptr = trk_last_now[stay_cls*TRK_W+:TRK_W];
  wire [  TRK_W-1:0] move_ptr = trk_last_now[move_cls*TRK_W+:TRK_W];

  // Mark the trackers of both choices. A tracker's class is settled a
  // cycle before it asks, so the match may be taken a cycle early.
  wire [TRK_NUM-1:0] stay_match;
  wire [TRK_NUM-1:0] move_match;

  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_match
      assign stay_match[t] = cls_all[t*CLS_W+:CLS_W] == stay_cls;
      assign move_match[t] = cls_all[t*CLS_W+:CLS_W] == move_cls;
    end
  endgenerate

  wire [TRK_NUM-1:0] next_match = {TRK_NUM{eligible_found}} & (load ? move_match : stay_match);
  wire [TRK_NUM-1:0] next_above = load ? trk_above(move_ptr) : trk_above(stay_ptr);

  // Compare the next offer's class with the next choice: the loaded ask's
  // class on a load, else the class of an offer that stays
  wire next_same = load ? (pick_cls_q == move_cls) : (~offer_free & (offer_cls_q == stay_cls));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_q <= {NUM_CLASSES{1'b0}};
      pick_cls_q <= {CLS_W{1'b0}};
      pick_match_q <= {TRK_NUM{1'b0}};
      pick_above_q <= {TRK_NUM{1'b0}};
      pick_same_q <= 1'b0;
      cls_last_q <= LAST_CLASS;
      trk_last_q <= {NUM_CLASSES{LAST_TRK}};
    end else begin
      ask_q <= ask_d;
      pick_cls_q <= next_cls;
      pick_match_q <= next_match;
      pick_above_q <= next_above;
      pick_same_q <= next_same;
      if (load) cls_last_q <= pick_cls_q;
      trk_last_q <= trk_last_now;
    end
  end

endmodule
