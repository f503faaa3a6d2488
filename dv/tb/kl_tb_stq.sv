// Direct drive of the slice stash ports

module kl_tb_stq #(
    parameter NUM_SLICES = 2
);
  genvar s;
  generate
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      kl_stq_if u_if (.clk(kl_tb.clk));

      // Take over the tied-off inputs of the slice
      initial begin
        u_if.valid = 1'b0;
        u_if.flit  = '0;
        force kl_tb.dut.g_slice[s].stq_valid = u_if.valid;
        force kl_tb.dut.g_slice[s].stq_flit = u_if.flit;
        kl_stq_pkg::vifs[s] = u_if;
      end

      assign u_if.ready = kl_tb.dut.g_slice[s].slice_stq_ready;
      assign u_if.stc_valid = kl_tb.dut.g_slice[s].slice_stc_valid;
      assign u_if.stc_flit = kl_tb.dut.g_slice[s].slice_stc_flit;
      assign u_if.ddat_valid = kl_tb.dut.stash_ddat_valid;
      assign u_if.ddat_flit = kl_tb.dut.stash_ddat_flit;

      // Every slice interface sees the one stash destination; slice 0 returns its credits
      if (s == 0) begin : g_credit
        initial begin
          u_if.ddat_credit = 1'b0;
          force kl_tb.dut.u_fab.stash_ddat_credit = u_if.ddat_credit;
        end
      end
    end
  endgenerate
endmodule

bind kl_tb kl_tb_stq #(.NUM_SLICES(NUM_SLICES)) u_tb_stq ();
