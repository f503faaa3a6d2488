// Fabric data-down switch

module kl_fab_ddat #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    slice_dout_req,
    fab_dout_gnt,
    slice_dout_valid,
    slice_dout_dest,
    slice_dout_flit,
    dest_valid,
    dest_flit,
    dest_credit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [NUM_SLICES*NUM_DEST-1:0] slice_dout_req;
  output wire [NUM_SLICES*NUM_DEST-1:0] fab_dout_gnt;
  input wire [NUM_SLICES-1:0] slice_dout_valid;
  input wire [NUM_SLICES*DOUT_DEST_W-1:0] slice_dout_dest;
  input wire [NUM_SLICES*DDAT_W-1:0] slice_dout_flit;

  output reg [NUM_DEST-1:0] dest_valid;
  output reg [NUM_DEST*DDAT_W-1:0] dest_flit;
  input wire [NUM_DEST-1:0] dest_credit;

  localparam CREDIT_W = 4;
  localparam IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam [CREDIT_W-1:0] CREDIT_LINE = 2;

  wire [NUM_SLICES-1:0] slice_first;
  wire [NUM_SLICES-1:0] gnt_by_dest [0:NUM_DEST-1];

  genvar d;
  genvar s;

  // Mark slices that send beat 1 next cycle
  generate
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      assign slice_first[s] = slice_dout_valid[s] && !slice_dout_flit[s*DDAT_W+DDAT_BEAT_BIT];

      for (d = 0; d < NUM_DEST; d = d + 1) begin : g_gnt
        assign fab_dout_gnt[s*NUM_DEST+d] = gnt_by_dest[d][s];
      end
    end

    for (d = 0; d < NUM_DEST; d = d + 1) begin : g_dest
      reg     [NUM_SLICES-1:0] gnt_q;
      reg                      hold_q;
      reg     [NUM_SLICES-1:0] prio_q;
      reg     [  CREDIT_W-1:0] credit_q;
      wire    [NUM_SLICES-1:0] req;
      wire    [NUM_SLICES-1:0] sending;
      wire    [NUM_SLICES-1:0] cand;
      wire    [NUM_SLICES-1:0] masked_onehot;
      wire    [NUM_SLICES-1:0] plain_onehot;
      wire    [NUM_SLICES-1:0] pick;
      wire                     masked_found;
      wire                     plain_found;
      wire    [     IDX_W-1:0] unused_masked_idx;
      wire    [     IDX_W-1:0] unused_plain_idx;
      wire                     accept;
      wire                     has_credit;
      reg     [    DDAT_W-1:0] flit_mux;

      integer                  i;

      assign gnt_by_dest[d] = gnt_q;

      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_match
        assign req[s] = slice_dout_req[s*NUM_DEST+d];
        assign sending[s] = gnt_q[s] && slice_dout_valid[s] && (slice_dout_dest[s*DOUT_DEST_W+:DOUT_DEST_W] == d);
      end

      // Take beat 0 from the granted slice as its accept
      assign accept = !hold_q && |(sending & slice_first);
      assign has_credit = (credit_q >= CREDIT_LINE);

      // Grant a slice that will be free next cycle, round robin from the pointer
      assign cand = req & ~slice_first & {NUM_SLICES{has_credit}};

      kl_lib_ffs #(
          .N(NUM_SLICES)
      ) u_masked_ffs (
          .req   (cand & prio_q),
          .found (masked_found),
          .idx   (unused_masked_idx),
          .onehot(masked_onehot)
      );

      kl_lib_ffs #(
          .N(NUM_SLICES)
      ) u_plain_ffs (
          .req   (cand),
          .found (plain_found),
          .idx   (unused_plain_idx),
          .onehot(plain_onehot)
      );

      assign pick = masked_found ? masked_onehot : (plain_found ? plain_onehot : {NUM_SLICES{1'b0}});

      // Hold an accepted grant for beat 1, then move the pointer past it
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gnt_q <= {NUM_SLICES{1'b0}};
          hold_q <= 1'b0;
          prio_q <= {NUM_SLICES{1'b1}};
          credit_q <= {CREDIT_W{1'b0}};
          dest_valid[d] <= 1'b0;
        end else begin
          if (accept) begin
            hold_q <= 1'b1;
            prio_q <= ~(gnt_q | (gnt_q - 1'b1));
          end else begin
            gnt_q  <= pick;
            hold_q <= 1'b0;
          end
          credit_q <= credit_q + {{(CREDIT_W - 1) {1'b0}}, dest_credit[d]} -
              (accept ? CREDIT_LINE : {CREDIT_W{1'b0}});
          dest_valid[d] <= |sending;
        end
      end

      // Register the beat toward the core port
      always @(*) begin
        flit_mux = {DDAT_W{1'b0}};
        for (i = 0; i < NUM_SLICES; i = i + 1) begin
          flit_mux = flit_mux | ({DDAT_W{sending[i]}} & slice_dout_flit[i*DDAT_W+:DDAT_W]);
        end
      end

      always @(posedge clk) begin
        dest_flit[d*DDAT_W+:DDAT_W] <= flit_mux;
      end
    end
  endgenerate

endmodule
