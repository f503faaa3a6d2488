// Data array

module kl_data #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    pipe_dat_rd_valid_p4,
    pipe_dat_rd_set_p4,
    pipe_dat_rd_way_p4,
    pipe_dat_rd_tag_p4,
    trk_dat_rd_valid,
    trk_dat_rd_set,
    trk_dat_rd_way,
    trk_dat_rd_tag,
    dat_trk_rd_ready,
    trk_dat_wr_valid,
    trk_dat_wr_set,
    trk_dat_wr_way,
    trk_dat_wr_trk,
    trk_dat_wr_data,
    dat_trk_wr_ready,
    dat_wr_done_valid,
    dat_wr_done_trk,
    trk_mrg_valid,
    trk_mrg_set,
    trk_mrg_way,
    trk_mrg_trk,
    trk_mrg_full,
    trk_mrg_strb,
    trk_mrg_data,
    trk_mrg_atomic,
    trk_mrg_at,
    trk_mrg_dirty,
    dat_mrg_ready,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_mrg_done_wrote,
    dat_mrg_done_refetch,
    dat_mrg_done_at_err,
    dat_mrg_done_old,
    dat_pre_valid_d3,
    dat_pre_tag_d3,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_data_d4,
    dat_rsp_ue_d4,
    dat_rsp_ce_d4,
    dat_bubble_req,
    dat_err_valid,
    dat_err_type,
    dat_err_set,
    dat_err_way,
    dat_err_syn
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  // Line code: eight 64-bit words, each with 8 SECDED bits
  localparam WORDS = 8;
  localparam WORD_DATA_W = 64;
  localparam WORD_CHECK_W = 8;
  localparam WORD_W = WORD_DATA_W + WORD_CHECK_W;
  localparam CODE_W = WORDS * WORD_W;
  localparam DEPTH = NUM_SETS / DATA_BANKS * NUM_WAYS;
  localparam RAM_ADDR_W = SET_W - DATA_BANK_W + WAY_W;

  // Tracker request queue, shared by reads and writes in acceptance order
  localparam QUEUE = 4;
  localparam Q_W = $clog2(QUEUE + 1);
  localparam [Q_W-1:0] Q_ROOM = QUEUE - 2;
  localparam ENTRY_W = 1 + SET_W + WAY_W + DTAG_W;

  // Head wait before asking ingress for an empty slot, and the spacing of
  // the requests, which is the distance from admission to the slot choice
  // plus one
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] STARVE_LIMIT = 4'd8;
  localparam [2:0] BUBBLE_GAP = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire pipe_dat_rd_valid_p4;
  input wire [SET_W-1:0] pipe_dat_rd_set_p4;
  input wire [WAY_W-1:0] pipe_dat_rd_way_p4;
  input wire [DTAG_W-1:0] pipe_dat_rd_tag_p4;
  input wire trk_dat_rd_valid;
  input wire [SET_W-1:0] trk_dat_rd_set;
  input wire [WAY_W-1:0] trk_dat_rd_way;
  input wire [DTAG_W-1:0] trk_dat_rd_tag;
  output wire dat_trk_rd_ready;
  input wire trk_dat_wr_valid;
  input wire [SET_W-1:0] trk_dat_wr_set;
  input wire [WAY_W-1:0] trk_dat_wr_way;
  input wire [TRK_W-1:0] trk_dat_wr_trk;
  input wire [LINE_BITS-1:0] trk_dat_wr_data;
  output wire dat_trk_wr_ready;
  output wire dat_wr_done_valid;
  output wire [TRK_W-1:0] dat_wr_done_trk;
  input wire trk_mrg_valid;
  input wire [SET_W-1:0] trk_mrg_set;
  input wire [WAY_W-1:0] trk_mrg_way;
  input wire [TRK_W-1:0] trk_mrg_trk;
  input wire trk_mrg_full;
  input wire [LINE_BYTES-1:0] trk_mrg_strb;
  input wire [LINE_BITS-1:0] trk_mrg_data;
  input wire trk_mrg_atomic;
  input wire [AT_W-1:0] trk_mrg_at;
  input wire trk_mrg_dirty;
  output wire dat_mrg_ready;
  output wire dat_mrg_done_valid;
  output wire [TRK_W-1:0] dat_mrg_done_trk;
  output wire dat_mrg_done_wrote;
  output wire dat_mrg_done_refetch;
  output wire dat_mrg_done_at_err;
  output wire [AT_OPND_W-1:0] dat_mrg_done_old;
  output wire dat_pre_valid_d3;
  output wire [DTAG_W-1:0] dat_pre_tag_d3;
  output reg dat_rsp_valid_d4;
  output reg [DTAG_W-1:0] dat_rsp_tag_d4;
  output reg [LINE_BITS-1:0] dat_rsp_data_d4;
  output reg dat_rsp_ue_d4;
  output reg dat_rsp_ce_d4;
  output reg dat_bubble_req;
  output wire dat_err_valid;
  output wire [ERR_TYPE_W-1:0] dat_err_type;
  output wire [SET_W-1:0] dat_err_set;
  output wire [WAY_W-1:0] dat_err_way;
  output wire [ERR_SYN_W-1:0] dat_err_syn;

  // Tracker queue entries {write, set, way, tag}; write data waits in its
  // own FIFO because writes leave in order among themselves
  reg [QUEUE*ENTRY_W-1:0] queue;
  reg [Q_W-1:0] queue_count;
  wire [LINE_BITS-1:0] wr_data_head;
  wire [$clog2(QUEUE+1)-1:0] unused_wr_data_count;
  wire unused_wr_data_full;
  wire unused_wr_data_empty;

  // Queue heads
  wire head_valid = queue_count != {Q_W{1'b0}};
  wire second_valid = queue_count > {{(Q_W - 1) {1'b0}}, 1'b1};
  wire [ENTRY_W-1:0] head = queue[0+:ENTRY_W];
  wire [ENTRY_W-1:0] second = queue[ENTRY_W+:ENTRY_W];
  wire head_write = head[ENTRY_W-1];
  wire second_write = second[ENTRY_W-1];
  wire [SET_W-1:0] head_set = head[DTAG_W+WAY_W+:SET_W];
  wire [SET_W-1:0] second_set = second[DTAG_W+WAY_W+:SET_W];
  wire [DATA_BANK_W-1:0] head_bank = head_set[DATA_BANK_W-1:0];
  wire [DATA_BANK_W-1:0] second_bank = second_set[DATA_BANK_W-1:0];

  // Merge slot: one device line or atomic at a time, read, merged and
  // written back
  wire [SET_W-1:0] mrg_set;
  wire [WAY_W-1:0] mrg_way;
  wire [TRK_W-1:0] mrg_trk;
  wire [WAIT_W-1:0] mrg_wait;
  wire [CODE_W-1:0] mrg_wr_code;
  reg rd_mrg_d1;
  reg rd_mrg_d2;
  reg rd_mrg_d3;
  reg rd_mrg_d4;
  reg [WORDS-1:0] double_d4;
  reg wr_mrg_d1;
  wire [DATA_BANK_W-1:0] mrg_bank = mrg_set[DATA_BANK_W-1:0];
  wire mrg_direct;

  // The merge read answers nobody, but its tag names the tracker for the error log
  wire [DTAG_W-1:0] mrg_tag = {{(DTAG_W - DT_TRK_LSB - TRK_W) {1'b0}}, mrg_trk, DK_TRK};
  wire mrg_hold;
  wire mrg_read;
  wire mrg_write;

  // Starvation guard
  reg [WAIT_W-1:0] head_wait;
  reg [2:0] bubble_gap;
  wire starving = (head_wait >= STARVE_LIMIT) | (mrg_wait >= STARVE_LIMIT);
  wire bypass_ok = ~starving;

  // D0: hit read of P4
  reg hit_valid_d0;
  reg [SET_W-1:0] hit_set_d0;
  reg [WAY_W-1:0] hit_way_d0;
  reg [DTAG_W-1:0] hit_tag_d0;

  // Slot choice
  wire read_head;
  wire read_second;
  wire read_any;
  wire [DATA_BANK_W-1:0] read_bank;
  wire write_head;
  wire write_second;
  wire take_head;
  wire take_second;
  wire [ENTRY_W-1:0] read_entry;
  wire [ENTRY_W-1:0] write_entry;
  wire unused_entry_bits = ^{read_entry[ENTRY_W-1], write_entry[ENTRY_W-1], write_entry[DTAG_W-1:TRK_W]};
  wire [WORDS*WORD_CHECK_W-1:0] wr_check;
  wire push_read = trk_dat_rd_valid & dat_trk_rd_ready;
  wire push_write = trk_dat_wr_valid & dat_trk_wr_ready;

  // Macro addresses and the write bank of the slot choice
  reg [RAM_ADDR_W-1:0] rd_addr;
  reg [DATA_BANK_W-1:0] wr_bank;
  reg [RAM_ADDR_W-1:0] wr_addr;
  wire wr_any;

  // D1: access registers, with the macro pins registered in the RAM wrappers
  reg rd_valid_d1;
  reg [DATA_BANK_W-1:0] rd_bank_d1;
  reg [DTAG_W-1:0] rd_tag_d1;
  reg [SET_W-1:0] rd_set_d1;
  reg [WAY_W-1:0] rd_way_d1;
  reg wr_valid_d1;
  reg [CODE_W-1:0] wr_code_d1;
  reg [TRK_W-1:0] wr_trk_d1;

  // D2 and D3: macro access and return register
  reg rd_valid_d2;
  reg [DATA_BANK_W-1:0] rd_bank_d2;
  reg [DTAG_W-1:0] rd_tag_d2;
  reg [SET_W-1:0] rd_set_d2;
  reg [WAY_W-1:0] rd_way_d2;
  reg rd_valid_d3;
  reg [DTAG_W-1:0] rd_tag_d3;
  reg [SET_W-1:0] rd_set_d3;
  reg [WAY_W-1:0] rd_way_d3;
  reg [CODE_W-1:0] rd_code_d3;
  wire [DATA_BANKS*CODE_W-1:0] bank_rdata;

  // D4: checked line and error record
  wire [LINE_BITS-1:0] fixed_d3;
  wire [WORDS-1:0] single_d3;
  wire [WORDS-1:0] double_d3;
  wire [WORDS*WORD_CHECK_W-1:0] syndrome_d3;
  wire [WORDS*WORD_CHECK_W-1:0] unused_check_fixed;
  wire [WORDS-1:0] unused_single_onehot;
  wire [WORDS-1:0] unused_double_onehot;
  wire unused_single_found;
  wire unused_double_found;
  wire [2:0] single_word;
  wire [2:0] double_word;
  reg [SET_W-1:0] err_set_d4;
  reg [WAY_W-1:0] err_way_d4;
  reg [ERR_SYN_W-1:0] err_syn_d4;

  // Corrected line of a scrub read, written back ahead of the tracker queue.
  // The scrub tracker owns the way until this write is done, and it runs
  // alone, so one register holds every correction in flight.
  reg fix_valid;
  reg [SET_W-1:0] fix_set;
  reg [WAY_W-1:0] fix_way;
  reg [TRK_W-1:0] fix_trk;
  reg [LINE_BITS-1:0] fix_data;
  wire [DATA_BANK_W-1:0] fix_bank = fix_set[DATA_BANK_W-1:0];
  wire write_fix;
  wire [LINE_BITS-1:0] wr_line;

  genvar b;
  genvar k;

  // Register the hit read of P4 before the slot choice. The P4 result flags
  // then reach one register rather than the enables of every macro column.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid_d0 <= 1'b0;
    end else begin
      hit_valid_d0 <= pipe_dat_rd_valid_p4;
    end
  end

  always @(posedge clk) begin
    hit_set_d0 <= pipe_dat_rd_set_p4;
    hit_way_d0 <= pipe_dat_rd_way_p4;
    hit_tag_d0 <= pipe_dat_rd_tag_p4;
  end

  // Give the read slot to the hit read whenever it comes. Scrub and
  // merge reads, when they arrive, sit between it and the tracker queue,
  // which offers its head, or its second entry when the head is a write of
  // another set.
  assign read_head = head_valid & ~head_write & ~hit_valid_d0 & ~mrg_read;
  assign read_second = second_valid & ~second_write & head_write & bypass_ok &
      (second_set != head_set) & ~hit_valid_d0 & ~mrg_read;
  assign read_any = hit_valid_d0 | mrg_read | read_head | read_second;
  assign read_bank = hit_valid_d0 ? hit_set_d0[DATA_BANK_W-1:0] :
      mrg_read ? mrg_bank : read_head ? head_bank : second_bank;
  assign read_entry = read_head ? head : second;

  // Give the write slot to the oldest write whose bank the read leaves
  // free. Merge writes go first, then scrub corrections, then the tracker
  // queue. The merge bank takes no other write from its read to its write.
  assign write_fix = fix_valid & ~(read_any & (read_bank == fix_bank)) & ~mrg_write & ~mrg_direct &
      ~(mrg_hold & (fix_bank == mrg_bank));
  assign write_head = head_valid & head_write & ~(read_any & (read_bank == head_bank)) &
      ~mrg_write & ~mrg_direct & ~fix_valid & ~(mrg_hold & (head_bank == mrg_bank));
  assign write_second = second_valid & second_write & ~head_write & bypass_ok &
      (second_set != head_set) & ~(read_any & (read_bank == second_bank)) & ~mrg_write &
      ~mrg_direct & ~fix_valid & ~(mrg_hold & (second_bank == mrg_bank));
  assign write_entry = write_head ? head : second;

  assign wr_any = write_fix | write_head | write_second | mrg_write | mrg_direct;

  assign take_head = read_head | write_head;
  assign take_second = read_second | write_second;

  assign dat_trk_rd_ready = queue_count <= Q_ROOM;
  assign dat_trk_wr_ready = queue_count <= Q_ROOM;

  // Remove the taken entries, then append a read and a write. The next count
  // and the slot compares are formed for each number of entries taken, so
  // the late take strobes only pick one.
  wire [Q_W-1:0] pushed = {{(Q_W - 1) {1'b0}}, push_read} + {{(Q_W - 1) {1'b0}}, push_write};
  wire [Q_W-1:0] count_none = queue_count + pushed;
  wire [Q_W-1:0] count_one = count_none - {{(Q_W - 1) {1'b0}}, 1'b1};
  wire [Q_W-1:0] count_two = count_none - {{(Q_W - 2) {1'b0}}, 2'd2};
  wire take_one = take_head ^ take_second;
  wire take_two = take_head & take_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= {Q_W{1'b0}};
    end else begin
      queue_count <= take_two ? count_two : (take_one ? count_one : count_none);
    end
  end

  generate
    for (k = 0; k < QUEUE; k = k + 1) begin : g_queue
      localparam [Q_W-1:0] SLOT = k;
      wire [ENTRY_W-1:0] from_1 = (k + 1 < QUEUE) ? queue[((k+1)%QUEUE)*ENTRY_W+:ENTRY_W] :
          {ENTRY_W{1'b0}};
      wire [ENTRY_W-1:0] from_2 = (k + 2 < QUEUE) ? queue[((k+2)%QUEUE)*ENTRY_W+:ENTRY_W] :
          {ENTRY_W{1'b0}};
      reg [ENTRY_W-1:0] shifted;

      // Match the slot against the count less each number of entries taken
      localparam [Q_W-1:0] SLOT_ONE = SLOT + 1'b1;
      localparam [Q_W-1:0] SLOT_TWO = SLOT + 2'd2;
      localparam [Q_W-1:0] SLOT_BACK = SLOT - 1'b1;
      wire count_at_back = queue_count == SLOT_BACK;
      wire count_at_slot = queue_count == SLOT;
      wire count_at_one = queue_count == SLOT_ONE;
      wire count_at_two = queue_count == SLOT_TWO;
      wire kept_here = take_two ? count_at_two : (take_one ? count_at_one : count_at_slot);
      wire base_here = push_read ? (take_two ? count_at_one : (take_one ? count_at_slot : count_at_back)) :
          kept_here;

      // Close the gaps left by the taken entries
      always @(*) begin
        if (k == 0) begin
          shifted = take_head ? (take_second ? from_2 : from_1) : queue[k*ENTRY_W+:ENTRY_W];
        end else if (take_head && take_second) begin
          shifted = from_2;
        end else if (take_head || take_second) begin
          shifted = from_1;
        end else begin
          shifted = queue[k*ENTRY_W+:ENTRY_W];
        end
      end

      always @(posedge clk) begin
        if (push_read && kept_here) begin
          queue[k*ENTRY_W+:ENTRY_W] <= {1'b0, trk_dat_rd_set, trk_dat_rd_way, trk_dat_rd_tag};
        end else if (push_write && base_here) begin
          queue[k*ENTRY_W+:ENTRY_W] <= {
            1'b1, trk_dat_wr_set, trk_dat_wr_way, {(DTAG_W - TRK_W) {1'b0}}, trk_dat_wr_trk
          };
        end else begin
          queue[k*ENTRY_W+:ENTRY_W] <= shifted;
        end
      end
    end
  endgenerate

  kl_lib_fifo #(
      .WIDTH(LINE_BITS),
      .DEPTH(QUEUE)
  ) u_wr_data (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_write),
      .push_data(trk_dat_wr_data),
      .pop(write_head | write_second),
      .pop_data(wr_data_head),
      .full(unused_wr_data_full),
      .empty(unused_wr_data_empty),
      .count(unused_wr_data_count)
  );

  // Ask ingress for an empty slot when the head has waited too long
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait <= {WAIT_W{1'b0}};
      bubble_gap <= 3'd0;
      dat_bubble_req <= 1'b0;
    end else begin
      if (!head_valid || take_head) begin
        head_wait <= {WAIT_W{1'b0}};
      end else if (!starving) begin
        head_wait <= head_wait + 1'b1;
      end
      dat_bubble_req <= 1'b0;
      if (bubble_gap != 3'd0) begin
        bubble_gap <= bubble_gap - 1'b1;
      end else if (starving && !take_head) begin
        dat_bubble_req <= 1'b1;
        bubble_gap <= BUBBLE_GAP;
      end
    end
  end

  assign wr_line = fix_valid ? fix_data : wr_data_head;

  // Encode the write line
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_enc
      kl_lib_secded_enc #(
          .DATA_W (WORD_DATA_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_enc (
          .data (wr_line[k*WORD_DATA_W+:WORD_DATA_W]),
          .check(wr_check[k*WORD_CHECK_W+:WORD_CHECK_W])
      );
    end
  endgenerate

  kl_data_mrg #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mrg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_mrg_valid       (trk_mrg_valid),
      .trk_mrg_set         (trk_mrg_set),
      .trk_mrg_way         (trk_mrg_way),
      .trk_mrg_trk         (trk_mrg_trk),
      .trk_mrg_full        (trk_mrg_full),
      .trk_mrg_strb        (trk_mrg_strb),
      .trk_mrg_data        (trk_mrg_data),
      .trk_mrg_atomic      (trk_mrg_atomic),
      .trk_mrg_at          (trk_mrg_at),
      .trk_mrg_dirty       (trk_mrg_dirty),
      .dat_mrg_ready       (dat_mrg_ready),
      .dat_mrg_done_valid  (dat_mrg_done_valid),
      .dat_mrg_done_trk    (dat_mrg_done_trk),
      .dat_mrg_done_wrote  (dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .dat_mrg_done_at_err (dat_mrg_done_at_err),
      .dat_mrg_done_old    (dat_mrg_done_old),
      .hit_read_valid      (hit_valid_d0),
      .read_any            (read_any),
      .read_bank           (read_bank),
      .rd_mrg_d3           (rd_mrg_d3),
      .fixed_d3            (fixed_d3),
      .rd_mrg_d4           (rd_mrg_d4),
      .rsp_data_d4         (dat_rsp_data_d4),
      .double_d4           (double_d4),
      .mrg_read            (mrg_read),
      .mrg_write           (mrg_write),
      .mrg_direct          (mrg_direct),
      .mrg_hold            (mrg_hold),
      .mrg_wait            (mrg_wait),
      .mrg_set             (mrg_set),
      .mrg_way             (mrg_way),
      .mrg_trk             (mrg_trk),
      .mrg_wr_code         (mrg_wr_code)
  );

  // Register D1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_d1 <= 1'b0;
      wr_valid_d1 <= 1'b0;
      rd_mrg_d1   <= 1'b0;
      wr_mrg_d1   <= 1'b0;
    end else begin
      rd_valid_d1 <= read_any;
      wr_valid_d1 <= wr_any;
      rd_mrg_d1   <= mrg_read;
      wr_mrg_d1   <= mrg_write | mrg_direct;
    end
  end

  // Pick the read and write addresses
  always @(*) begin
    if (hit_valid_d0) begin
      rd_addr = {hit_set_d0[SET_W-1:DATA_BANK_W], hit_way_d0};
    end else if (mrg_read) begin
      rd_addr = {mrg_set[SET_W-1:DATA_BANK_W], mrg_way};
    end else begin
      rd_addr = {
        read_entry[DTAG_W+WAY_W+DATA_BANK_W+:SET_W-DATA_BANK_W], read_entry[DTAG_W+:WAY_W]
      };
    end
    if (mrg_write) begin
      wr_bank = mrg_bank;
      wr_addr = {mrg_set[SET_W-1:DATA_BANK_W], mrg_way};
    end else if (mrg_direct) begin
      wr_bank = trk_mrg_set[DATA_BANK_W-1:0];
      wr_addr = {trk_mrg_set[SET_W-1:DATA_BANK_W], trk_mrg_way};
    end else if (fix_valid) begin
      wr_bank = fix_bank;
      wr_addr = {fix_set[SET_W-1:DATA_BANK_W], fix_way};
    end else begin
      wr_bank = write_entry[DTAG_W+WAY_W+:DATA_BANK_W];
      wr_addr = {
        write_entry[DTAG_W+WAY_W+DATA_BANK_W+:SET_W-DATA_BANK_W], write_entry[DTAG_W+:WAY_W]
      };
    end
  end

  always @(posedge clk) begin
    rd_bank_d1 <= read_bank;
    if (hit_valid_d0) begin
      rd_tag_d1 <= hit_tag_d0;
      rd_set_d1 <= hit_set_d0;
      rd_way_d1 <= hit_way_d0;
    end else if (mrg_read) begin
      rd_tag_d1 <= mrg_tag;
      rd_set_d1 <= mrg_set;
      rd_way_d1 <= mrg_way;
    end else begin
      rd_tag_d1 <= read_entry[DTAG_W-1:0];
      rd_set_d1 <= read_entry[DTAG_W+WAY_W+:SET_W];
      rd_way_d1 <= read_entry[DTAG_W+:WAY_W];
    end
    if (fix_valid && !mrg_write && !mrg_direct) begin
      wr_trk_d1 <= fix_trk;
    end else begin
      wr_trk_d1 <= write_entry[TRK_W-1:0];
    end
  end

  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_code
      always @(posedge clk) begin
        if (mrg_write || mrg_direct) begin
          wr_code_d1[k*WORD_W+:WORD_W] <= mrg_wr_code[k*WORD_W+:WORD_W];
        end else begin
          wr_code_d1[k*WORD_W+:WORD_W] <= {
            wr_check[k*WORD_CHECK_W+:WORD_CHECK_W], wr_line[k*WORD_DATA_W+:WORD_DATA_W]
          };
        end
      end
    end
  endgenerate

  assign dat_wr_done_valid = wr_valid_d1 & ~wr_mrg_d1;
  assign dat_wr_done_trk   = wr_trk_d1;

  // Drive the banks, one read and one write per cycle on different banks.
  // The wrappers register the slot choice into D1 with one copy per macro
  // column, because one register per bank would drive 60 macro pins at full
  // size and miss the clock. The write line follows from wr_code_d1.
  generate
    for (b = 0; b < DATA_BANKS; b = b + 1) begin : g_bank
      localparam [DATA_BANK_W-1:0] BANK = b;
      wire rd_here = read_any && read_bank == BANK;
      wire wr_here = wr_any && wr_bank == BANK;

      kl_lib_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W),
          .CTRL_REG(1)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .en(rd_here | wr_here),
          .we(wr_here),
          .addr(wr_here ? wr_addr : rd_addr),
          .wdata(wr_code_d1),
          .rdata(bank_rdata[b*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // Register D2 and D3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_d2 <= 1'b0;
      rd_valid_d3 <= 1'b0;
      rd_mrg_d2   <= 1'b0;
      rd_mrg_d3   <= 1'b0;
      rd_mrg_d4   <= 1'b0;
    end else begin
      rd_valid_d2 <= rd_valid_d1;
      rd_valid_d3 <= rd_valid_d2;
      rd_mrg_d2   <= rd_mrg_d1;
      rd_mrg_d3   <= rd_mrg_d2;
      rd_mrg_d4   <= rd_mrg_d3;
    end
  end

  always @(posedge clk) begin
    rd_bank_d2 <= rd_bank_d1;
    rd_tag_d2  <= rd_tag_d1;
    rd_set_d2  <= rd_set_d1;
    rd_way_d2  <= rd_way_d1;
    rd_tag_d3  <= rd_tag_d2;
    rd_set_d3  <= rd_set_d2;
    rd_way_d3  <= rd_way_d2;
    rd_code_d3 <= bank_rdata[rd_bank_d2*CODE_W+:CODE_W];
  end

  // Merge reads stay inside the array, apart from their error events
  assign dat_pre_valid_d3 = rd_valid_d3 & ~rd_mrg_d3;
  assign dat_pre_tag_d3   = rd_tag_d3;

  // Check and correct each word
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_dec
      kl_lib_secded_dec #(
          .DATA_W (WORD_DATA_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_dec (
          .data(rd_code_d3[k*WORD_W+:WORD_DATA_W]),
          .check(rd_code_d3[k*WORD_W+WORD_DATA_W+:WORD_CHECK_W]),
          .data_fixed(fixed_d3[k*WORD_DATA_W+:WORD_DATA_W]),
          .check_fixed(unused_check_fixed[k*WORD_CHECK_W+:WORD_CHECK_W]),
          .err_single(single_d3[k]),
          .err_double(double_d3[k]),
          .syndrome(syndrome_d3[k*WORD_CHECK_W+:WORD_CHECK_W])
      );
    end
  endgenerate

  // Find the first failing word of each kind
  kl_lib_ffs #(
      .N(WORDS)
  ) u_single_word (
      .req(single_d3),
      .found(unused_single_found),
      .idx(single_word),
      .onehot(unused_single_onehot)
  );

  kl_lib_ffs #(
      .N(WORDS)
  ) u_double_word (
      .req(double_d3),
      .found(unused_double_found),
      .idx(double_word),
      .onehot(unused_double_onehot)
  );

  // Register D4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_rsp_valid_d4 <= 1'b0;
      dat_rsp_ue_d4 <= 1'b0;
      dat_rsp_ce_d4 <= 1'b0;
    end else begin
      dat_rsp_valid_d4 <= rd_valid_d3 & ~rd_mrg_d3;
      dat_rsp_ue_d4 <= rd_valid_d3 & |double_d3;
      dat_rsp_ce_d4 <= rd_valid_d3 & |single_d3;
    end
  end

  always @(posedge clk) begin
    dat_rsp_tag_d4 <= rd_tag_d3;
    dat_rsp_data_d4 <= fixed_d3;
    double_d4 <= double_d3;
    err_set_d4 <= rd_set_d3;
    err_way_d4 <= rd_way_d3;
    err_syn_d4 <= (|double_d3) ? syndrome_d3[double_word*WORD_CHECK_W+:WORD_CHECK_W] :
        syndrome_d3[single_word*WORD_CHECK_W+:WORD_CHECK_W];
  end

  // Hold a scrub read's correction until the write slot takes it
  wire fix_take = rd_valid_d3 & (rd_tag_d3[DT_KIND_LSB+:DK_W] == DK_SCRUB) & (|single_d3) &
      ~(|double_d3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid <= 1'b0;
    end else if (fix_take) begin
      fix_valid <= 1'b1;
    end else if (write_fix) begin
      fix_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fix_take) begin
      fix_set  <= rd_set_d3;
      fix_way  <= rd_way_d3;
      fix_trk  <= rd_tag_d3[DT_TRK_LSB+:TRK_W];
      fix_data <= fixed_d3;
    end
  end

  // Report errors; the trackers name the line
  assign dat_err_valid = dat_rsp_ue_d4 | dat_rsp_ce_d4;
  assign dat_err_type  = dat_rsp_ue_d4 ? ERR_DATA_UE : ERR_DATA_CE;
  assign dat_err_set   = err_set_d4;
  assign dat_err_way   = err_way_d4;
  assign dat_err_syn   = err_syn_d4;

endmodule
