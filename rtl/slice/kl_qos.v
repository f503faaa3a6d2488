// Per-class occupancy counters

module kl_qos #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    pipe_occ_inc_valid_p4,
    pipe_occ_inc_cls_p4,
    pipe_occ_dec_valid_p4,
    pipe_occ_dec_cls_p4,
    trk_occ_dec_valid,
    trk_occ_dec_cls,
    qos_occ_count
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire pipe_occ_inc_valid_p4;
  input wire [CLS_W-1:0] pipe_occ_inc_cls_p4;
  input wire pipe_occ_dec_valid_p4;
  input wire [CLS_W-1:0] pipe_occ_dec_cls_p4;
  input wire trk_occ_dec_valid;
  input wire [CLS_W-1:0] trk_occ_dec_cls;
  output wire [NUM_CLASSES*OCC_W-1:0] qos_occ_count;

  localparam [OCC_W-1:0] OCC_TWO = 2;

  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_cls
      reg [OCC_W-1:0] occ_q;
      wire inc = pipe_occ_inc_valid_p4 && (pipe_occ_inc_cls_p4 == c);
      wire dec_pipe = pipe_occ_dec_valid_p4 && (pipe_occ_dec_cls_p4 == c);
      wire dec_trk = trk_occ_dec_valid && (trk_occ_dec_cls == c);
      wire [1:0] dec_count = {1'b0, dec_pipe} + {1'b0, dec_trk};

      // Form every step from the count alone, because the events arrive late
      // behind victim choice and must only pick a result.
      wire [OCC_W-1:0] occ_plus_one = occ_q + 1'b1;
      wire [OCC_W-1:0] occ_minus_one = (occ_q == {OCC_W{1'b0}}) ? {OCC_W{1'b0}} : occ_q - 1'b1;
      wire [OCC_W-1:0] occ_minus_two = (occ_q < OCC_TWO) ? {OCC_W{1'b0}} : occ_q - OCC_TWO;
      reg [OCC_W-1:0] occ_next;

      // Hold at zero rather than wrap, the checker flags the underflow
      always @(*) begin
        case ({
          inc, dec_count
        })
          3'b001:  occ_next = occ_minus_one;
          3'b010:  occ_next = occ_minus_two;
          3'b100:  occ_next = occ_plus_one;
          3'b110:  occ_next = occ_minus_one;
          default: occ_next = occ_q;
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occ_q <= {OCC_W{1'b0}};
        end else begin
          occ_q <= occ_next;
        end
      end

      assign qos_occ_count[c*OCC_W+:OCC_W] = occ_q;
    end
  endgenerate

endmodule
