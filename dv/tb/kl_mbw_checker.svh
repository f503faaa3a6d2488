// Memory bandwidth regulator checker

class kl_mbw_checker;
  int num_slices;
  virtual kl_apb_if apb_vif;
  kl_scoreboard sb;
  longint cyc;
  int errors;
  bit verbose;

  function new(int num_slices, virtual kl_apb_if apb_vif, kl_scoreboard sb);
    this.num_slices = num_slices;
    this.apb_vif = apb_vif;
    this.sb = sb;
    errors  = 0;
    verbose = 0;
    reset();
  endfunction

  function void set_scoreboard(kl_scoreboard sb);
    this.sb = sb;
  endfunction

  function void reset();
    cyc = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[MBW] cycle %0d: %s", cyc, msg);
  endfunction

  function void sample (longint now);
    cyc = now;
    snoop_apb();
  endfunction

  // Register writes that complete this cycle, whichever thread made them
  function void snoop_apb();
    int addr;
    int value;
    int slice;
    int word;
    if (!(apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1 &&
          apb_vif.pwrite === 1'b1 && apb_vif.pslverr !== 1'b1))
      return;
    addr  = int'(apb_vif.paddr) & ~3;
    value = int'(apb_vif.pwdata);
    if (addr >= KL_REG_MBW_BASE && addr < KL_REG_MBW_BASE + 4 * KL_NUM_CLASSES) begin
      sb.mbw_write((addr - KL_REG_MBW_BASE) / 4, value, cyc);
      if (verbose)
        $display("[MBW] %0d: class %0d settings %h", cyc, (addr - KL_REG_MBW_BASE) / 4, value);
    end else if (addr >= KL_REG_QUOTA_BASE && addr < KL_REG_QUOTA_BASE + 4 * KL_NUM_CLASSES) begin
      sb.mbw_quota_write((addr - KL_REG_QUOTA_BASE) / 4, value & 'h7F);
    end else if (addr >= KL_REG_SLICE_BASE) begin
      slice = (addr - KL_REG_SLICE_BASE) / KL_REG_SLICE_STRIDE;
      word  = ((addr - KL_REG_SLICE_BASE) % KL_REG_SLICE_STRIDE) / 4;
      if (slice < num_slices && word == KL_SREG_CNT_CLEAR && value[0]) sb.mbw_counters_cleared(slice, cyc);
    end
  endfunction
endclass
