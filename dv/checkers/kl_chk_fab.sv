// Fabric checker

module kl_chk_fab #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    slice_init_done,
    core_req_credit,
    core_ursp_credit,
    core_udat_credit,
    core_ddat_valid,
    core_ddat_flit,
    fab_req_valid,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    fab_udat_bad_slice,
    slice_snp_valid,
    slice_snp_core,
    slice_drsp_valid,
    slice_drsp_core,
    fab_dout_gnt,
    slice_dout_valid,
    slice_dout_dest,
    slice_dout_flit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_SLICES-1:0] slice_init_done;
  input logic [NUM_CORES-1:0] core_req_credit;
  input logic [NUM_CORES-1:0] core_ursp_credit;
  input logic [NUM_CORES-1:0] core_udat_credit;
  input logic [NUM_CORES-1:0] core_ddat_valid;
  input logic [NUM_CORES*DDAT_W-1:0] core_ddat_flit;
  input logic [NUM_SLICES*NUM_CORES-1:0] fab_req_valid;
  input logic [NUM_SLICES-1:0] fab_udat_valid;
  input logic [NUM_SLICES*UDAT_W-1:0] fab_udat_flit;
  input logic [NUM_SLICES*MSG_CORE_W-1:0] fab_udat_core;
  input logic [NUM_SLICES-1:0] fab_udat_bad_slice;
  input logic [NUM_SLICES-1:0] slice_snp_valid;
  input logic [NUM_SLICES*MSG_CORE_W-1:0] slice_snp_core;
  input logic [NUM_SLICES-1:0] slice_drsp_valid;
  input logic [NUM_SLICES*MSG_CORE_W-1:0] slice_drsp_core;
  input logic [NUM_SLICES*NUM_DEST-1:0] fab_dout_gnt;
  input logic [NUM_SLICES-1:0] slice_dout_valid;
  input logic [NUM_SLICES*DOUT_DEST_W-1:0] slice_dout_dest;
  input logic [NUM_SLICES*DDAT_W-1:0] slice_dout_flit;

  genvar s;
  genvar c;
  genvar d;

  // Keep the history the properties look back on
  reg [1:0] init_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 2'b00;
    end else begin
      init_seen_q <= {init_seen_q[0], &slice_init_done};
    end
  end

  // Return no credit until every slice has swept its tags
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|{core_req_credit, core_ursp_credit, core_udat_credit}) |-> init_seen_q[1])
  else $error("kl_chk_fab: credit returned before initialization in %m");

  generate
    // Offer each core's request to one slice at most
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      wire [NUM_SLICES-1:0] offered;
      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_offer
        assign offered[s] = fab_req_valid[s*NUM_CORES+c];
      end

      reg                   core_beat0_q;
      reg [MSG_SLICE_W-1:0] core_slice_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          core_beat0_q <= 1'b0;
          core_slice_q <= {MSG_SLICE_W{1'b0}};
        end else begin
          core_beat0_q <= core_ddat_valid[c] && !core_ddat_flit[c*DDAT_W+DDAT_BEAT_BIT];
          core_slice_q <= core_ddat_flit[c*DDAT_W+DDAT_SLICE_LSB+:MSG_SLICE_W];
        end
      end

      a_req_one_slice :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(offered))
      else $error("kl_chk_fab: core %0d request offered to several slices in %m", c);

      // Deliver the two beats of a line at a core back to back
      a_ddat_beat1_follows :
      assert property (@(posedge clk) disable iff (!rst_n)
          core_beat0_q |-> (core_ddat_valid[c] && core_ddat_flit[c*DDAT_W+DDAT_BEAT_BIT] &&
          core_ddat_flit[c*DDAT_W+DDAT_SLICE_LSB+:MSG_SLICE_W] == core_slice_q))
      else $error("kl_chk_fab: core %0d beat 1 did not follow beat 0 in %m", c);

      a_ddat_beat1_after_beat0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          (core_ddat_valid[c] && core_ddat_flit[c*DDAT_W+DDAT_BEAT_BIT]) |-> core_beat0_q)
      else $error("kl_chk_fab: core %0d beat 1 without beat 0 in %m", c);
    end

    // Grant each destination to one slice at most
    for (d = 0; d < NUM_DEST; d = d + 1) begin : g_dest
      wire [NUM_SLICES-1:0] granted;
      for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_gnt
        assign granted[s] = fab_dout_gnt[s*NUM_DEST+d];
      end

      a_gnt_one_slice :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted))
      else $error("kl_chk_fab: destination %0d granted to several slices in %m", d);
    end

    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      wire [DOUT_DEST_W-1:0] dest = slice_dout_dest[s*DOUT_DEST_W+:DOUT_DEST_W];
      wire                   beat = slice_dout_flit[s*DDAT_W+DDAT_BEAT_BIT];
      reg                    beat0_q;
      reg  [DOUT_DEST_W-1:0] dest_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat0_q <= 1'b0;
          dest_q  <= {DOUT_DEST_W{1'b0}};
        end else begin
          beat0_q <= slice_dout_valid[s] && !beat;
          dest_q  <= dest;
        end
      end

      // Send beat 0 only on a grant, then beat 1 to the same destination
      a_beat0_granted :
      assert property (@(posedge clk) disable iff (!rst_n)
          (slice_dout_valid[s] && !beat) |->
          (dest < NUM_DEST) && fab_dout_gnt[s*NUM_DEST+dest])
      else $error("kl_chk_fab: slice %0d sent beat 0 without a grant in %m", s);

      a_beat1_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          beat0_q |-> (slice_dout_valid[s] && beat && dest == dest_q))
      else $error("kl_chk_fab: slice %0d did not send beat 1 next in %m", s);

      a_beat1_after_beat0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          (slice_dout_valid[s] && beat) |-> beat0_q)
      else $error("kl_chk_fab: slice %0d sent a lone beat 1 in %m", s);

      // Send DATA_AT to cores only
      a_dout_at_to_core :
      assert property (@(posedge clk) disable iff (!rst_n)
          (slice_dout_valid[s] && slice_dout_flit[s*DDAT_W+DDAT_OP_LSB+:DDAT_OP_W] == DDAT_DATA_AT)
          |-> (dest < NUM_CORES))
      else $error("kl_chk_fab: slice %0d sent DATA_AT to destination %0d in %m", s, $sampled(dest));

      // Address snoops and responses to cores that exist
      a_snp_core_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          slice_snp_valid[s] |-> (slice_snp_core[s*MSG_CORE_W+:MSG_CORE_W] < NUM_CORES))
      else
        $error(
            "kl_chk_fab: slice %0d snoops core %0d in %m",
            s,
            slice_snp_core[s*MSG_CORE_W+:MSG_CORE_W]
        );

      a_drsp_core_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          slice_drsp_valid[s] |-> (slice_drsp_core[s*MSG_CORE_W+:MSG_CORE_W] < NUM_CORES))
      else
        $error(
            "kl_chk_fab: slice %0d answers core %0d in %m",
            s,
            slice_drsp_core[s*MSG_CORE_W+:MSG_CORE_W]
        );
    end

    // DAT up toward each slice
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_udat
      wire [UDAT_W-1:0] flit = fab_udat_flit[s*UDAT_W+:UDAT_W];
      wire [MSG_SLICE_W-1:0] named = flit[UDAT_SLICE_LSB+:MSG_SLICE_W];
      wire [MSG_CORE_W-1:0] core = fab_udat_core[s*MSG_CORE_W+:MSG_CORE_W];
      wire taken = fab_udat_valid[s] || fab_udat_bad_slice[s];
      reg line_open_q;
      reg [MSG_CORE_W-1:0] line_core_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_open_q <= 1'b0;
          line_core_q <= {MSG_CORE_W{1'b0}};
        end else begin
          line_open_q <= taken && !flit[UDAT_BEAT_BIT] && (flit[UDAT_KIND_BIT] == UDAT_KIND_LINE);
          line_core_q <= core;
        end
      end

      a_udat_one_outcome :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(fab_udat_valid[s] && fab_udat_bad_slice[s]))
      else $error("kl_chk_fab: slice %0d DAT up flit delivered and flagged in %m", s);

      // Follow beat 0 of a line with the next flit of the same core
      a_udat_line_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          line_open_q |-> (taken && core == line_core_q))
      else
        $error(
            "kl_chk_fab: slice %0d DAT up line not held for core %0d in %m",
            s,
            $sampled(
                line_core_q
            )
        );

      // Route every other flit, AT_DATA included, by its own slice ID
      a_udat_route :
      assert property (@(posedge clk) disable iff (!rst_n)
          (fab_udat_valid[s] && !line_open_q) |-> (named == s))
      else
        $error("kl_chk_fab: slice %0d took a DAT up flit for slice %0d in %m", s, $sampled(named));

      a_udat_bad_slice :
      assert property (@(posedge clk) disable iff (!rst_n)
          (fab_udat_bad_slice[s] && !line_open_q) |-> (s == 0 && named >= NUM_SLICES))
      else
        $error("kl_chk_fab: slice %0d flagged DAT up flit for slice %0d in %m", s, $sampled(named));
    end
  endgenerate

endmodule

bind kl_fab kl_chk_fab #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_fab (
    .clk               (clk),
    .rst_n             (rst_n),
    .slice_init_done   (slice_init_done),
    .core_req_credit   (core_req_credit),
    .core_ursp_credit  (core_ursp_credit),
    .core_udat_credit  (core_udat_credit),
    .core_ddat_valid   (core_ddat_valid),
    .core_ddat_flit    (core_ddat_flit),
    .fab_req_valid     (fab_req_valid),
    .fab_udat_valid    (fab_udat_valid),
    .fab_udat_flit     (fab_udat_flit),
    .fab_udat_core     (fab_udat_core),
    .fab_udat_bad_slice(fab_udat_bad_slice),
    .slice_snp_valid   (slice_snp_valid),
    .slice_snp_core    (slice_snp_core),
    .slice_drsp_valid  (slice_drsp_valid),
    .slice_drsp_core   (slice_drsp_core),
    .fab_dout_gnt      (fab_dout_gnt),
    .slice_dout_valid  (slice_dout_valid),
    .slice_dout_dest   (slice_dout_dest),
    .slice_dout_flit   (slice_dout_flit)
);
