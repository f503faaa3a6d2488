// Slice pipeline probes

interface kl_probe_if (
    input logic clk
);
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
  // Trackers whose victim line is released
  logic [63:0] vic_gone;

  // Maintenance probes: admission at P1, decision at P4
  logic        walk_adm_valid;
  logic [ 3:0] walk_adm_op;
  logic [37:0] walk_adm_line;
  logic        walk_res_valid;
  logic [ 3:0] walk_res_way;
  logic [ 1:0] walk_res_act;

  // Memory bandwidth grants, allowed classes and classes with asks waiting
  logic        mbw_gnt_valid;
  logic [ 3:0] mbw_gnt_cls;
  logic        mbw_gnt_rd;
  logic        mbw_gnt_wr;
  logic [ 5:0] mbw_gnt_trk;
  logic [15:0] mbw_allow;
  logic [15:0] mbw_ask_cls;
endinterface
