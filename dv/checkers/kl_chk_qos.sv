// Occupancy counter checker

module kl_chk_qos #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_occ_inc_valid_p4,
    input logic [3:0] pipe_occ_inc_cls_p4,
    input logic pipe_occ_dec_valid_p4,
    input logic [3:0] pipe_occ_dec_cls_p4,
    input logic trk_occ_dec_valid,
    input logic [3:0] trk_occ_dec_cls,
    input logic [16*16-1:0] qos_occ_count
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  // Never take a class below zero lines. The events are the ones the unit
  // has registered, which it counts in this cycle.
  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_cls
      wire inc = pipe_occ_inc_valid_p4 && (pipe_occ_inc_cls_p4 == c);
      wire [1:0] dec = (pipe_occ_dec_valid_p4 && (pipe_occ_dec_cls_p4 == c)) +
          (trk_occ_dec_valid && (trk_occ_dec_cls == c));
      wire [OCC_W+1:0] avail = qos_occ_count[c*OCC_W+:OCC_W] + inc;

      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n) avail >= dec)
      else
        $error(
            "kl_chk_qos: class %0d occupancy %0d falls below zero in %m",
            c,
            qos_occ_count[c*OCC_W+:OCC_W]
        );

      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          qos_occ_count[c*OCC_W+:OCC_W] <= NUM_SETS * NUM_WAYS)
      else
        $error(
            "kl_chk_qos: class %0d occupancy %0d above the slice size in %m",
            c,
            qos_occ_count[c*OCC_W+:OCC_W]
        );
    end
  endgenerate

endmodule

bind kl_qos kl_chk_qos #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_qos (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pipe_occ_inc_valid_p4(inc_valid_q),
    .pipe_occ_inc_cls_p4  (inc_cls_q),
    .pipe_occ_dec_valid_p4(dec_pipe_valid_q),
    .pipe_occ_dec_cls_p4  (dec_pipe_cls_q),
    .trk_occ_dec_valid    (dec_trk_valid_q),
    .trk_occ_dec_cls      (dec_trk_cls_q),
    .qos_occ_count        (qos_occ_count)
);
