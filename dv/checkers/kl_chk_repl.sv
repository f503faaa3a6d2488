// Replacement engine checker

module kl_chk_repl #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    valid_p4,
    hit_p4,
    cand_p4,
    valid_ways_p4,
    pipe_rp_commit_p4,
    repl_victim_valid_p4,
    repl_victim_way_p4,
    repl_rs_wr_valid_p5,
    repl_rs_wr_data_p5,
    repl_escape_points
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic valid_p4;
  input logic hit_p4;
  input logic [NUM_WAYS-1:0] cand_p4;
  input logic [NUM_WAYS-1:0] valid_ways_p4;
  input logic pipe_rp_commit_p4;
  input logic repl_victim_valid_p4;
  input logic [WAY_W-1:0] repl_victim_way_p4;
  input logic repl_rs_wr_valid_p5;
  input logic [RS_SET_W-1:0] repl_rs_wr_data_p5;
  input logic [11:0] repl_escape_points;

  // One field of every way forms a permutation of 0 to NUM_WAYS-1
  function automatic bit field_permutation(logic [RS_SET_W-1:0] state, int lsb);
    logic [NUM_WAYS-1:0] seen = '0;
    for (int w = 0; w < NUM_WAYS; w++) seen[state[w*RS_WAY_W+lsb+:POS_W]] = 1'b1;
    return &seen;
  endfunction

  function automatic bit parity_good(logic [RS_SET_W-1:0] state);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (^state[w*RS_WAY_W+:RS_WAY_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Written set state
  a_fill_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) repl_rs_wr_valid_p5 |-> field_permutation(
      repl_rs_wr_data_p5, RS_FILL_LSB
  ))
  else $error("kl_chk_repl: fill positions written are not a permutation in %m");

  a_recency_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) repl_rs_wr_valid_p5 |-> field_permutation(
      repl_rs_wr_data_p5, RS_RECENCY_LSB
  ))
  else $error("kl_chk_repl: recency ranks written are not a permutation in %m");

  a_parity_written :
  assert property (@(posedge clk) disable iff (!rst_n) repl_rs_wr_valid_p5 |-> parity_good(
      repl_rs_wr_data_p5
  ))
  else $error("kl_chk_repl: state written with bad parity in %m");

  // Victim choice
  a_victim_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    repl_victim_valid_p4 |-> cand_p4[repl_victim_way_p4])
  else $error("kl_chk_repl: victim %0d is not a candidate in %m", repl_victim_way_p4);

  a_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (repl_victim_valid_p4 && (cand_p4 & ~valid_ways_p4) != '0) |->
      !valid_ways_p4[repl_victim_way_p4])
  else $error("kl_chk_repl: valid victim chosen over an invalid candidate in %m");

  a_victim_when_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_p4 |-> (repl_victim_valid_p4 == (cand_p4 != '0)))
  else $error("kl_chk_repl: victim valid disagrees with the candidate mask in %m");

  // An allocation needs a victim
  a_alloc_has_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_p4 && pipe_rp_commit_p4 && !hit_p4) |-> repl_victim_valid_p4)
  else $error("kl_chk_repl: allocation committed without a victim in %m");

  // Escape points stay inside the set
  a_points_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (repl_escape_points[3:0] < NUM_WAYS) && (repl_escape_points[7:4] < NUM_WAYS) &&
      (repl_escape_points[11:8] < NUM_WAYS))
  else $error("kl_chk_repl: escape point out of range in %m");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid_p4, repl_victim_valid_p4, repl_rs_wr_valid_p5}
  ))
  else $error("kl_chk_repl: unknown control in %m");

endmodule

bind kl_repl kl_chk_repl #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_repl (
    .clk                 (clk),
    .rst_n               (rst_n),
    .valid_p4            (valid_p4),
    .hit_p4              (hit_p4),
    .cand_p4             (cand_p4),
    .valid_ways_p4       (valid_ways_p4),
    .pipe_rp_commit_p4   (pipe_rp_commit_p4),
    .repl_victim_valid_p4(repl_victim_valid_p4),
    .repl_victim_way_p4  (repl_victim_way_p4),
    .repl_rs_wr_valid_p5 (repl_rs_wr_valid_p5),
    .repl_rs_wr_data_p5  (repl_rs_wr_data_p5),
    .repl_escape_points  (repl_escape_points)
);
