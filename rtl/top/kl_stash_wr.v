// Stash write path

module kl_stash_wr #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input wire clk,
    input wire rst_n,
    input wire stash_open,

    // AXI write channels
    input  wire         stash_awvalid,
    output wire         stash_awready,
    input  wire [  7:0] stash_awid,
    input  wire [ 43:0] stash_awaddr,
    input  wire [  7:0] stash_awlen,
    input  wire [  2:0] stash_awsize,
    input  wire [  1:0] stash_awburst,
    input  wire         stash_awuser,
    input  wire         stash_wvalid,
    output wire         stash_wready,
    input  wire [255:0] stash_wdata,
    input  wire [ 31:0] stash_wstrb,
    output reg          stash_bvalid,
    input  wire         stash_bready,
    output reg  [  7:0] stash_bid,
    output reg  [  1:0] stash_bresp,

    // Line operation offered to the issue stage, for a slice with room
    input  wire [NUM_SLICES-1:0] sti_room_next,
    output wire                  stw_cand_valid,
    output wire [           4:0] stw_cand_slot,
    output reg  [          37:0] stw_cand_line,
    output reg  [           2:0] stw_cand_slice,
    output wire                  stw_cand_hint,
    output wire                  stw_cand_full,
    input  wire                  sti_wr_take,
    output wire [         575:0] stw_line_data,

    // Completions from the slices
    input wire [  NUM_SLICES-1:0] slice_stc_valid,
    input wire [NUM_SLICES*8-1:0] slice_stc_flit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"
  `include "kl_stash_fn.vh"

  localparam WQ_W = STW_BURST_W + AXI_ID_W + BEAT_ADDR_W + AXI_LEN_W + 3;

  integer                     i;
  integer                     b;
  integer                     s;

  // Burst table
  reg     [STW_BURST_NUM-1:0] bst_valid_q;
  reg     [STW_BURST_NUM-1:0] bst_tail_q;
  reg     [STW_BURST_NUM-1:0] bst_wdone_q;
  reg     [STW_BURST_NUM-1:0] bst_err_q;
  reg     [STW_BURST_NUM-1:0] bst_pred_valid_q;
  reg     [  STW_BURST_W-1:0] bst_pred_q             [0:STW_BURST_NUM-1];
  reg     [     AXI_ID_W-1:0] bst_id_q               [0:STW_BURST_NUM-1];

  // Line slots
  reg     [ STW_SLOT_NUM-1:0] slot_valid_q;
  reg     [ STW_SLOT_NUM-1:0] slot_issued_q;
  reg     [ STW_SLOT_NUM-1:0] slot_tail_q;
  reg     [ STW_SLOT_NUM-1:0] slot_pred_valid_q;
  reg     [ STW_SLOT_NUM-1:0] slot_empty_q;
  reg     [ STW_SLOT_NUM-1:0] slot_full_q;
  reg     [ STW_SLOT_NUM-1:0] slot_hint_q;
  reg     [   STW_SLOT_W-1:0] slot_pred_q            [ 0:STW_SLOT_NUM-1];
  reg     [     AXI_ID_W-1:0] slot_id_q              [ 0:STW_SLOT_NUM-1];
  reg     [  STW_BURST_W-1:0] slot_burst_q           [ 0:STW_SLOT_NUM-1];
  reg     [       LINE_W-1:0] slot_line_q            [ 0:STW_SLOT_NUM-1];
  reg     [      SLICE_W-1:0] slot_slice_q           [ 0:STW_SLOT_NUM-1];

  // Completions
  reg     [ STW_SLOT_NUM-1:0] cmp_done;
  reg     [ STW_SLOT_NUM-1:0] cmp_err;

  // AW acceptance
  wire                        aw_fire;
  wire                        aw_refused;
  wire                        bst_free_found;
  wire    [  STW_BURST_W-1:0] bst_free_idx;
  wire    [STW_BURST_NUM-1:0] unused_bst_free_onehot;
  reg     [STW_BURST_NUM-1:0] bst_match;
  wire                        bst_match_found;
  reg     [  STW_BURST_W-1:0] bst_match_idx;

  // W beats, the oldest burst in registers
  wire    [         WQ_W-1:0] wq_push_data;
  wire                        wq_pop;
  wire                        wq_load;
  reg                         wq_head_valid_q;
  wire    [         WQ_W-1:0] wq_load_data;
  wire                        wq_load_ready;
  wire    [  STW_BURST_W-1:0] load_burst;
  wire    [     AXI_ID_W-1:0] load_id;
  wire    [  BEAT_ADDR_W-1:0] load_addr;
  wire    [    AXI_LEN_W-1:0] load_len;
  wire                        load_wrap;
  wire                        load_hint;
  wire                        load_refused;
  wire                        wq_body_push;
  wire                        wq_body_pop;
  wire    [         WQ_W-1:0] wq_body_head;
  wire                        wq_body_full;
  wire                        wq_body_empty;
  wire    [              3:0] unused_wq_count;
  wire                        wq_empty;
  reg     [  STW_BURST_W-1:0] wq_burst;
  reg     [     AXI_ID_W-1:0] wq_id;
  reg     [    AXI_LEN_W-1:0] wq_len;
  reg                         wq_wrap;
  reg                         wq_hint;
  reg                         wq_refused;
  reg     [    AXI_LEN_W-1:0] w_beat_q;
  reg     [  BEAT_ADDR_W-1:0] w_beat_addr_q;
  wire                        w_fire;
  wire                        w_last;
  wire                        w_seg_end;
  wire                        w_alloc;

  // Beat register
  reg                         wb_valid_q;
  reg                         wb_alloc_q;
  reg     [    BEAT_BITS-1:0] wb_data_q;
  reg     [  BEAT_STRB_W-1:0] wb_strb_q;
  reg                         wb_high_q;
  reg                         wb_seg_end_q;
  reg                         wb_last_q;
  reg                         wb_refused_q;
  reg     [       LINE_W-1:0] wb_line_q;
  reg     [  STW_BURST_W-1:0] wb_burst_q;
  reg     [     AXI_ID_W-1:0] wb_id_q;
  reg                         wb_hint_q;

  // Line assembly
  reg                         asm_valid_q;
  reg     [    BEAT_BITS-1:0] asm_data_q;
  reg     [  BEAT_STRB_W-1:0] asm_strb_q;
  reg     [    LINE_BITS-1:0] line_data;
  reg     [  LINE_STRB_W-1:0] line_strb;
  wire    [  MSG_SLICE_W-1:0] hash_slice;

  // Slot allocation
  wire                        slot_room;
  reg                         slot_free_found;
  reg     [   STW_SLOT_W-1:0] slot_free_idx;
  wire                        free_found_any;
  wire    [   STW_SLOT_W-1:0] free_idx_any;
  wire    [ STW_SLOT_NUM-1:0] free_onehot_any;
  wire                        free_found_other;
  wire    [   STW_SLOT_W-1:0] free_idx_other;
  wire    [ STW_SLOT_NUM-1:0] free_onehot_other;
  reg     [ STW_SLOT_NUM-1:0] alloc_onehot;
  reg     [ STW_SLOT_NUM-1:0] slot_match;
  wire                        slot_match_found;
  reg     [   STW_SLOT_W-1:0] slot_match_idx;

  // Issue and retirement
  wire    [ STW_SLOT_NUM-1:0] slot_ready;
  wire    [ STW_SLOT_NUM-1:0] slot_offer;
  wire    [ STW_SLOT_NUM-1:0] slot_skip;
  wire    [ STW_SLOT_NUM-1:0] slot_done;
  reg     [ STW_SLOT_NUM-1:0] slot_room_q;
  reg     [ STW_SLOT_NUM-1:0] slot_room_next;
  reg     [      SLICE_W-1:0] slot_slice_next        [ 0:STW_SLOT_NUM-1];
  wire    [ STW_SLOT_NUM-1:0] cand_onehot;
  wire    [   STW_SLOT_W-1:0] cand_idx;

  // B responses
  reg     [STW_BURST_NUM-1:0] bst_live;
  reg     [STW_BURST_NUM-1:0] bst_err_set;
  wire    [STW_BURST_NUM-1:0] bst_done;
  wire    [STW_BURST_NUM-1:0] bst_ready;
  reg     [STW_BURST_NUM-1:0] bst_seen_q;
  reg     [STW_BURST_NUM-1:0] bst_before_q           [0:STW_BURST_NUM-1];
  reg     [STW_BURST_NUM-1:0] bst_before             [0:STW_BURST_NUM-1];
  reg                         b_beaten;
  reg     [STW_BURST_NUM-1:0] b_onehot;
  reg     [  STW_BURST_W-1:0] b_idx;
  wire                        b_found;
  wire                        b_load;
  wire    [STW_BURST_NUM-1:0] b_free;

  // Accept a burst while a burst entry is free
  assign stash_awready = stash_open && !(&bst_valid_q);
  assign aw_fire = stash_awvalid && stash_awready;
  assign aw_refused = burst_refused(stash_awburst, stash_awsize, stash_awlen);

  kl_lib_ffs #(
      .N(STW_BURST_NUM)
  ) u_bst_free (
      .req   (~bst_valid_q),
      .found (bst_free_found),
      .idx   (bst_free_idx),
      .onehot(unused_bst_free_onehot)
  );

  // Find the youngest burst of the same ID
  always @(*) begin
    for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
      bst_match[b] = bst_valid_q[b] && bst_tail_q[b] && (bst_id_q[b] == stash_awid);
    end
  end

  // At most one burst of an ID is its tail, so encode the match directly
  always @(*) begin
    bst_match_idx = {STW_BURST_W{1'b0}};
    for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
      bst_match_idx = bst_match_idx | ({STW_BURST_W{bst_match[b]}} & b[STW_BURST_W-1:0]);
    end
  end

  assign bst_match_found = |bst_match;

  // Queue the burst for its W beats
  assign wq_push_data = {
    bst_free_idx,
    stash_awid,
    stash_awaddr[ADDR_W-1:5],
    stash_awlen,
    stash_awburst == AXI_BURST_WRAP,
    stash_awuser,
    aw_refused
  };

  // Keep the head burst in registers, its beat address among them, so that
  // the address step starts from a flop rather than from a read of the queue.
  // A burst goes straight to the head when the queue behind it is empty,
  // which keeps the latency of a single queue.
  assign wq_pop = w_fire && w_last;
  assign wq_load = !wq_head_valid_q || wq_pop;
  assign wq_body_pop = wq_load && !wq_body_empty;
  assign wq_body_push = aw_fire && !(wq_load && wq_body_empty);
  assign wq_empty = !wq_head_valid_q;
  assign wq_load_data = wq_body_empty ? wq_push_data : wq_body_head;
  assign wq_load_ready = stash_awvalid || !wq_body_empty;
  assign {load_burst, load_id, load_addr, load_len, load_wrap, load_hint, load_refused} =
      wq_load_data;

  kl_lib_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(STW_BURST_NUM - 1)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_body_push),
      .push_data(wq_push_data),
      .pop      (wq_body_pop),
      .pop_data (wq_body_head),
      .full     (wq_body_full),
      .empty    (wq_body_empty),
      .count    (unused_wq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_head_valid_q <= 1'b0;
    end else if (wq_load) begin
      wq_head_valid_q <= !wq_body_empty || aw_fire;
    end
  end

  always @(posedge clk) begin
    if (wq_load && wq_load_ready) begin
      {wq_burst, wq_id, wq_len, wq_wrap, wq_hint, wq_refused} <= {
        load_burst, load_id, load_len, load_wrap, load_hint, load_refused
      };
    end
  end

  // Step the beat address in place after every beat, so only the load of a
  // new burst reads its start and no adder lies between the beat and the
  // slots. The W handshake only enables the register and never selects its
  // input, because it settles late and reaches every address bit.
  always @(posedge clk) begin
    if (w_fire || (!wq_head_valid_q && wq_load_ready)) begin
      w_beat_addr_q <= (w_last || !wq_head_valid_q) ? load_addr :
          beat_step(w_beat_addr_q, wq_len[3:0], wq_wrap);
    end
  end

  // Take a beat while a line slot is free, or drop it for a refused burst.
  // A slot taken by the beat register in this cycle is not free.
  assign slot_room = wb_alloc_q ? free_found_other : slot_free_found;
  assign stash_wready = stash_open && !wq_empty && (wq_refused || slot_room);
  assign w_fire = stash_wvalid && stash_wready;
  assign w_last = (w_beat_q == wq_len);
  assign w_seg_end = w_last || w_beat_addr_q[0];
  assign w_alloc = w_fire && w_seg_end && !wq_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= {AXI_LEN_W{1'b0}};
    end else if (w_fire) begin
      w_beat_q <= w_last ? {AXI_LEN_W{1'b0}} : w_beat_q + 1'b1;
    end
  end

  // Register each beat before slot allocation, so that the W handshake
  // reaches only the beat counter, the burst queue and these flags. The
  // data and fields are loaded in every cycle and read only with the flags.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_alloc_q <= 1'b0;
    end else begin
      wb_valid_q <= w_fire;
      wb_alloc_q <= w_alloc;
    end
  end

  always @(posedge clk) begin
    wb_data_q    <= stash_wdata;
    wb_strb_q    <= stash_wstrb;
    wb_high_q    <= w_beat_addr_q[0];
    wb_seg_end_q <= w_seg_end;
    wb_last_q    <= w_last;
    wb_refused_q <= wq_refused;
    wb_line_q    <= w_beat_addr_q[BEAT_ADDR_W-1:1];
    wb_burst_q   <= wq_burst;
    wb_id_q      <= wq_id;
    wb_hint_q    <= wq_hint;
  end

  // Hold the low half of a line until its high half arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_valid_q <= 1'b0;
    end else if (wb_valid_q && !wb_refused_q) begin
      asm_valid_q <= !wb_seg_end_q;
    end
  end

  always @(posedge clk) begin
    if (wb_valid_q && !wb_seg_end_q) begin
      asm_data_q <= wb_data_q;
      asm_strb_q <= wb_strb_q;
    end
  end

  // Place the beat in its half of the line
  always @(*) begin
    if (wb_high_q) begin
      line_data = {wb_data_q, asm_valid_q ? asm_data_q : {BEAT_BITS{1'b0}}};
      line_strb = {wb_strb_q, asm_valid_q ? asm_strb_q : {BEAT_STRB_W{1'b0}}};
    end else begin
      line_data = {{BEAT_BITS{1'b0}}, wb_data_q};
      line_strb = {{BEAT_STRB_W{1'b0}}, wb_strb_q};
    end
  end

  // Hash the line to its home slice from the beat register, in the cycle
  // its slot is written
  kl_hash #(
      .NUM_SLICES(NUM_SLICES)
  ) u_home (
      .line (wb_line_q),
      .slice(hash_slice)
  );

  // Keep the next free slot in a register, also one-hot, so that WREADY
  // sees the second free slot through an OR of flops. A slot freed in this
  // cycle is seen one cycle later.
  kl_lib_ffs #(
      .N(STW_SLOT_NUM)
  ) u_slot_free (
      .req   (~slot_valid_q),
      .found (free_found_any),
      .idx   (free_idx_any),
      .onehot(free_onehot_any)
  );

  kl_lib_ffs #(
      .N(STW_SLOT_NUM)
  ) u_slot_free_other (
      .req   (~slot_valid_q & ~alloc_onehot),
      .found (free_found_other),
      .idx   (free_idx_other),
      .onehot(free_onehot_other)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_found <= 1'b0;
      slot_free_idx   <= {STW_SLOT_W{1'b0}};
      alloc_onehot    <= {{(STW_SLOT_NUM - 1) {1'b0}}, 1'b1};
    end else if (wb_alloc_q) begin
      slot_free_found <= free_found_other;
      slot_free_idx   <= free_idx_other;
      alloc_onehot    <= free_onehot_other;
    end else if (!slot_free_found) begin
      slot_free_found <= free_found_any;
      slot_free_idx   <= free_idx_any;
      alloc_onehot    <= free_onehot_any;
    end
  end

  // Find the youngest slot of the same ID; only one slot of an ID is its tail
  always @(*) begin
    slot_match_idx = {STW_SLOT_W{1'b0}};
    for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
      slot_match[i]  = slot_valid_q[i] && slot_tail_q[i] && (slot_id_q[i] == wb_id_q);
      slot_match_idx = slot_match_idx | ({STW_SLOT_W{slot_match[i]}} & i[STW_SLOT_W-1:0]);
    end
  end

  assign slot_match_found = |slot_match;

  // Store the assembled line
  kl_lib_ram_1r1w #(
      .DEPTH(STW_SLOT_NUM),
      .WIDTH(STASH_WORD_W)
  ) u_line_ram (
      .clk    (clk),
      .rd_en  (stw_cand_valid),
      .rd_addr(cand_idx),
      .rd_data(stw_line_data),
      .wr_en  (wb_alloc_q),
      .wr_addr(slot_free_idx),
      .wr_data({line_strb, line_data})
  );

  // Decode completions into slots; write handles have the top bit set. The
  // slices send completions from registers, so they are used as they come,
  // which saves a cycle of each ID's round trip.
  always @(*) begin
    cmp_done = {STW_SLOT_NUM{1'b0}};
    cmp_err  = {STW_SLOT_NUM{1'b0}};
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      if (slice_stc_valid[s] && slice_stc_flit[s*STC_W+STC_HANDLE_LSB+STW_SLOT_W]) begin
        cmp_done[slice_stc_flit[s*STC_W+STC_HANDLE_LSB+:STW_SLOT_W]] = 1'b1;
        cmp_err[slice_stc_flit[s*STC_W+STC_HANDLE_LSB+:STW_SLOT_W]] =
            (slice_stc_flit[s*STC_W+STC_RESP_LSB+:2] != STC_OKAY);
      end
    end
  end

  // Offer the head line of each ID; a line with no strobe retires here
  assign slot_ready = slot_valid_q & ~slot_issued_q & ~slot_pred_valid_q;
  assign slot_offer = slot_ready & ~slot_empty_q;
  assign slot_skip  = slot_ready & slot_empty_q;
  assign slot_done  = (cmp_done & slot_issued_q) | slot_skip;

  // Leave out lines whose slice has no room, so that a slice that holds its
  // queue full never blocks the lines of the others. The room of every slot
  // is registered, taking the slice of a slot being written.
  always @(*) begin
    for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
      slot_slice_next[i] = (wb_alloc_q && alloc_onehot[i]) ?
          hash_slice[SLICE_W-1:0] : slot_slice_q[i];
      slot_room_next[i] = slice_room(sti_room_next, slot_slice_next[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_room_q <= {STW_SLOT_NUM{1'b0}};
    end else begin
      slot_room_q <= slot_room_next;
    end
  end

  kl_lib_rr_arb #(
      .N(STW_SLOT_NUM)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (slot_offer & slot_room_q),
      .advance    (sti_wr_take),
      .grant      (cand_onehot),
      .grant_idx  (cand_idx),
      .grant_valid(stw_cand_valid)
  );

  // Select the granted slot's fields with an AND-OR of the one-hot grant.
  // The line RAM is read at the grant, so its data follows a take by a cycle.
  assign stw_cand_slot = cand_idx;
  assign stw_cand_hint = |(cand_onehot & slot_hint_q);
  assign stw_cand_full = |(cand_onehot & slot_full_q);

  always @(*) begin
    stw_cand_line  = {LINE_W{1'b0}};
    stw_cand_slice = {MSG_SLICE_W{1'b0}};
    for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
      stw_cand_line = stw_cand_line | ({LINE_W{cand_onehot[i]}} & slot_line_q[i]);
      stw_cand_slice[SLICE_W-1:0] = stw_cand_slice[SLICE_W-1:0] |
          ({SLICE_W{cand_onehot[i]}} & slot_slice_q[i]);
    end
  end

  // Update the slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {STW_SLOT_NUM{1'b0}};
      slot_issued_q <= {STW_SLOT_NUM{1'b0}};
      slot_tail_q <= {STW_SLOT_NUM{1'b0}};
      slot_pred_valid_q <= {STW_SLOT_NUM{1'b0}};
      for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
        slot_pred_q[i]  <= {STW_SLOT_W{1'b0}};
        slot_burst_q[i] <= {STW_BURST_W{1'b0}};
      end
    end else begin
      for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
        if (slot_done[i]) begin
          slot_valid_q[i]  <= 1'b0;
          slot_issued_q[i] <= 1'b0;
          slot_tail_q[i]   <= 1'b0;
        end
        if (slot_pred_valid_q[i] && slot_done[slot_pred_q[i]]) begin
          slot_pred_valid_q[i] <= 1'b0;
        end
      end

      // Mark the taken slot through the one-hot grant, which keeps the index
      // encode and decode off the path from the slot flags
      if (sti_wr_take) begin
        for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
          if (cand_onehot[i]) slot_issued_q[i] <= 1'b1;
        end
      end

      if (wb_alloc_q) begin
        if (slot_match_found) begin
          slot_tail_q[slot_match_idx] <= 1'b0;
        end
        slot_valid_q[slot_free_idx] <= 1'b1;
        slot_tail_q[slot_free_idx] <= 1'b1;
        slot_pred_valid_q[slot_free_idx] <= slot_match_found && !(|(slot_match & slot_done));
        slot_pred_q[slot_free_idx] <= slot_match_idx;
        slot_burst_q[slot_free_idx] <= wb_burst_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_empty_q <= {STW_SLOT_NUM{1'b0}};
      slot_full_q  <= {STW_SLOT_NUM{1'b0}};
      slot_hint_q  <= {STW_SLOT_NUM{1'b0}};
    end else if (wb_alloc_q) begin
      slot_empty_q[slot_free_idx] <= ~|line_strb;
      slot_full_q[slot_free_idx]  <= &line_strb;
      slot_hint_q[slot_free_idx]  <= wb_hint_q;
    end
  end

  always @(posedge clk) begin
    if (wb_alloc_q) begin
      slot_id_q[slot_free_idx]    <= wb_id_q;
      slot_line_q[slot_free_idx]  <= wb_line_q;
      slot_slice_q[slot_free_idx] <= hash_slice[SLICE_W-1:0];
    end
  end

  // Collect each burst's live lines and errors
  always @(*) begin
    for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
      bst_live[b] = 1'b0;
      bst_err_set[b] = 1'b0;
      for (i = 0; i < STW_SLOT_NUM; i = i + 1) begin
        if (slot_burst_q[i] == b[STW_BURST_W-1:0]) begin
          bst_live[b] = bst_live[b] | slot_valid_q[i];
          bst_err_set[b] = bst_err_set[b] | (cmp_err[i] & slot_issued_q[i] & slot_valid_q[i]);
        end
      end
    end
  end

  // Answer a burst once its beats are in, its lines performed and every
  // older burst of its ID answered
  assign bst_done = bst_valid_q & bst_wdone_q & ~bst_live;
  assign bst_ready = bst_done & ~bst_pred_valid_q;
  assign b_load = !stash_bvalid || stash_bready;
  assign b_found = |bst_ready;

  // Note which bursts had finished before each one finished, from the
  // cycle it finishes. A freed entry leaves every record, so that its next
  // burst does not inherit its age.
  always @(*) begin
    for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
      bst_before[b] = (bst_done[b] && !bst_seen_q[b]) ? bst_seen_q : bst_before_q[b];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bst_seen_q <= {STW_BURST_NUM{1'b0}};
      for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
        bst_before_q[b] <= {STW_BURST_NUM{1'b0}};
      end
    end else begin
      bst_seen_q <= bst_done & ~b_free;
      for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
        bst_before_q[b] <= bst_before[b] & ~b_free;
      end
    end
  end

  // Answer the burst that finished first, and the lowest entry among
  // bursts that finished in the same cycle
  always @(*) begin
    b_idx = {STW_BURST_W{1'b0}};
    for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
      b_beaten = 1'b0;
      for (i = 0; i < STW_BURST_NUM; i = i + 1) begin
        if (i != b) begin
          b_beaten = b_beaten | (bst_ready[i] &&
              (bst_before[b][i] || ((i < b) && !bst_before[i][b])));
        end
      end
      b_onehot[b] = bst_ready[b] && !b_beaten;
      b_idx = b_idx | ({STW_BURST_W{b_onehot[b]}} & b[STW_BURST_W-1:0]);
    end
  end

  assign b_free = b_onehot & {STW_BURST_NUM{b_load}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_bvalid <= 1'b0;
      stash_bid <= {AXI_ID_W{1'b0}};
      stash_bresp <= AXI_RESP_OKAY;
    end else if (b_load) begin
      stash_bvalid <= b_found;
      if (b_found) begin
        stash_bid   <= bst_id_q[b_idx];
        stash_bresp <= bst_err_q[b_idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  // Update the burst table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bst_valid_q <= {STW_BURST_NUM{1'b0}};
      bst_tail_q <= {STW_BURST_NUM{1'b0}};
      bst_wdone_q <= {STW_BURST_NUM{1'b0}};
      bst_err_q <= {STW_BURST_NUM{1'b0}};
      bst_pred_valid_q <= {STW_BURST_NUM{1'b0}};
      for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
        bst_pred_q[b] <= {STW_BURST_W{1'b0}};
        bst_id_q[b]   <= {AXI_ID_W{1'b0}};
      end
    end else begin
      bst_err_q <= bst_err_q | bst_err_set;
      for (b = 0; b < STW_BURST_NUM; b = b + 1) begin
        if (b_free[b]) begin
          bst_valid_q[b] <= 1'b0;
          bst_tail_q[b]  <= 1'b0;
          bst_wdone_q[b] <= 1'b0;
        end
        if (bst_pred_valid_q[b] && b_free[bst_pred_q[b]]) begin
          bst_pred_valid_q[b] <= 1'b0;
        end
      end

      if (wb_valid_q && wb_last_q) begin
        bst_wdone_q[wb_burst_q] <= 1'b1;
      end

      if (aw_fire) begin
        if (bst_match_found) begin
          bst_tail_q[bst_match_idx] <= 1'b0;
        end
        bst_valid_q[bst_free_idx] <= 1'b1;
        bst_tail_q[bst_free_idx] <= 1'b1;
        bst_wdone_q[bst_free_idx] <= 1'b0;
        bst_err_q[bst_free_idx] <= aw_refused;
        bst_pred_valid_q[bst_free_idx] <= bst_match_found && !(|(bst_match & b_free));
        bst_pred_q[bst_free_idx] <= bst_match_idx;
        bst_id_q[bst_free_idx] <= stash_awid;
      end
    end
  end

  // Keep the FIFO flags the burst table makes redundant, and the slice bits
  // that a build of fewer than eight slices leaves unread
  wire unused_wr = ^{wq_body_full, bst_free_found, stash_awaddr[4:0], hash_slice};

endmodule
