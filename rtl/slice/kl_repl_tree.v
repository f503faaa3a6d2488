// Replacement search tree

module kl_repl_tree #(
    parameter N = 16,
    parameter KEY_W = 4,
    parameter IDX_W = 4,
    parameter FIND_MAX = 0
) (
    input  wire [      N-1:0] valid,
    input  wire [N*KEY_W-1:0] key,
    output wire               found,
    output wire [  IDX_W-1:0] idx
);

  // Nodes in heap order: root 0, leaves N-1 to 2N-2 in way order, so ties
  // resolve to the lower way. N must be a power of two.
  localparam NODES = 2 * N - 1;

  wire [      NODES-1:0] node_valid;
  wire [NODES*KEY_W-1:0] node_key;
  wire [NODES*IDX_W-1:0] node_idx;

  genvar g;

  // Load the leaves
  generate
    for (g = 0; g < N; g = g + 1) begin : g_leaf
      localparam [IDX_W-1:0] LEAF_IDX = g;
      assign node_valid[N-1+g] = valid[g];
      assign node_key[(N-1+g)*KEY_W+:KEY_W] = key[g*KEY_W+:KEY_W];
      assign node_idx[(N-1+g)*IDX_W+:IDX_W] = LEAF_IDX;
    end
  endgenerate

  // Keep the better child at each node
  generate
    for (g = 0; g < N - 1; g = g + 1) begin : g_node
      wire             left_valid = node_valid[2*g+1];
      wire             right_valid = node_valid[2*g+2];
      wire [KEY_W-1:0] left_key = node_key[(2*g+1)*KEY_W+:KEY_W];
      wire [KEY_W-1:0] right_key = node_key[(2*g+2)*KEY_W+:KEY_W];
      wire             left_better;
      wire             take_left;

      if (FIND_MAX != 0) begin : g_max
        assign left_better = left_key >= right_key;
      end else begin : g_min
        assign left_better = left_key <= right_key;
      end

      assign take_left = left_valid & (~right_valid | left_better);
      assign node_valid[g] = left_valid | right_valid;
      assign node_key[g*KEY_W+:KEY_W] = take_left ? left_key : right_key;
      assign node_idx[g*IDX_W+:IDX_W] = take_left ? node_idx[(2*g+1)*IDX_W+:IDX_W] :
          node_idx[(2*g+2)*IDX_W+:IDX_W];
    end
  endgenerate

  wire [KEY_W-1:0] unused_root_key = node_key[KEY_W-1:0];

  assign found = node_valid[0];
  assign idx   = node_idx[IDX_W-1:0];

endmodule
