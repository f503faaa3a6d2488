// Tag and directory array

module kl_tag #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    ing_adm_valid_p0,
    ing_adm_set_p0,
    tag_bank_ok,
    pipe_tag_rd_valid_p1,
    pipe_tag_rd_set_p1,
    tag_rd_entry_p2,
    tag_rd_rs_p2,
    pipe_tag_wr_valid_p4,
    pipe_tag_wr_set_p4,
    pipe_tag_wr_way_p4,
    pipe_tag_wr_entry_p4,
    repl_rs_wr_valid_p5,
    repl_rs_wr_set_p5,
    repl_rs_wr_data_p5,
    trk_tag_wr_valid,
    trk_tag_wr_set,
    trk_tag_wr_way,
    trk_tag_wr_entry,
    tag_trk_wr_ready,
    tag_init_done
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  // Queue depths per bank
  localparam TAG_QUEUE = 8;
  localparam RS_QUEUE = 8;
  localparam TQ_W = $clog2(TAG_QUEUE + 1);
  localparam RQ_W = $clog2(RS_QUEUE + 1);
  localparam ROW_W = SET_W - TAG_BANK_W;
  localparam [ROW_W-1:0] ROW_LAST = {ROW_W{1'b1}};

  // A lookup holds a tag-queue slot for P1 to P5 and a state-queue slot
  // for P1 to P6, the stages before its staged write enters the queue.
  localparam TAG_HOLD = 5;
  localparam RS_HOLD = 6;
  localparam [TQ_W:0] TAG_ROOM = TAG_QUEUE - 2;
  localparam [RQ_W:0] RS_ROOM = RS_QUEUE - 1;
  localparam [TQ_W:0] TAG_ROOM_LESS1 = TAG_QUEUE - 3;
  localparam [TQ_W:0] TAG_ROOM_LESS2 = TAG_QUEUE - 4;
  localparam [RQ_W:0] RS_ROOM_LESS1 = RS_QUEUE - 2;

  input wire clk;
  input wire rst_n;
  input wire ing_adm_valid_p0;
  input wire [SET_W-1:0] ing_adm_set_p0;
  output reg [TAG_BANKS-1:0] tag_bank_ok;
  input wire pipe_tag_rd_valid_p1;
  input wire [SET_W-1:0] pipe_tag_rd_set_p1;
  output wire [NUM_WAYS*TE_W-1:0] tag_rd_entry_p2;
  output wire [RS_SET_W-1:0] tag_rd_rs_p2;
  input wire pipe_tag_wr_valid_p4;
  input wire [SET_W-1:0] pipe_tag_wr_set_p4;
  input wire [WAY_W-1:0] pipe_tag_wr_way_p4;
  input wire [TE_DATA_W-1:0] pipe_tag_wr_entry_p4;
  input wire repl_rs_wr_valid_p5;
  input wire [SET_W-1:0] repl_rs_wr_set_p5;
  input wire [RS_SET_W-1:0] repl_rs_wr_data_p5;
  input wire trk_tag_wr_valid;
  input wire [SET_W-1:0] trk_tag_wr_set;
  input wire [WAY_W-1:0] trk_tag_wr_way;
  input wire [TE_DATA_W-1:0] trk_tag_wr_entry;
  output wire tag_trk_wr_ready;
  output reg tag_init_done;

  // Initialization sweep
  reg init_busy;
  reg [ROW_W-1:0] init_row;

  // Staged writes
  reg pipe_stage_valid;
  reg [SET_W-1:0] pipe_stage_set;
  reg [WAY_W-1:0] pipe_stage_way;
  reg [TE_DATA_W-1:0] pipe_stage_entry;
  reg trk_stage_valid;
  reg [SET_W-1:0] trk_stage_set;
  reg [WAY_W-1:0] trk_stage_way;
  reg [TE_DATA_W-1:0] trk_stage_entry;
  reg rs_stage_valid;
  reg [SET_W-1:0] rs_stage_set;
  reg [RS_SET_W-1:0] rs_stage_data;
  wire [TE_ECC_W-1:0] pipe_stage_ecc;
  wire [TE_ECC_W-1:0] trk_stage_ecc;
  wire trk_accept = trk_tag_wr_valid & tag_trk_wr_ready;

  // Lookups in flight per stage, for queue room
  reg [RS_HOLD-1:0] adm_valid;
  reg [RS_HOLD*TAG_BANK_W-1:0] adm_bank;

  // Read registered into P2
  reg [TAG_BANK_W-1:0] rd_bank_p2;

  wire [TAG_BANKS*NUM_WAYS*TE_W-1:0] bank_entry;
  wire [TAG_BANKS*RS_SET_W-1:0] bank_rs;
  // The queue counts are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG_BANKS*TQ_W-1:0] bank_tag_count;
  wire [TAG_BANKS*RQ_W-1:0] bank_rs_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAG_BANKS*TQ_W-1:0] bank_tag_count_next;
  wire [TAG_BANKS*RQ_W-1:0] bank_rs_count_next;
  wire [TAG_BANKS-1:0] tag_room_next;
  reg [TAG_BANKS-1:0] tag_room_q;
  wire [TAG_BANKS-1:0] bank_ok_next;

  wire [TAG_BANK_W-1:0] rd_bank_p1 = pipe_tag_rd_set_p1[TAG_BANK_W-1:0];
  wire [TAG_BANK_W-1:0] trk_bank = trk_tag_wr_set[TAG_BANK_W-1:0];
  wire [TAG_BANK_W-1:0] adm_bank_p0 = ing_adm_set_p0[TAG_BANK_W-1:0];
  wire [ROW_W-1:0] unused_adm_row = ing_adm_set_p0[SET_W-1:TAG_BANK_W];
  wire init_done_next = tag_init_done | (init_busy & (init_row == ROW_LAST));
  wire init_next = init_busy & (init_row != ROW_LAST);
  wire [ROW_W-1:0] init_row_next = init_row + 1'b1;

  genvar b;
  integer s;

  // Sweep every row of every bank in parallel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_row <= {ROW_W{1'b0}};
      tag_init_done <= 1'b0;
    end else if (init_busy) begin
      init_row <= init_row + 1'b1;
      if (init_row == ROW_LAST) begin
        init_busy <= 1'b0;
        tag_init_done <= 1'b1;
      end
    end
  end

  // Stage incoming writes; SECDED is added on the way into the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_stage_valid <= 1'b0;
      trk_stage_valid  <= 1'b0;
      rs_stage_valid   <= 1'b0;
    end else begin
      pipe_stage_valid <= pipe_tag_wr_valid_p4;
      trk_stage_valid  <= trk_accept;
      rs_stage_valid   <= repl_rs_wr_valid_p5;
    end
  end

  always @(posedge clk) begin
    pipe_stage_set <= pipe_tag_wr_set_p4;
    pipe_stage_way <= pipe_tag_wr_way_p4;
    pipe_stage_entry <= pipe_tag_wr_entry_p4;
    trk_stage_set <= trk_tag_wr_set;
    trk_stage_way <= trk_tag_wr_way;
    trk_stage_entry <= trk_tag_wr_entry;
    rs_stage_set <= repl_rs_wr_set_p5;
    rs_stage_data <= repl_rs_wr_data_p5;
  end

  kl_lib_secded_enc #(
      .DATA_W (TE_DATA_W),
      .CHECK_W(TE_ECC_W)
  ) u_pipe_enc (
      .data (pipe_stage_entry),
      .check(pipe_stage_ecc)
  );

  kl_lib_secded_enc #(
      .DATA_W (TE_DATA_W),
      .CHECK_W(TE_ECC_W)
  ) u_trk_enc (
      .data (trk_stage_entry),
      .check(trk_stage_ecc)
  );

  // Track admitted lookups through P1 to P6
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_valid <= {RS_HOLD{1'b0}};
    end else begin
      adm_valid <= {adm_valid[RS_HOLD-2:0], ing_adm_valid_p0};
    end
  end

  always @(posedge clk) begin
    adm_bank <= {adm_bank[(RS_HOLD-1)*TAG_BANK_W-1:0], ing_adm_set_p0[TAG_BANK_W-1:0]};
  end

  // Register the read for P2
  always @(posedge clk) begin
    rd_bank_p2 <= rd_bank_p1;
  end

  // Build the banks
  generate
    for (b = 0; b < TAG_BANKS; b = b + 1) begin : g_bank
      localparam [TAG_BANK_W-1:0] BANK = b;
      reg [TQ_W:0] tag_held_next;
      reg [RQ_W:0] rs_held_next;
      wire [TQ_W:0] tag_used_next;
      wire [RQ_W:0] rs_used_next;
      wire adm_here;
      wire trk_here;

      // Count the slots that stay held into the next cycle
      always @(*) begin
        tag_held_next = {(TQ_W + 1) {1'b0}};
        rs_held_next  = {(RQ_W + 1) {1'b0}};
        for (s = 0; s < RS_HOLD - 1; s = s + 1) begin
          if (adm_valid[s] && adm_bank[s*TAG_BANK_W+:TAG_BANK_W] == BANK) begin
            rs_held_next = rs_held_next + 1'b1;
            if (s < TAG_HOLD - 1) begin
              tag_held_next = tag_held_next + 1'b1;
            end
          end
        end
      end

      assign tag_used_next = {1'b0, bank_tag_count_next[b*TQ_W+:TQ_W]} + tag_held_next;
      assign rs_used_next = {1'b0, bank_rs_count_next[b*RQ_W+:RQ_W]} + rs_held_next;
      assign adm_here = ing_adm_valid_p0 & (adm_bank_p0 == BANK);
      assign trk_here = trk_accept & (trk_bank == BANK);

      // Compare the room against each count of late arrivals, then let this
      // cycle's admission and tracker write pick one. The flag is then
      // registered and equals the room check of the next cycle exactly.
      wire tag_fit0 = tag_used_next <= TAG_ROOM;
      wire tag_fit1 = tag_used_next <= TAG_ROOM_LESS1;
      wire tag_fit2 = tag_used_next <= TAG_ROOM_LESS2;
      wire rs_fit0 = rs_used_next <= RS_ROOM;
      wire rs_fit1 = rs_used_next <= RS_ROOM_LESS1;
      wire tag_fit_adm = trk_here ? tag_fit2 : tag_fit1;
      wire tag_fit_idle = trk_here ? tag_fit1 : tag_fit0;

      // Leave room for one lookup and one tracker write in the same cycle
      assign tag_room_next[b] = adm_here ? tag_fit_adm : tag_fit_idle;
      assign bank_ok_next[b] = init_done_next &
          (adm_here ? (rs_fit1 & tag_fit_adm) : (rs_fit0 & tag_fit_idle));

      kl_tag_bank #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_SETS  (NUM_SETS),
          .NUM_WAYS  (NUM_WAYS),
          .NUM_CORES (NUM_CORES),
          .TAG_QUEUE (TAG_QUEUE),
          .RS_QUEUE  (RS_QUEUE)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .init_next(init_next),
          .init_row_next(init_row_next),
          .rd_next(adm_here),
          .rd_en(pipe_tag_rd_valid_p1 && rd_bank_p1 == BANK),
          .rd_row(pipe_tag_rd_set_p1[SET_W-1:TAG_BANK_W]),
          .tag_push_a(trk_stage_valid && trk_stage_set[TAG_BANK_W-1:0] == BANK),
          .tag_push_a_row(trk_stage_set[SET_W-1:TAG_BANK_W]),
          .tag_push_a_way(trk_stage_way),
          .tag_push_a_word({trk_stage_ecc, trk_stage_entry}),
          .tag_push_b(pipe_stage_valid && pipe_stage_set[TAG_BANK_W-1:0] == BANK),
          .tag_push_b_row(pipe_stage_set[SET_W-1:TAG_BANK_W]),
          .tag_push_b_way(pipe_stage_way),
          .tag_push_b_word({pipe_stage_ecc, pipe_stage_entry}),
          .rs_push(rs_stage_valid && rs_stage_set[TAG_BANK_W-1:0] == BANK),
          .rs_push_row(rs_stage_set[SET_W-1:TAG_BANK_W]),
          .rs_push_word(rs_stage_data),
          .rd_entry(bank_entry[b*NUM_WAYS*TE_W+:NUM_WAYS*TE_W]),
          .rd_rs(bank_rs[b*RS_SET_W+:RS_SET_W]),
          .tag_count(bank_tag_count[b*TQ_W+:TQ_W]),
          .rs_count(bank_rs_count[b*RQ_W+:RQ_W]),
          .tag_count_next(bank_tag_count_next[b*TQ_W+:TQ_W]),
          .rs_count_next(bank_rs_count_next[b*RQ_W+:RQ_W])
      );
    end
  endgenerate

  // Register the admission flags and the tracker write room. The room is
  // registered as well, because the tracker port spreads its ready over
  // every request it holds.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_bank_ok <= {TAG_BANKS{1'b0}};
      tag_room_q  <= {TAG_BANKS{1'b1}};
    end else begin
      tag_bank_ok <= bank_ok_next;
      tag_room_q  <= tag_room_next;
    end
  end

  // Give tracker writes only room that no lookup has claimed
  assign tag_trk_wr_ready = tag_init_done & tag_room_q[trk_bank];

  // Return the bank read at P1
  assign tag_rd_entry_p2 = bank_entry[rd_bank_p2*NUM_WAYS*TE_W+:NUM_WAYS*TE_W];
  assign tag_rd_rs_p2 = bank_rs[rd_bank_p2*RS_SET_W+:RS_SET_W];

endmodule
