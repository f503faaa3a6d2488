// Scoreboard part for the memory bandwidth regulator, included inside kl_scoreboard

  // Register values as written over APB, and the cycle each is used from
  int mbw_cfg[KL_NUM_CLASSES];
  longint mbw_cfg_cyc[KL_NUM_CLASSES];

  // Longest grant wait of each class seen in this run, for the retirement bound
  longint mbw_wait_max[KL_NUM_CLASSES];
  bit mbw_ever_on[KL_NUM_CLASSES];

  // Predicted counters of every slice
  longint mbw_rd[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint mbw_wr[KL_MAX_SLICES][KL_NUM_CLASSES];

  // Grants near a counter clear may land on either side of it
  longint mbw_rd_slack[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint mbw_wr_slack[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint mbw_clear_cyc[KL_MAX_SLICES];

  // Quota of every class as written, highest since reset
  int mbw_quota_max[KL_NUM_CLASSES];

  longint mbw_asks;
  longint mbw_grants;

  function void mbw_init();
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      mbw_cfg[c] = KL_MBW_RESET;
      mbw_cfg_cyc[c] = 0;
      mbw_wait_max[c] = 0;
      mbw_ever_on[c] = 0;
      mbw_quota_max[c] = TRK_GEN_NUM;
    end
    for (int s = 0; s < KL_MAX_SLICES; s++) begin
      mbw_clear_cyc[s] = -1000;
      for (int c = 0; c < KL_NUM_CLASSES; c++) begin
        mbw_rd[s][c] = 0;
        mbw_wr[s][c] = 0;
        mbw_rd_slack[s][c] = 0;
        mbw_wr_slack[s][c] = 0;
      end
    end
    mbw_asks   = 0;
    mbw_grants = 0;
  endfunction

  function int mbw_rate(int value);
    return (value >> KL_MBW_RATE_LSB) & 'hFF;
  endfunction

  function int mbw_burst(int value);
    return (value >> KL_MBW_BURST_LSB) & 'h3F;
  endfunction

  function bit mbw_en(int value);
    return value[KL_MBW_EN_BIT];
  endfunction

  // Grant wait of one ask of a regulated class
  function longint mbw_wait_term(int cls, int value);
    longint per_line;
    if (!mbw_en(value)) return 0;
    per_line = (256 + mbw_rate(value)) / (mbw_rate(value) + 1);
    return longint'(mbw_quota_max[cls] + 1) * (2 * per_line + 16);
  endfunction

  // A write of REG_MBW whose access phase completed in cycle cyc
  function void mbw_write(int cls, int value, longint cyc);
    longint term;
    mbw_cfg[cls] = value & ((1 << (KL_MBW_EN_BIT + 1)) - 1) & ~('hC000);
    mbw_cfg_cyc[cls] = cyc + 2;
    if (mbw_en(value)) mbw_ever_on[cls] = 1;
    term = mbw_wait_term(cls, mbw_cfg[cls]);
    if (term > mbw_wait_max[cls]) mbw_wait_max[cls] = term;
  endfunction

  function void mbw_quota_write(int cls, int quota);
    if (quota > mbw_quota_max[cls]) begin
      mbw_quota_max[cls] = quota;
      if (mbw_ever_on[cls] && mbw_wait_term(cls, mbw_cfg[cls]) > mbw_wait_max[cls])
        mbw_wait_max[cls] = mbw_wait_term(cls, mbw_cfg[cls]);
    end
  endfunction

  // Longest grant wait of any class, for bounds that do not know the class
  function longint mbw_wait_any();
    longint most;
    most = 0;
    foreach (mbw_wait_max[c]) if (mbw_wait_max[c] > most) most = mbw_wait_max[c];
    return most;
  endfunction

  // SREG_CNT_CLEAR of one slice, written in cycle cyc
  function void mbw_counters_cleared(int slice, longint cyc);
    mbw_clear_cyc[slice] = cyc;
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      mbw_rd[slice][c] = 0;
      mbw_wr[slice][c] = 0;
      mbw_rd_slack[slice][c] = 0;
      mbw_wr_slack[slice][c] = 0;
    end
  endfunction
