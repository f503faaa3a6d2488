// Data-out checker

module kl_chk_dout #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    ing_rb_reserve,
    pipe_rb_release_p4,
    trk_rb_release,
    dout_rb_avail,
    d4_core,
    trk_write,
    fwd_take,
    at_take,
    reserved_q,
    used_q,
    valid_q,
    has_line,
    has_line_q,
    beat1_q,
    slice_dout_req,
    fab_dout_gnt,
    slice_dout_valid,
    slice_dout_dest,
    slice_dout_flit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic ing_rb_reserve;
  input logic pipe_rb_release_p4;
  input logic trk_rb_release;
  input logic dout_rb_avail;
  input logic d4_core;
  input logic trk_write;
  input logic fwd_take;
  input logic at_take;
  input logic [4:0] reserved_q;
  input logic [4:0] used_q;
  input logic [15:0] valid_q;
  input logic [NUM_CORES:0] has_line;
  input logic [NUM_CORES:0] has_line_q;
  input logic beat1_q;
  input logic [NUM_CORES:0] slice_dout_req;
  input logic [NUM_CORES:0] fab_dout_gnt;
  input logic slice_dout_valid;
  input logic [4:0] slice_dout_dest;
  input logic [DDAT_W-1:0] slice_dout_flit;

  wire       beat = slice_dout_flit[DDAT_BEAT_BIT];
  reg        beat0_q;
  reg  [4:0] dest_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat0_q <= 1'b0;
      dest_q  <= 5'd0;
    end else begin
      beat0_q <= slice_dout_valid && !beat;
      dest_q  <= slice_dout_dest;
    end
  end

  // Never promise more entries than the buffer holds
  a_counts_fit :
  assert property (@(posedge clk) disable iff (!rst_n) (reserved_q + used_q) <= RB_NUM)
  else $error("kl_chk_dout: %0d reserved and %0d used entries in %m", reserved_q, used_q);

  a_avail_means_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      dout_rb_avail |-> ((reserved_q + used_q) < RB_NUM))
  else $error("kl_chk_dout: room offered with none left in %m");

  a_no_release_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({3'd0, pipe_rb_release_p4} + {3'd0, trk_rb_release} + {3'd0, d4_core}) <=
      ({1'b0, reserved_q} + {5'd0, ing_rb_reserve}))
  else $error("kl_chk_dout: reservation released or used that was never taken in %m");

  // Find an empty entry for every line written
  a_room_for_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (d4_core || trk_write || fwd_take || at_take) |-> !(&valid_q))
  else $error("kl_chk_dout: line written with every entry full in %m");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {d4_core, trk_write, fwd_take, at_take}
  ))
  else $error("kl_chk_dout: two lines written in one cycle in %m");

  // DATA_AT carries the old value in the low 64 bits of beat 0 and zeros
  // elsewhere, and no data at all with the error flag
  wire is_at = slice_dout_flit[DDAT_OP_LSB+:DDAT_OP_W] == DDAT_DATA_AT;
  wire [MSG_DATA_W-1:0] at_data = slice_dout_flit[DDAT_DATA_LSB+:MSG_DATA_W];
  wire at_err = slice_dout_flit[DDAT_ERR_BIT];

  a_at_zero_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slice_dout_valid && is_at) |-> (at_data[MSG_DATA_W-1:64] == '0))
  else $error("kl_chk_dout: DATA_AT with data above bit 63 in %m");

  a_at_zero_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slice_dout_valid && is_at && (beat || at_err)) |-> (at_data == '0))
  else $error("kl_chk_dout: DATA_AT with data in beat 1 or with the error flag in %m");

  a_at_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_dout_valid |-> (slice_dout_flit[DDAT_OP_LSB+:DDAT_OP_W] != 2'd3))
  else $error("kl_chk_dout: reserved data opcode in %m");

  // Request every destination that has a line waiting
  a_req_covers_lines :
  assert property (@(posedge clk) disable iff (!rst_n) (has_line & ~slice_dout_req) == '0)
  else $error("kl_chk_dout: line waiting without a request in %m");

  // Find the choice made a cycle ahead current whenever a grant can be taken
  a_choice_current :
  assert property (@(posedge clk) disable iff (!rst_n) !beat1_q |-> (has_line_q == has_line))
  else $error("kl_chk_dout: destinations chosen ahead %h, waiting %h in %m", has_line_q, has_line);

  // Send beat 0 only on a grant, then beat 1 to the same destination
  a_beat0_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slice_dout_valid && !beat) |-> fab_dout_gnt[slice_dout_dest])
  else $error("kl_chk_dout: beat 0 sent without a grant in %m");

  a_beat1_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat0_q |-> (slice_dout_valid && beat && slice_dout_dest == dest_q))
  else $error("kl_chk_dout: beat 1 did not follow beat 0 in %m");

  a_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) (slice_dout_valid && beat) |-> beat0_q)
  else $error("kl_chk_dout: lone beat 1 in %m");

endmodule

bind kl_dout kl_chk_dout #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_dout (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_rb_reserve    (ing_rb_reserve),
    .pipe_rb_release_p4(pipe_rb_release_p4),
    .trk_rb_release    (trk_rb_release),
    .dout_rb_avail     (dout_rb_avail),
    .d4_core           (d4_core),
    .trk_write         (trk_write),
    .fwd_take          (dout_fwd_take),
    .at_take           (dout_at_take),
    .reserved_q        (reserved_q),
    .used_q            (used_q),
    .valid_q           (valid_q),
    .has_line          (has_line),
    .has_line_q        (has_line_q),
    .beat1_q           (beat1_q),
    .slice_dout_req    (slice_dout_req),
    .fab_dout_gnt      (fab_dout_gnt),
    .slice_dout_valid  (slice_dout_valid),
    .slice_dout_dest   (slice_dout_dest),
    .slice_dout_flit   (slice_dout_flit)
);
