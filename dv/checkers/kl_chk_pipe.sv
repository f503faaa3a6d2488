// Lookup pipeline checker

module kl_chk_pipe #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ing_valid_p1,
    input logic ing_probe_p1,
    input logic pipe_mnt_valid_p4,
    input logic [5:0] ing_trk_p1,
    input logic [4:0] pipe_stage_valid,
    input logic [5*$clog2(NUM_SETS)-1:0] pipe_stage_set,
    input logic pipe_res_valid_p4,
    input logic [5:0] pipe_res_trk_p4,
    input logic [2:0] pipe_res_kind_p4,
    input logic [4:0] pipe_res_act_p4,
    input logic pipe_rp_commit_p4,
    input logic pipe_tag_wr_valid_p4,
    input logic pipe_dat_rd_valid_p4,
    input logic pipe_rb_release_p4,
    input logic [NUM_WAYS-1:0] pipe_rp_cand_p3,
    input logic [$clog2(NUM_WAYS)-1:0] pipe_res_way_p4,
    input logic repl_victim_valid_p4,
    input logic [$clog2(NUM_WAYS)-1:0] repl_victim_way_p4,
    input logic double_any_p3,
    input logic [$clog2(NUM_WAYS)-1:0] double_way_p3,
    input logic vic_double_p3
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  // Keep every set in P1 to P5 distinct
  genvar a;
  genvar b;
  generate
    for (a = 0; a < 5; a = a + 1) begin : g_stage_a
      for (b = a + 1; b < 5; b = b + 1) begin : g_stage_b
        a_set_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(pipe_stage_valid[a] && pipe_stage_valid[b] &&
              (pipe_stage_set[a*SET_W+:SET_W] == pipe_stage_set[b*SET_W+:SET_W])))
        else
          $error(
              "kl_chk_pipe: stages P%0d and P%0d hold set %0d in %m",
              a + 1,
              b + 1,
              pipe_stage_set[a*SET_W+:SET_W]
          );
      end
    end
  endgenerate

  // One result per lookup, exactly three cycles after P1
  a_res_after_adm :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 (pipe_res_valid_p4 == $past(
      ing_valid_p1 && !ing_probe_p1, 3
  )))
  else
    $error(
        "kl_chk_pipe: result valid %0b, P1 three cycles before %0b in %m",
        pipe_res_valid_p4,
        $past(
            ing_valid_p1, 3
        )
    );

  a_res_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_res_valid_p4 |-> (pipe_res_trk_p4 == $past(
      ing_trk_p1, 3
  )))
  else
    $error(
        "kl_chk_pipe: result for tracker %0d, admitted %0d in %m",
        pipe_res_trk_p4,
        $past(
            ing_trk_p1, 3
        )
    );

  // A probe gives its result to its walker, three cycles after P1
  a_probe_after_adm :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 (pipe_mnt_valid_p4 == $past(
      ing_valid_p1 && ing_probe_p1, 3
  )))
  else $error("kl_chk_pipe: probe result does not follow its lookup in %m");

  // Side effects only come with a result; a probe may only write its tag
  a_side_effects :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_res_valid_p4 |-> !(pipe_rp_commit_p4 || (pipe_tag_wr_valid_p4 && !pipe_mnt_valid_p4) ||
                              pipe_dat_rd_valid_p4 || pipe_rb_release_p4))
  else $error("kl_chk_pipe: write, read, commit or release without a result in %m");

  a_data_read_act :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_dat_rd_valid_p4 == (pipe_res_valid_p4 && (pipe_res_act_p4 == ACT_DATA)))
  else
    $error(
        "kl_chk_pipe: data read %0d for action %0d in %m", pipe_dat_rd_valid_p4, pipe_res_act_p4
    );

  a_commit_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_rp_commit_p4 |-> ((pipe_res_kind_p4 == RES_HIT) || (pipe_res_kind_p4 == RES_MISS)))
  else $error("kl_chk_pipe: commit with result kind %0d in %m", pipe_res_kind_p4);

  // A victim is always a candidate way
  logic [NUM_WAYS-1:0] cand_p4;
  always_ff @(posedge clk) cand_p4 <= pipe_rp_cand_p3;

  a_victim_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_res_valid_p4 && (pipe_res_kind_p4 == RES_MISS)) |-> cand_p4[pipe_res_way_p4])
  else $error("kl_chk_pipe: victim way %0d was not a candidate in %m", pipe_res_way_p4);

  // The P3 flag of a fill on the double-bit way agrees with the victim
  logic lookup_p4;
  logic double_p4;
  logic [$clog2(NUM_WAYS)-1:0] double_way_p4;
  logic vic_double_p4;
  always_ff @(posedge clk) begin
    lookup_p4 <= pipe_stage_valid[2];
    double_p4 <= double_any_p3;
    double_way_p4 <= double_way_p3;
    vic_double_p4 <= vic_double_p3;
  end

  a_victim_double :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_p4 && repl_victim_valid_p4 && double_p4) |->
      (vic_double_p4 == (repl_victim_way_p4 == double_way_p4)))
  else
    $error(
        "kl_chk_pipe: victim way %0d and double-bit way %0d disagree with the P3 flag in %m",
        repl_victim_way_p4,
        double_way_p4
    );

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pipe_stage_valid,
        pipe_res_valid_p4,
        pipe_tag_wr_valid_p4,
        pipe_dat_rd_valid_p4,
        pipe_rp_commit_p4,
        pipe_rb_release_p4
      }
  ))
  else $error("kl_chk_pipe: unknown control output in %m");

endmodule

bind kl_pipe kl_chk_pipe #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_pipe (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_valid_p1        (ing_valid_p1),
    .ing_probe_p1        (ing_probe_p1),
    .pipe_mnt_valid_p4   (pipe_mnt_valid_p4),
    .ing_trk_p1          (ing_trk_p1),
    .pipe_stage_valid    (pipe_stage_valid),
    .pipe_stage_set      (pipe_stage_set),
    .pipe_res_valid_p4   (pipe_res_valid_p4),
    .pipe_res_trk_p4     (pipe_res_trk_p4),
    .pipe_res_kind_p4    (pipe_res_kind_p4),
    .pipe_res_act_p4     (pipe_res_act_p4),
    .pipe_rp_commit_p4   (pipe_rp_commit_p4),
    .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
    .pipe_dat_rd_valid_p4(pipe_dat_rd_valid_p4),
    .pipe_rb_release_p4  (pipe_rb_release_p4),
    .pipe_rp_cand_p3     (pipe_rp_cand_p3),
    .pipe_res_way_p4     (pipe_res_way_p4),
    .repl_victim_valid_p4(repl_victim_valid_p4),
    .repl_victim_way_p4  (repl_victim_way_p4),
    .double_any_p3       (double_any_p3),
    .double_way_p3       (double_way_p3),
    .vic_double_p3       (vic_double_p3)
);
