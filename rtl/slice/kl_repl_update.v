// Set state update at P5

module kl_repl_update #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    rs,
    alloc,
    hit,
    hit_way,
    victim_way,
    epoch,
    rs_new
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  input wire [RS_SET_W-1:0] rs;
  input wire alloc;
  input wire hit;
  input wire [WAY_W-1:0] hit_way;
  input wire [WAY_W-1:0] victim_way;
  input wire [EPOCH_W-1:0] epoch;
  output wire [RS_SET_W-1:0] rs_new;

  wire [WAY_W-1:0] target = alloc ? victim_way : hit_way;
  wire             touch = alloc | hit;
  wire [POS_W-1:0] target_fill = rs[target*RS_WAY_W+RS_FILL_LSB+:POS_W];
  wire [POS_W-1:0] target_rank = rs[target*RS_WAY_W+RS_RECENCY_LSB+:POS_W];

  genvar w;

  // Update the fields of each way, then its parity
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_way
      wire [  POS_W-1:0] fill = rs[w*RS_WAY_W+RS_FILL_LSB+:POS_W];
      wire [  POS_W-1:0] rank = rs[w*RS_WAY_W+RS_RECENCY_LSB+:POS_W];
      wire [  POS_W-1:0] lasthit = rs[w*RS_WAY_W+RS_LASTHIT_LSB+:POS_W];
      wire [EPOCH_W-1:0] hit_epoch = rs[w*RS_WAY_W+RS_EPOCH_LSB+:EPOCH_W];
      localparam [WAY_W-1:0] WAY_IDX = w;
      wire               is_target = touch && (target == WAY_IDX);
      reg  [  POS_W-1:0] fill_new;
      reg  [  POS_W-1:0] rank_new;
      reg  [  POS_W-1:0] lasthit_new;
      reg  [EPOCH_W-1:0] epoch_new;

      always @(*) begin
        fill_new = fill;
        rank_new = rank;
        lasthit_new = lasthit;
        epoch_new = hit_epoch;

        // Push the fill stack down to the victim
        if (alloc) begin
          if (is_target) begin
            fill_new = {POS_W{1'b0}};
          end else if (fill < target_fill) begin
            fill_new = fill + 1'b1;
          end
        end

        // Age the ways younger than the target
        if (touch) begin
          if (is_target) begin
            rank_new = {POS_W{1'b0}};
          end else if (rank < target_rank) begin
            rank_new = rank + 1'b1;
          end
        end

        // Record the hit position
        if (is_target) begin
          lasthit_new = alloc ? {POS_W{1'b0}} : target_fill;
          epoch_new   = epoch;
        end
      end

      assign rs_new[w*RS_WAY_W+:RS_WAY_W] = {
        ^{epoch_new, lasthit_new, rank_new, fill_new}, epoch_new, lasthit_new, rank_new, fill_new
      };
    end
  endgenerate

endmodule
