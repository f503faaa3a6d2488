// Replacement engine model

typedef struct {
  bit     hit;
  int     way;
  bit     victim_valid;
  longint victim_line;
} kl_repl_result_t;

class kl_repl_model;
  int num_sets;
  int num_ways;
  int epoch_log2;
  int sel_bits;
  bit lru_only;

  // Per-way state, indexed set * num_ways + way
  int fill_pos[];
  int recency[];
  int last_hit[];
  int hit_epoch[];

  // Tags, used only when the model runs alone
  bit valid[];
  longint way_line[];

  // Epoch state
  longint hist[];
  int escape[3];
  int escape_value[];
  int epoch_id;
  longint epoch_fills;
  longint epochs_done;

  // Release register, stepped once per allocation
  bit [15:0] release_reg;

  // Dueling selectors per class
  int sel_pair[KL_NUM_CLASSES][2];
  int sel_final[KL_NUM_CLASSES];
  int way_mask[KL_NUM_CLASSES];

  longint hits;
  longint misses;
  longint policy_fills[4];

  function new(int num_sets, int num_ways, int epoch_log2 = KL_EPOCH_LOG2_RESET);
    this.num_sets = num_sets;
    this.num_ways = num_ways;
    this.epoch_log2 = epoch_log2;
    this.sel_bits = KL_SEL_BITS;
    this.lru_only = 0;
    fill_pos = new[num_sets * num_ways];
    recency = new[num_sets * num_ways];
    last_hit = new[num_sets * num_ways];
    hit_epoch = new[num_sets * num_ways];
    valid = new[num_sets * num_ways];
    way_line = new[num_sets * num_ways];
    hist = new[num_ways];
    escape_value = new[num_ways];
    reset();
  endfunction

  function void reset();
    for (int set = 0; set < num_sets; set++) begin
      reset_set(set);
      for (int way = 0; way < num_ways; way++) begin
        valid[set*num_ways+way] = 0;
        way_line[set*num_ways+way] = 0;
      end
    end

    foreach (hist[k]) hist[k] = 0;
    foreach (escape_value[k]) escape_value[k] = 0;
    escape[0] = 1;
    escape[1] = num_ways / 4;
    escape[2] = num_ways / 2;
    epoch_id = 0;
    epoch_fills = 0;
    epochs_done = 0;
    release_reg = KL_RELEASE_RESET;

    for (int cls = 0; cls < KL_NUM_CLASSES; cls++) begin
      sel_pair[cls][0] = 1 << (sel_bits - 1);
      sel_pair[cls][1] = 1 << (sel_bits - 1);
      sel_final[cls] = 1 << (sel_bits - 1);
      way_mask[cls] = (1 << num_ways) - 1;
    end

    hits   = 0;
    misses = 0;
    foreach (policy_fills[p]) policy_fills[p] = 0;
  endfunction

  // Set state after reset or a parity error
  function void reset_set(int set);
    for (int way = 0; way < num_ways; way++) begin
      fill_pos[set*num_ways+way]  = way;
      recency[set*num_ways+way]   = way;
      last_hit[set*num_ways+way]  = 0;
      hit_epoch[set*num_ways+way] = 0;
    end
  endfunction

  function void set_epoch_log2(int n);
    epoch_log2 = n;
  endfunction

  // Leader sets of each policy
  function int leader_policy(int set);
    int slot;
    slot = set % 64;
    for (int policy = 0; policy < 4; policy++) begin
      if (slot == KL_LEADER_SLOT[policy]) return policy;
    end
    return -1;
  endfunction

  // Winner of one class's selector tree
  function int winner(int cls);
    int pair;
    pair = (sel_final[cls] >= (1 << (sel_bits - 1))) ? 1 : 0;
    return 2 * pair + ((sel_pair[cls][pair] >= (1 << (sel_bits - 1))) ? 1 : 0);
  endfunction

  function int policy_of(int set, int cls);
    int leader;
    if (lru_only) return KL_POLICY_LRU;
    leader = leader_policy(set);
    if (leader >= 0) return leader;
    return winner(cls);
  endfunction

  function int effective_last_hit(int set, int way);
    int index;
    index = set * num_ways + way;
    return (hit_epoch[index] == epoch_id) ? last_hit[index] : 0;
  endfunction

  function bit release_draw();
    return release_reg[2:0] == 3'b000;
  endfunction

  function void step_release();
    release_reg = release_reg[0] ? (release_reg >> 1) ^ KL_RELEASE_TAPS : release_reg >> 1;
  endfunction

  // Victim among candidate ways, or -1 when there is none
  function int pick_victim(int set, int cls, int candidates, int valid_mask);
    int policy;
    int best;
    int best_key;

    if (candidates == 0) return -1;

    // Take an invalid candidate first
    for (int way = 0; way < num_ways; way++) begin
      if (candidates[way] && !valid_mask[way]) return way;
    end

    policy = policy_of(set, cls);

    // Try the escape point of the chosen policy, unless the draw is set
    if (policy != KL_POLICY_LRU && !release_draw()) begin
      best = -1;
      best_key = num_ways;
      for (int way = 0; way < num_ways; way++) begin
        int pos;
        pos = fill_pos[set*num_ways+way];
        if (candidates[way] && pos >= escape[policy] && effective_last_hit(
                set, way
            ) != pos && pos < best_key) begin
          best = way;
          best_key = pos;
        end
      end
      if (best >= 0) return best;
    end

    // Fall back to the oldest candidate
    best = -1;
    best_key = -1;
    for (int way = 0; way < num_ways; way++) begin
      if (candidates[way] && recency[set*num_ways+way] > best_key) begin
        best = way;
        best_key = recency[set*num_ways+way];
      end
    end
    return best;
  endfunction

  // Move a way to most recently used
  function void touch(int set, int way);
    int rank;
    rank = recency[set*num_ways+way];
    for (int other = 0; other < num_ways; other++) begin
      if (recency[set*num_ways+other] < rank) recency[set*num_ways+other]++;
    end
    recency[set*num_ways+way] = 0;
  endfunction

  // Hit: histogram, last hit and recency
  function void record_hit(int set, int way);
    int pos;
    int from;
    pos  = fill_pos[set*num_ways+way];
    from = effective_last_hit(set, way);
    for (int k = from; k < pos; k++) begin
      if (hist[k] < KL_HIST_MAX) hist[k]++;
    end
    last_hit[set*num_ways+way]  = pos;
    hit_epoch[set*num_ways+way] = epoch_id;
    touch(set, way);
  endfunction

  // Allocation: fill stack, recency, dueling, epoch count and release draw
  function void record_fill(int set, int way, int cls);
    int pos;
    int leader;
    pos = fill_pos[set*num_ways+way];
    for (int other = 0; other < num_ways; other++) begin
      if (fill_pos[set*num_ways+other] < pos) fill_pos[set*num_ways+other]++;
    end
    fill_pos[set*num_ways+way]  = 0;
    last_hit[set*num_ways+way]  = 0;
    hit_epoch[set*num_ways+way] = epoch_id;
    touch(set, way);

    leader = leader_policy(set);
    if (leader >= 0) count_leader_miss(cls, leader);
    policy_fills[policy_of(set, cls)]++;

    epoch_fills++;
    if (epoch_fills >= (longint'(1) << epoch_log2)) end_epoch();
    step_release();
  endfunction

  function int saturate(int value);
    if (value < 0) return 0;
    if (value > (1 << sel_bits) - 1) return (1 << sel_bits) - 1;
    return value;
  endfunction

  // Allocation in a leader set moves the class's selectors
  function void count_leader_miss(int cls, int policy);
    int first_winner;
    int second_winner;
    first_winner  = (sel_pair[cls][0] >= (1 << (sel_bits - 1))) ? 1 : 0;
    second_winner = (sel_pair[cls][1] >= (1 << (sel_bits - 1))) ? 3 : 2;
    if (policy == 0) sel_pair[cls][0] = saturate(sel_pair[cls][0] + 1);
    if (policy == 1) sel_pair[cls][0] = saturate(sel_pair[cls][0] - 1);
    if (policy == 2) sel_pair[cls][1] = saturate(sel_pair[cls][1] + 1);
    if (policy == 3) sel_pair[cls][1] = saturate(sel_pair[cls][1] - 1);
    if (policy == first_winner) sel_final[cls] = saturate(sel_final[cls] + 1);
    if (policy == second_winner) sel_final[cls] = saturate(sel_final[cls] - 1);
  endfunction

  function int ceil_log2(longint value);
    int result;
    result = 0;
    while ((longint'(1) << result) < value) result++;
    return result;
  endfunction

  // Epoch end: escape values, escape points, histogram restart
  function void end_epoch();
    int edge_pos;
    int found;
    int points[3];

    for (int k = 0; k < num_ways; k++) begin
      if (hist[k] == 0) escape_value[k] = epoch_log2 + 1;
      else begin
        escape_value[k] = epoch_log2 - ceil_log2(hist[k]);
        if (escape_value[k] < 0) escape_value[k] = 0;
      end
    end

    // Find the lower edge, the first drop of the histogram
    edge_pos = 0;
    for (int k = num_ways - 1; k >= 1; k--) begin
      if (hist[k] < hist[k-1]) edge_pos = k;
    end

    // Take P0 just above the edge, and P1 and P2 from the rises beyond it
    points[0] = (edge_pos > 1) ? edge_pos - 1 : 1;
    points[1] = num_ways / 4;
    points[2] = num_ways / 2;
    found = 1;
    for (int k = points[0] + 1; k < num_ways; k++) begin
      if (found < 3 && escape_value[k] > escape_value[k-1]) begin
        points[found] = k;
        found++;
      end
    end
    for (int i = 0; i < 3; i++) escape[i] = points[i];

    foreach (hist[k]) hist[k] = 0;
    epoch_fills = 0;
    epoch_id = (epoch_id + 1) % 4;
    epochs_done++;
  endfunction

  // Standalone lookup with no trackers
  function kl_repl_result_t access (int set, longint line, int cls);
    kl_repl_result_t result;
    int valid_mask;

    result.hit = 0;
    result.way = -1;
    result.victim_valid = 0;
    result.victim_line = 0;

    valid_mask = 0;
    for (int way = 0; way < num_ways; way++) begin
      if (valid[set*num_ways+way]) begin
        valid_mask[way] = 1'b1;
        if (way_line[set*num_ways+way] == line) begin
          result.hit = 1;
          result.way = way;
        end
      end
    end

    if (result.hit) begin
      hits++;
      record_hit(set, result.way);
      return result;
    end

    misses++;
    result.way = pick_victim(set, cls, way_mask[cls], valid_mask);
    result.victim_valid = valid[set*num_ways+result.way];
    result.victim_line = way_line[set*num_ways+result.way];
    valid[set*num_ways+result.way] = 1;
    way_line[set*num_ways+result.way] = line;
    record_fill(set, result.way, cls);
    return result;
  endfunction
endclass
