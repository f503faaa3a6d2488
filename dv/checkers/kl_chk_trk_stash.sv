// Tracker stash flow checker

module kl_chk_trk_stash (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic run,
    input logic [4:0] act,
    input logic rq_stc,
    input logic gnt_stc,
    input logic f_snp,
    input logic snp_wait,
    input logic snp_data,
    input logic udat_got,
    input logic f_vrd,
    input logic vrd_wait,
    input logic vic_pend,
    input logic f_commit,
    input logic f_ealloc,
    input logic rq_ealloc,
    input logic rq_commit,
    input logic f_mem,
    input logic retiring,
    input logic idle
);

  localparam [4:0] ACT_DEV_RD = 5'd14;
  localparam [4:0] ACT_DEV_MEM = 5'd15;
  localparam [4:0] ACT_STASH_HIT = 5'd16;
  localparam [4:0] ACT_STASH_FILL = 5'd17;

  wire stash_write = (act == ACT_DEV_MEM) || (act == ACT_STASH_HIT) || (act == ACT_STASH_FILL);

  // Only a write completes, and only once every snoop it sent is answered
  a_stc_write :
  assert property (@(posedge clk) disable iff (!rst_n) rq_stc |-> (run && stash_write))
  else $error("kl_chk_trk_stash: completion from a tracker that runs no device write in %m");

  a_stc_snoops :
  assert property (@(posedge clk) disable iff (!rst_n) rq_stc |-> (!f_snp && !snp_wait))
  else $error("kl_chk_trk_stash: completion before every snoop was answered in %m");

  // Dirty data from a core is in before the write counts as performed
  a_stc_core_data :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_stc && snp_data) |-> udat_got)
  else $error("kl_chk_trk_stash: completion before the snooped dirty data arrived in %m");

  // A victim is in the eviction buffer, or dropped, before its fill completes
  a_stc_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rq_stc && act == ACT_STASH_FILL) |-> (!f_vrd && !vrd_wait && !vic_pend && !f_commit &&
                                           !f_ealloc))
  else $error("kl_chk_trk_stash: completion while the victim is still on its way in %m");

  // A device write to memory enters the eviction buffer, and so completes,
  // only after its memory grant, and a device write into the array retires
  // only after it
  a_dev_mem_commit_paid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rq_commit || rq_stc) && act == ACT_DEV_MEM) |-> !f_mem)
  else $error("kl_chk_trk_stash: device write to memory committed before its grant in %m");

  // A device write to memory reserves its eviction-buffer entry only after
  // its memory grant, so that a held class keeps no entry
  a_dev_mem_ealloc_paid :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_ealloc && act == ACT_DEV_MEM) |-> !f_mem)
  else $error("kl_chk_trk_stash: device write to memory reserved its entry before its grant in %m");

  a_stash_retire_paid :
  assert property (@(posedge clk) disable iff (!rst_n) (retiring && active && stash_write) |-> !f_mem)
  else $error("kl_chk_trk_stash: device write retired with its memory ask up in %m");

  // One completion per write, and none left behind at retirement
  logic sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent <= 1'b0;
    else if (idle) sent <= 1'b0;
    else if (gnt_stc) sent <= 1'b1;
  end

  a_stc_once :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_stc |-> !sent)
  else $error("kl_chk_trk_stash: second completion for one write in %m");

  a_stc_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    (retiring && active && stash_write) |-> (sent || gnt_stc))
  else $error("kl_chk_trk_stash: device write retired without its completion in %m");

endmodule

bind kl_trk_flow kl_chk_trk_stash u_chk_trk_stash (
    .clk      (clk),
    .rst_n    (rst_n),
    .active   (active),
    .run      (run),
    .act      (act),
    .rq_stc   (rq_stc),
    .gnt_stc  (gnt_stc),
    .f_snp    (f_snp),
    .snp_wait (snp_wait),
    .snp_data (snp_data),
    .udat_got (udat_got),
    .f_vrd    (f_vrd),
    .vrd_wait (vrd_wait),
    .vic_pend (vic_pend),
    .f_commit (f_commit),
    .f_ealloc (f_ealloc),
    .rq_ealloc(rq_ealloc),
    .rq_commit(rq_commit),
    .f_mem    (f_mem),
    .retiring (retiring),
    .idle     (~active)
);
