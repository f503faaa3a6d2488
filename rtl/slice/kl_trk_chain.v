// Tracker pools, chains and re-entry

module kl_trk_chain #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_quota,
    active,
    own_valid,
    fresh,
    reent_ready,
    evb_waiting,
    way_waiting,
    block_want,
    vic_gone,
    pred_all,
    line_all,
    vic_line_all,
    set_all,
    cls_all,
    op_all,
    src_all,
    core_all,
    rid_all,
    way_all,
    replay_all,
    retiring,
    retire_valid,
    retire_idx,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_cls,
    alloc_bit,
    offer_bit,
    trk_free_valid,
    trk_free_idx,
    trk_cls_open,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    pipe_cmp_trk_p1,
    trk_cmp_hit_p2,
    trk_cmp_pred_p2,
    pipe_res_valid_p4,
    pipe_res_trk_p4,
    pipe_res_kind_p4,
    pipe_res_vic_valid_p4,
    pipe_res_vic_line_p4,
    pipe_res_evb_p4,
    res_now,
    res_vic_chain,
    rechain,
    rechain_trk,
    pred_vic_gone,
    evb_take_valid,
    evb_take_idx,
    evb_free_valid,
    evb_free_idx,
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
    reent_take,
    trk_set_block_valid,
    trk_set_block_set,
    trk_set_block_trk
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;

  // Tracker state
  input wire [TRK_NUM-1:0] active;
  input wire [TRK_NUM-1:0] own_valid;
  input wire [TRK_NUM-1:0] fresh;
  input wire [TRK_NUM-1:0] reent_ready;
  input wire [TRK_NUM-1:0] evb_waiting;
  input wire [TRK_NUM-1:0] way_waiting;
  input wire [TRK_NUM-1:0] block_want;
  input wire [TRK_NUM-1:0] vic_gone;
  input wire [TRK_NUM*TRK_W-1:0] pred_all;
  input wire [TRK_NUM*LINE_W-1:0] line_all;
  input wire [TRK_NUM*LINE_W-1:0] vic_line_all;
  input wire [TRK_NUM*SET_W-1:0] set_all;
  input wire [TRK_NUM*CLS_W-1:0] cls_all;
  input wire [TRK_NUM*OP_W-1:0] op_all;
  input wire [TRK_NUM*SRC_W-1:0] src_all;
  input wire [TRK_NUM*CORE_W-1:0] core_all;
  input wire [TRK_NUM*MSG_RID_W-1:0] rid_all;
  input wire [TRK_NUM*WAY_W-1:0] way_all;
  input wire [TRK_NUM-1:0] replay_all;
  input wire [TRK_NUM-1:0] retiring;
  input wire retire_valid;
  input wire [TRK_W-1:0] retire_idx;

  // Allocation
  input wire ing_alloc_valid;
  input wire [POOL_W-1:0] ing_alloc_pool;
  input wire [CLS_W-1:0] ing_alloc_cls;
  output wire [TRK_NUM-1:0] alloc_bit;
  output wire [TRK_NUM-1:0] offer_bit;
  output reg [2:0] trk_free_valid;
  output reg [3*TRK_W-1:0] trk_free_idx;
  output reg [NUM_CLASSES-1:0] trk_cls_open;

  // Line compare
  input wire pipe_cmp_valid_p1;
  input wire [LINE_W-1:0] pipe_cmp_line_p1;
  input wire [TRK_W-1:0] pipe_cmp_trk_p1;
  output reg trk_cmp_hit_p2;
  output reg [TRK_W-1:0] trk_cmp_pred_p2;

  // Lookup result
  input wire pipe_res_valid_p4;
  input wire [TRK_W-1:0] pipe_res_trk_p4;
  input wire [RES_W-1:0] pipe_res_kind_p4;
  input wire pipe_res_vic_valid_p4;
  input wire [LINE_W-1:0] pipe_res_vic_line_p4;
  input wire [EVB_W-1:0] pipe_res_evb_p4;
  output wire res_now;
  output wire res_vic_chain;
  output wire [TRK_NUM-1:0] rechain;
  output reg [TRK_W-1:0] rechain_trk;
  output reg [TRK_NUM-1:0] pred_vic_gone;

  // Eviction-buffer entries held by trackers
  input wire evb_take_valid;
  input wire [EVB_W-1:0] evb_take_idx;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;

  // Re-entry offer
  output reg trk_reent_valid;
  output reg [TRK_W-1:0] trk_reent_trk;
  output reg [OP_W-1:0] trk_reent_op;
  output reg [SRC_W-1:0] trk_reent_src;
  output reg [LINE_W-1:0] trk_reent_line;
  output reg [CLS_W-1:0] trk_reent_cls;
  output reg [CORE_W-1:0] trk_reent_core;
  output reg [MSG_RID_W-1:0] trk_reent_rid;
  output reg [WAY_W-1:0] trk_reent_way;
  output reg trk_reent_replay;
  input wire ing_reent_take;
  output wire [TRK_NUM-1:0] reent_take;

  // Starvation block
  output reg trk_set_block_valid;
  output reg [SET_W-1:0] trk_set_block_set;
  output reg [TRK_W-1:0] trk_set_block_trk;

  localparam [TRK_NUM-1:0] ONE = {{(TRK_NUM - 1) {1'b0}}, 1'b1};
  localparam CNT_W = QUOTA_W;

  integer i;

  wire [TRK_NUM-1:0] cmp_ffs_onehot;

  // Only the index of the block search is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_NUM-1:0] block_ffs_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pools
  localparam [TRK_NUM-1:0] GEN_MASK = {{(TRK_NUM - TRK_GEN_NUM) {1'b0}}, {TRK_GEN_NUM{1'b1}}};
  localparam [TRK_NUM-1:0] SNP_MASK = {{TRK_SNP_NUM{1'b1}}, {(TRK_NUM - TRK_SNP_NUM) {1'b0}}};
  localparam [TRK_NUM-1:0] WB_MASK = ~GEN_MASK & ~SNP_MASK;

  // Offer the first tracker of every pool straight out of reset
  localparam [TRK_W-1:0] GEN_FIRST = TRK_GEN_BASE;
  localparam [TRK_W-1:0] WB_FIRST = TRK_WB_BASE;
  localparam [TRK_W-1:0] SNP_FIRST = TRK_SNP_BASE;
  localparam [TRK_NUM-1:0] FIRST_ONEHOT = (ONE << GEN_FIRST) | (ONE << WB_FIRST) | (ONE << SNP_FIRST);

  // Allocation always takes the offer of its pool, so the registered one-hot
  // offer gives the allocated tracker without decoding the index.
  reg [TRK_NUM-1:0] free_onehot;
  wire [2:0] pool_take;

  assign pool_take[POOL_GEN] = ing_alloc_valid & (ing_alloc_pool == POOL_GEN);
  assign pool_take[POOL_WB] = ing_alloc_valid & (ing_alloc_pool == POOL_WB);
  assign pool_take[POOL_SNP] = ing_alloc_valid & (ing_alloc_pool == POOL_SNP);
  assign offer_bit = free_onehot;
  assign alloc_bit = free_onehot & (({TRK_NUM{pool_take[POOL_GEN]}} & GEN_MASK) |
                                    ({TRK_NUM{pool_take[POOL_WB]}} & WB_MASK) |
                                    ({TRK_NUM{pool_take[POOL_SNP]}} & SNP_MASK));

  wire [TRK_NUM-1:0] res_bit = pipe_res_valid_p4 ? (ONE << pipe_res_trk_p4) : {TRK_NUM{1'b0}};

  // Search each pool with and without its current offer, so that this
  // cycle's allocation only selects the result
  wire [TRK_NUM-1:0] free_now = ~active | retiring;
  wire [TRK_NUM-1:0] pool_mask[0:2];
  wire [2:0] keep_found;
  wire [3*TRK_W-1:0] keep_idx;
  wire [3*TRK_NUM-1:0] keep_onehot;
  wire [2:0] take_found;
  wire [3*TRK_W-1:0] take_idx;
  wire [3*TRK_NUM-1:0] take_onehot;

  assign pool_mask[POOL_GEN] = GEN_MASK;
  assign pool_mask[POOL_WB]  = WB_MASK;
  assign pool_mask[POOL_SNP] = SNP_MASK;

  genvar p;
  generate
    for (p = 0; p < 3; p = p + 1) begin : g_pool
      kl_lib_ffs #(
          .N(TRK_NUM)
      ) u_keep (
          .req(free_now & pool_mask[p]),
          .found(keep_found[p]),
          .idx(keep_idx[p*TRK_W+:TRK_W]),
          .onehot(keep_onehot[p*TRK_NUM+:TRK_NUM])
      );

      kl_lib_ffs #(
          .N(TRK_NUM)
      ) u_take (
          .req(free_now & pool_mask[p] & ~free_onehot),
          .found(take_found[p]),
          .idx(take_idx[p*TRK_W+:TRK_W]),
          .onehot(take_onehot[p*TRK_NUM+:TRK_NUM])
      );
    end
  endgenerate

  // Register the offers
  reg [2:0] offer_next_valid;
  reg [3*TRK_W-1:0] offer_next_idx;
  reg [TRK_NUM-1:0] offer_next_onehot;

  always @* begin
    offer_next_onehot = {TRK_NUM{1'b0}};
    for (i = 0; i < 3; i = i + 1) begin
      if (pool_take[i]) begin
        offer_next_valid[i] = take_found[i];
        offer_next_idx[i*TRK_W+:TRK_W] = take_idx[i*TRK_W+:TRK_W];
        offer_next_onehot = offer_next_onehot | take_onehot[i*TRK_NUM+:TRK_NUM];
      end else begin
        offer_next_valid[i] = keep_found[i];
        offer_next_idx[i*TRK_W+:TRK_W] = keep_idx[i*TRK_W+:TRK_W];
        offer_next_onehot = offer_next_onehot | keep_onehot[i*TRK_NUM+:TRK_NUM];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_free_valid <= 3'b111;
      trk_free_idx <= {SNP_FIRST, WB_FIRST, GEN_FIRST};
      free_onehot <= FIRST_ONEHOT;
    end else begin
      trk_free_valid <= offer_next_valid;
      trk_free_idx <= offer_next_idx;
      free_onehot <= offer_next_onehot;
    end
  end

  // General-pool trackers in use per class
  reg [CNT_W-1:0] cls_count[0:NUM_CLASSES-1];
  reg [CNT_W-1:0] cls_next[0:NUM_CLASSES-1];
  reg [NUM_CLASSES-1:0] cls_full_next;
  reg [CNT_W-1:0] cls_up;
  reg [CNT_W-1:0] cls_down;
  reg [CNT_W-1:0] cls_quota;
  reg cls_inc;
  reg cls_dec;
  reg [CNT_W-1:0] cls_stay;
  reg [CNT_W-1:0] cls_take;
  reg cls_full_stay;
  reg cls_full_take;

  wire alloc_gen = pool_take[POOL_GEN];
  wire retire_gen = retire_valid & (retire_idx < TRK_GEN_NUM);
  wire [CLS_W-1:0] retire_cls = cls_all[retire_idx*CLS_W+:CLS_W];

  // Form each class's count and full flag with and without an allocation
  // of the class, from the count and the registered retirement alone. The
  // allocation, which arrives last, only selects one.
  always @* begin
    for (i = 0; i < NUM_CLASSES; i = i + 1) begin
      cls_up = cls_count[i] + 1'b1;
      cls_down = cls_count[i] - 1'b1;
      cls_quota = cfg_quota[i*QUOTA_W+:QUOTA_W];
      cls_dec = retire_gen & ({28'd0, retire_cls} == i);
      cls_stay = cls_dec ? cls_down : cls_count[i];
      cls_full_stay = cls_dec ? (cls_down >= cls_quota) : (cls_count[i] >= cls_quota);
      cls_take = cls_dec ? cls_count[i] : cls_up;
      cls_full_take = cls_dec ? (cls_count[i] >= cls_quota) : (cls_up >= cls_quota);
      cls_inc = alloc_gen & ({28'd0, ing_alloc_cls} == i);
      cls_next[i] = cls_inc ? cls_take : cls_stay;
      cls_full_next[i] = cls_inc ? cls_full_take : cls_full_stay;
    end
  end

  // Register each class's admission flag with the general offer folded in.
  // Ingress then reads one flop per class, because the offer alone would
  // fan out to every core head and load the admission path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CLASSES; i = i + 1) cls_count[i] <= {CNT_W{1'b0}};
      trk_cls_open <= {NUM_CLASSES{1'b1}};
    end else begin
      for (i = 0; i < NUM_CLASSES; i = i + 1) cls_count[i] <= cls_next[i];
      trk_cls_open <= {NUM_CLASSES{offer_next_valid[POOL_GEN]}} & ~cls_full_next;
    end
  end

  // Chain tails: each line in flight has exactly one youngest tracker. A
  // tracker whose victim has left its way no longer heads the victim line,
  // which the eviction-buffer compare orders from then on. The buffer holds
  // the line from its reservation on, before the release, so a lookup of the
  // line always meets one of the two.
  reg [TRK_NUM-1:0] tail_req;
  reg [TRK_NUM-1:0] tail_vic;
  reg [TRK_NUM-1:0] vic_head;
  reg [TRK_NUM-1:0] match_req;
  reg [TRK_NUM-1:0] match_vic;

  always @* begin
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      vic_head[i]  = tail_vic[i] & ~vic_gone[i];
      match_req[i] = tail_req[i] & (line_all[i*LINE_W+:LINE_W] == pipe_cmp_line_p1);
      match_vic[i] = vic_head[i] & (vic_line_all[i*LINE_W+:LINE_W] == pipe_cmp_line_p1);
    end
  end

  // A tail retiring in the compare cycle leaves nothing to chain behind.
  // Only a re-entry can find itself, as the tail of its own line, so only
  // the tracker taken for re-entry a cycle ago is left out. A probe carries
  // the pool's offer as its tracker, which can be a busy tail.
  reg [TRK_NUM-1:0] self_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_bit <= {TRK_NUM{1'b0}};
    end else begin
      self_bit <= reent_take;
    end
  end
  wire [TRK_NUM-1:0] cmp_match = (match_req | match_vic) & active & ~retiring & ~self_bit;
  wire cmp_found;
  wire [TRK_W-1:0] cmp_idx;

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_cmp_ffs (
      .req(cmp_match),
      .found(cmp_found),
      .idx(cmp_idx),
      .onehot(cmp_ffs_onehot)
  );

  // Compare result carried to P4 with the predecessor's retirement
  reg cmp_valid_p2;
  reg [TRK_W-1:0] cmp_trk_p2;
  reg cmp_vic_p2;
  reg cmp_valid_p3;
  reg [TRK_W-1:0] cmp_trk_p3;
  reg cmp_hit_p3;
  reg [TRK_W-1:0] cmp_pred_p3;
  reg cmp_vic_p3;
  reg cmp_gone_p3;
  reg cmp_valid_p4;
  reg [TRK_W-1:0] cmp_trk_p4;
  reg cmp_hit_p4;
  reg [TRK_W-1:0] cmp_pred_p4;
  reg cmp_vic_p4;
  reg cmp_gone_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_cmp_hit_p2 <= 1'b0;
      trk_cmp_pred_p2 <= {TRK_W{1'b0}};
      cmp_valid_p2 <= 1'b0;
      cmp_trk_p2 <= {TRK_W{1'b0}};
      cmp_vic_p2 <= 1'b0;
      cmp_valid_p3 <= 1'b0;
      cmp_trk_p3 <= {TRK_W{1'b0}};
      cmp_hit_p3 <= 1'b0;
      cmp_pred_p3 <= {TRK_W{1'b0}};
      cmp_vic_p3 <= 1'b0;
      cmp_gone_p3 <= 1'b0;
      cmp_valid_p4 <= 1'b0;
      cmp_trk_p4 <= {TRK_W{1'b0}};
      cmp_hit_p4 <= 1'b0;
      cmp_pred_p4 <= {TRK_W{1'b0}};
      cmp_vic_p4 <= 1'b0;
      cmp_gone_p4 <= 1'b0;
    end else begin
      trk_cmp_hit_p2 <= pipe_cmp_valid_p1 & cmp_found;
      trk_cmp_pred_p2 <= cmp_idx;
      cmp_valid_p2 <= pipe_cmp_valid_p1;
      cmp_trk_p2 <= pipe_cmp_trk_p1;
      // Read the victim flag through the one-hot search result, which keeps
      // the index encode off this path
      cmp_vic_p2 <= ~|(cmp_ffs_onehot & match_req);
      cmp_valid_p3 <= cmp_valid_p2;
      cmp_trk_p3 <= cmp_trk_p2;
      cmp_hit_p3 <= trk_cmp_hit_p2;
      cmp_pred_p3 <= trk_cmp_pred_p2;
      cmp_vic_p3 <= cmp_vic_p2;
      cmp_gone_p3 <= retiring[trk_cmp_pred_p2];
      cmp_valid_p4 <= cmp_valid_p3;
      cmp_trk_p4 <= cmp_trk_p3;
      cmp_hit_p4 <= cmp_hit_p3;
      cmp_pred_p4 <= cmp_pred_p3;
      cmp_vic_p4 <= cmp_vic_p3;
      cmp_gone_p4 <= cmp_gone_p3 | retiring[cmp_pred_p3];
    end
  end

  wire res_cmp_ok = cmp_valid_p4 & (cmp_trk_p4 == pipe_res_trk_p4);
  wire res_cmp_hit = res_cmp_ok & cmp_hit_p4;
  wire pred_gone = res_cmp_ok ? (cmp_gone_p4 | retiring[cmp_pred_p4]) : 1'b1;

  // Tell a chained result whether it waits for its predecessor's victim
  assign res_vic_chain = res_cmp_hit & cmp_vic_p4;

  // Eviction-buffer entries reserved by trackers
  reg [EVB_NUM-1:0] evb_inuse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evb_inuse <= {EVB_NUM{1'b0}};
    end else begin
      if (evb_free_valid) evb_inuse[evb_free_idx] <= 1'b0;
      if (evb_take_valid) evb_inuse[evb_take_idx] <= 1'b1;
    end
  end

  wire evb_gone = ~evb_inuse[pipe_res_evb_p4] | (evb_free_valid & (evb_free_idx == pipe_res_evb_p4));

  // Carry the set of each lookup's tracker from P1, where its line is
  // settled, so the owner compare of the result starts from a register
  // rather than from a select by the P4 tracker
  reg [SET_W-1:0] res_set_p2;
  reg [SET_W-1:0] res_set_p3;
  reg [SET_W-1:0] res_set;

  always @(posedge clk) begin
    res_set_p2 <= set_all[pipe_cmp_trk_p1*SET_W+:SET_W];
    res_set_p3 <= res_set_p2;
    res_set <= res_set_p3;
  end

  // Owners of the result's set, a retirement in this cycle excluded
  reg [TRK_NUM-1:0] set_owner;

  always @* begin
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      set_owner[i] = own_valid[i] & ~retiring[i] & (set_all[i*SET_W+:SET_W] == res_set);
    end
  end

  reg now;
  always @* begin
    case (pipe_res_kind_p4)
      RES_CHAIN: now = pred_gone;
      RES_EVB_WAIT: now = evb_gone;
      RES_NO_WAY: now = ~|set_owner;
      default: now = 1'b1;
    endcase
  end
  assign res_now = now;

  // Tail flags
  wire res_fresh = |(res_bit & fresh);
  wire res_chain = pipe_res_kind_p4 == RES_CHAIN;
  // A set and way operation joins the chain of its line only through the
  // victim rule at P5, which keeps the tail of a chain that waits there
  wire [OP_W-1:0] res_op = op_all[pipe_res_trk_p4*OP_W+:OP_W];
  wire res_sw = (res_op == OP_SW_CLEAN) | (res_op == OP_SW_INV) | (res_op == OP_SW_CLEAN_INV) |
      (res_op == OP_SCRUB);
  wire res_tail = pipe_res_valid_p4 & res_fresh & (res_chain | ~res_cmp_hit) & ~res_sw;
  wire [TRK_NUM-1:0] pred_bit = (pipe_res_valid_p4 & res_chain & res_cmp_hit) ? (ONE << cmp_pred_p4) :
      {TRK_NUM{1'b0}};
  wire vic_new = pipe_res_valid_p4 & ((pipe_res_kind_p4 == RES_MISS) | (pipe_res_kind_p4 == RES_MNT)) &
      pipe_res_vic_valid_p4;

  // Register the victim for the tail and the re-entry hold
  reg vic_new_p5;
  reg [LINE_W-1:0] vic_line_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_new_p5  <= 1'b0;
      vic_line_p5 <= {LINE_W{1'b0}};
      rechain_trk <= {TRK_W{1'b0}};
    end else begin
      vic_new_p5  <= vic_new;
      vic_line_p5 <= pipe_res_vic_line_p4;
      rechain_trk <= pipe_res_trk_p4;
    end
  end

  // A tracker about to re-enter for the victim line waits until the victim
  // has left its way, because re-entries skip the tracker compare and would
  // miss on the line while its data moves. So does one that waits for an
  // eviction-buffer write of the line, because a clean operation leaves the
  // line in its way and the buffer wakes it before the eviction is done, and
  // a maintenance line operation that waits for a way, because it found its
  // line in a way that a tracker owned. The hold is taken at P5 to keep the
  // victim choice off this path. The offer made in the P5 cycle cannot be
  // taken for the victim line, because the ingress set interlock still sees
  // the P5 lookup of the same set.
  reg [TRK_NUM-1:0] vic_ready_hit;

  always @* begin
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      vic_ready_hit[i] = (reent_ready[i] | evb_waiting[i] | way_waiting[i]) &
          (line_all[i*LINE_W+:LINE_W] == vic_line_p5);
    end
  end

  assign rechain = vic_new_p5 ? vic_ready_hit : {TRK_NUM{1'b0}};

  // A victim line that still has a chain keeps its tail, else the tracker
  // that evicts it becomes the tail. This is also decided at P5. No lookup
  // of the set reaches the P1 compare before then, because of the set
  // interlock.
  reg [TRK_NUM-1:0] vic_tail_hit;

  always @* begin
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      vic_tail_hit[i] = active[i] & ~retiring[i] &
          ((tail_req[i] & (line_all[i*LINE_W+:LINE_W] == vic_line_p5)) |
           (vic_head[i] & (vic_line_all[i*LINE_W+:LINE_W] == vic_line_p5)));
    end
  end

  wire vic_tail = vic_new_p5 & ~|vic_tail_hit;
  wire [TRK_NUM-1:0] vic_bit = ONE << rechain_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_req <= {TRK_NUM{1'b0}};
      tail_vic <= {TRK_NUM{1'b0}};
    end else begin
      tail_req <= (tail_req & ~(cmp_vic_p4 ? {TRK_NUM{1'b0}} : pred_bit) |
                   (res_tail ? res_bit : {TRK_NUM{1'b0}})) & ~retiring;
      tail_vic <= (vic_head & ~(cmp_vic_p4 ? pred_bit : {TRK_NUM{1'b0}}) |
                   (vic_tail ? vic_bit : {TRK_NUM{1'b0}})) & ~retiring;
    end
  end

  // Give each tracker the release flag of its predecessor, registered, so
  // that one chained for a victim line wakes when the victim has left
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_vic_gone <= {TRK_NUM{1'b0}};
    end else begin
      for (i = 0; i < TRK_NUM; i = i + 1) begin
        pred_vic_gone[i] <= vic_gone[pred_all[i*TRK_W+:TRK_W]];
      end
    end
  end

  // Allocation order for oldest-first re-entry. An offered tracker is idle,
  // so its row is loaded in every cycle and holds the trackers that were
  // active when it was allocated. Idle trackers leave every row, so the late
  // allocation strobe reaches none of these flops.
  reg [TRK_NUM-1:0] older[0:TRK_NUM-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TRK_NUM; i = i + 1) older[i] <= {TRK_NUM{1'b0}};
    end else begin
      for (i = 0; i < TRK_NUM; i = i + 1) begin
        if (free_onehot[i]) older[i] <= active & ~retiring;
        else older[i] <= older[i] & active;
      end
    end
  end

  // Set block: only the blocking tracker may look up that set
  reg [TRK_NUM-1:0] blocked;
  always @* begin
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      blocked[i] = trk_set_block_valid & (set_all[i*SET_W+:SET_W] == trk_set_block_set) &
          ({26'd0, trk_set_block_trk} != i);
    end
  end

  wire block_found;
  wire [TRK_W-1:0] block_idx;

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_block_ffs (
      .req(block_want),
      .found(block_found),
      .idx(block_idx),
      .onehot(block_ffs_onehot)
  );

  // Pick the blocking set through the one-hot search result, which keeps the
  // index encode off the set path
  reg [SET_W-1:0] block_set;
  always @* begin
    block_set = {SET_W{1'b0}};
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      block_set = block_set | ({SET_W{block_ffs_onehot[i]}} & set_all[i*SET_W+:SET_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_set_block_valid <= 1'b0;
      trk_set_block_set   <= {SET_W{1'b0}};
      trk_set_block_trk   <= {TRK_W{1'b0}};
    end else if (trk_set_block_valid) begin
      if (~block_want[trk_set_block_trk]) trk_set_block_valid <= 1'b0;
    end else if (block_found) begin
      trk_set_block_valid <= 1'b1;
      trk_set_block_set   <= block_set;
      trk_set_block_trk   <= block_idx;
    end
  end

  // Oldest ready tracker is offered next. The allocation order is total over
  // active trackers, so at most one bit of oldest is set.
  assign reent_take = (ing_reent_take & trk_reent_valid) ? (ONE << trk_reent_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] cand = reent_ready & ~blocked & ~reent_take & ~rechain;
  reg  [TRK_NUM-1:0] oldest;

  always @* begin
    for (i = 0; i < TRK_NUM; i = i + 1) oldest[i] = cand[i] & ~|(cand & older[i]);
  end

  // Select the offer fields through the one-hot oldest vector
  reg offer_found;
  reg [TRK_W-1:0] offer_idx;
  reg [OP_W-1:0] offer_op;
  reg [SRC_W-1:0] offer_src;
  reg [LINE_W-1:0] offer_line;
  reg [CLS_W-1:0] offer_cls;
  reg [CORE_W-1:0] offer_core;
  reg [MSG_RID_W-1:0] offer_rid;
  reg [WAY_W-1:0] offer_way;
  reg offer_replay;

  always @* begin
    offer_found = |oldest;
    offer_idx = {TRK_W{1'b0}};
    offer_op = {OP_W{1'b0}};
    offer_src = {SRC_W{1'b0}};
    offer_line = {LINE_W{1'b0}};
    offer_cls = {CLS_W{1'b0}};
    offer_core = {CORE_W{1'b0}};
    offer_rid = {MSG_RID_W{1'b0}};
    offer_way = {WAY_W{1'b0}};
    offer_replay = 1'b0;
    for (i = 0; i < TRK_NUM; i = i + 1) begin
      offer_idx = offer_idx | ({TRK_W{oldest[i]}} & i[TRK_W-1:0]);
      offer_op = offer_op | ({OP_W{oldest[i]}} & op_all[i*OP_W+:OP_W]);
      offer_src = offer_src | ({SRC_W{oldest[i]}} & src_all[i*SRC_W+:SRC_W]);
      offer_line = offer_line | ({LINE_W{oldest[i]}} & line_all[i*LINE_W+:LINE_W]);
      offer_cls = offer_cls | ({CLS_W{oldest[i]}} & cls_all[i*CLS_W+:CLS_W]);
      offer_core = offer_core | ({CORE_W{oldest[i]}} & core_all[i*CORE_W+:CORE_W]);
      offer_rid = offer_rid | ({MSG_RID_W{oldest[i]}} & rid_all[i*MSG_RID_W+:MSG_RID_W]);
      offer_way = offer_way | ({WAY_W{oldest[i]}} & way_all[i*WAY_W+:WAY_W]);
      offer_replay = offer_replay | (oldest[i] & replay_all[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reent_valid <= 1'b0;
      trk_reent_trk <= {TRK_W{1'b0}};
      trk_reent_op <= {OP_W{1'b0}};
      trk_reent_src <= {SRC_W{1'b0}};
      trk_reent_line <= {LINE_W{1'b0}};
      trk_reent_cls <= {CLS_W{1'b0}};
      trk_reent_core <= {CORE_W{1'b0}};
      trk_reent_rid <= {MSG_RID_W{1'b0}};
      trk_reent_way <= {WAY_W{1'b0}};
      trk_reent_replay <= 1'b0;
    end else begin
      trk_reent_valid <= offer_found;
      trk_reent_trk <= offer_idx;
      trk_reent_op <= offer_op;
      trk_reent_src <= offer_src;
      trk_reent_line <= offer_line;
      trk_reent_cls <= offer_cls;
      trk_reent_core <= offer_core;
      trk_reent_rid <= offer_rid;
      trk_reent_way <= offer_way;
      trk_reent_replay <= offer_replay;
    end
  end

endmodule
