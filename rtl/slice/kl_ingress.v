// Slice ingress

module kl_ingress #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    fab_req_valid,
    fab_req_flit,
    ing_req_ready,
    aux_req_valid,
    aux_req_src,
    aux_req_op,
    aux_req_line,
    aux_req_cls,
    aux_req_way,
    aux_req_probe,
    aux_req_urgent,
    ing_aux_ready,
    tag_init_done,
    tag_bank_ok,
    pipe_stage_valid,
    pipe_stage_set,
    trk_free_valid,
    trk_free_idx,
    trk_cls_open,
    trk_reent_valid,
    trk_reent_trk,
    trk_reent_op,
    trk_reent_src,
    trk_reent_line,
    trk_reent_cls,
    trk_reent_core,
    trk_reent_rid,
    trk_reent_way,
    trk_reent_replay,
    ing_reent_take,
    trk_set_block_valid,
    trk_set_block_set,
    trk_set_block_trk,
    dat_bubble_req,
    dout_rb_avail,
    ing_rb_reserve,
    ing_adm_valid_p0,
    ing_adm_set_p0,
    ing_alloc_valid,
    ing_alloc_trk,
    ing_alloc_pool,
    ing_alloc_op,
    ing_alloc_src,
    ing_alloc_line,
    ing_alloc_cls,
    ing_alloc_core,
    ing_alloc_rid,
    ing_alloc_way,
    ing_valid_p1,
    ing_trk_p1,
    ing_op_p1,
    ing_src_p1,
    ing_line_p1,
    ing_cls_p1,
    ing_core_p1,
    ing_rid_p1,
    ing_way_p1,
    ing_reent_p1,
    ing_replay_p1,
    ing_probe_p1,
    ing_err_valid,
    ing_err_type,
    ing_err_set,
    ing_err_way,
    ing_err_line,
    ing_err_syn
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  localparam STAGES = 5;
  localparam AGE_W = 7;
  localparam [AGE_W-1:0] AGE_LIMIT = 7'd64;

  input wire clk;
  input wire rst_n;

  // Core request buffers
  input wire [NUM_CORES-1:0] fab_req_valid;
  input wire [NUM_CORES*REQ_W-1:0] fab_req_flit;
  output wire [NUM_CORES-1:0] ing_req_ready;

  // Maintenance, stash and scrub requests
  input wire aux_req_valid;
  input wire [SRC_W-1:0] aux_req_src;
  input wire [OP_W-1:0] aux_req_op;
  input wire [LINE_W-1:0] aux_req_line;
  input wire [CLS_W-1:0] aux_req_cls;
  input wire [WAY_W-1:0] aux_req_way;
  input wire aux_req_probe;
  input wire aux_req_urgent;
  output wire ing_aux_ready;

  // Admission conditions
  input wire tag_init_done;
  input wire [TAG_BANKS-1:0] tag_bank_ok;
  input wire [STAGES-1:0] pipe_stage_valid;
  input wire [STAGES*SET_W-1:0] pipe_stage_set;
  input wire [2:0] trk_free_valid;
  input wire [3*TRK_W-1:0] trk_free_idx;
  input wire [NUM_CLASSES-1:0] trk_cls_open;

  // Tracker re-entries
  input wire trk_reent_valid;
  input wire [TRK_W-1:0] trk_reent_trk;
  input wire [OP_W-1:0] trk_reent_op;
  input wire [SRC_W-1:0] trk_reent_src;
  input wire [LINE_W-1:0] trk_reent_line;
  input wire [CLS_W-1:0] trk_reent_cls;
  input wire [CORE_W-1:0] trk_reent_core;
  input wire [MSG_RID_W-1:0] trk_reent_rid;
  input wire [WAY_W-1:0] trk_reent_way;
  input wire trk_reent_replay;
  output wire ing_reent_take;
  input wire trk_set_block_valid;
  input wire [SET_W-1:0] trk_set_block_set;
  // verilator lint_off UNUSEDSIGNAL
  // The block holds back new trackers only, so the waiter's index is not needed
  input wire [TRK_W-1:0] trk_set_block_trk;
  // verilator lint_on UNUSEDSIGNAL

  // Data array and return buffer
  input wire dat_bubble_req;
  input wire dout_rb_avail;
  output wire ing_rb_reserve;

  // Admission to the tag array and the trackers
  output wire ing_adm_valid_p0;
  output wire [SET_W-1:0] ing_adm_set_p0;
  output wire ing_alloc_valid;
  output wire [TRK_W-1:0] ing_alloc_trk;
  output wire [POOL_W-1:0] ing_alloc_pool;
  output wire [OP_W-1:0] ing_alloc_op;
  output wire [SRC_W-1:0] ing_alloc_src;
  output wire [LINE_W-1:0] ing_alloc_line;
  output wire [CLS_W-1:0] ing_alloc_cls;
  output wire [CORE_W-1:0] ing_alloc_core;
  output wire [MSG_RID_W-1:0] ing_alloc_rid;
  output wire [WAY_W-1:0] ing_alloc_way;

  // Lookup to the pipeline
  output reg ing_valid_p1;
  output reg [TRK_W-1:0] ing_trk_p1;
  output reg [OP_W-1:0] ing_op_p1;
  output reg [SRC_W-1:0] ing_src_p1;
  output reg [LINE_W-1:0] ing_line_p1;
  output reg [CLS_W-1:0] ing_cls_p1;
  output reg [CORE_W-1:0] ing_core_p1;
  output reg [MSG_RID_W-1:0] ing_rid_p1;
  output reg [WAY_W-1:0] ing_way_p1;
  output reg ing_reent_p1;
  output reg ing_replay_p1;
  output reg ing_probe_p1;
  output reg ing_err_valid;
  output wire [ERR_TYPE_W-1:0] ing_err_type;
  output wire [SET_W-1:0] ing_err_set;
  output wire [WAY_W-1:0] ing_err_way;
  output reg [LINE_W-1:0] ing_err_line;
  output reg [ERR_SYN_W-1:0] ing_err_syn;

  // Test a set against the lookups in P1 to P5
  function set_in_flight;
    input [SET_W-1:0] set;
    input [STAGES-1:0] stage_valid;
    input [STAGES*SET_W-1:0] stage_set;
    integer s;
    begin
      set_in_flight = 1'b0;
      for (s = 0; s < STAGES; s = s + 1) begin
        if (stage_valid[s] && (stage_set[s*SET_W+:SET_W] == set)) begin
          set_in_flight = 1'b1;
        end
      end
    end
  endfunction

  // Flag core reads and atomics, which need a return-buffer entry
  function op_is_read;
    input [OP_W-1:0] op;
    begin
      op_is_read = (op == OP_RD_SHARED) || (op == OP_RD_UNIQUE) || (op == OP_UPGRADE) ||
          (op == OP_ATOMIC);
    end
  endfunction

  // Find the lowest requesting core
  function [CORE_W-1:0] lowest_core;
    input [NUM_CORES-1:0] req;
    integer c;
    begin
      lowest_core = {CORE_W{1'b0}};
      for (c = NUM_CORES - 1; c >= 0; c = c - 1) begin
        if (req[c]) begin
          lowest_core = c[CORE_W-1:0];
        end
      end
    end
  endfunction

  wire [TRK_W-1:0] free_gen_idx = trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
  wire [TRK_W-1:0] free_wb_idx = trk_free_idx[POOL_WB*TRK_W+:TRK_W];
  wire [TRK_W-1:0] free_snp_idx = trk_free_idx[POOL_SNP*TRK_W+:TRK_W];
  wire free_wb = trk_free_valid[POOL_WB];
  wire free_snp = trk_free_valid[POOL_SNP];

  // General offers reach admission through the class flags
  wire unused_free_gen = trk_free_valid[POOL_GEN];

  reg ing_bubble_q;
  reg ing_aux_turn_q;
  reg [AGE_W-1:0] ing_age_q;
  reg [CORE_W-1:0] ing_rr_ptr_q;
  reg [SET_W-1:0] ing_set_p1;

  // Test admissions against an own copy of the P1 set. The copy in the
  // pipeline is cut from the P1 line, which also feeds every tracker compare
  // and is too heavily loaded to reach the admission decision in time.
  wire [STAGES*SET_W-1:0] flight_set = {pipe_stage_set[STAGES*SET_W-1:SET_W], ing_set_p1};
  wire [SET_W-1:0] unused_pipe_set_p1 = pipe_stage_set[SET_W-1:0];

  // Close admission before init, in data bubbles and behind a replay
  wire adm_open = tag_init_done & ~dat_bubble_req & ~ing_bubble_q;

  // Per-core request buffers, two entries each
  reg [1:0] buf_count_q[0:NUM_CORES-1];
  reg [REQ_W-1:0] buf_head_q[0:NUM_CORES-1];
  reg [REQ_W-1:0] buf_tail_q[0:NUM_CORES-1];

  wire [NUM_CORES-1:0] buf_push;
  wire [NUM_CORES-1:0] buf_pop;
  wire [NUM_CORES-1:0] head_valid;
  wire [NUM_CORES-1:0] head_bad;
  wire [NUM_CORES-1:0] head_ok;
  wire [NUM_CORES-1:0] head_read;
  wire [NUM_CORES-1:0] head_wb_pool;
  wire [NUM_CORES*SET_W-1:0] head_set;

  genvar c;
  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      wire [REQ_OP_W-1:0] head_op = buf_head_q[c][REQ_OP_LSB+:REQ_OP_W];
      wire [CLS_W-1:0] head_cls = buf_head_q[c][REQ_CLS_LSB+:CLS_W];
      wire head_is_wb = (head_op == REQ_WRITEBACK) || (head_op == REQ_EVICT);
      wire gen_ok = trk_cls_open[head_cls];
      wire trk_ok = head_is_wb ? (free_wb | gen_ok) : gen_ok;
      wire set_ok;
      wire [SET_W-1:0] set = buf_head_q[c][REQ_LINE_LSB+SLICE_BITS+:SET_W];

      assign ing_req_ready[c] = (buf_count_q[c] != 2'd2);
      assign buf_push[c] = fab_req_valid[c] & ing_req_ready[c];
      assign head_valid[c] = (buf_count_q[c] != 2'd0);
      assign head_bad[c] = head_valid[c] & (head_op > REQ_ATOMIC);
      assign head_read[c] = (head_op == REQ_RD_SHARED) || (head_op == REQ_RD_UNIQUE) ||
          (head_op == REQ_UPGRADE) || (head_op == REQ_ATOMIC);
      assign head_wb_pool[c] = head_is_wb & free_wb;
      assign head_set[c*SET_W+:SET_W] = set;

      // Check the head against every admission rule
      assign set_ok = ~set_in_flight(
          set, pipe_stage_valid, flight_set
      ) & tag_bank_ok[set[TAG_BANK_W-1:0]] & ~(trk_set_block_valid & (trk_set_block_set == set));
      assign head_ok[c] = head_valid[c] & ~head_bad[c] & trk_ok & set_ok &
          (~head_read[c] | dout_rb_avail);

      // Shift the buffer on pop, fill the free entry on push. The tail takes
      // every pushed flit, because it is read only while two are held, so its
      // enable does not wait for the admission decision.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_count_q[c] <= 2'd0;
        end else begin
          buf_count_q[c] <= buf_count_q[c] + {1'b0, buf_push[c]} - {1'b0, buf_pop[c]};
        end
      end

      always @(posedge clk) begin
        if (buf_pop[c]) begin
          buf_head_q[c] <= (buf_count_q[c] == 2'd2) ? buf_tail_q[c] : fab_req_flit[c*REQ_W+:REQ_W];
        end else if (buf_push[c] && (buf_count_q[c] == 2'd0)) begin
          buf_head_q[c] <= fab_req_flit[c*REQ_W+:REQ_W];
        end
        if (buf_push[c]) begin
          buf_tail_q[c] <= fab_req_flit[c*REQ_W+:REQ_W];
        end
      end
    end
  endgenerate

  // Drop one reserved-opcode head per cycle
  wire [CORE_W-1:0] drop_core = lowest_core(head_bad);
  wire drop_valid = |head_bad;

  // Round robin among core heads, starting at the pointer
  reg [NUM_CORES-1:0] rr_upper;
  integer k;
  always @* begin
    for (k = 0; k < NUM_CORES; k = k + 1) begin
      rr_upper[k] = (k >= ing_rr_ptr_q);
    end
  end

  wire [NUM_CORES-1:0] core_ok_upper = head_ok & rr_upper;
  wire core_any = |head_ok;
  wire [CORE_W-1:0] core_win = (|core_ok_upper) ? lowest_core(core_ok_upper) : lowest_core(head_ok);

  // Select the winning head one-hot as well, because the admission checks
  // settle late and the head fields should not wait for an index decode
  wire [NUM_CORES-1:0] core_win_onehot = (|core_ok_upper) ?
      (core_ok_upper & (~core_ok_upper + 1'b1)) : (head_ok & (~head_ok + 1'b1));

  // Re-entries skip the set block, which only holds back new trackers
  wire [SET_W-1:0] reent_set = trk_reent_line[SLICE_BITS+:SET_W];
  wire reent_read = ((trk_reent_src == SRC_CORE) & op_is_read(
      trk_reent_op
  )) | ((trk_reent_src == SRC_STASH) & (trk_reent_op == OP_DEV_RD));
  wire reent_ok = trk_reent_valid & ~set_in_flight(
      reent_set, pipe_stage_valid, flight_set
  ) & tag_bank_ok[reent_set[TAG_BANK_W-1:0]] & (~reent_read | dout_rb_avail);

  // Stash takes a general tracker, maintenance and scrub the snoop pool, and
  // a probe takes none
  wire [SET_W-1:0] aux_set = aux_req_line[SLICE_BITS+:SET_W];
  wire aux_stash = (aux_req_src == SRC_STASH);
  wire aux_trk_ok = aux_req_probe | (aux_stash ? trk_cls_open[aux_req_cls] : free_snp);

  // A device read reserves a return-buffer entry as a core read does
  wire aux_read = aux_stash & (aux_req_op == OP_DEV_RD);
  wire aux_ok = aux_req_valid & aux_trk_ok & (~aux_read | dout_rb_avail) & ~set_in_flight(
      aux_set, pipe_stage_valid, flight_set
  ) & tag_bank_ok[aux_set[TAG_BANK_W-1:0]] & ~(trk_set_block_valid & (trk_set_block_set == aux_set))
      ;

  // Pick the source: re-entry, then aux and cores in turn unless a core aged
  // out. Scrub goes after cores unless it has waited too long.
  wire core_first = (ing_age_q >= AGE_LIMIT) & core_any;
  wire aux_low = (aux_req_src == SRC_SCRUB) & ~aux_req_urgent;
  wire aux_yield = core_any & (aux_low | ~ing_aux_turn_q);
  wire sel_reent = adm_open & reent_ok & ~core_first;
  wire sel_aux = adm_open & aux_ok & ~sel_reent & ~core_first & ~aux_yield;
  wire sel_core = adm_open & core_any & ~sel_reent & ~sel_aux;
  wire adm_any = sel_reent | sel_aux | sel_core;

  // Decode the winning core head
  reg [REQ_W-1:0] win_flit;
  reg [SET_W-1:0] win_set;
  integer h;

  always @* begin
    win_flit = {REQ_W{1'b0}};
    win_set  = {SET_W{1'b0}};
    for (h = 0; h < NUM_CORES; h = h + 1) begin
      win_flit = win_flit | ({REQ_W{core_win_onehot[h]}} & buf_head_q[h]);
      win_set  = win_set | ({SET_W{core_win_onehot[h]}} & head_set[h*SET_W+:SET_W]);
    end
  end

  wire [LINE_W-1:0] win_line = win_flit[REQ_LINE_LSB+:LINE_W];
  wire [REQ_OP_W-1:0] win_req_op = win_flit[REQ_OP_LSB+:REQ_OP_W];
  wire [OP_W-1:0] win_op = (win_req_op == REQ_ATOMIC) ? OP_ATOMIC :
      {{(OP_W - REQ_OP_W) {1'b0}}, win_req_op};
  wire win_wb_pool = |(core_win_onehot & head_wb_pool);
  wire [POOL_W-1:0] win_pool = win_wb_pool ? POOL_WB : POOL_GEN;
  wire [TRK_W-1:0] win_trk = win_wb_pool ? free_wb_idx : free_gen_idx;

  wire [POOL_W-1:0] aux_pool = aux_stash ? POOL_GEN : POOL_SNP;
  wire [TRK_W-1:0] aux_trk = aux_stash ? free_gen_idx : free_snp_idx;

  genvar p;
  generate
    for (p = 0; p < NUM_CORES; p = p + 1) begin : g_pop
      assign buf_pop[p] = (sel_core && core_win_onehot[p]) || (drop_valid && (drop_core == p));
    end
  endgenerate

  // Allocate a tracker for core and aux requests
  assign ing_alloc_valid = sel_core | (sel_aux & ~aux_req_probe);
  assign ing_alloc_trk = sel_aux ? aux_trk : win_trk;
  assign ing_alloc_pool = sel_aux ? aux_pool : win_pool;
  assign ing_alloc_op = sel_aux ? aux_req_op : win_op;
  assign ing_alloc_src = sel_aux ? aux_req_src : SRC_CORE;
  assign ing_alloc_line = sel_aux ? aux_req_line : win_line;
  assign ing_alloc_cls = sel_aux ? aux_req_cls : win_flit[REQ_CLS_LSB+:CLS_W];
  assign ing_alloc_core = sel_aux ? {CORE_W{1'b0}} : core_win;
  assign ing_alloc_rid = sel_aux ? {MSG_RID_W{1'b0}} : win_flit[REQ_RID_LSB+:MSG_RID_W];
  assign ing_alloc_way = sel_aux ? aux_req_way : {WAY_W{1'b0}};

  assign ing_reent_take = sel_reent;
  assign ing_aux_ready = sel_aux;
  assign ing_adm_valid_p0 = adm_any;
  assign ing_adm_set_p0 = sel_reent ? reent_set : (sel_aux ? aux_set : win_set);
  assign ing_rb_reserve = (sel_reent & reent_read) | (sel_aux & aux_read) |
      (sel_core & (|(core_win_onehot & head_read)));

  // Log a dropped reserved opcode with its core and line
  assign ing_err_type = ERR_PROTOCOL;
  assign ing_err_set = {SET_W{1'b0}};
  assign ing_err_way = {WAY_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_err_valid <= 1'b0;
    end else begin
      ing_err_valid <= drop_valid;
    end
  end

  always @(posedge clk) begin
    if (drop_valid) begin
      ing_err_line <= buf_head_q[drop_core][REQ_LINE_LSB+:LINE_W];
      ing_err_syn  <= {{(ERR_SYN_W - 4 - CORE_W) {1'b0}}, drop_core, 4'd1};
    end
  end

  // Register the admitted lookup into P1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_p1  <= 1'b0;
      ing_reent_p1  <= 1'b0;
      ing_replay_p1 <= 1'b0;
      ing_probe_p1  <= 1'b0;
      ing_bubble_q  <= 1'b0;
    end else begin
      ing_valid_p1  <= adm_any;
      ing_reent_p1  <= sel_reent;
      ing_replay_p1 <= sel_reent & trk_reent_replay;
      ing_probe_p1  <= sel_aux & aux_req_probe;
      ing_bubble_q  <= sel_reent & trk_reent_replay;
    end
  end

  // Keep the set copy apart, because synthesis would otherwise merge it
  // with the equal bits of the line register
  (* keep *)
  always @(posedge clk) begin
    if (adm_any) begin
      ing_set_p1 <= ing_adm_set_p0;
    end
  end

  always @(posedge clk) begin
    if (adm_any) begin
      ing_trk_p1  <= sel_reent ? trk_reent_trk : ing_alloc_trk;
      ing_op_p1   <= sel_reent ? trk_reent_op : ing_alloc_op;
      ing_src_p1  <= sel_reent ? trk_reent_src : ing_alloc_src;
      ing_line_p1 <= sel_reent ? trk_reent_line : ing_alloc_line;
      ing_cls_p1  <= sel_reent ? trk_reent_cls : ing_alloc_cls;
      ing_core_p1 <= sel_reent ? trk_reent_core : ing_alloc_core;
      ing_rid_p1  <= sel_reent ? trk_reent_rid : ing_alloc_rid;
      ing_way_p1  <= sel_reent ? trk_reent_way : ing_alloc_way;
    end
  end

  // Age core heads held back by priority sources
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_age_q <= {AGE_W{1'b0}};
      ing_rr_ptr_q <= {CORE_W{1'b0}};
      ing_aux_turn_q <= 1'b1;
    end else begin
      if (sel_aux) begin
        ing_aux_turn_q <= 1'b0;
      end else if (sel_core) begin
        ing_aux_turn_q <= 1'b1;
      end
      if (sel_core) begin
        ing_age_q <= {AGE_W{1'b0}};
        ing_rr_ptr_q <= core_win + 1'b1;
      end else if (core_any && (sel_reent || sel_aux) && (ing_age_q < AGE_LIMIT)) begin
        ing_age_q <= ing_age_q + 1'b1;
      end
    end
  end

endmodule
