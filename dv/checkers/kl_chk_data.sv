// Data array checker

module kl_chk_data #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter QUEUE      = 4
) (
    clk,
    rst_n,
    pipe_dat_rd_valid_p4,
    pipe_dat_rd_tag_p4,
    trk_dat_rd_valid,
    trk_dat_rd_set,
    trk_dat_rd_way,
    trk_dat_rd_tag,
    dat_trk_rd_ready,
    trk_dat_wr_valid,
    trk_dat_wr_set,
    trk_dat_wr_way,
    trk_dat_wr_trk,
    dat_trk_wr_ready,
    dat_pre_valid_d3,
    dat_pre_tag_d3,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_bubble_req,
    rd_valid_d1,
    rd_bank_d1,
    wr_valid_d1,
    wr_bank,
    queue_count,
    trk_mrg_valid,
    trk_mrg_trk,
    trk_mrg_full,
    trk_mrg_atomic,
    trk_mrg_at,
    trk_mrg_dirty,
    dat_mrg_ready,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_mrg_done_wrote,
    dat_mrg_done_refetch,
    dat_mrg_done_at_err,
    mrg_hold,
    mrg_bank,
    wr_mrg_d1,
    rd_mrg_d4,
    double_d4
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  localparam Q_W = $clog2(QUEUE + 1);
  localparam WORDS = 8;

  input logic clk;
  input logic rst_n;
  input logic pipe_dat_rd_valid_p4;
  input logic [DTAG_W-1:0] pipe_dat_rd_tag_p4;
  input logic trk_dat_rd_valid;
  input logic [SET_W-1:0] trk_dat_rd_set;
  input logic [WAY_W-1:0] trk_dat_rd_way;
  input logic [DTAG_W-1:0] trk_dat_rd_tag;
  input logic dat_trk_rd_ready;
  input logic trk_dat_wr_valid;
  input logic [SET_W-1:0] trk_dat_wr_set;
  input logic [WAY_W-1:0] trk_dat_wr_way;
  input logic [TRK_W-1:0] trk_dat_wr_trk;
  input logic dat_trk_wr_ready;
  input logic dat_pre_valid_d3;
  input logic [DTAG_W-1:0] dat_pre_tag_d3;
  input logic dat_rsp_valid_d4;
  input logic [DTAG_W-1:0] dat_rsp_tag_d4;
  input logic dat_bubble_req;
  input logic rd_valid_d1;
  input logic [DATA_BANK_W-1:0] rd_bank_d1;
  input logic wr_valid_d1;
  input logic [DATA_BANK_W-1:0] wr_bank;
  input logic [Q_W-1:0] queue_count;
  input logic trk_mrg_valid;
  input logic [TRK_W-1:0] trk_mrg_trk;
  input logic trk_mrg_full;
  input logic trk_mrg_atomic;
  input logic [AT_W-1:0] trk_mrg_at;
  input logic trk_mrg_dirty;
  input logic dat_mrg_ready;
  input logic dat_mrg_done_valid;
  input logic [TRK_W-1:0] dat_mrg_done_trk;
  input logic dat_mrg_done_wrote;
  input logic dat_mrg_done_refetch;
  input logic dat_mrg_done_at_err;
  input logic mrg_hold;
  input logic [DATA_BANK_W-1:0] mrg_bank;
  input logic wr_mrg_d1;
  input logic rd_mrg_d4;
  input logic [WORDS-1:0] double_d4;

  // Keep the write bank of D1, which the wrappers hold in their own registers
  logic [DATA_BANK_W-1:0] wr_bank_d1;

  always @(posedge clk) begin
    wr_bank_d1 <= wr_bank;
  end

  // One read and one write per cycle, never on one bank
  a_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_valid_d1 && wr_valid_d1) |-> (rd_bank_d1 != wr_bank_d1))
  else $error("kl_chk_data: read and write on bank %0d in one cycle in %m", rd_bank_d1);

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE)
  else $error("kl_chk_data: tracker queue overflowed in %m");

  // A hit read is answered at D4, five cycles after P4, with its tag
  a_hit_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_dat_rd_valid_p4 |-> ##5 (dat_rsp_valid_d4 && dat_rsp_tag_d4 == $past(
      pipe_dat_rd_tag_p4, 5
  )))
  else $error("kl_chk_data: hit read not answered five cycles after P4 in %m");

  // The D3 announcement names the next D4 response
  a_announce :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_pre_valid_d3 |=> (dat_rsp_valid_d4 && dat_rsp_tag_d4 == $past(
      dat_pre_tag_d3
  )))
  else $error("kl_chk_data: D4 response does not follow its announcement in %m");

  a_no_unannounced :
  assert property (@(posedge clk) disable iff (!rst_n) dat_rsp_valid_d4 |-> $past(dat_pre_valid_d3))
  else $error("kl_chk_data: D4 response without an announcement in %m");

  // Empty-slot requests are single pulses
  a_bubble_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dat_bubble_req |=> !dat_bubble_req)
  else $error("kl_chk_data: empty-slot request longer than one cycle in %m");

  // Tracker requests are held until taken
  a_trk_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_dat_rd_valid && !dat_trk_rd_ready) |=>
      (trk_dat_rd_valid && $stable(
      trk_dat_rd_set
  ) && $stable(
      trk_dat_rd_way
  ) && $stable(
      trk_dat_rd_tag
  )))
  else $error("kl_chk_data: tracker read dropped or changed before it was taken in %m");

  a_trk_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_dat_wr_valid && !dat_trk_wr_ready) |=>
      (trk_dat_wr_valid && $stable(
      trk_dat_wr_set
  ) && $stable(
      trk_dat_wr_way
  ) && $stable(
      trk_dat_wr_trk
  )))
  else $error("kl_chk_data: tracker write dropped or changed before it was taken in %m");

  // Merges: held until taken, one at a time, done once for the tracker taken
  a_mrg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_mrg_valid && !dat_mrg_ready) |=> (trk_mrg_valid && $stable(
      trk_mrg_trk
  ) && $stable(
      trk_mrg_atomic
  ) && $stable(
      trk_mrg_dirty
  ) && (!trk_mrg_atomic || $stable(
      trk_mrg_at
  ))))
  else $error("kl_chk_data: merge dropped or changed before it was taken in %m");

  logic mrg_open;
  logic [TRK_W-1:0] mrg_open_trk;
  logic mrg_open_whole;
  logic mrg_open_atomic;
  logic mrg_open_dirty;
  logic mrg_open_ue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_open <= 1'b0;
      mrg_open_trk <= '0;
      mrg_open_whole <= 1'b0;
      mrg_open_atomic <= 1'b0;
      mrg_open_dirty <= 1'b0;
      mrg_open_ue <= 1'b0;
    end else if (trk_mrg_valid && dat_mrg_ready) begin
      mrg_open <= 1'b1;
      mrg_open_trk <= trk_mrg_trk;
      mrg_open_whole <= trk_mrg_full && !trk_mrg_atomic;
      mrg_open_atomic <= trk_mrg_atomic;
      mrg_open_dirty <= trk_mrg_dirty;
      mrg_open_ue <= 1'b0;
    end else begin
      if (dat_mrg_done_valid) mrg_open <= 1'b0;
      if (rd_mrg_d4 && |double_d4) mrg_open_ue <= 1'b1;
    end
  end

  a_mrg_one :
  assert property (@(posedge clk) disable iff (!rst_n) dat_mrg_ready |-> !mrg_open || dat_mrg_done_valid)
  else $error("kl_chk_data: second merge taken before the first was done in %m");

  a_mrg_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_mrg_done_valid |-> (mrg_open && dat_mrg_done_trk == mrg_open_trk))
  else $error("kl_chk_data: merge done for tracker %0d that had none in %m", dat_mrg_done_trk);

  // The done reports the merge write exactly, and at most one outcome
  a_mrg_wrote :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_mrg_done_valid |-> dat_mrg_done_wrote == wr_mrg_d1)
  else
    $error(
        "kl_chk_data: merge done with wrote %0b against its write in %m",
        $sampled(
            dat_mrg_done_wrote
        )
    );

  a_mrg_write_done :
  assert property (@(posedge clk) disable iff (!rst_n) wr_mrg_d1 |-> dat_mrg_done_valid)
  else $error("kl_chk_data: merge write without its done in %m");

  a_mrg_outcome_one :
  assert property (@(posedge clk) disable iff (!rst_n) dat_mrg_done_valid |-> $onehot0(
      {dat_mrg_done_wrote, dat_mrg_done_refetch, dat_mrg_done_at_err}
  ))
  else $error("kl_chk_data: merge done with more than one outcome in %m");

  a_mrg_outcome_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dat_mrg_done_valid |-> !(dat_mrg_done_wrote || dat_mrg_done_refetch || dat_mrg_done_at_err))
  else $error("kl_chk_data: merge outcome without its done in %m");

  // An uncorrectable word in a clean line writes nothing and asks for a
  // refetch, for atomics and device lines alike
  a_mrg_refetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_mrg_done_valid |-> dat_mrg_done_refetch == (mrg_open_ue && !mrg_open_dirty))
  else
    $error(
        "kl_chk_data: refetch %0b for a merge that read ue %0b dirty %0b in %m",
        $sampled(
            dat_mrg_done_refetch
        ),
        $sampled(
            mrg_open_ue
        ),
        $sampled(
            mrg_open_dirty
        )
    );

  // Only an atomic on a dirty line that read an uncorrectable word fails
  a_mrg_at_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_mrg_done_valid && dat_mrg_done_at_err) |-> (mrg_open_atomic && mrg_open_dirty && mrg_open_ue))
  else $error("kl_chk_data: atomic error reported without its cause in %m");

  // Device lines are always written unless refetched, whole ones always
  a_mrg_device_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_mrg_done_valid && !mrg_open_atomic) |-> (dat_mrg_done_wrote || dat_mrg_done_refetch))
  else $error("kl_chk_data: device merge neither written nor refetched in %m");

  a_mrg_whole_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_mrg_done_valid && mrg_open_whole) |-> dat_mrg_done_wrote)
  else $error("kl_chk_data: whole device line not written in %m");

  // No other write reaches the merge bank between the merge read and write
  a_mrg_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid_d1 && !wr_mrg_d1 && $past(
      mrg_hold
  )) |-> (wr_bank_d1 != $past(
      mrg_bank
  )))
  else $error("kl_chk_data: write to bank %0d while a merge held it in %m", wr_bank_d1);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pipe_dat_rd_valid_p4,
        trk_dat_rd_valid,
        trk_dat_wr_valid,
        dat_trk_rd_ready,
        dat_trk_wr_ready,
        dat_rsp_valid_d4,
        dat_bubble_req
      }
  ))
  else $error("kl_chk_data: unknown control in %m");

endmodule

bind kl_data kl_chk_data #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .QUEUE     (QUEUE)
) u_chk_data (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_dat_rd_valid_p4(pipe_dat_rd_valid_p4),
    .pipe_dat_rd_tag_p4  (pipe_dat_rd_tag_p4),
    .trk_dat_rd_valid    (trk_dat_rd_valid),
    .trk_dat_rd_set      (trk_dat_rd_set),
    .trk_dat_rd_way      (trk_dat_rd_way),
    .trk_dat_rd_tag      (trk_dat_rd_tag),
    .dat_trk_rd_ready    (dat_trk_rd_ready),
    .trk_dat_wr_valid    (trk_dat_wr_valid),
    .trk_dat_wr_set      (trk_dat_wr_set),
    .trk_dat_wr_way      (trk_dat_wr_way),
    .trk_dat_wr_trk      (trk_dat_wr_trk),
    .dat_trk_wr_ready    (dat_trk_wr_ready),
    .dat_pre_valid_d3    (dat_pre_valid_d3),
    .dat_pre_tag_d3      (dat_pre_tag_d3),
    .dat_rsp_valid_d4    (dat_rsp_valid_d4),
    .dat_rsp_tag_d4      (dat_rsp_tag_d4),
    .dat_bubble_req      (dat_bubble_req),
    .rd_valid_d1         (rd_valid_d1),
    .rd_bank_d1          (rd_bank_d1),
    .wr_valid_d1         (wr_valid_d1),
    .wr_bank             (wr_bank),
    .queue_count         (queue_count),
    .trk_mrg_valid       (trk_mrg_valid),
    .trk_mrg_trk         (trk_mrg_trk),
    .dat_mrg_ready       (dat_mrg_ready),
    .dat_mrg_done_valid  (dat_mrg_done_valid),
    .dat_mrg_done_trk    (dat_mrg_done_trk),
    .trk_mrg_full        (trk_mrg_full),
    .trk_mrg_atomic      (trk_mrg_atomic),
    .trk_mrg_at          (trk_mrg_at),
    .trk_mrg_dirty       (trk_mrg_dirty),
    .dat_mrg_done_wrote  (dat_mrg_done_wrote),
    .dat_mrg_done_refetch(dat_mrg_done_refetch),
    .dat_mrg_done_at_err (dat_mrg_done_at_err),
    .mrg_hold            (mrg_hold),
    .mrg_bank            (mrg_bank),
    .wr_mrg_d1           (wr_mrg_d1),
    .rd_mrg_d4           (rd_mrg_d4),
    .double_d4           (double_d4)
);
