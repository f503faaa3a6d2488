// Data out

module kl_dout #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    ing_rb_reserve,
    pipe_rb_release_p4,
    trk_rb_release,
    dout_rb_avail,
    dat_pre_valid_d3,
    dat_pre_tag_d3,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_data_d4,
    dat_rsp_ue_d4,
    trk_dout_valid,
    trk_dout_tag,
    trk_dout_data,
    trk_dout_err,
    dout_trk_ready,
    trk_fwd_pre,
    trk_fwd_valid,
    trk_fwd_tag,
    trk_fwd_data,
    trk_fwd_err,
    dout_fwd_take,
    trk_at_valid,
    trk_at_tag,
    trk_at_old,
    trk_at_err,
    dout_at_ready,
    slice_dout_req,
    fab_dout_gnt,
    slice_dout_valid,
    slice_dout_dest,
    slice_dout_flit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2:0] cfg_slice_id;

  // Return-buffer reservations
  input wire ing_rb_reserve;
  input wire pipe_rb_release_p4;
  input wire trk_rb_release;
  output wire dout_rb_avail;

  // Lines from the data array and the trackers
  input wire dat_pre_valid_d3;
  input wire [DTAG_W-1:0] dat_pre_tag_d3;
  input wire dat_rsp_valid_d4;
  input wire [DTAG_W-1:0] dat_rsp_tag_d4;
  input wire [LINE_BITS-1:0] dat_rsp_data_d4;
  input wire dat_rsp_ue_d4;
  input wire trk_dout_valid;
  input wire [DTAG_W-1:0] trk_dout_tag;
  input wire [LINE_BITS-1:0] trk_dout_data;
  input wire trk_dout_err;
  output wire dout_trk_ready;
  input wire trk_fwd_pre;
  input wire trk_fwd_valid;
  input wire [DTAG_W-1:0] trk_fwd_tag;
  input wire [LINE_BITS-1:0] trk_fwd_data;
  input wire trk_fwd_err;
  output wire dout_fwd_take;
  input wire trk_at_valid;
  input wire [DTAG_W-1:0] trk_at_tag;
  input wire [AT_OPND_W-1:0] trk_at_old;
  input wire trk_at_err;
  output wire dout_at_ready;

  // Request and grant with the fabric
  output reg [NUM_DEST-1:0] slice_dout_req;
  input wire [NUM_DEST-1:0] fab_dout_gnt;
  output reg slice_dout_valid;
  output reg [DOUT_DEST_W-1:0] slice_dout_dest;
  output reg [DDAT_W-1:0] slice_dout_flit;

  localparam CNT_W = RB_W + 1;
  localparam ARB_W = $clog2(NUM_DEST);
  localparam [CNT_W-1:0] RB_SIZE = RB_NUM;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_TWO = 2;

  // Fills get one line in every FILL_LIMIT+1 while hits keep coming
  localparam FILL_SKIP_W = 3;
  localparam [FILL_SKIP_W-1:0] FILL_LIMIT = 4;

  // Counts and entry state
  reg     [      CNT_W-1:0] reserved_q;
  reg     [      CNT_W-1:0] used_q;
  reg     [     RB_NUM-1:0] valid_q;
  reg     [     RB_NUM-1:0] hit_q;
  reg     [DOUT_DEST_W-1:0] dest_q          [  0:RB_NUM-1];
  reg     [  DDAT_OP_W-1:0] op_q            [  0:RB_NUM-1];
  reg     [     RB_NUM-1:0] err_q;
  reg     [  MSG_RID_W-1:0] rid_q           [  0:RB_NUM-1];
  reg     [      TRK_W-1:0] trk_q           [  0:RB_NUM-1];
  reg     [  BEAT_BITS-1:0] beat0_q         [  0:RB_NUM-1];
  reg     [     RB_NUM-1:0] older_q         [  0:RB_NUM-1];

  // Line in flight toward the fabric
  reg                       beat1_q;
  reg     [DOUT_DEST_W-1:0] cur_dest_q;
  reg     [  DDAT_OP_W-1:0] cur_op_q;
  reg                       cur_err_q;
  reg     [  MSG_RID_W-1:0] cur_rid_q;
  reg     [      TRK_W-1:0] cur_trk_q;
  reg     [FILL_SKIP_W-1:0] fill_skip_q;

  wire    [      CNT_W-1:0] reserved_next;
  wire    [      CNT_W-1:0] used_next;
  wire                      trk_wait_next;
  wire    [      CNT_W-1:0] reserved_hold;
  wire    [      CNT_W-1:0] free_hold;
  wire    [      CNT_W-1:0] free_rel;
  wire    [      CNT_W-1:0] free_res;
  wire                      take_res;
  wire                      take_rel;
  wire                      rb_avail_next;
  reg                       rb_avail_q;
  reg                       trk_ready_q;
  wire                      trk_ready_next;
  wire                      d4_core;
  wire                      trk_write;
  wire                      write;
  wire    [     DTAG_W-1:0] wr_tag;
  wire    [  LINE_BITS-1:0] wr_data;
  wire    [  DDAT_OP_W-1:0] wr_op;
  wire                      dout_at_take;
  wire    [  LINE_BITS-1:0] at_line;
  wire                      wr_err;
  wire    [     RB_NUM-1:0] wr_onehot;
  wire    [       RB_W-1:0] wr_idx;
  wire                      unused_wr_found;
  wire                      fill_mode;
  wire    [   NUM_DEST-1:0] has_line;
  wire    [   NUM_DEST-1:0] gnt_line;
  wire    [   NUM_DEST-1:0] gnt_pref;
  wire    [   NUM_DEST-1:0] arb_grant;
  wire    [      ARB_W-1:0] arb_idx;
  wire                      arb_valid;
  wire                      accept;
  reg     [       RB_W-1:0] sel_idx;
  wire    [     RB_NUM-1:0] free_onehot;
  wire    [     RB_NUM-1:0] valid_next;
  wire    [  BEAT_BITS-1:0] beat1_data;
  wire                      pre_core;
  wire    [DOUT_DEST_W-1:0] fwd_pre_dest;
  wire    [DOUT_DEST_W-1:0] pre_dest;
  wire    [     RB_NUM-1:0] dest_match      [0:NUM_DEST-1];
  wire                      unused_tags;
  wire    [   NUM_DEST-1:0] req_next;
  reg     [     RB_NUM-1:0] sel_first;
  wire    [DOUT_DEST_W-1:0] wr_dest;
  wire                      wr_pref;
  wire    [     RB_NUM-1:0] pref_old;
  wire    [   NUM_DEST-1:0] wr_to_dest;
  wire    [   NUM_DEST-1:0] has_pref;
  wire    [   NUM_DEST-1:0] head_take_wr;
  wire    [     RB_NUM-1:0] head_old        [0:NUM_DEST-1];
  wire    [   NUM_DEST-1:0] has_line_next;
  wire    [   NUM_DEST-1:0] has_pref_next;
  wire    [     RB_NUM-1:0] head_next       [0:NUM_DEST-1];
  reg     [   NUM_DEST-1:0] has_line_q;
  reg     [   NUM_DEST-1:0] has_pref_q;
  reg     [     RB_NUM-1:0] head_q          [0:NUM_DEST-1];
  wire    [       RB_W-1:0] head_idx_next   [0:NUM_DEST-1];
  reg     [       RB_W-1:0] head_idx_q      [0:NUM_DEST-1];
  reg     [DOUT_DEST_W-1:0] arb_dest;
  reg     [  DDAT_OP_W-1:0] sel_op;
  reg     [  MSG_RID_W-1:0] sel_rid;
  reg     [      TRK_W-1:0] sel_trk;
  reg     [  BEAT_BITS-1:0] sel_beat0;

  integer                   i;
  integer                   j;
  integer                   k;
  integer                   n;
  integer                   g;

  // Hold off new reads while a tracker line waits for room. The flag is
  // formed from the counts of the next cycle and registered, because
  // ingress and the tracker arbiters read it early in their cycle.
  assign reserved_hold = reserved_q - {{(CNT_W - 1) {1'b0}}, trk_rb_release} -
      {{(CNT_W - 1) {1'b0}}, d4_core};
  assign take_res = ing_rb_reserve & ~pipe_rb_release_p4;
  assign take_rel = pipe_rb_release_p4 & ~ing_rb_reserve;
  assign reserved_next = take_res ? reserved_hold + CNT_ONE :
      (take_rel ? reserved_hold - CNT_ONE : reserved_hold);
  assign used_next = used_q + {{(CNT_W - 1) {1'b0}}, write} - {{(CNT_W - 1) {1'b0}}, accept};
  assign trk_wait_next = (trk_dout_valid || trk_at_valid) && !dout_trk_ready;
  assign dout_rb_avail = rb_avail_q;

  // Form the free count with the reservation of P0 and the release of P4
  // each applied alone, and let the two strobes pick the flags. Both come
  // late, the reservation from the admission checks and the release from
  // the victim choice.
  assign free_hold = RB_SIZE - reserved_hold - used_next;
  assign free_rel = free_hold + CNT_ONE;
  assign free_res = free_hold - CNT_ONE;
  assign rb_avail_next = !trk_wait_next && (take_res ? (free_res >= CNT_ONE) :
      (take_rel ? (free_rel >= CNT_ONE) : (free_hold >= CNT_ONE)));

  // Take a tracker line only into an unreserved entry and a free write port.
  // The ready is registered as well, because the tracker write selects the
  // line choice of every destination.
  assign trk_ready_next = !pre_core && (take_res ?
      ((free_res >= CNT_TWO) || ((free_res >= CNT_ONE) && trk_wait_next)) :
      (take_rel ? ((free_rel >= CNT_TWO) || ((free_rel >= CNT_ONE) && trk_wait_next)) :
      ((free_hold >= CNT_TWO) || ((free_hold >= CNT_ONE) && trk_wait_next))));
  assign dout_trk_ready = trk_ready_q;

  assign d4_core = dat_rsp_valid_d4 && (dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_CORE);
  assign trk_write = trk_dout_valid && dout_trk_ready;
  assign write = d4_core || trk_write || dout_fwd_take || dout_at_take;
  assign wr_tag = d4_core ? dat_rsp_tag_d4 : (trk_write ? trk_dout_tag :
      (dout_fwd_take ? trk_fwd_tag : trk_at_tag));
  assign wr_data = d4_core ? dat_rsp_data_d4 : (trk_write ? trk_dout_data :
      (dout_fwd_take ? trk_fwd_data : at_line));
  assign wr_err = d4_core ? dat_rsp_ue_d4 : (trk_write ? trk_dout_err :
      (dout_fwd_take ? trk_fwd_err : trk_at_err));
  assign wr_op = dout_at_take ? DDAT_DATA_AT : {{(DDAT_OP_W - 1) {1'b0}}, wr_tag[DT_OP_BIT]};

  // Take a forwarded fill line on the tracker terms, when no buffered
  // tracker line is written in the same cycle
  assign dout_fwd_take = trk_fwd_valid && dout_trk_ready && !trk_write;

  // Take an atomic answer last, as its old value zero-extended in beat 0. The
  // ready does not wait for the offer, because the tracker file passes it to
  // the 64 entries.
  assign dout_at_ready = dout_trk_ready && !trk_write && !trk_fwd_valid;
  assign dout_at_take = trk_at_valid && dout_at_ready;
  assign at_line = {{(LINE_BITS - AT_OPND_W) {1'b0}}, trk_at_old};

  assign pre_core = dat_pre_valid_d3 && (dat_pre_tag_d3[DT_KIND_LSB+:DK_W] == DK_CORE);

  // A fill line's first R beat posts the request too, so the grant meets the
  // line written with its last beat. A grant that finds no line is lost.
  assign fwd_pre_dest = trk_fwd_tag[DT_DEST_LSB+:DOUT_DEST_W];
  assign pre_dest = dat_pre_tag_d3[DT_DEST_LSB+:DOUT_DEST_W];

  assign unused_tags = ^{dat_pre_tag_d3[DTAG_W-1:DT_DEST_LSB+DOUT_DEST_W],
                         dat_pre_tag_d3[DT_DEST_LSB-1:DT_KIND_LSB+DK_W],
                         wr_tag[DT_HIT_BIT-1:DT_EVB_LSB]};

  // Write each new line to the lowest empty entry
  kl_lib_ffs #(
      .N(RB_NUM)
  ) u_wr_ffs (
      .req   (~valid_q),
      .found (unused_wr_found),
      .idx   (wr_idx),
      .onehot(wr_onehot)
  );

  // Keep beat 1 in a RAM and read it as beat 0 leaves
  kl_lib_ram_1r1w #(
      .DEPTH(RB_NUM),
      .WIDTH(BEAT_BITS)
  ) u_beat1 (
      .clk    (clk),
      .rd_en  (accept),
      .rd_addr(sel_idx),
      .rd_data(beat1_data),
      .wr_en  (write),
      .wr_addr(wr_idx),
      .wr_data(wr_data[BEAT_BITS+:BEAT_BITS])
  );

  // Prefer hit lines, or fill lines once they have waited long enough
  assign fill_mode = (fill_skip_q == FILL_LIMIT);

  assign wr_dest   = wr_tag[DT_DEST_LSB+:DOUT_DEST_W];
  assign wr_pref   = fill_mode ^ wr_tag[DT_HIT_BIT];
  assign pref_old  = {RB_NUM{fill_mode}} ^ hit_q;

  genvar d;
  genvar e;

  generate
    for (d = 0; d < NUM_DEST; d = d + 1) begin : g_dest
      for (e = 0; e < RB_NUM; e = e + 1) begin : g_entry
        assign dest_match[d][e] = valid_q[e] && (dest_q[e] == d);
      end

      assign has_line[d] = |dest_match[d];
      assign wr_to_dest[d] = write && (wr_dest == d);

      // Post a request a cycle ahead of a D4 line, so the grant meets it
      assign req_next[d] = (|(dest_match[d] & ~free_onehot)) || wr_to_dest[d] ||
          (pre_core && (pre_dest == d)) || (trk_fwd_pre && (fwd_pre_dest == d));
    end
  endgenerate

  // Choose each destination's next line a cycle ahead, from the entries as
  // they will stand when no line leaves this cycle. A line leaving now puts
  // beat 1 on the port next cycle, when no grant is taken, so the choice is
  // never used stale, and the grant only picks among registered choices.
  //
  // The choice is made among the waiting lines alone, and the line written
  // this cycle only replaces it. The new line is the youngest, so it heads
  // its destination only when it is the sole line there, or the sole
  // preferred one. This keeps the late write strobe off the age compares.
  generate
    for (d = 0; d < NUM_DEST; d = d + 1) begin : g_head
      wire [RB_NUM-1:0] head_cand;

      for (e = 0; e < RB_NUM; e = e + 1) begin : g_entry
        assign head_old[d][e] = head_cand[e] && !(|(head_cand & older_q[e]));
      end

      assign has_pref[d] = |(dest_match[d] & pref_old);
      assign head_cand = dest_match[d] & (has_pref[d] ? pref_old : {RB_NUM{1'b1}});

      assign head_take_wr[d] = wr_to_dest[d] && (!has_line[d] || (!has_pref[d] && wr_pref));
      assign head_next[d] = head_take_wr[d] ? wr_onehot : head_old[d];

      // Encode the next head too, so the grant reaches the beat 1 read
      // address through one select rather than a priority encoder. The
      // waiting head is encoded before the late write strobe picks.
      wire unused_head_found;
      wire [RB_NUM-1:0] unused_head_onehot;
      wire [RB_W-1:0] head_old_idx;

      kl_lib_ffs #(
          .N(RB_NUM)
      ) u_head_ffs (
          .req   (head_old[d]),
          .found (unused_head_found),
          .idx   (head_old_idx),
          .onehot(unused_head_onehot)
      );

      assign head_idx_next[d] = head_take_wr[d] ? wr_idx : head_old_idx;
      assign has_line_next[d] = has_line[d] || wr_to_dest[d];
      assign has_pref_next[d] = has_pref[d] || (wr_to_dest[d] && wr_pref);
    end
  endgenerate

  // Take one grant per cycle, round robin among destinations
  assign gnt_line = beat1_q ? {NUM_DEST{1'b0}} : (fab_dout_gnt & has_line_q);
  assign gnt_pref = gnt_line & has_pref_q;

  kl_lib_rr_arb #(
      .N(NUM_DEST)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ((|gnt_pref) ? gnt_pref : gnt_line),
      .advance    (1'b1),
      .grant      (arb_grant),
      .grant_idx  (arb_idx),
      .grant_valid(arb_valid)
  );

  assign accept = arb_valid;

  // Take the destination from the grant, which every line it picks shares
  always @(*) begin
    arb_dest = {DOUT_DEST_W{1'b0}};
    arb_dest[ARB_W-1:0] = arb_idx;
  end

  // Send the registered choice of the granted destination
  always @(*) begin
    sel_first = {RB_NUM{1'b0}};
    for (j = 0; j < NUM_DEST; j = j + 1) begin
      sel_first = sel_first | ({RB_NUM{arb_grant[j]}} & head_q[j]);
    end
  end

  always @(*) begin
    sel_idx = {RB_W{1'b0}};
    for (g = 0; g < NUM_DEST; g = g + 1) begin
      sel_idx = sel_idx | ({RB_W{arb_grant[g]}} & head_idx_q[g]);
    end
  end

  // Read the chosen entry through its one-hot select
  always @(*) begin
    sel_op    = {DDAT_OP_W{1'b0}};
    sel_rid   = {MSG_RID_W{1'b0}};
    sel_trk   = {TRK_W{1'b0}};
    sel_beat0 = {BEAT_BITS{1'b0}};
    for (k = 0; k < RB_NUM; k = k + 1) begin
      sel_op    = sel_op | ({DDAT_OP_W{sel_first[k]}} & op_q[k]);
      sel_rid   = sel_rid | ({MSG_RID_W{sel_first[k]}} & rid_q[k]);
      sel_trk   = sel_trk | ({TRK_W{sel_first[k]}} & trk_q[k]);
      sel_beat0 = sel_beat0 | ({BEAT_BITS{sel_first[k]}} & beat0_q[k]);
    end
  end

  assign free_onehot = accept ? sel_first : {RB_NUM{1'b0}};
  assign valid_next  = (valid_q & ~free_onehot) | (write ? wr_onehot : {RB_NUM{1'b0}});

  // Drive beat 0 from the entry, or beat 1 of the line in flight
  always @(*) begin
    slice_dout_valid = accept || beat1_q;
    slice_dout_flit = {DDAT_W{1'b0}};
    slice_dout_flit[DDAT_SLICE_LSB+:MSG_SLICE_W] = cfg_slice_id;
    if (beat1_q) begin
      slice_dout_dest = cur_dest_q;
      slice_dout_flit[DDAT_OP_LSB+:DDAT_OP_W] = cur_op_q;
      slice_dout_flit[DDAT_ERR_BIT] = cur_err_q;
      slice_dout_flit[DDAT_BEAT_BIT] = 1'b1;
      slice_dout_flit[DDAT_RID_LSB+:MSG_RID_W] = cur_rid_q;
      slice_dout_flit[DDAT_TRK_LSB+:MSG_TRK_W] = cur_trk_q;
      slice_dout_flit[DDAT_DATA_LSB+:MSG_DATA_W] = beat1_data;
    end else begin
      slice_dout_dest = arb_dest;
      slice_dout_flit[DDAT_OP_LSB+:DDAT_OP_W] = sel_op;
      slice_dout_flit[DDAT_ERR_BIT] = |(sel_first & err_q);
      slice_dout_flit[DDAT_BEAT_BIT] = 1'b0;
      slice_dout_flit[DDAT_RID_LSB+:MSG_RID_W] = sel_rid;
      slice_dout_flit[DDAT_TRK_LSB+:MSG_TRK_W] = sel_trk;
      slice_dout_flit[DDAT_DATA_LSB+:MSG_DATA_W] = sel_beat0;
    end
  end

  // Update counts, entries and the line in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= {CNT_W{1'b0}};
      used_q <= {CNT_W{1'b0}};
      rb_avail_q <= 1'b1;
      trk_ready_q <= 1'b1;
      valid_q <= {RB_NUM{1'b0}};
      beat1_q <= 1'b0;
      fill_skip_q <= {FILL_SKIP_W{1'b0}};
      slice_dout_req <= {NUM_DEST{1'b0}};
      has_line_q <= {NUM_DEST{1'b0}};
      has_pref_q <= {NUM_DEST{1'b0}};
      for (n = 0; n < NUM_DEST; n = n + 1) begin
        head_q[n] <= {RB_NUM{1'b0}};
        head_idx_q[n] <= {RB_W{1'b0}};
      end
    end else begin
      reserved_q <= reserved_next;
      used_q <= used_next;
      rb_avail_q <= rb_avail_next;
      trk_ready_q <= trk_ready_next;
      valid_q <= valid_next;
      beat1_q <= accept;
      if (accept) begin
        if ((|(sel_first & hit_q)) && (|(valid_q & ~hit_q))) begin
          fill_skip_q <= fill_mode ? fill_skip_q : fill_skip_q + 1'b1;
        end else if (!(|(sel_first & hit_q))) begin
          fill_skip_q <= {FILL_SKIP_W{1'b0}};
        end
      end
      slice_dout_req <= req_next;
      has_line_q <= has_line_next;
      has_pref_q <= has_pref_next;
      for (n = 0; n < NUM_DEST; n = n + 1) begin
        head_q[n] <= head_next[n];
        head_idx_q[n] <= head_idx_next[n];
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      cur_dest_q <= arb_dest;
      cur_op_q   <= sel_op;
      cur_err_q  <= |(sel_first & err_q);
      cur_rid_q  <= sel_rid;
      cur_trk_q  <= sel_trk;
    end
  end

  // Record a new line and its age against the lines already waiting
  always @(posedge clk) begin
    for (i = 0; i < RB_NUM; i = i + 1) begin
      if (write && wr_onehot[i]) begin
        hit_q[i] <= wr_tag[DT_HIT_BIT];
        dest_q[i] <= wr_tag[DT_DEST_LSB+:DOUT_DEST_W];
        op_q[i] <= wr_op;
        err_q[i] <= wr_err;
        rid_q[i] <= wr_tag[DT_RID_LSB+:MSG_RID_W];
        trk_q[i] <= wr_tag[DT_TRK_LSB+:TRK_W];
        beat0_q[i] <= wr_data[BEAT_BITS-1:0];
        older_q[i] <= valid_q & ~free_onehot;
      end else if (write) begin
        older_q[i] <= older_q[i] & ~wr_onehot;
      end
    end
  end

endmodule
