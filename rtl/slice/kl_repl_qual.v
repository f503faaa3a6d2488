// Replacement state check and victim qualifiers

module kl_repl_qual #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    rs_in,
    epoch,
    rs_fixed,
    parity_bad,
    bad_way,
    fill_onehot,
    fill_before,
    rank_after,
    lasthit_differs,
    fill_nonzero,
    epoch_is_cur,
    epoch_is_next
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  input wire [RS_SET_W-1:0] rs_in;
  input wire [EPOCH_W-1:0] epoch;
  output wire [RS_SET_W-1:0] rs_fixed;
  output wire parity_bad;
  output wire [WAY_W-1:0] bad_way;
  output wire [NUM_WAYS*NUM_WAYS-1:0] fill_onehot;
  output wire [NUM_WAYS*NUM_WAYS-1:0] fill_before;
  output wire [NUM_WAYS*NUM_WAYS-1:0] rank_after;
  output wire [NUM_WAYS-1:0] lasthit_differs;
  output wire [NUM_WAYS-1:0] fill_nonzero;
  output wire [NUM_WAYS-1:0] epoch_is_cur;
  output wire [NUM_WAYS-1:0] epoch_is_next;

  wire [NUM_WAYS-1:0] way_bad;
  wire [RS_SET_W-1:0] rs_reset;
  wire [ EPOCH_W-1:0] epoch_next = epoch + 1'b1;
  wire                unused_found;
  wire [NUM_WAYS-1:0] unused_onehot;

  genvar w;

  // Check parity and build the reset state
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_check
      localparam [POS_W-1:0] WAY_POS = w;
      assign way_bad[w] = ^rs_in[w*RS_WAY_W+:RS_WAY_W];
      assign rs_reset[w*RS_WAY_W+:RS_WAY_W] = {
        1'b0, {EPOCH_W{1'b0}}, {POS_W{1'b0}}, WAY_POS, WAY_POS
      };
    end
  endgenerate

  assign parity_bad = |way_bad;
  assign rs_fixed   = parity_bad ? rs_reset : rs_in;

  kl_lib_ffs #(
      .N(NUM_WAYS)
  ) u_bad_way (
      .req(way_bad),
      .found(unused_found),
      .idx(bad_way),
      .onehot(unused_onehot)
  );

  // Qualify each way on the checked state
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_qual
      wire [  POS_W-1:0] fill = rs_fixed[w*RS_WAY_W+RS_FILL_LSB+:POS_W];
      wire [  POS_W-1:0] lasthit = rs_fixed[w*RS_WAY_W+RS_LASTHIT_LSB+:POS_W];
      wire [EPOCH_W-1:0] hit_epoch = rs_fixed[w*RS_WAY_W+RS_EPOCH_LSB+:EPOCH_W];
      genvar p;
      for (p = 0; p < NUM_WAYS; p = p + 1) begin : g_pos
        localparam [POS_W-1:0] POS = p;
        assign fill_onehot[w*NUM_WAYS+p] = fill == POS;
      end
      assign lasthit_differs[w] = lasthit != fill;
      assign fill_nonzero[w]    = |fill;
      assign epoch_is_cur[w]    = hit_epoch == epoch;
      assign epoch_is_next[w]   = hit_epoch == epoch_next;
    end
  endgenerate

  // Order the ways pairwise for victim choice: way v is listed in row w when
  // it has a smaller fill position, or a larger recency rank, than way w. A
  // tie goes to the lower way, as a search from way 0 would give.
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_row
      wire [POS_W-1:0] fill_w = rs_fixed[w*RS_WAY_W+RS_FILL_LSB+:POS_W];
      wire [POS_W-1:0] rank_w = rs_fixed[w*RS_WAY_W+RS_RECENCY_LSB+:POS_W];
      genvar v;
      for (v = 0; v < NUM_WAYS; v = v + 1) begin : g_col
        wire [POS_W-1:0] fill_v = rs_fixed[v*RS_WAY_W+RS_FILL_LSB+:POS_W];
        wire [POS_W-1:0] rank_v = rs_fixed[v*RS_WAY_W+RS_RECENCY_LSB+:POS_W];
        if (v < w) begin : g_lower
          assign fill_before[w*NUM_WAYS+v] = fill_v <= fill_w;
          assign rank_after[w*NUM_WAYS+v]  = rank_v >= rank_w;
        end else begin : g_upper
          assign fill_before[w*NUM_WAYS+v] = fill_v < fill_w;
          assign rank_after[w*NUM_WAYS+v]  = rank_v > rank_w;
        end
      end
    end
  endgenerate

endmodule
