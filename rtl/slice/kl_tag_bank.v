// Tag bank with write queues

module kl_tag_bank #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter TAG_QUEUE  = 8,
    parameter RS_QUEUE   = 8
) (
    clk,
    rst_n,
    init_next,
    init_row_next,
    rd_next,
    rd_en,
    rd_row,
    tag_push_a,
    tag_push_a_row,
    tag_push_a_way,
    tag_push_a_word,
    tag_push_b,
    tag_push_b_row,
    tag_push_b_way,
    tag_push_b_word,
    rs_push,
    rs_push_row,
    rs_push_word,
    rd_entry,
    rd_rs,
    tag_count,
    rs_count,
    tag_count_next,
    rs_count_next
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam ROWS = NUM_SETS / TAG_BANKS;
  localparam ROW_W = SET_W - TAG_BANK_W;
  localparam TQ_W = $clog2(TAG_QUEUE + 1);
  localparam RQ_W = $clog2(RS_QUEUE + 1);

  // Reset state of a set, fill position and recency equal to the way
  function [RS_SET_W-1:0] reset_rs_set;
    input integer ways;
    integer w;
    reg [POS_W-1:0] way_pos;
    begin
      reset_rs_set = {RS_SET_W{1'b0}};
      for (w = 0; w < ways; w = w + 1) begin
        way_pos = w[POS_W-1:0];
        reset_rs_set[w*RS_WAY_W+RS_FILL_LSB+:POS_W] = way_pos;
        reset_rs_set[w*RS_WAY_W+RS_RECENCY_LSB+:POS_W] = way_pos;
      end
    end
  endfunction

  // The SECDED code of the all-zero, invalid entry is all zeros
  localparam [TE_W-1:0] INIT_TAG_WORD = {TE_W{1'b0}};
  localparam [RS_SET_W-1:0] INIT_RS_WORD = reset_rs_set(NUM_WAYS);

  input wire clk;
  input wire rst_n;
  input wire init_next;
  input wire [ROW_W-1:0] init_row_next;
  input wire rd_next;
  input wire rd_en;
  input wire [ROW_W-1:0] rd_row;
  input wire tag_push_a;
  input wire [ROW_W-1:0] tag_push_a_row;
  input wire [WAY_W-1:0] tag_push_a_way;
  input wire [TE_W-1:0] tag_push_a_word;
  input wire tag_push_b;
  input wire [ROW_W-1:0] tag_push_b_row;
  input wire [WAY_W-1:0] tag_push_b_way;
  input wire [TE_W-1:0] tag_push_b_word;
  input wire rs_push;
  input wire [ROW_W-1:0] rs_push_row;
  input wire [RS_SET_W-1:0] rs_push_word;
  output reg [NUM_WAYS*TE_W-1:0] rd_entry;
  output reg [RS_SET_W-1:0] rd_rs;
  output reg [TQ_W-1:0] tag_count;
  output reg [RQ_W-1:0] rs_count;
  output wire [TQ_W-1:0] tag_count_next;
  output wire [RQ_W-1:0] rs_count_next;

  // Tag queue, entry 0 oldest
  reg [TAG_QUEUE*ROW_W-1:0] tq_row;
  reg [TAG_QUEUE*WAY_W-1:0] tq_way;
  reg [TAG_QUEUE*TE_W-1:0] tq_word;

  // Replacement-state queue, entry 0 oldest
  reg [RS_QUEUE*ROW_W-1:0] rq_row;
  reg [RS_QUEUE*RS_SET_W-1:0] rq_word;

  // Write ports, loaded one cycle ahead so that the macro pins are driven
  // from flops. The reset state is the first write of the sweep.
  reg tag_drain;
  reg tag_wr_en;
  reg [ROW_W-1:0] tag_wr_row;
  reg [NUM_WAYS-1:0] tag_wr_ways;
  reg [TE_W-1:0] tag_wr_word;
  reg rs_drain;
  reg rs_wr_en;
  reg [ROW_W-1:0] rs_wr_row;
  reg [RS_SET_W-1:0] rs_wr_word;

  wire [TQ_W-1:0] tag_base = tag_count - {{(TQ_W - 1) {1'b0}}, tag_drain};
  wire [TQ_W-1:0] tag_base_b = tag_base + {{(TQ_W - 1) {1'b0}}, tag_push_a};
  wire [RQ_W-1:0] rs_base = rs_count - {{(RQ_W - 1) {1'b0}}, rs_drain};

  // Queue occupancy after this cycle
  assign tag_count_next = tag_base + {{(TQ_W - 1) {1'b0}}, tag_push_a} +
      {{(TQ_W - 1) {1'b0}}, tag_push_b};
  assign rs_count_next = rs_base + {{(RQ_W - 1) {1'b0}}, rs_push};
  wire [TAG_QUEUE*ROW_W-1:0] tq_row_up = {{ROW_W{1'b0}}, tq_row[TAG_QUEUE*ROW_W-1:ROW_W]};
  wire [TAG_QUEUE*WAY_W-1:0] tq_way_up = {{WAY_W{1'b0}}, tq_way[TAG_QUEUE*WAY_W-1:WAY_W]};
  wire [TAG_QUEUE*TE_W-1:0] tq_word_up = {{TE_W{1'b0}}, tq_word[TAG_QUEUE*TE_W-1:TE_W]};
  wire [RS_QUEUE*ROW_W-1:0] rq_row_up = {{ROW_W{1'b0}}, rq_row[RS_QUEUE*ROW_W-1:ROW_W]};
  wire [RS_QUEUE*RS_SET_W-1:0] rq_word_up = {
    {RS_SET_W{1'b0}}, rq_word[RS_QUEUE*RS_SET_W-1:RS_SET_W]
  };

  // Queue heads of the next cycle
  wire tag_head_a = tag_push_a && tag_base == {TQ_W{1'b0}};
  wire tag_head_b = tag_push_b && tag_base_b == {TQ_W{1'b0}};
  wire rs_head_push = rs_push && rs_base == {RQ_W{1'b0}};
  wire [ROW_W-1:0] tag_head_row_next = tag_head_a ? tag_push_a_row :
      tag_head_b ? tag_push_b_row : tag_drain ? tq_row_up[ROW_W-1:0] : tq_row[ROW_W-1:0];
  wire [WAY_W-1:0] tag_head_way_next = tag_head_a ? tag_push_a_way :
      tag_head_b ? tag_push_b_way : tag_drain ? tq_way_up[WAY_W-1:0] : tq_way[WAY_W-1:0];
  wire [TE_W-1:0] tag_head_word_next = tag_head_a ? tag_push_a_word :
      tag_head_b ? tag_push_b_word : tag_drain ? tq_word_up[TE_W-1:0] : tq_word[TE_W-1:0];
  wire [ROW_W-1:0] rs_head_row_next = rs_head_push ? rs_push_row :
      rs_drain ? rq_row_up[ROW_W-1:0] : rq_row[ROW_W-1:0];
  wire [RS_SET_W-1:0] rs_head_word_next = rs_head_push ? rs_push_word :
      rs_drain ? rq_word_up[RS_SET_W-1:0] : rq_word[RS_SET_W-1:0];

  // Drain only in a cycle without a read. A write beside a read of the same
  // row would leave the queue before that read could take it by forwarding.
  wire tag_drain_next = ~rd_next & ~init_next & (tag_count_next != {TQ_W{1'b0}});
  wire rs_drain_next = ~rd_next & ~init_next & (rs_count_next != {RQ_W{1'b0}});

  // Queue entries that hold the row read in this cycle, compared a cycle
  // ahead against the queue as it will stand, so that the forward at P2
  // starts from flops and no row compare lies before the P3 tag compare
  reg [TAG_QUEUE-1:0] tq_fwd_next;
  reg [RS_QUEUE-1:0] rq_fwd_next;
  reg [TAG_QUEUE-1:0] tq_fwd;
  reg [RS_QUEUE-1:0] rq_fwd;

  wire [NUM_WAYS*TE_W-1:0] ram_entry;
  wire [RS_SET_W-1:0] ram_rs;
  reg [NUM_WAYS*TE_W-1:0] tag_wr_mask;

  genvar e;
  integer i;

  // Choose the write of the next cycle, a sweep row or a queue head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_drain   <= 1'b0;
      tag_wr_en   <= 1'b1;
      tag_wr_row  <= {ROW_W{1'b0}};
      tag_wr_ways <= {NUM_WAYS{1'b1}};
      tag_wr_word <= INIT_TAG_WORD;
      rs_drain    <= 1'b0;
      rs_wr_en    <= 1'b1;
      rs_wr_row   <= {ROW_W{1'b0}};
      rs_wr_word  <= INIT_RS_WORD;
    end else begin
      tag_drain <= tag_drain_next;
      tag_wr_en <= init_next | tag_drain_next;
      tag_wr_row <= init_next ? init_row_next : tag_head_row_next;
      tag_wr_ways <= init_next ? {NUM_WAYS{1'b1}} : ({{(NUM_WAYS - 1) {1'b0}}, 1'b1} << tag_head_way_next);
      tag_wr_word <= init_next ? INIT_TAG_WORD : tag_head_word_next;
      rs_drain <= rs_drain_next;
      rs_wr_en <= init_next | rs_drain_next;
      rs_wr_row <= init_next ? init_row_next : rs_head_row_next;
      rs_wr_word <= init_next ? INIT_RS_WORD : rs_head_word_next;
    end
  end

  // Widen the chosen ways to their entry bits
  always @(*) begin
    for (i = 0; i < NUM_WAYS * TE_W; i = i + 1) begin
      tag_wr_mask[i] = tag_wr_ways[i/TE_W];
    end
  end

  // Keep every way of a set in one word and write one way through the mask
  kl_lib_ram_masked #(
      .DEPTH(ROWS),
      .WIDTH(NUM_WAYS * TE_W)
  ) u_tag_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_row),
      .rd_data(ram_entry),
      .wr_en(tag_wr_en),
      .wr_addr(tag_wr_row),
      .wr_data({NUM_WAYS{tag_wr_word}}),
      .wr_mask(tag_wr_mask)
  );

  // Keep the replacement state in its own RAM, always written whole
  kl_lib_ram_masked #(
      .DEPTH(ROWS),
      .WIDTH(RS_SET_W)
  ) u_rs_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_row),
      .rd_data(ram_rs),
      .wr_en(rs_wr_en),
      .wr_addr(rs_wr_row),
      .wr_data(rs_wr_word),
      .wr_mask({RS_SET_W{1'b1}})
  );

  // Drain the tag queue head, then append up to two writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count <= {TQ_W{1'b0}};
    end else begin
      tag_count <= tag_count_next;
    end
  end

  generate
    for (e = 0; e < TAG_QUEUE; e = e + 1) begin : g_tq
      localparam [TQ_W-1:0] SLOT = e;
      always @(posedge clk) begin
        if (tag_push_a && tag_base == SLOT) begin
          tq_row[e*ROW_W+:ROW_W] <= tag_push_a_row;
          tq_way[e*WAY_W+:WAY_W] <= tag_push_a_way;
          tq_word[e*TE_W+:TE_W]  <= tag_push_a_word;
        end else if (tag_push_b && tag_base_b == SLOT) begin
          tq_row[e*ROW_W+:ROW_W] <= tag_push_b_row;
          tq_way[e*WAY_W+:WAY_W] <= tag_push_b_way;
          tq_word[e*TE_W+:TE_W]  <= tag_push_b_word;
        end else if (tag_drain) begin
          tq_row[e*ROW_W+:ROW_W] <= tq_row_up[e*ROW_W+:ROW_W];
          tq_way[e*WAY_W+:WAY_W] <= tq_way_up[e*WAY_W+:WAY_W];
          tq_word[e*TE_W+:TE_W]  <= tq_word_up[e*TE_W+:TE_W];
        end
      end
    end
  endgenerate

  // Drain the state queue head, then append one write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_count <= {RQ_W{1'b0}};
    end else begin
      rs_count <= rs_count_next;
    end
  end

  generate
    for (e = 0; e < RS_QUEUE; e = e + 1) begin : g_rq
      localparam [RQ_W-1:0] SLOT = e;
      always @(posedge clk) begin
        if (rs_push && rs_base == SLOT) begin
          rq_row[e*ROW_W+:ROW_W] <= rs_push_row;
          rq_word[e*RS_SET_W+:RS_SET_W] <= rs_push_word;
        end else if (rs_drain) begin
          rq_row[e*ROW_W+:ROW_W] <= rq_row_up[e*ROW_W+:ROW_W];
          rq_word[e*RS_SET_W+:RS_SET_W] <= rq_word_up[e*RS_SET_W+:RS_SET_W];
        end
      end
    end
  endgenerate

  // Match the read row against each queue entry of the next cycle
  always @(*) begin
    for (i = 0; i < TAG_QUEUE; i = i + 1) begin
      if (tag_push_a && tag_base == i[TQ_W-1:0]) begin
        tq_fwd_next[i] = tag_push_a_row == rd_row;
      end else if (tag_push_b && tag_base_b == i[TQ_W-1:0]) begin
        tq_fwd_next[i] = tag_push_b_row == rd_row;
      end else if (tag_drain) begin
        tq_fwd_next[i] = tq_row_up[i*ROW_W+:ROW_W] == rd_row;
      end else begin
        tq_fwd_next[i] = tq_row[i*ROW_W+:ROW_W] == rd_row;
      end
      tq_fwd_next[i] = tq_fwd_next[i] && (i < tag_count_next);
    end
    for (i = 0; i < RS_QUEUE; i = i + 1) begin
      if (rs_push && rs_base == i[RQ_W-1:0]) begin
        rq_fwd_next[i] = rs_push_row == rd_row;
      end else if (rs_drain) begin
        rq_fwd_next[i] = rq_row_up[i*ROW_W+:ROW_W] == rd_row;
      end else begin
        rq_fwd_next[i] = rq_row[i*ROW_W+:ROW_W] == rd_row;
      end
      rq_fwd_next[i] = rq_fwd_next[i] && (i < rs_count_next);
    end
  end

  always @(posedge clk) begin
    tq_fwd <= tq_fwd_next;
    rq_fwd <= rq_fwd_next;
  end

  // Forward queued writes into the read result, newest last so it wins
  always @(*) begin
    rd_entry = ram_entry;
    for (i = 0; i < TAG_QUEUE; i = i + 1) begin
      if (tq_fwd[i]) begin
        rd_entry[tq_way[i*WAY_W+:WAY_W]*TE_W+:TE_W] = tq_word[i*TE_W+:TE_W];
      end
    end
  end

  always @(*) begin
    rd_rs = ram_rs;
    for (i = 0; i < RS_QUEUE; i = i + 1) begin
      if (rq_fwd[i]) begin
        rd_rs = rq_word[i*RS_SET_W+:RS_SET_W];
      end
    end
  end

endmodule
