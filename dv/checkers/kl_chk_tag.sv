// Tag array checker

module kl_chk_tag #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter TAG_QUEUE  = 8,
    parameter RS_QUEUE   = 8
) (
    clk,
    rst_n,
    ing_adm_valid_p0,
    ing_adm_set_p0,
    tag_bank_ok,
    pipe_tag_rd_valid_p1,
    pipe_tag_rd_set_p1,
    pipe_tag_wr_valid_p4,
    repl_rs_wr_valid_p5,
    trk_tag_wr_valid,
    trk_tag_wr_set,
    trk_tag_wr_way,
    trk_tag_wr_entry,
    tag_trk_wr_ready,
    tag_init_done,
    bank_tag_count,
    bank_rs_count
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam TQ_W = $clog2(TAG_QUEUE + 1);
  localparam RQ_W = $clog2(RS_QUEUE + 1);

  input logic clk;
  input logic rst_n;
  input logic ing_adm_valid_p0;
  input logic [SET_W-1:0] ing_adm_set_p0;
  input logic [TAG_BANKS-1:0] tag_bank_ok;
  input logic pipe_tag_rd_valid_p1;
  input logic [SET_W-1:0] pipe_tag_rd_set_p1;
  input logic pipe_tag_wr_valid_p4;
  input logic repl_rs_wr_valid_p5;
  input logic trk_tag_wr_valid;
  input logic [SET_W-1:0] trk_tag_wr_set;
  input logic [WAY_W-1:0] trk_tag_wr_way;
  input logic [TE_DATA_W-1:0] trk_tag_wr_entry;
  input logic tag_trk_wr_ready;
  input logic tag_init_done;
  input logic [TAG_BANKS*TQ_W-1:0] bank_tag_count;
  input logic [TAG_BANKS*RQ_W-1:0] bank_rs_count;

  // Admission respects the bank's room
  a_admit_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_adm_valid_p0 |-> tag_bank_ok[ing_adm_set_p0[TAG_BANK_W-1:0]])
  else $error("kl_chk_tag: lookup admitted to a bank without room in %m");

  // The banks plan their drains from the admissions, so every P1 read must
  // be the lookup admitted in the cycle before
  logic adm_valid_p1;
  logic [SET_W-1:0] adm_set_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) adm_valid_p1 <= 1'b0;
    else adm_valid_p1 <= ing_adm_valid_p0;
  end

  always_ff @(posedge clk) adm_set_p1 <= ing_adm_set_p0;

  a_read_is_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_tag_rd_valid_p1 == adm_valid_p1) &&
      (!pipe_tag_rd_valid_p1 || pipe_tag_rd_set_p1 == adm_set_p1))
  else $error("kl_chk_tag: P1 read is not the lookup admitted in the cycle before in %m");

  // No queue ever holds more than its depth
  generate
    for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank
      a_tag_queue_depth :
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_tag_count[b*TQ_W+:TQ_W] <= TAG_QUEUE)
      else $error("kl_chk_tag: tag queue of bank %0d overflowed in %m", b);

      a_rs_queue_depth :
      assert property (@(posedge clk) disable iff (!rst_n) bank_rs_count[b*RQ_W+:RQ_W] <= RS_QUEUE)
      else $error("kl_chk_tag: state queue of bank %0d overflowed in %m", b);
    end
  endgenerate

  // Nothing reaches the array before the sweep ends, and it ends once
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tag_init_done |-> !(pipe_tag_rd_valid_p1 || pipe_tag_wr_valid_p4 || repl_rs_wr_valid_p5))
  else $error("kl_chk_tag: array used during the initialization sweep in %m");

  a_ok_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    !tag_init_done |-> (tag_bank_ok == '0 && !tag_trk_wr_ready))
  else $error("kl_chk_tag: room offered during the initialization sweep in %m");

  a_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) tag_init_done |=> tag_init_done)
  else $error("kl_chk_tag: initialization done fell in %m");

  // A tracker write is held until taken
  a_trk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_tag_wr_valid && !tag_trk_wr_ready) |=>
      (trk_tag_wr_valid && $stable(
      trk_tag_wr_set
  ) && $stable(
      trk_tag_wr_way
  ) && $stable(
      trk_tag_wr_entry
  )))
  else $error("kl_chk_tag: tracker write dropped or changed before it was taken in %m");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ing_adm_valid_p0,
        pipe_tag_rd_valid_p1,
        pipe_tag_wr_valid_p4,
        repl_rs_wr_valid_p5,
        trk_tag_wr_valid,
        tag_trk_wr_ready,
        tag_bank_ok
      }
  ))
  else $error("kl_chk_tag: unknown control in %m");

endmodule

bind kl_tag kl_chk_tag #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .TAG_QUEUE (TAG_QUEUE),
    .RS_QUEUE  (RS_QUEUE)
) u_chk_tag (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_adm_valid_p0    (ing_adm_valid_p0),
    .ing_adm_set_p0      (ing_adm_set_p0),
    .tag_bank_ok         (tag_bank_ok),
    .pipe_tag_rd_valid_p1(pipe_tag_rd_valid_p1),
    .pipe_tag_rd_set_p1  (pipe_tag_rd_set_p1),
    .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
    .repl_rs_wr_valid_p5 (repl_rs_wr_valid_p5),
    .trk_tag_wr_valid    (trk_tag_wr_valid),
    .trk_tag_wr_set      (trk_tag_wr_set),
    .trk_tag_wr_way      (trk_tag_wr_way),
    .trk_tag_wr_entry    (trk_tag_wr_entry),
    .tag_trk_wr_ready    (tag_trk_wr_ready),
    .tag_init_done       (tag_init_done),
    .bank_tag_count      (bank_tag_count),
    .bank_rs_count       (bank_rs_count)
);
