// Stash read path

module kl_stash_rd #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    stash_open,
    stash_arvalid,
    stash_arready,
    stash_arid,
    stash_araddr,
    stash_arlen,
    stash_arsize,
    stash_arburst,
    stash_rvalid,
    stash_rready,
    stash_rid,
    stash_rdata,
    stash_rresp,
    stash_rlast,
    sti_room_next,
    str_cand_valid,
    str_cand_slot,
    str_cand_line,
    str_cand_slice,
    sti_rd_take,
    stash_ddat_valid,
    stash_ddat_flit,
    stash_ddat_credit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"
  `include "kl_stash_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire stash_open;

  // AXI read channels
  input wire stash_arvalid;
  output wire stash_arready;
  input wire [7:0] stash_arid;
  input wire [43:0] stash_araddr;
  input wire [7:0] stash_arlen;
  input wire [2:0] stash_arsize;
  input wire [1:0] stash_arburst;
  output reg stash_rvalid;
  input wire stash_rready;
  output reg [7:0] stash_rid;
  output reg [255:0] stash_rdata;
  output reg [1:0] stash_rresp;
  output reg stash_rlast;

  // Line read offered to the issue stage, for a slice with room
  input wire [NUM_SLICES-1:0] sti_room_next;
  output wire str_cand_valid;
  output wire [STR_SLOT_W-1:0] str_cand_slot;
  output reg [MSG_LINE_W-1:0] str_cand_line;
  output reg [MSG_SLICE_W-1:0] str_cand_slice;
  input wire sti_rd_take;

  // Read data from the data-out switch
  input wire stash_ddat_valid;
  input wire [DDAT_W-1:0] stash_ddat_flit;
  output wire stash_ddat_credit;

  localparam RQ_W = AXI_ID_W + BEAT_ADDR_W + AXI_LEN_W + 2;
  localparam COUNT_W = STR_SLOT_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = STR_SLOT_NUM;

  integer                    i;

  // Read bursts waiting to be split, the oldest in a register
  wire                       ar_refused;
  wire                       rq_push;
  wire    [        RQ_W-1:0] rq_push_data;
  wire                       rq_pop;
  wire                       rq_load;
  reg                        rq_head_valid_q;
  wire    [        RQ_W-1:0] rq_load_data;
  wire                       rq_body_push;
  wire                       rq_body_pop;
  wire    [        RQ_W-1:0] rq_body_head;
  wire                       rq_body_full;
  wire                       rq_body_empty;
  wire    [             1:0] unused_rq_count;
  wire                       rq_full;
  wire                       rq_empty;
  reg     [    AXI_ID_W-1:0] rq_id;
  reg     [   AXI_LEN_W-1:0] rq_len;
  reg                        rq_wrap;
  reg                        rq_refused;
  reg     [   AXI_LEN_W-1:0] split_beat_q;
  reg     [ BEAT_ADDR_W-1:0] split_addr_q;
  wire    [      LINE_W-1:0] split_line_next;
  wire                       split_more;
  wire                       split_two;
  wire                       split_final;
  wire                       split_go;
  wire    [      LINE_W-1:0] split_line;
  reg                        hash_pend_q;
  reg     [  STR_SLOT_W-1:0] hash_slot_q;
  reg     [      LINE_W-1:0] hash_line_q;
  wire    [ MSG_SLICE_W-1:0] hash_slice;

  // Slot ring, oldest at the head
  reg     [  STR_SLOT_W-1:0] head_q;
  reg     [  STR_SLOT_W-1:0] tail_q;
  reg     [     COUNT_W-1:0] count_q;
  reg                        cursor_q;
  reg     [STR_SLOT_NUM-1:0] ent_two_q;
  reg     [STR_SLOT_NUM-1:0] ent_half_q;
  reg     [STR_SLOT_NUM-1:0] ent_last_q;
  reg     [STR_SLOT_NUM-1:0] ent_zero_q;
  reg     [STR_SLOT_NUM-1:0] ent_got0_q;
  reg     [STR_SLOT_NUM-1:0] ent_got1_q;
  reg     [STR_SLOT_NUM-1:0] ent_err0_q;
  reg     [STR_SLOT_NUM-1:0] ent_err1_q;
  reg     [    AXI_ID_W-1:0] ent_id_q        [0:STR_SLOT_NUM-1];

  // Line reads not yet issued
  reg     [STR_SLOT_NUM-1:0] ent_pend_q;
  reg     [      LINE_W-1:0] ent_line_q      [0:STR_SLOT_NUM-1];
  reg     [     SLICE_W-1:0] ent_slice_q     [0:STR_SLOT_NUM-1];
  reg     [STR_SLOT_NUM-1:0] ent_room_q;
  reg     [STR_SLOT_NUM-1:0] ent_room_next;
  reg     [     SLICE_W-1:0] ent_slice_next  [0:STR_SLOT_NUM-1];
  wire    [STR_SLOT_NUM-1:0] cand_onehot;

  // Incoming data
  wire    [  STR_SLOT_W-1:0] in_slot;
  wire                       in_beat;
  wire                       in_err;

  // Return toward R
  wire                       out_ready;
  wire                       out_half;
  wire                       out_seg_end;
  wire                       out_go;
  wire                       out_err;
  wire    [   BEAT_BITS-1:0] ram_data;
  reg                        rm_valid_q;
  reg     [    AXI_ID_W-1:0] rm_id_q;
  reg                        rm_err_q;
  reg                        rm_last_q;
  reg                        rm_zero_q;
  wire                       rm_move;

  // Accept a burst while the queue has room
  assign stash_arready = stash_open && !rq_full;

  // Split a refused burst as INCR, since it only counts out its beats
  assign ar_refused = burst_refused(stash_arburst, stash_arsize, stash_arlen);

  assign rq_push_data = {
    stash_arid,
    stash_araddr[ADDR_W-1:5],
    stash_arlen,
    (stash_arburst == AXI_BURST_WRAP) && !ar_refused,
    ar_refused
  };

  // Keep the head burst in registers, its beat address among them, so that
  // the address step starts from a flop rather than from a read of the queue.
  // A burst goes straight to the head when the queue behind it is empty,
  // which keeps the latency and the room of a four-entry queue.
  assign rq_push = stash_arvalid && stash_arready;
  assign rq_pop = split_go && split_final;
  assign rq_load = !rq_head_valid_q || rq_pop;
  assign rq_body_pop = rq_load && !rq_body_empty;
  assign rq_body_push = rq_push && !(rq_load && rq_body_empty);
  assign rq_full = rq_head_valid_q && rq_body_full;
  assign rq_empty = !rq_head_valid_q;
  assign rq_load_data = rq_body_empty ? rq_push_data : rq_body_head;

  kl_lib_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(STR_BURST_NUM - 1)
  ) u_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rq_body_push),
      .push_data(rq_push_data),
      .pop      (rq_body_pop),
      .pop_data (rq_body_head),
      .full     (rq_body_full),
      .empty    (rq_body_empty),
      .count    (unused_rq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head_valid_q <= 1'b0;
    end else if (rq_load) begin
      rq_head_valid_q <= !rq_body_empty || rq_push;
    end
  end

  // Step the beat address in place after every line but the last, so only
  // the load of a new burst reads its start
  always @(posedge clk) begin
    if (rq_load && (stash_arvalid || !rq_body_empty)) begin
      {rq_id, split_addr_q, rq_len, rq_wrap, rq_refused} <= rq_load_data;
    end else if (split_go) begin
      split_addr_q <= {split_line_next, 1'b0};
    end
  end

  // Split the head burst one line at a time into the ring
  assign split_more = (split_beat_q != rq_len);
  assign split_two = !split_addr_q[0] && split_more;
  assign split_final = split_two ? (split_beat_q + 1'b1 == rq_len) : (split_beat_q == rq_len);
  assign split_go = !rq_empty && (count_q != COUNT_FULL);
  assign split_line = split_addr_q[BEAT_ADDR_W-1:1];
  assign split_line_next = line_step(split_line, rq_len[3:1], rq_wrap);

  // Hash each split line to its home slice in the next cycle, off the
  // beat address adder. The line read is offered from then on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_pend_q <= 1'b0;
      hash_slot_q <= {STR_SLOT_W{1'b0}};
    end else begin
      hash_pend_q <= split_go && !rq_refused;
      if (split_go) begin
        hash_slot_q <= tail_q;
      end
    end
  end

  always @(posedge clk) begin
    if (split_go) begin
      hash_line_q <= split_line;
    end
  end

  kl_hash #(
      .NUM_SLICES(NUM_SLICES)
  ) u_home (
      .line (hash_line_q),
      .slice(hash_slice)
  );


  // Count the beats split from the head burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_beat_q <= {AXI_LEN_W{1'b0}};
    end else if (split_go) begin
      if (split_final) begin
        split_beat_q <= {AXI_LEN_W{1'b0}};
      end else begin
        split_beat_q <= split_beat_q + (split_two ? 8'd2 : 8'd1);
      end
    end
  end

  // Offer split line reads in any order, leaving out slices with no room,
  // so that a slice that holds its queue full never blocks the others. The
  // room of every slot is registered, taking the slice being hashed into it.
  always @(*) begin
    for (i = 0; i < STR_SLOT_NUM; i = i + 1) begin
      ent_slice_next[i] = (hash_pend_q && (hash_slot_q == i[STR_SLOT_W-1:0])) ?
          hash_slice[SLICE_W-1:0] : ent_slice_q[i];
      ent_room_next[i] = slice_room(sti_room_next, ent_slice_next[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_room_q <= {STR_SLOT_NUM{1'b0}};
    end else begin
      ent_room_q <= ent_room_next;
    end
  end

  kl_lib_rr_arb #(
      .N(STR_SLOT_NUM)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ent_pend_q & ent_room_q),
      .advance    (sti_rd_take),
      .grant      (cand_onehot),
      .grant_idx  (str_cand_slot),
      .grant_valid(str_cand_valid)
  );

  always @(*) begin
    str_cand_line  = {LINE_W{1'b0}};
    str_cand_slice = {MSG_SLICE_W{1'b0}};
    for (i = 0; i < STR_SLOT_NUM; i = i + 1) begin
      str_cand_line = str_cand_line | ({LINE_W{cand_onehot[i]}} & ent_line_q[i]);
      str_cand_slice[SLICE_W-1:0] = str_cand_slice[SLICE_W-1:0] |
          ({SLICE_W{cand_onehot[i]}} & ent_slice_q[i]);
    end
  end

  // Mark a line read pending once it is hashed and clear it as it is issued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_pend_q <= {STR_SLOT_NUM{1'b0}};
    end else begin
      ent_pend_q <= (ent_pend_q & ~(cand_onehot & {STR_SLOT_NUM{sti_rd_take}})) |
          ({{(STR_SLOT_NUM - 1) {1'b0}}, hash_pend_q} << hash_slot_q);
    end
  end

  // Write the line with its slice, from the hash register, because the
  // beat address register also feeds its own step
  always @(posedge clk) begin
    if (hash_pend_q) begin
      ent_line_q[hash_slot_q]  <= hash_line_q;
      ent_slice_q[hash_slot_q] <= hash_slice[SLICE_W-1:0];
    end
  end

  // Write incoming beats by slot and beat
  assign in_slot = stash_ddat_flit[DDAT_RID_LSB+:STR_SLOT_W];
  assign in_beat = stash_ddat_flit[DDAT_BEAT_BIT];
  assign in_err  = stash_ddat_flit[DDAT_ERR_BIT];

  kl_lib_ram_1r1w #(
      .DEPTH(2 * STR_SLOT_NUM),
      .WIDTH(BEAT_BITS)
  ) u_data_ram (
      .clk    (clk),
      .rd_en  (out_go),
      .rd_addr({head_q, out_half}),
      .rd_data(ram_data),
      .wr_en  (stash_ddat_valid),
      .wr_addr({in_slot, in_beat}),
      .wr_data(stash_ddat_flit[DDAT_DATA_LSB+:BEAT_BITS])
  );

  // Return one credit for every beat taken
  kl_fab_credit #(
      .INIT_CREDITS(STASH_CREDITS)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .fab_init_done(stash_open),
      .buf_freed    (stash_ddat_valid),
      .credit       (stash_ddat_credit)
  );

  // Return the head slot once both beats of its line are in, so a late beat
  // of a one-beat slot cannot land in the slot's next use
  assign out_ready = (count_q != {COUNT_W{1'b0}}) && ent_got0_q[head_q] && ent_got1_q[head_q];
  assign out_half = ent_half_q[head_q] | cursor_q;
  assign out_seg_end = !ent_two_q[head_q] || cursor_q;
  assign out_go = out_ready && (!rm_valid_q || rm_move);
  assign out_err = out_half ? ent_err1_q[head_q] : ent_err0_q[head_q];
  assign rm_move = rm_valid_q && (!stash_rvalid || stash_rready);

  // Update the ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {STR_SLOT_W{1'b0}};
      tail_q <= {STR_SLOT_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      cursor_q <= 1'b0;
      ent_two_q <= {STR_SLOT_NUM{1'b0}};
      ent_half_q <= {STR_SLOT_NUM{1'b0}};
      ent_last_q <= {STR_SLOT_NUM{1'b0}};
      ent_zero_q <= {STR_SLOT_NUM{1'b0}};
      ent_got0_q <= {STR_SLOT_NUM{1'b0}};
      ent_got1_q <= {STR_SLOT_NUM{1'b0}};
      ent_err0_q <= {STR_SLOT_NUM{1'b0}};
      ent_err1_q <= {STR_SLOT_NUM{1'b0}};
      for (i = 0; i < STR_SLOT_NUM; i = i + 1) begin
        ent_id_q[i] <= {AXI_ID_W{1'b0}};
      end
    end else begin
      count_q <= count_q + {{STR_SLOT_W{1'b0}}, split_go} -
          {{STR_SLOT_W{1'b0}}, out_go && out_seg_end};

      if (stash_ddat_valid) begin
        if (in_beat) begin
          ent_got1_q[in_slot] <= 1'b1;
          ent_err1_q[in_slot] <= in_err;
        end else begin
          ent_got0_q[in_slot] <= 1'b1;
          ent_err0_q[in_slot] <= in_err;
        end
      end

      if (out_go) begin
        cursor_q <= !out_seg_end;
        if (out_seg_end) begin
          head_q <= head_q + 1'b1;
        end
      end

      if (split_go) begin
        tail_q <= tail_q + 1'b1;
        ent_two_q[tail_q] <= split_two;
        ent_half_q[tail_q] <= split_addr_q[0];
        ent_last_q[tail_q] <= split_final;
        ent_zero_q[tail_q] <= rq_refused;
        ent_got0_q[tail_q] <= rq_refused;
        ent_got1_q[tail_q] <= rq_refused;
        ent_err0_q[tail_q] <= rq_refused;
        ent_err1_q[tail_q] <= rq_refused;
        ent_id_q[tail_q] <= rq_id;
      end
    end
  end

  // Stage the beat while the RAM read completes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rm_valid_q <= 1'b0;
      rm_id_q <= {AXI_ID_W{1'b0}};
      rm_err_q <= 1'b0;
      rm_last_q <= 1'b0;
      rm_zero_q <= 1'b0;
    end else if (out_go) begin
      rm_valid_q <= 1'b1;
      rm_id_q <= ent_id_q[head_q];
      rm_err_q <= out_err;
      rm_last_q <= ent_last_q[head_q] && out_seg_end;
      rm_zero_q <= ent_zero_q[head_q];
    end else if (rm_move) begin
      rm_valid_q <= 1'b0;
    end
  end

  // Drive R from registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_rvalid <= 1'b0;
      stash_rid <= {AXI_ID_W{1'b0}};
      stash_rresp <= AXI_RESP_OKAY;
      stash_rlast <= 1'b0;
    end else if (rm_move) begin
      stash_rvalid <= 1'b1;
      stash_rid <= rm_id_q;
      stash_rresp <= rm_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      stash_rlast <= rm_last_q;
    end else if (stash_rready) begin
      stash_rvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rm_move) begin
      stash_rdata <= rm_zero_q ? {BEAT_BITS{1'b0}} : ram_data;
    end
  end

  // Ignore the data-flit fields the unit has no use for
  wire unused_rd = ^{
    stash_araddr[4:0],
    hash_slice,
    stash_ddat_flit[DDAT_DATA_LSB-1:DDAT_RID_LSB+STR_SLOT_W],
    stash_ddat_flit[DDAT_OP_LSB+:DDAT_OP_W]
  };

endmodule
