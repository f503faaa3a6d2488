// Tag array progress watchdog

module kl_tag_watchdog #(
    parameter STALL_LIMIT = 1000
) (
    input wire clk,
    input wire rst_n,
    input wire tag_init_done,
    input wire pipe_tag_rd_valid_p1,
    input wire trk_tag_wr_valid,
    input wire tag_trk_wr_ready
);

  int idle_cycles = 0;
  int longest_idle = 0;

  // Count cycles with neither a read nor an accepted tracker write
  always @(posedge clk) begin
    if (!rst_n || !tag_init_done || pipe_tag_rd_valid_p1 || (trk_tag_wr_valid && tag_trk_wr_ready)) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
      if (idle_cycles + 1 > longest_idle) longest_idle <= idle_cycles + 1;
    end
  end

  // Stop the run, because a stalled testbench would otherwise wait forever
  always @(posedge clk) begin
    if (idle_cycles == STALL_LIMIT) begin
      $error("[tag watchdog] no read and no tracker write for %0d cycles", STALL_LIMIT);
      $finish;
    end
  end

  final $display("[tag watchdog] longest stretch without progress %0d cycles", longest_idle);

endmodule

bind kl_tag kl_tag_watchdog u_tag_watchdog (
    .clk(clk),
    .rst_n(rst_n),
    .tag_init_done(tag_init_done),
    .pipe_tag_rd_valid_p1(pipe_tag_rd_valid_p1),
    .trk_tag_wr_valid(trk_tag_wr_valid),
    .tag_trk_wr_ready(tag_trk_wr_ready)
);
