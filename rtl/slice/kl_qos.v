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

  // Register the events and count them a cycle later. The pipeline's events
  // settle late behind victim choice, and only the register block reads the
  // counts, which an APB read may take from any cycle of its access.
  reg inc_valid_q;
  reg [CLS_W-1:0] inc_cls_q;
  reg dec_pipe_valid_q;
  reg [CLS_W-1:0] dec_pipe_cls_q;
  reg dec_trk_valid_q;
  reg [CLS_W-1:0] dec_trk_cls_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      dec_pipe_valid_q <= 1'b0;
      dec_trk_valid_q <= 1'b0;
    end else begin
      inc_valid_q <= pipe_occ_inc_valid_p4;
      dec_pipe_valid_q <= pipe_occ_dec_valid_p4;
      dec_trk_valid_q <= trk_occ_dec_valid;
    end
  end

  always @(posedge clk) begin
    inc_cls_q <= pipe_occ_inc_cls_p4;
    dec_pipe_cls_q <= pipe_occ_dec_cls_p4;
    dec_trk_cls_q <= trk_occ_dec_cls;
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_cls
      reg [OCC_W-1:0] occ_q;
      wire inc = inc_valid_q && (inc_cls_q == c);
      wire dec_pipe = dec_pipe_valid_q && (dec_pipe_cls_q == c);
      wire dec_trk = dec_trk_valid_q && (dec_trk_cls_q == c);
      wire [1:0] dec_count = {1'b0, dec_pipe} + {1'b0, dec_trk};

      // Form every step from the count alone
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
