// Merge stage of the tracker stash store loaded before use

module stash_merge_stage_chk (
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic rd_pend
);

  logic reset_done = 1'b0;
  logic loaded;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Note a RAM read arriving, which loads every field of the stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded <= 1'b0;
    else if (rd_pend) loaded <= 1'b1;
  end

  // The stage is valid, and so read by the data array or the eviction
  // buffer, only after such a load
  always_comb begin
    if (reset_done && rst_n) assert (!out_valid || loaded);
  end

endmodule

bind kl_trk_stash stash_merge_stage_chk u_proof (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .rd_pend  (rd_pend)
);
