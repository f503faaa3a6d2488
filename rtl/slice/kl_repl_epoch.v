// Epochs, escape histogram and escape points

module kl_repl_epoch #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_epoch_log2,
    fill_p4,
    hist_en_p5,
    hist_range_p5,
    epoch,
    epoch_bumped,
    escape_mask,
    escape_mask_next,
    escape_points
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam HIST_W = 16;
  localparam LOG_W = 5;
  localparam COUNT_W = 17;
  localparam [LOG_W-1:0] LOG_MIN = 5'd10;
  localparam [LOG_W-1:0] LOG_MAX = 5'd16;
  localparam [HIST_W-1:0] HIST_MAX = {HIST_W{1'b1}};
  localparam [NUM_WAYS-1:0] MASK_EP0_RESET = {{(NUM_WAYS - 1) {1'b1}}, 1'b0};
  localparam [NUM_WAYS-1:0] MASK_EP1_RESET = {{(NUM_WAYS * 3 / 4) {1'b1}}, {(NUM_WAYS / 4) {1'b0}}};
  localparam [NUM_WAYS-1:0] MASK_EP2_RESET = {{(NUM_WAYS / 2) {1'b1}}, {(NUM_WAYS / 2) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [4:0] cfg_epoch_log2;
  input wire fill_p4;
  input wire hist_en_p5;
  input wire [NUM_WAYS-1:0] hist_range_p5;
  output reg [EPOCH_W-1:0] epoch;
  output reg [NUM_WAYS-1:0] epoch_bumped;
  output wire [3*NUM_WAYS-1:0] escape_mask;
  output wire [3*NUM_WAYS-1:0] escape_mask_next;
  output wire [3*4-1:0] escape_points;

  reg [LOG_W-1:0] epoch_log2;
  reg [LOG_W-1:0] epoch_log2_up;
  reg [COUNT_W-1:0] fill_count;
  reg epoch_end_p5;
  reg [NUM_WAYS*HIST_W-1:0] hist;
  reg [NUM_WAYS*LOG_W-1:LOG_W] hist_log;
  reg [NUM_WAYS-1:1] hist_zero;
  reg [NUM_WAYS-1:1] hist_pow2;
  reg [NUM_WAYS-1:0] hist_sat;
  reg [3*NUM_WAYS-1:0] mask_q;
  reg [NUM_WAYS*LOG_W-1:LOG_W] escape_q;
  reg [NUM_WAYS*LOG_W-1:LOG_W] escape_up_q;
  reg [NUM_WAYS-1:1] drop_ss_q;
  reg [NUM_WAYS-1:1] drop_sb_q;
  reg [NUM_WAYS-1:1] drop_bs_q;
  reg [NUM_WAYS-1:1] drop_bb_q;
  reg [NUM_WAYS-1:0] edge_seen;

  wire [COUNT_W-1:0] epoch_last = ({{(COUNT_W - 1) {1'b0}}, 1'b1} << epoch_log2) - 1'b1;
  wire at_last = fill_count >= epoch_last;
  wire epoch_end = fill_p4 & at_last;
  wire [NUM_WAYS-1:0] hist_inc;
  wire [NUM_WAYS*HIST_W-1:0] hist_grown;
  wire [NUM_WAYS*HIST_W-1:0] hist_next;
  wire [NUM_WAYS*LOG_W-1:LOG_W] escape_stay;
  wire [NUM_WAYS*LOG_W-1:LOG_W] escape_bump;
  wire [NUM_WAYS-1:2] rise;
  wire [NUM_WAYS-1:0] drop;
  wire edge_found;
  wire [NUM_WAYS-1:0] mask_ep0;
  wire [2*NUM_WAYS-1:0] mask_found;
  wire found_ep1;
  wire found_ep2;
  wire [LOG_W-1:0] log2_next = (cfg_epoch_log2 < LOG_MIN) ? LOG_MIN :
      (cfg_epoch_log2 > LOG_MAX) ? LOG_MAX : cfg_epoch_log2;
  wire [3*NUM_WAYS-1:0] mask_new;

  integer step;

  genvar k;
  genvar i;

  // Compute N - log, floored at zero
  function [LOG_W-1:0] escape_value;
    input [LOG_W-1:0] log2_n;
    input [LOG_W-1:0] log_h;
    begin
      escape_value = (log_h >= log2_n) ? {LOG_W{1'b0}} : log2_n - log_h;
    end
  endfunction

  // Clamp the epoch size
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_log2 <= LOG_MIN;
    end else if (cfg_epoch_log2 < LOG_MIN) begin
      epoch_log2 <= LOG_MIN;
    end else if (cfg_epoch_log2 > LOG_MAX) begin
      epoch_log2 <= LOG_MAX;
    end else begin
      epoch_log2 <= cfg_epoch_log2;
    end
  end

  // Keep the escape value of an empty histogram in a register of its own, so
  // that the increment stays out of the rise search at the epoch end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_log2_up <= LOG_MIN + 1'b1;
    end else begin
      epoch_log2_up <= log2_next + 1'b1;
    end
  end

  // Count fills and end the epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count <= {COUNT_W{1'b0}};
      epoch <= {EPOCH_W{1'b0}};
      epoch_end_p5 <= 1'b0;
    end else begin
      if (fill_p4) begin
        fill_count <= at_last ? {COUNT_W{1'b0}} : fill_count + 1'b1;
      end
      if (epoch_end) begin
        epoch <= epoch + 1'b1;
      end
      epoch_end_p5 <= epoch_end;
    end
  end

  // Flag the end to the next lookup once per way, because each way picks its
  // qualifiers with it. The copies are kept apart, as synthesis would
  // otherwise join them with the P5 flag into one heavily loaded register.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_bumped <= {NUM_WAYS{1'b0}};
    end else begin
      epoch_bumped <= {NUM_WAYS{epoch_end}};
    end
  end

  // Keep the histogram with its saturation flags
  generate
    for (k = 0; k < NUM_WAYS; k = k + 1) begin : g_hist
      wire [HIST_W-1:0] value = hist[k*HIST_W+:HIST_W];
      wire              grows = hist_inc[k] & ~hist_sat[k];
      wire [HIST_W-1:0] value_next = hist_next[k*HIST_W+:HIST_W];

      assign hist_inc[k] = hist_en_p5 & hist_range_p5[k];
      assign hist_grown[k*HIST_W+:HIST_W] = grows ? value + 1'b1 : value;
      assign hist_next[k*HIST_W+:HIST_W] = epoch_end_p5 ? {HIST_W{1'b0}} :
          hist_grown[k*HIST_W+:HIST_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist[k*HIST_W+:HIST_W] <= {HIST_W{1'b0}};
          hist_sat[k] <= 1'b0;
        end else begin
          hist[k*HIST_W+:HIST_W] <= value_next;
          hist_sat[k] <= value_next == HIST_MAX;
        end
      end

      // Keep the log, zero and power-of-two flags from position 1 up. The
      // escape value of position 0 is never compared, because the rise
      // search starts at 2.
      if (k > 0) begin : g_log
        wire [LOG_W-1:0] log_h = hist_log[k*LOG_W+:LOG_W];

        // Form the escape values of the next log and size one cycle ahead, so
        // that the rise search at the epoch end starts from flops
        wire [LOG_W-1:0] log_next = epoch_end_p5 ? {LOG_W{1'b0}} :
            (grows && !hist_zero[k] && hist_pow2[k]) ? log_h + 1'b1 : log_h;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            escape_q[k*LOG_W+:LOG_W] <= escape_value(LOG_MIN, {LOG_W{1'b0}});
            escape_up_q[k*LOG_W+:LOG_W] <= escape_value(LOG_MIN, 5'd1);
          end else begin
            escape_q[k*LOG_W+:LOG_W] <= escape_value(log2_next, log_next);
            escape_up_q[k*LOG_W+:LOG_W] <= escape_value(log2_next, log_next + 1'b1);
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            hist_log[k*LOG_W+:LOG_W] <= {LOG_W{1'b0}};
            hist_zero[k] <= 1'b1;
            hist_pow2[k] <= 1'b0;
          end else begin
            if (epoch_end_p5) begin
              hist_log[k*LOG_W+:LOG_W] <= {LOG_W{1'b0}};
              hist_zero[k] <= 1'b1;
            end else if (grows) begin
              hist_zero[k] <= 1'b0;
              if (!hist_zero[k] && hist_pow2[k]) begin
                hist_log[k*LOG_W+:LOG_W] <= log_h + 1'b1;
              end
            end
            hist_pow2[k] <= (value_next != {HIST_W{1'b0}}) &&
                ((value_next & (value_next - 1'b1)) == {HIST_W{1'b0}});
          end
        end

        // Form the escape value with and without this cycle's increment
        assign escape_stay[k*LOG_W+:LOG_W] = hist_zero[k] ? epoch_log2_up :
            escape_q[k*LOG_W+:LOG_W];
        assign escape_bump[k*LOG_W+:LOG_W] = hist_zero[k] ? epoch_log2 :
            (hist_pow2[k] && !hist_sat[k]) ? escape_up_q[k*LOG_W+:LOG_W] : escape_q[k*LOG_W+:LOG_W];
      end
    end
  endgenerate

  // Find the rises of the escape value above ep0 as the epoch ends, from the
  // histogram that includes this cycle's increment. The four pairings are
  // compared before the increment is known to keep the increment late in the
  // path. The search starts at 2 and does not wait for the lower edge,
  // because every rise is also a fall of the counts and ep0 is 1 or one
  // below the edge.
  generate
    for (k = 2; k < NUM_WAYS; k = k + 1) begin : g_rise
      wire [LOG_W-1:0] here_stay = escape_stay[k*LOG_W+:LOG_W];
      wire [LOG_W-1:0] here_bump = escape_bump[k*LOG_W+:LOG_W];
      wire [LOG_W-1:0] below_stay = escape_stay[(k-1)*LOG_W+:LOG_W];
      wire [LOG_W-1:0] below_bump = escape_bump[(k-1)*LOG_W+:LOG_W];
      wire rise_ss = here_stay > below_stay;
      wire rise_sb = here_stay > below_bump;
      wire rise_bs = here_bump > below_stay;
      wire rise_bb = here_bump > below_bump;

      assign rise[k] = hist_inc[k] ? (hist_inc[k-1] ? rise_bb : rise_bs) :
          (hist_inc[k-1] ? rise_sb : rise_ss);
    end
  endgenerate

  // Find where a counter falls below the one beneath it, the same way. The
  // four pairings are compared one cycle ahead from the next counts, and a
  // saturated counter, which does not grow, is folded into them. The clear
  // at the epoch end is applied after the compare, to keep it off the
  // comparators.
  assign drop[0] = 1'b0;
  generate
    for (k = 1; k < NUM_WAYS; k = k + 1) begin : g_drop
      wire [HIST_W-1:0] here = hist_grown[k*HIST_W+:HIST_W];
      wire [HIST_W-1:0] below = hist_grown[(k-1)*HIST_W+:HIST_W];
      wire below_full = below == HIST_MAX;
      wire less = here < below;
      wire less_equal = here <= below;
      wire less_by_two = ({1'b0, here} + 1'b1) < {1'b0, below};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drop_ss_q[k] <= 1'b0;
          drop_sb_q[k] <= 1'b1;
          drop_bs_q[k] <= 1'b0;
          drop_bb_q[k] <= 1'b0;
        end else begin
          drop_ss_q[k] <= ~epoch_end_p5 & less;
          drop_sb_q[k] <= epoch_end_p5 | (below_full ? less : less_equal);
          drop_bs_q[k] <= ~epoch_end_p5 & less_by_two;
          drop_bb_q[k] <= ~epoch_end_p5 & (below_full ? less_by_two : less);
        end
      end

      // Pick the pairing of this cycle's increments
      assign drop[k] = hist_inc[k] ? (hist_inc[k-1] ? drop_bb_q[k] : drop_bs_q[k]) :
          (hist_inc[k-1] ? drop_sb_q[k] : drop_ss_q[k]);
    end
  endgenerate

  // Mark the positions at or above the lower edge with a prefix OR
  always @(*) begin
    edge_seen = drop;
    for (step = 1; step < NUM_WAYS; step = step * 2) begin
      edge_seen = edge_seen | (edge_seen << step);
    end
  end

  // Place ep0 one below the lower edge and at least at 1. Without an edge it
  // takes 1, its reset value.
  assign edge_found = edge_seen[NUM_WAYS-1];
  assign mask_ep0[0] = 1'b0;
  assign mask_ep0[NUM_WAYS-2:1] = edge_seen[NUM_WAYS-1:2] | {(NUM_WAYS - 2) {~edge_found}};
  assign mask_ep0[NUM_WAYS-1] = 1'b1;

  // Count the rises above ep0 at or below each position, saturating at two,
  // as a thermometer. The counts come from a prefix tree, each level of
  // which merges a run with the run below it.
  localparam LEVEL_W = 2 * NUM_WAYS;

  wire [(WAY_W+1)*LEVEL_W-1:0] count_tree;

  generate
    assign count_tree[0+:4] = 4'b0000;
    for (k = 2; k < NUM_WAYS; k = k + 1) begin : g_count_leaf
      assign count_tree[2*k+:2] = {1'b0, rise[k]};
    end

    for (i = 0; i < WAY_W; i = i + 1) begin : g_count_step
      for (k = 0; k < NUM_WAYS; k = k + 1) begin : g_count_node
        wire [1:0] upper = count_tree[i*LEVEL_W+2*k+:2];
        if (k >= (1 << i)) begin : g_merge
          wire [1:0] lower = count_tree[i*LEVEL_W+2*(k-(1<<i))+:2];
          assign count_tree[(i+1)*LEVEL_W+2*k+:2] = {
            upper[1] | lower[1] | (upper[0] & lower[0]), upper[0] | lower[0]
          };
        end else begin : g_pass
          assign count_tree[(i+1)*LEVEL_W+2*k+:2] = upper;
        end
      end
    end

    // Mark the positions at or above the first and second rise
    for (k = 0; k < NUM_WAYS; k = k + 1) begin : g_mask
      assign mask_found[k] = count_tree[WAY_W*LEVEL_W+2*k];
      assign mask_found[NUM_WAYS+k] = count_tree[WAY_W*LEVEL_W+2*k+1];
    end
  endgenerate

  // Reset a point that found no rise
  assign found_ep1 = mask_found[NUM_WAYS-1];
  assign found_ep2 = mask_found[2*NUM_WAYS-1];
  assign mask_new[0+:NUM_WAYS] = mask_ep0;
  assign mask_new[NUM_WAYS+:NUM_WAYS] = found_ep1 ? mask_found[0+:NUM_WAYS] : MASK_EP1_RESET;
  assign mask_new[2*NUM_WAYS+:NUM_WAYS] = found_ep2 ? mask_found[NUM_WAYS+:NUM_WAYS] : MASK_EP2_RESET;

  // Report each point as its position
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_point
      wire [NUM_WAYS-1:0] point_mask = mask_q[i*NUM_WAYS+:NUM_WAYS];
      wire [WAY_W-1:0] point;
      wire unused_found;
      wire [NUM_WAYS-1:0] unused_onehot;

      kl_lib_ffs #(
          .N(NUM_WAYS)
      ) u_point (
          .req(point_mask),
          .found(unused_found),
          .idx(point),
          .onehot(unused_onehot)
      );

      if (WAY_W < 4) begin : g_pad
        assign escape_points[i*4+:4] = {{(4 - WAY_W) {1'b0}}, point};
      end else begin : g_full
        assign escape_points[i*4+:4] = point;
      end
    end
  endgenerate

  // Take the new points with the epoch end so that the next lookup uses them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {MASK_EP2_RESET, MASK_EP1_RESET, MASK_EP0_RESET};
    end else if (epoch_end) begin
      mask_q <= mask_new;
    end
  end

  assign escape_mask = mask_q;
  assign escape_mask_next = mask_new;

endmodule
