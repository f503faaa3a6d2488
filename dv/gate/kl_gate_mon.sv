// Slice probes of a netlist

module kl_gate_mon #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    input logic clk
);

  // Escaped names cannot take a slice index, so only slice 0 is read
  initial begin
    if (NUM_SLICES != 1)
      $fatal(1, "[GATE] netlist probes read one slice, the build has %0d", NUM_SLICES);
  end

  // Ports of the units that synthesis keeps whole
  kl_mon_slice #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mon_slice (
      .clk                  (clk),
      .ing_valid_p1         (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_valid_p1),
      .ing_trk_p1           (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_trk_p1),
      .ing_op_p1            (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_op_p1),
      .ing_line_p1          (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_line_p1),
      .ing_cls_p1           (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_cls_p1),
      .ing_core_p1          (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_core_p1),
      .ing_rid_p1           (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_rid_p1),
      .ing_reent_p1         (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_reent_p1),
      .ing_probe_p1         (kl_tb.dut.\g_slice[0].u_slice.u_ingress .ing_probe_p1),
      .pipe_mnt_valid_p4    (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_mnt_valid_p4),
      .pipe_mnt_act_p4      (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_mnt_act_p4),
      .pipe_mnt_res_way_p4  (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_mnt_res_way_p4),
      .pipe_res_valid_p4    (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_res_valid_p4),
      .pipe_res_trk_p4      (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_res_trk_p4),
      .pipe_res_kind_p4     (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_res_kind_p4),
      .pipe_res_way_p4      (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_res_way_p4),
      .pipe_res_vic_valid_p4(kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_res_vic_valid_p4),
      .pipe_res_vic_line_p4 (kl_tb.dut.\g_slice[0].u_slice.u_pipe .pipe_res_vic_line_p4),
      .trk_retire_valid     (kl_tb.dut.\g_slice[0].u_slice.u_trk .trk_retire_valid),
      .trk_retire_idx       (kl_tb.dut.\g_slice[0].u_slice.u_trk .trk_retire_idx),
      .trk_vic_gone         (kl_tb.dut.\g_slice[0].u_slice.u_trk .trk_vic_gone),
      .mbw_gnt_valid        (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_gnt_valid),
      .mbw_gnt_cls          (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_gnt_cls),
      .mbw_gnt_rd           (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_gnt_rd),
      .mbw_gnt_wr           (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_gnt_wr),
      .mbw_gnt_trk          (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_gnt_trk),
      .mbw_allow            (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_allow),
      .mbw_ask_cls          (kl_tb.dut.\g_slice[0].u_slice.u_trk .mbw_ask_cls)
  );

endmodule
