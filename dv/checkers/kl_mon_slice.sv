// Slice observation points

module kl_mon_slice #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic                         clk,
    input logic                         ing_valid_p1,
    input logic [                  5:0] ing_trk_p1,
    input logic [                  3:0] ing_op_p1,
    input logic [                 37:0] ing_line_p1,
    input logic [                  3:0] ing_cls_p1,
    input logic [$clog2(NUM_CORES)-1:0] ing_core_p1,
    input logic [                  4:0] ing_rid_p1,
    input logic                         ing_reent_p1,
    input logic                         ing_probe_p1,
    input logic                         pipe_mnt_valid_p4,
    input logic [                  1:0] pipe_mnt_act_p4,
    input logic [ $clog2(NUM_WAYS)-1:0] pipe_mnt_res_way_p4,
    input logic                         pipe_res_valid_p4,
    input logic [                  5:0] pipe_res_trk_p4,
    input logic [                  2:0] pipe_res_kind_p4,
    input logic [ $clog2(NUM_WAYS)-1:0] pipe_res_way_p4,
    input logic                         pipe_res_vic_valid_p4,
    input logic [                 37:0] pipe_res_vic_line_p4,
    input logic                         trk_retire_valid,
    input logic [                  5:0] trk_retire_idx,
    input logic [                 63:0] trk_vic_gone,
    input logic                         mbw_gnt_valid,
    input logic [                  3:0] mbw_gnt_cls,
    input logic                         mbw_gnt_rd,
    input logic                         mbw_gnt_wr,
    input logic [                  5:0] mbw_gnt_trk,
    input logic [                 15:0] mbw_allow,
    input logic [                 15:0] mbw_ask_cls
);

  // Widen core and way to the probe interface
  logic        adm_valid;
  logic [ 5:0] adm_trk;
  logic [ 3:0] adm_op;
  logic [37:0] adm_line;
  logic [ 3:0] adm_cls;
  logic [ 3:0] adm_core;
  logic [ 4:0] adm_rid;
  logic        adm_reent;
  logic        res_valid;
  logic [ 5:0] res_trk;
  logic [ 2:0] res_kind;
  logic [ 3:0] res_way;
  logic        res_vic_valid;
  logic [37:0] res_vic_line;
  logic        retire_valid;
  logic [ 5:0] retire_trk;
  logic [63:0] vic_gone;

  // Probes of the maintenance and scrub walkers, which have no tracker
  logic        walk_adm_valid;
  logic [ 3:0] walk_adm_op;
  logic [37:0] walk_adm_line;
  logic        walk_res_valid;
  logic [ 3:0] walk_res_way;
  logic [ 1:0] walk_res_act;

  // Bandwidth probes are read from the inputs of the same names

  assign adm_valid = ing_valid_p1 & ~ing_probe_p1;
  assign adm_trk = ing_trk_p1;
  assign adm_op = ing_op_p1;
  assign adm_line = ing_line_p1;
  assign adm_cls = ing_cls_p1;
  assign adm_core = 4'(ing_core_p1);
  assign adm_rid = ing_rid_p1;
  assign adm_reent = ing_reent_p1;
  assign res_valid = pipe_res_valid_p4;
  assign res_trk = pipe_res_trk_p4;
  assign res_kind = pipe_res_kind_p4;
  assign res_way = 4'(pipe_res_way_p4);
  assign res_vic_valid = pipe_res_vic_valid_p4;
  assign res_vic_line = pipe_res_vic_line_p4;
  assign retire_valid = trk_retire_valid;
  assign retire_trk = trk_retire_idx;
  assign vic_gone = trk_vic_gone;
  assign walk_adm_valid = ing_valid_p1 & ing_probe_p1;
  assign walk_adm_op = ing_op_p1;
  assign walk_adm_line = ing_line_p1;
  assign walk_res_valid = pipe_mnt_valid_p4;
  assign walk_res_way = 4'(pipe_mnt_res_way_p4);
  assign walk_res_act = pipe_mnt_act_p4;

endmodule

bind kl_slice kl_mon_slice #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_mon_slice (
    .clk                  (clk),
    .ing_valid_p1         (ing_valid_p1),
    .ing_trk_p1           (ing_trk_p1),
    .ing_op_p1            (ing_op_p1),
    .ing_line_p1          (ing_line_p1),
    .ing_cls_p1           (ing_cls_p1),
    .ing_core_p1          (ing_core_p1),
    .ing_rid_p1           (ing_rid_p1),
    .ing_reent_p1         (ing_reent_p1),
    .ing_probe_p1         (ing_probe_p1),
    .pipe_mnt_valid_p4    (pipe_mnt_valid_p4),
    .pipe_mnt_act_p4      (pipe_mnt_act_p4),
    .pipe_mnt_res_way_p4  (pipe_mnt_res_way_p4),
    .pipe_res_valid_p4    (pipe_res_valid_p4),
    .pipe_res_trk_p4      (pipe_res_trk_p4),
    .pipe_res_kind_p4     (pipe_res_kind_p4),
    .pipe_res_way_p4      (pipe_res_way_p4),
    .pipe_res_vic_valid_p4(pipe_res_vic_valid_p4),
    .pipe_res_vic_line_p4 (pipe_res_vic_line_p4),
    .trk_retire_valid     (trk_retire_valid),
    .trk_retire_idx       (trk_retire_idx),
    .trk_vic_gone         (trk_vic_gone),
    .mbw_gnt_valid        (mbw_gnt_valid),
    .mbw_gnt_cls          (mbw_gnt_cls),
    .mbw_gnt_rd           (mbw_gnt_rd),
    .mbw_gnt_wr           (mbw_gnt_wr),
    .mbw_gnt_trk          (mbw_gnt_trk),
    .mbw_allow            (mbw_allow),
    .mbw_ask_cls          (mbw_ask_cls)
);
