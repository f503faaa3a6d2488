// Eviction buffer

module kl_evb #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    trk_evb_alloc_valid,
    trk_evb_alloc_line,
    evb_alloc_ready,
    evb_alloc_idx,
    trk_evb_wr_valid,
    trk_evb_wr_idx,
    trk_evb_wr_data,
    trk_evb_wr_strb,
    evb_trk_wr_ready,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_data_d4,
    trk_evb_commit_valid,
    trk_evb_commit_idx,
    trk_evb_commit_drop,
    evb_free_valid,
    evb_free_idx,
    evb_free_err,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    evb_cmp_hit_p2,
    evb_cmp_idx_p2,
    evb_busy,
    evb_aw_valid,
    evb_aw_idx,
    evb_aw_line,
    axim_aw_ready,
    evb_w_valid,
    evb_w_data,
    evb_w_strb,
    evb_w_last,
    axim_w_ready,
    axim_b_valid,
    axim_b_id,
    axim_b_err,
    axim_b_resp,
    evb_ev_writeback,
    evb_err_valid,
    evb_err_type,
    evb_err_set,
    evb_err_way,
    evb_err_line,
    evb_err_syn
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Reservation by a tracker
  input wire trk_evb_alloc_valid;
  input wire [LINE_W-1:0] trk_evb_alloc_line;
  output reg evb_alloc_ready;
  output reg [EVB_W-1:0] evb_alloc_idx;

  // Line writes
  input wire trk_evb_wr_valid;
  input wire [EVB_W-1:0] trk_evb_wr_idx;
  input wire [LINE_BITS-1:0] trk_evb_wr_data;
  input wire [LINE_BYTES-1:0] trk_evb_wr_strb;
  output wire evb_trk_wr_ready;
  input wire dat_rsp_valid_d4;
  input wire [DTAG_W-1:0] dat_rsp_tag_d4;
  input wire [LINE_BITS-1:0] dat_rsp_data_d4;

  // Commit and free
  input wire trk_evb_commit_valid;
  input wire [EVB_W-1:0] trk_evb_commit_idx;
  input wire trk_evb_commit_drop;
  output wire evb_free_valid;
  output wire [EVB_W-1:0] evb_free_idx;
  output wire evb_free_err;

  // Lookup compare
  input wire pipe_cmp_valid_p1;
  input wire [LINE_W-1:0] pipe_cmp_line_p1;
  output reg evb_cmp_hit_p2;
  output reg [EVB_W-1:0] evb_cmp_idx_p2;
  output wire [EVB_NUM-1:0] evb_busy;

  // Memory writes
  output wire evb_aw_valid;
  output wire [EVB_W-1:0] evb_aw_idx;
  output wire [LINE_W-1:0] evb_aw_line;
  input wire axim_aw_ready;
  output wire evb_w_valid;
  output wire [BEAT_BITS-1:0] evb_w_data;
  output wire [BEAT_BYTES-1:0] evb_w_strb;
  output wire evb_w_last;
  input wire axim_w_ready;
  input wire axim_b_valid;
  input wire [EVB_W-1:0] axim_b_id;
  input wire axim_b_err;
  input wire [1:0] axim_b_resp;

  // Events
  output wire evb_ev_writeback;
  output reg evb_err_valid;
  output wire [ERR_TYPE_W-1:0] evb_err_type;
  output reg [SET_W-1:0] evb_err_set;
  output wire [WAY_W-1:0] evb_err_way;
  output reg [LINE_W-1:0] evb_err_line;
  output reg [ERR_SYN_W-1:0] evb_err_syn;

  localparam CQ_CNT_W = $clog2(EVB_NUM + 1);

  // Entry state
  reg     [   EVB_NUM-1:0] busy_q;
  reg     [   EVB_NUM-1:0] written_q;
  reg     [   EVB_NUM-1:0] free_pend_q;
  reg     [   EVB_NUM-1:0] dropped_q;
  reg     [    LINE_W-1:0] line_q              [0:EVB_NUM-1];
  reg     [LINE_BYTES-1:0] strb_q              [0:EVB_NUM-1];

  // Write skid for tracker lines
  reg                      skid_valid_q;
  reg     [     EVB_W-1:0] skid_idx_q;
  reg     [ LINE_BITS-1:0] skid_data_q;
  reg     [LINE_BYTES-1:0] skid_strb_q;
  reg                      skid_own_q;

  // Address and data toward memory
  reg                      aw_valid_q;
  reg     [     EVB_W-1:0] aw_idx_q;
  reg                      wl_valid_q;
  reg                      wl_fresh_q;
  reg                      wl_beat_q;
  reg     [     EVB_W-1:0] wl_idx_q;
  reg     [ LINE_BITS-1:0] wl_line_q;

  // One-port line RAM
  reg                      ram_en;
  reg                      ram_we;
  reg     [     EVB_W-1:0] ram_addr;
  reg     [ LINE_BITS-1:0] ram_wdata;
  wire    [ LINE_BITS-1:0] ram_rdata;

  wire                     d4_write;
  wire    [     EVB_W-1:0] d4_idx;
  wire                     trk_take;
  wire                     cq_empty;
  wire                     unused_cq_full;
  wire    [  CQ_CNT_W-1:0] unused_cq_count;
  wire    [     EVB_W-1:0] cq_head;
  wire                     cq_push;
  wire                     head_ready;
  wire                     w_accept;
  wire                     aw_accept;
  wire                     w_free_next;
  wire                     aw_free_next;
  wire                     issue;
  reg                      trk_write;
  reg                      trk_write_from_skid;
  reg                      trk_land;
  wire                     take_own;
  wire                     skid_lost;
  wire    [   EVB_NUM-1:0] busy_next;
  wire    [   EVB_NUM-1:0] alloc_onehot;
  wire    [   EVB_NUM-1:0] free_onehot;
  wire                     offer_found;
  wire    [     EVB_W-1:0] offer_idx;
  wire    [   EVB_NUM-1:0] offer_onehot;
  reg     [   EVB_NUM-1:0] offer_onehot_q;
  wire                     alloc_take;
  wire                     offer_stay_found;
  wire    [     EVB_W-1:0] offer_stay_idx;
  wire    [   EVB_NUM-1:0] offer_stay_onehot;
  wire                     offer_taken_found;
  wire    [     EVB_W-1:0] offer_taken_idx;
  wire    [   EVB_NUM-1:0] offer_taken_onehot;
  wire                     free_keep_found;
  wire    [     EVB_W-1:0] free_keep_idx;
  wire    [   EVB_NUM-1:0] free_keep_onehot;
  wire                     bresp_new;
  wire                     drop_new;
  wire                     bresp_first;
  wire                     drop_first;
  wire    [   EVB_NUM-1:0] cmp_match;
  wire                     cmp_found;
  wire    [     EVB_W-1:0] cmp_idx;
  wire    [   EVB_NUM-1:0] unused_cmp_onehot;
  wire                     unused_d4_tag;
  wire    [   EVB_NUM-1:0] written_set;
  wire    [   EVB_NUM-1:0] free_set;
  wire    [   EVB_NUM-1:0] drop_set;
  wire    [   EVB_NUM-1:0] free_pend_next;
  wire                     free_found_next;
  wire    [     EVB_W-1:0] free_idx_next;
  wire    [   EVB_NUM-1:0] free_onehot_next;
  reg                      free_valid_q;
  reg     [     EVB_W-1:0] free_idx_q;
  reg     [   EVB_NUM-1:0] free_onehot_q;
  reg     [   EVB_NUM-1:0] busy_left_q;
  reg     [   EVB_NUM-1:0] pend_left_q;
  reg     [   EVB_NUM-1:0] bresp_at_or_below;
  reg     [   EVB_NUM-1:0] drop_at_or_below;

  integer                  i;
  integer                  n;

  // Pick out victim lines at D4, which never wait
  assign d4_write = dat_rsp_valid_d4 && (dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_EVB);
  assign d4_idx = dat_rsp_tag_d4[DT_EVB_LSB+:EVB_W];
  assign unused_d4_tag = ^{dat_rsp_tag_d4[DTAG_W-1:DT_EVB_LSB+EVB_W],
                           dat_rsp_tag_d4[DT_EVB_LSB-1:DT_KIND_LSB+DK_W]};

  assign evb_trk_wr_ready = !skid_valid_q;
  assign trk_take = trk_evb_wr_valid && !skid_valid_q;

  // Let a tracker line land only in an entry that is still reserved, not
  // dropped and not being freed. A line parked in the skid loses its entry
  // when the entry is dropped or freed before the line reaches the RAM,
  // because the entry can then be reserved again by another tracker.
  assign take_own = busy_q[trk_evb_wr_idx] && !dropped_q[trk_evb_wr_idx] &&
      !free_onehot[trk_evb_wr_idx];
  assign skid_lost = free_onehot[skid_idx_q] ||
      (trk_evb_commit_valid && trk_evb_commit_drop && (trk_evb_commit_idx == skid_idx_q));

  // Keep committed entries in order
  assign cq_push = trk_evb_commit_valid && !trk_evb_commit_drop;

  kl_lib_fifo #(
      .WIDTH(EVB_W),
      .DEPTH(EVB_NUM)
  ) u_commit_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cq_push),
      .push_data(trk_evb_commit_idx),
      .pop      (issue),
      .pop_data (cq_head),
      .full     (unused_cq_full),
      .empty    (cq_empty),
      .count    (unused_cq_count)
  );

  // Start the next write once its data is in and both channels free up
  assign head_ready = !cq_empty && written_q[cq_head];
  assign w_accept = wl_valid_q && axim_w_ready;
  assign aw_accept = aw_valid_q && axim_aw_ready;
  assign w_free_next = !wl_valid_q || (wl_beat_q && w_accept);
  assign aw_free_next = !aw_valid_q || aw_accept;
  assign issue = head_ready && w_free_next && aw_free_next && !d4_write;

  // Share the RAM port: D4 writes, then reads, then tracker writes
  always @(*) begin
    trk_write = 1'b0;
    trk_write_from_skid = 1'b0;
    trk_land = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = cq_head;
    ram_wdata = dat_rsp_data_d4;
    if (d4_write) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = d4_idx;
    end else if (issue) begin
      ram_en = 1'b1;
    end else if (skid_valid_q) begin
      trk_write = 1'b1;
      trk_write_from_skid = 1'b1;
      trk_land = skid_own_q && !skid_lost;
      ram_en = trk_land;
      ram_we = trk_land;
      ram_addr = skid_idx_q;
      ram_wdata = skid_data_q;
    end else if (trk_take) begin
      trk_write = 1'b1;
      trk_land = take_own;
      ram_en = trk_land;
      ram_we = trk_land;
      ram_addr = trk_evb_wr_idx;
      ram_wdata = trk_evb_wr_data;
    end
  end

  kl_lib_ram_sp #(
      .DEPTH(EVB_NUM),
      .WIDTH(LINE_BITS)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Park a tracker line that lost the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (trk_write_from_skid) begin
      skid_valid_q <= 1'b0;
    end else if (trk_take && !trk_write) begin
      skid_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (trk_take && !trk_write) begin
      skid_idx_q  <= trk_evb_wr_idx;
      skid_data_q <= trk_evb_wr_data;
      skid_strb_q <= trk_evb_wr_strb;
    end
  end

  // Keep the ownership of the parked line up to date
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_own_q <= 1'b0;
    end else if (trk_take && !trk_write) begin
      skid_own_q <= take_own;
    end else if (skid_valid_q && skid_lost) begin
      skid_own_q <= 1'b0;
    end
  end

  // Offer the lowest free entry, registered. The offer is kept one-hot
  // beside its index and the free pulse is taken one-hot from its search,
  // so that no index is decoded again on the way to the next offer.
  assign alloc_onehot = alloc_take ? offer_onehot_q : {EVB_NUM{1'b0}};
  assign busy_next = (busy_q | alloc_onehot) & ~free_onehot;

  // Search the next offer both with and without this cycle's allocation,
  // because the allocation request arrives late from the trackers
  kl_lib_ffs #(
      .N(EVB_NUM)
  ) u_offer_stay_ffs (
      .req   (~busy_left_q),
      .found (offer_stay_found),
      .idx   (offer_stay_idx),
      .onehot(offer_stay_onehot)
  );

  kl_lib_ffs #(
      .N(EVB_NUM)
  ) u_offer_taken_ffs (
      .req   (~(busy_left_q | (offer_onehot_q & ~free_onehot))),
      .found (offer_taken_found),
      .idx   (offer_taken_idx),
      .onehot(offer_taken_onehot)
  );

  assign alloc_take = trk_evb_alloc_valid && evb_alloc_ready;
  assign offer_found = alloc_take ? offer_taken_found : offer_stay_found;
  assign offer_idx = alloc_take ? offer_taken_idx : offer_stay_idx;
  assign offer_onehot = alloc_take ? offer_taken_onehot : offer_stay_onehot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evb_alloc_ready <= 1'b0;
      evb_alloc_idx   <= {EVB_W{1'b0}};
      offer_onehot_q  <= {EVB_NUM{1'b0}};
    end else begin
      evb_alloc_ready <= offer_found;
      evb_alloc_idx   <= offer_idx;
      offer_onehot_q  <= offer_onehot;
    end
  end

  // Track each entry from reservation to its free pulse
  assign written_set = (d4_write ? ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << d4_idx) : {EVB_NUM{1'b0}}) |
      (trk_land ? ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << ram_addr) : {EVB_NUM{1'b0}});
  assign drop_set = (trk_evb_commit_valid && trk_evb_commit_drop) ?
      ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << trk_evb_commit_idx) : {EVB_NUM{1'b0}};
  assign free_set = (axim_b_valid ? ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << axim_b_id) :
      {EVB_NUM{1'b0}}) | drop_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {EVB_NUM{1'b0}};
      written_q <= {EVB_NUM{1'b0}};
      free_pend_q <= {EVB_NUM{1'b0}};
      dropped_q <= {EVB_NUM{1'b0}};
    end else begin
      busy_q <= busy_next;
      written_q <= (written_q | written_set) & ~alloc_onehot;
      free_pend_q <= free_pend_next;
      dropped_q <= (dropped_q | drop_set) & ~alloc_onehot;
    end
  end

  // Set every strobe, as victims write whole lines. A device line that
  // goes to memory without allocating brings its own strobes with its data.
  always @(posedge clk) begin
    for (i = 0; i < EVB_NUM; i = i + 1) begin
      if (alloc_onehot[i]) begin
        line_q[i] <= trk_evb_alloc_line;
        strb_q[i] <= {LINE_BYTES{1'b1}};
      end else if (trk_land && (ram_addr == i[EVB_W-1:0])) begin
        strb_q[i] <= trk_write_from_skid ? skid_strb_q : trk_evb_wr_strb;
      end
    end
  end

  // Send one free pulse per cycle, lowest entry first. The search runs on
  // the next pending set and its result is registered, so the pulse leaves
  // in the same cycle as before but straight from flops.
  assign free_pend_next = (free_pend_q | free_set) & ~free_onehot;

  // Search the entries that stay pending, then place the write response and
  // the dropped commit of this cycle by comparing their indexes, which
  // arrive late. A new free of the entry that pulses now is masked, as in
  // the pending set. The busy and pending sets are also kept without the
  // entry that pulses, so both searches start from flops.
  kl_lib_ffs #(
      .N(EVB_NUM)
  ) u_free_ffs (
      .req   (pend_left_q),
      .found (free_keep_found),
      .idx   (free_keep_idx),
      .onehot(free_keep_onehot)
  );

  assign bresp_new = axim_b_valid && !(free_valid_q && (free_idx_q == axim_b_id));
  assign drop_new = trk_evb_commit_valid && trk_evb_commit_drop &&
      !(free_valid_q && (free_idx_q == trk_evb_commit_idx));
  // A new index goes first when no pending entry sits at or below it, which
  // is decided beside the search instead of after it
  always @(*) begin
    for (n = 0; n < EVB_NUM; n = n + 1) begin
      bresp_at_or_below[n] = (n <= axim_b_id);
      drop_at_or_below[n]  = (n <= trk_evb_commit_idx);
    end
  end

  assign bresp_first = bresp_new && !(|(pend_left_q & bresp_at_or_below)) &&
      (!drop_new || (axim_b_id <= trk_evb_commit_idx));
  assign drop_first = drop_new && !(|(pend_left_q & drop_at_or_below)) &&
      (!bresp_new || (trk_evb_commit_idx < axim_b_id));

  assign free_found_next = free_keep_found | bresp_new | drop_new;
  assign free_idx_next = bresp_first ? axim_b_id : (drop_first ? trk_evb_commit_idx : free_keep_idx);
  assign free_onehot_next = bresp_first ? ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << axim_b_id) :
      (drop_first ? ({{(EVB_NUM - 1) {1'b0}}, 1'b1} << trk_evb_commit_idx) : free_keep_onehot);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q  <= 1'b0;
      free_idx_q    <= {EVB_W{1'b0}};
      free_onehot_q <= {EVB_NUM{1'b0}};
      busy_left_q   <= {EVB_NUM{1'b0}};
      pend_left_q   <= {EVB_NUM{1'b0}};
    end else begin
      free_valid_q  <= free_found_next;
      free_idx_q    <= free_idx_next;
      free_onehot_q <= free_onehot_next;
      busy_left_q   <= busy_next & ~free_onehot_next;
      pend_left_q   <= free_pend_next & ~free_onehot_next;
    end
  end

  // Keep each entry's write response for the tracker that waits on it
  reg [EVB_NUM-1:0] berr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      berr_q <= {EVB_NUM{1'b0}};
    end else if (axim_b_valid) begin
      berr_q[axim_b_id] <= axim_b_err;
    end
  end

  assign evb_free_valid = free_valid_q;
  assign evb_free_idx = free_idx_q;
  assign evb_free_err = berr_q[free_idx_q];
  assign free_onehot = free_onehot_q;

  assign evb_busy = busy_q;

  // Compare the lookup line at P1, answer at P2. A dropped entry stops
  // matching in the cycle after its drop, although it stays busy until its
  // free pulse, which can queue behind write responses for several cycles.
  genvar e;

  generate
    for (e = 0; e < EVB_NUM; e = e + 1) begin : g_cmp
      assign cmp_match[e] = busy_q[e] && !dropped_q[e] && (line_q[e] == pipe_cmp_line_p1);
    end
  endgenerate

  kl_lib_ffs #(
      .N(EVB_NUM)
  ) u_cmp_ffs (
      .req   (cmp_match),
      .found (cmp_found),
      .idx   (cmp_idx),
      .onehot(unused_cmp_onehot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evb_cmp_hit_p2 <= 1'b0;
      evb_cmp_idx_p2 <= {EVB_W{1'b0}};
    end else begin
      evb_cmp_hit_p2 <= pipe_cmp_valid_p1 && cmp_found;
      evb_cmp_idx_p2 <= cmp_idx;
    end
  end

  // Send the address and both beats of each committed entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_idx_q   <= {EVB_W{1'b0}};
      wl_valid_q <= 1'b0;
      wl_fresh_q <= 1'b0;
      wl_beat_q  <= 1'b0;
      wl_idx_q   <= {EVB_W{1'b0}};
    end else begin
      if (issue) begin
        aw_valid_q <= 1'b1;
        aw_idx_q   <= cq_head;
      end else if (aw_accept) begin
        aw_valid_q <= 1'b0;
      end
      wl_fresh_q <= issue;
      if (issue) begin
        wl_valid_q <= 1'b1;
        wl_beat_q  <= 1'b0;
        wl_idx_q   <= cq_head;
      end else if (w_accept) begin
        wl_valid_q <= !wl_beat_q;
        wl_beat_q  <= 1'b1;
      end
    end
  end

  // Capture the read data in the cycle after the read
  always @(posedge clk) begin
    if (wl_fresh_q) begin
      wl_line_q <= ram_rdata;
    end
  end

  assign evb_aw_valid = aw_valid_q;
  assign evb_aw_idx = aw_idx_q;
  assign evb_aw_line = line_q[aw_idx_q];
  assign evb_w_valid = wl_valid_q;
  assign evb_w_data = wl_fresh_q ? ram_rdata[BEAT_BITS-1:0] :
      (wl_beat_q ? wl_line_q[BEAT_BITS+:BEAT_BITS] : wl_line_q[BEAT_BITS-1:0]);
  assign evb_w_strb = wl_beat_q ? strb_q[wl_idx_q][BEAT_BYTES+:BEAT_BYTES] :
      strb_q[wl_idx_q][BEAT_BYTES-1:0];
  assign evb_w_last = wl_beat_q;
  assign evb_ev_writeback = aw_accept;

  // Log a write error response against the entry's line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evb_err_valid <= 1'b0;
    end else begin
      evb_err_valid <= axim_b_valid && axim_b_err;
    end
  end

  always @(posedge clk) begin
    if (axim_b_valid && axim_b_err) begin
      evb_err_line <= line_q[axim_b_id];
      evb_err_set  <= line_q[axim_b_id][SLICE_BITS+:SET_W];
      evb_err_syn  <= {{(ERR_SYN_W - 2) {1'b0}}, axim_b_resp};
    end
  end

  assign evb_err_type = ERR_MEM_WR;
  assign evb_err_way  = {WAY_W{1'b0}};

endmodule
