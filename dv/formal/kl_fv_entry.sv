// Tracker entry retirement and progress properties

module kl_fv_entry #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16,
    parameter FORMAL = 0,
    parameter LIMITS = 1,
    parameter LIM_GRANT = 2,
    parameter LIM_MEM = 3,
    parameter LIM_CORE = 3,
    parameter LIM_PIPE = 3,
    parameter LIM_DATA = 2,
    parameter LIM_WAKE = 3,
    parameter LIM_RETRY = 1,
    // A merge that finds an uncorrectable word in a clean line makes the
    // request run again as a miss. Set to 0 to leave that out.
    parameter REFETCH = 1,
    // Allow any request (2), leave atomics out (0) or take atomics alone (1)
    parameter ATOMICS = 2,
    // The longest flow is a partial stash write whose memory read fails. After
    // its lookups and retries it snoops and reads out a victim, takes a second
    // eviction-buffer entry, sends the device bytes to memory and waits for
    // their write response, with ten grants in a row. A re-run doubles it.
    parameter BOUND      = (REFETCH + 1) * (LIM_PIPE + LIM_RETRY * (LIM_WAKE + 2 * LIM_PIPE - 1) +
        10 * LIM_GRANT + LIM_CORE + 2 * LIM_DATA + LIM_MEM + 5)
) (
    clk,
    rst_n,
    offer,
    alloc_en,
    alloc_full,
    reent_take,
    res_en,
    res_now,
    res_kind,
    res_act,
    res_vic_valid,
    res_vic_evb,
    start_snp,
    rechain,
    evb_free_valid,
    evb_free_idx,
    retiring,
    gnt_drsp,
    gnt_snp,
    gnt_mem,
    gnt_ealloc,
    gnt_commit,
    gnt_dat_rd,
    gnt_buf,
    gnt_tag,
    gnt_rbrel,
    gnt_sdat,
    gnt_stc,
    snp_done_en,
    ack_en,
    buf_wr_en,
    buf_wr_r,
    buf_wr_fwd,
    buf_wr_arr,
    buf_wr_err,
    evb_wr_en,
    wq_take_en,
    buf_release,
    dout_acc,
    wr_done_en,
    d4_evb_en,
    d4_bad_en,
    d4_core_en,
    d4_scrub_en,
    d4_scrub_fix,
    mrg_done_en,
    mrg_refetch,
    sdat_evb_en,
    at_in_en,
    gnt_aerr,
    ans_done_en,
    active,
    reent_ready,
    evb_waiting,
    way_waiting,
    rq_drsp,
    drsp_op,
    rq_snp,
    rq_mem,
    mem_rd,
    mem_wr,
    vic_gone,
    rq_ealloc,
    rq_commit,
    evb_idx,
    rq_dat_rd,
    dat_rd_evb,
    dat_rd_scrub,
    rq_buf,
    buf_to_arr,
    buf_to_dout,
    fwd_ok,
    arr_ok,
    rq_tag,
    rq_retire,
    rq_rbrel,
    udat_expect,
    udat_evb,
    udat_arr,
    ack_expect,
    rq_sdat,
    sdat_to_evb,
    rq_stc,
    at_op,
    at_expect,
    rq_aerr,
    inv_way
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic offer;
  input logic alloc_en;
  input logic alloc_full;
  input logic reent_take;
  input logic res_en;
  input logic res_now;
  input logic [RES_W-1:0] res_kind;
  input logic [ACT_W-1:0] res_act;
  input logic res_vic_valid;
  input logic res_vic_evb;
  input logic start_snp;
  input logic rechain;
  input logic evb_free_valid;
  input logic [EVB_W-1:0] evb_free_idx;
  input logic retiring;
  input logic gnt_drsp;
  input logic gnt_snp;
  input logic gnt_mem;
  input logic gnt_ealloc;
  input logic gnt_commit;
  input logic gnt_dat_rd;
  input logic gnt_buf;
  input logic gnt_tag;
  input logic gnt_rbrel;
  input logic gnt_sdat;
  input logic gnt_stc;
  input logic snp_done_en;
  input logic ack_en;
  input logic buf_wr_en;
  input logic buf_wr_r;
  input logic buf_wr_fwd;
  input logic buf_wr_arr;
  input logic buf_wr_err;
  input logic evb_wr_en;
  input logic wq_take_en;
  input logic buf_release;
  input logic dout_acc;
  input logic wr_done_en;
  input logic d4_evb_en;
  input logic d4_bad_en;
  input logic d4_core_en;
  input logic d4_scrub_en;
  input logic d4_scrub_fix;
  input logic mrg_done_en;
  input logic mrg_refetch;
  input logic sdat_evb_en;
  input logic at_in_en;
  input logic gnt_aerr;
  input logic ans_done_en;
  input logic active;
  input logic reent_ready;
  input logic evb_waiting;
  input logic way_waiting;
  input logic rq_drsp;
  input logic [DRSP_OP_W-1:0] drsp_op;
  input logic rq_snp;
  input logic rq_mem;
  input logic mem_rd;
  input logic mem_wr;
  input logic vic_gone;
  input logic rq_ealloc;
  input logic rq_commit;
  input logic [EVB_W-1:0] evb_idx;
  input logic rq_dat_rd;
  input logic dat_rd_evb;
  input logic dat_rd_scrub;
  input logic rq_buf;
  input logic buf_to_arr;
  input logic buf_to_dout;
  input logic fwd_ok;
  input logic arr_ok;
  input logic rq_tag;
  input logic rq_retire;
  input logic rq_rbrel;
  input logic udat_expect;
  input logic udat_evb;
  input logic udat_arr;
  input logic ack_expect;
  input logic rq_sdat;
  input logic sdat_to_evb;
  input logic rq_stc;
  input logic at_op;
  input logic at_expect;
  input logic rq_aerr;
  input logic inv_way;

  function automatic int larger(int first, int second);
    return first > second ? first : second;
  endfunction

  // Size the wait counters to the largest limit, since no count passes it
  localparam LIM_MAX = larger(
      larger(larger(LIM_GRANT, LIM_MEM), larger(LIM_CORE, LIM_PIPE)), larger(LIM_DATA, LIM_WAKE)
  );
  localparam LIM_W = $clog2(LIM_MAX + 1);
  localparam RETRY_W = $clog2(LIM_RETRY + 2);
  localparam BUSY_W = $clog2(BOUND + 2);

  // Request ports in one order: drsp, snp, memory, ealloc, commit, dat_rd,
  // buf, tag, rbrel, sdat, stc, atomic error answer, retire. A re-run as a
  // miss sends its messages again, except AT_GO.
  localparam NUM_PORTS = 13;
  localparam [NUM_PORTS-1:0] PORTS_ONCE = 13'b1_1000_1000_0111;
  localparam [NUM_PORTS-1:0] PORTS_KEPT = 13'b0_0000_0000_0001;

  // Waits in one order: lookup, re-entry, wake, AR, B, snoop, core data,
  // COMP_ACK, buffer, data out, array write, victim read, scrub read, core
  // read, merge, device line, AT_DATA, atomic answer
  localparam NUM_WAITS = 18;
  localparam W_LOOK = 0;
  localparam W_REENT = 1;
  localparam W_WAKE = 2;
  localparam W_AR = 3;
  localparam W_BRESP = 4;
  localparam W_SNP = 5;
  localparam W_UDAT = 6;
  localparam W_ACK = 7;
  localparam W_BUF = 8;
  localparam W_DOUT = 9;
  localparam W_ARR = 10;
  localparam W_VRD = 11;
  localparam W_SRD = 12;
  localparam W_CRD = 13;
  localparam W_MRG = 14;
  localparam W_SEVB = 15;
  localparam W_OPND = 16;
  localparam W_ANS = 17;

  logic [NUM_PORTS-1:0] rq;
  logic [NUM_PORTS-1:0] gnt;
  logic [NUM_WAITS-1:0] open;

  // Outstanding work of the entry, as its neighbours see it
  logic look_pend;
  logic wait_pend;
  logic snp_out;
  logic asked;
  logic ar_out;
  logic bresp_out;
  logic [EVB_W-1:0] bresp_idx;
  logic buf_out;
  logic dout_owed;
  logic dout_seen;
  logic arr_owed;
  logic vrd_out;
  logic srd_out;
  logic crd_out;
  logic mrg_out;
  logic sevb_out;
  logic [RETRY_W-1:0] retries;
  logic [ACT_W-1:0] final_act;
  logic [NUM_PORTS-1:0] granted;
  logic ans_owed;
  logic opnd_seen;
  logic answered;
  logic reent_ready_q;
  logic rerun_q;
  logic restart_seen;
  logic rerun_done;
  logic refetch_now;

  logic [NUM_PORTS-1:0] rq_q;
  logic [NUM_PORTS-1:0] gnt_q;
  logic active_q;
  logic alloc_q;
  logic retiring_q;
  logic retired;
  logic [BUSY_W-1:0] busy_count;
  logic over_limit;

  logic wait_kind;
  logic udat_event;
  logic r_line;
  logic bresp_now;
  logic retry_now;

  assign wait_kind = (res_kind == RES_CHAIN) || (res_kind == RES_EVB_WAIT) ||
      (res_kind == RES_NO_WAY) || (res_kind == RES_REPLAY);
  assign restart_seen = reent_ready && !reent_ready_q && rerun_q;

  // A merge result that sends the request round again, the first time only
  assign refetch_now = mrg_refetch && !rerun_done;
  assign retry_now = (res_en && wait_kind) || (rechain && !reent_take) || restart_seen;
  assign udat_event = (buf_wr_en && !buf_wr_r) || evb_wr_en || wq_take_en;
  assign r_line = buf_wr_en && buf_wr_r;
  assign bresp_now = evb_free_valid && evb_free_idx == bresp_idx;

  assign rq = {
    rq_retire,
    rq_aerr,
    rq_stc,
    rq_sdat,
    rq_rbrel,
    rq_tag,
    rq_buf,
    rq_dat_rd,
    rq_commit,
    rq_ealloc,
    rq_mem,
    rq_snp,
    rq_drsp
  };
  assign gnt = {
    retiring,
    gnt_aerr,
    gnt_stc,
    gnt_sdat,
    gnt_rbrel,
    gnt_tag,
    gnt_buf,
    gnt_dat_rd,
    gnt_commit,
    gnt_ealloc,
    gnt_mem,
    gnt_snp,
    gnt_drsp
  };

  // Follow the outstanding work from each grant to its answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_pend <= 1'b0;
      wait_pend <= 1'b0;
      snp_out <= 1'b0;
      asked <= 1'b0;
      ar_out <= 1'b0;
      bresp_out <= 1'b0;
      bresp_idx <= '0;
      buf_out <= 1'b0;
      dout_owed <= 1'b0;
      dout_seen <= 1'b0;
      arr_owed <= 1'b0;
      vrd_out <= 1'b0;
      srd_out <= 1'b0;
      crd_out <= 1'b0;
      mrg_out <= 1'b0;
      sevb_out <= 1'b0;
      ans_owed <= 1'b0;
      opnd_seen <= 1'b0;
      answered <= 1'b0;
      retries <= '0;
      final_act <= ACT_NONE;
    end else if (alloc_en) begin
      look_pend <= 1'b1;
      wait_pend <= 1'b0;
      snp_out <= 1'b0;
      asked <= 1'b0;
      ar_out <= 1'b0;
      bresp_out <= 1'b0;
      buf_out <= 1'b0;
      dout_owed <= 1'b0;
      dout_seen <= 1'b0;
      arr_owed <= 1'b0;
      vrd_out <= 1'b0;
      srd_out <= 1'b0;
      crd_out <= 1'b0;
      mrg_out <= 1'b0;
      sevb_out <= 1'b0;
      ans_owed <= 1'b0;
      opnd_seen <= 1'b0;
      answered <= 1'b0;
      retries <= '0;
      final_act <= ACT_NONE;
    end else begin
      // Lookups and waits
      if (reent_take) look_pend <= 1'b1;
      else if (res_en) look_pend <= 1'b0;
      if (reent_ready || retiring) wait_pend <= 1'b0;
      else if ((res_en && wait_kind && res_kind != RES_REPLAY && !res_now) || (rechain && !reent_take))
        wait_pend <= 1'b1;
      if (retry_now && retries != '1) retries <= retries + 1'b1;
      if (res_en && !wait_kind) final_act <= res_act;

      // Messages to the cores
      if (gnt_snp) snp_out <= 1'b1;
      else if (snp_done_en) snp_out <= 1'b0;
      if (res_en) asked <= 1'b0;
      else if (gnt_snp || (gnt_drsp && drsp_op == DRSP_WB_GO)) asked <= 1'b1;

      // Memory
      if (gnt_mem && mem_rd) ar_out <= 1'b1;
      else if (r_line) ar_out <= 1'b0;
      if (gnt_commit) begin
        bresp_out <= 1'b1;
        bresp_idx <= evb_idx;
      end else if (bresp_now) begin
        bresp_out <= 1'b0;
      end

      // Data paths inside the slice
      if (gnt_buf) buf_out <= 1'b1;
      else if (buf_release) buf_out <= 1'b0;
      if (gnt_buf) dout_owed <= buf_to_dout;
      else if (dout_acc) dout_owed <= 1'b0;
      if (gnt_buf) dout_seen <= 1'b0;
      else if (dout_acc) dout_seen <= 1'b1;
      if ((gnt_buf && buf_to_arr) || (r_line && buf_wr_arr) || wq_take_en ||
          (d4_scrub_en && d4_scrub_fix && srd_out))
        arr_owed <= 1'b1;
      else if (wr_done_en) arr_owed <= 1'b0;
      if (gnt_dat_rd && dat_rd_evb) vrd_out <= 1'b1;
      else if (d4_evb_en) vrd_out <= 1'b0;
      if (gnt_dat_rd && dat_rd_scrub) srd_out <= 1'b1;
      else if (d4_scrub_en) srd_out <= 1'b0;
      if (gnt_dat_rd && !dat_rd_evb && !dat_rd_scrub) crd_out <= 1'b1;
      else if (d4_core_en) crd_out <= 1'b0;
      if (gnt_sdat && !sdat_to_evb) mrg_out <= 1'b1;
      else if (mrg_done_en) mrg_out <= 1'b0;
      if (gnt_sdat && sdat_to_evb) sevb_out <= 1'b1;
      else if (sdat_evb_en) sevb_out <= 1'b0;

      // Atomic operand and answer
      if (at_in_en) opnd_seen <= 1'b1;
      if (ans_done_en) ans_owed <= 1'b0;
      else if (mrg_done_en && at_op && !refetch_now) ans_owed <= 1'b1;
      if (ans_done_en || gnt_aerr) answered <= 1'b1;
    end
  end

  // Waits still open at the end of this cycle, and their limits
  assign open[W_LOOK] = active && look_pend && !res_en;
  assign open[W_REENT] = reent_ready && !reent_take && !rechain;
  assign open[W_WAKE] = wait_pend && !reent_ready;
  assign open[W_AR] = ar_out && !r_line;
  assign open[W_BRESP] = bresp_out && !bresp_now;
  assign open[W_SNP] = snp_out && !snp_done_en;
  assign open[W_UDAT] = asked && udat_expect && !udat_event;
  assign open[W_ACK] = ack_expect && !ack_en;
  assign open[W_BUF] = buf_out && !buf_release;
  assign open[W_DOUT] = dout_owed && !dout_acc;
  assign open[W_ARR] = arr_owed && !wr_done_en;
  assign open[W_VRD] = vrd_out && !d4_evb_en;
  assign open[W_SRD] = srd_out && !d4_scrub_en;
  assign open[W_CRD] = crd_out && !d4_core_en;
  assign open[W_MRG] = mrg_out && !mrg_done_en;
  assign open[W_SEVB] = sevb_out && !sdat_evb_en;
  assign open[W_OPND] = at_expect && !at_in_en;
  assign open[W_ANS] = ans_owed && !ans_done_en;


  // Count how long each grant and each answer has been waited for, and flag
  // a count that has reached its limit
  localparam NUM_COUNTS = NUM_PORTS + NUM_WAITS;
  localparam [NUM_COUNTS*LIM_W-1:0] LIMIT = {
    LIM_W'(LIM_DATA),
    LIM_W'(LIM_CORE),
    {8{LIM_W'(LIM_DATA)}},
    {3{LIM_W'(LIM_CORE)}},
    {2{LIM_W'(LIM_MEM)}},
    LIM_W'(LIM_WAKE),
    {2{LIM_W'(LIM_PIPE)}},
    {NUM_PORTS{LIM_W'(LIM_GRANT)}}
  };

  logic [NUM_COUNTS-1:0] waiting;
  logic [LIM_W-1:0] count[NUM_COUNTS];
  logic [NUM_COUNTS-1:0] late;

  assign waiting = {open, rq & ~gnt};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_COUNTS; i++) count[i] <= '0;
      late <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTS; i++) begin
        if (!waiting[i]) begin
          count[i] <= '0;
          late[i]  <= 1'b0;
        end else begin
          if (count[i] != '1) count[i] <= count[i] + 1'b1;
          late[i] <= count[i] >= LIMIT[i*LIM_W+:LIM_W] - 1'b1;
        end
      end
    end
  end

  // Busy time and retirements of the current allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_q <= '0;
      gnt_q <= '0;
      active_q <= 1'b0;
      alloc_q <= 1'b0;
      retiring_q <= 1'b0;
      reent_ready_q <= 1'b0;
      rerun_q <= 1'b0;
      rerun_done <= 1'b0;
      granted <= '0;
      retired <= 1'b0;
      busy_count <= '0;
      over_limit <= 1'b0;
    end else begin
      rq_q <= rq;
      gnt_q <= gnt;
      active_q <= active;
      alloc_q <= alloc_en;
      retiring_q <= retiring;
      reent_ready_q <= reent_ready;
      rerun_q <= inv_way;
      if (alloc_en) rerun_done <= 1'b0;
      else if (restart_seen) rerun_done <= 1'b1;
      if (alloc_en) granted <= '0;
      else if (restart_seen) granted <= (granted & PORTS_KEPT) | gnt;
      else granted <= granted | gnt;
      if (alloc_en) retired <= 1'b0;
      else if (retiring) retired <= 1'b1;
      if (!active) busy_count <= '0;
      else if (busy_count != '1) busy_count <= busy_count + 1'b1;
      if (alloc_en) over_limit <= 1'b0;
      else if (|late || retries > RETRY_W'(LIM_RETRY)) over_limit <= 1'b1;
    end
  end

  // Memory ask of the flow, from its lookup result alone: a read line for a
  // miss that reads memory, and a write line for a victim that needs an
  // eviction-buffer entry or a device write that goes to memory
  logic full_q;
  logic exp_rd;
  logic exp_wr;
  logic res_rd;
  logic res_wr;
  logic res_fill;
  logic paid;
  logic asked_flow;
  logic [1:0] asks;
  logic mem_rd_q;
  logic mem_wr_q;
  logic vic_owed;
  logic snp_owed;

  assign res_fill = res_act == ACT_FILL || res_act == ACT_AT_FILL || res_act == ACT_STASH_FILL;
  assign res_rd = res_act == ACT_FILL || res_act == ACT_AT_FILL ||
      (res_act == ACT_DEV_RD && res_kind != RES_HIT) || (res_act == ACT_STASH_FILL && !full_q);
  assign res_wr = res_act == ACT_DEV_MEM || (res_fill && res_vic_valid && res_vic_evb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
      exp_rd <= 1'b0;
      exp_wr <= 1'b0;
      paid <= 1'b0;
      asked_flow <= 1'b0;
      asks <= '0;
      mem_rd_q <= 1'b0;
      mem_wr_q <= 1'b0;
      vic_owed <= 1'b0;
      snp_owed <= 1'b0;
    end else begin
      mem_rd_q <= mem_rd;
      mem_wr_q <= mem_wr;
      if (offer) full_q <= alloc_full;
      if (alloc_en) begin
        exp_rd <= 1'b0;
        exp_wr <= 1'b0;
        paid <= 1'b0;
        asked_flow <= 1'b0;
        asks <= '0;
        vic_owed <= 1'b0;
        snp_owed <= 1'b0;
      end else begin
        // A result starts a flow, or a wait with no work
        if (res_en) begin
          exp_rd <= !wait_kind && res_rd;
          exp_wr <= !wait_kind && res_wr;
          paid <= 1'b0;
          asked_flow <= 1'b0;
        end else if (gnt_mem) begin
          paid <= 1'b1;
        end
        if (rq_mem && !rq_q[2]) begin
          asked_flow <= 1'b1;
          if (asks != '1) asks <= asks + 1'b1;
        end

        // Victim work of a fill: its eviction-buffer line and its snoops
        if (res_en) vic_owed <= !wait_kind && res_fill && res_vic_valid && res_vic_evb;
        else if (gnt_commit) vic_owed <= 1'b0;
        if (res_en) snp_owed <= !wait_kind && start_snp;
        else if (snp_done_en) snp_owed <= 1'b0;
      end
    end
  end

  // Input rules of the entry. A proof assumes them, and a simulation checks
  // them against the neighbouring units.
  localparam NUM_RULES = 35;
  logic [NUM_RULES-1:0] rule;

  // Offer only an idle tracker, and allocate only the offer
  assign rule[0] = !(offer && active);
  assign rule[1] = !(alloc_en && !offer);

  // Grant only a raised request, since each port holds the request it chose
  assign rule[2] = !(|(gnt & ~rq));

  // Answer only a lookup in flight, re-enter only a ready tracker, and
  // re-chain a tracker that is ready or waits for an eviction-buffer write
  // or a way
  assign rule[3] = !(res_en && !look_pend);
  assign rule[4] = !(reent_take && !reent_ready);
  assign rule[5] = !(rechain && !reent_ready && !evb_waiting && !way_waiting);

  // Give every result a defined action, and a waiting result none
  assign rule[6] = !(res_en && res_act > ACT_AT_FILL);
  assign rule[7] = !(res_en && wait_kind && res_act != ACT_NONE && res_act != ACT_WAIT);

  // Snoop no core for a device read that misses, since no core holds the line
  assign rule[8] = !(res_en && res_act == ACT_DEV_RD && res_kind != RES_HIT && start_snp);

  // Pair kinds and actions as the pipeline does: a miss fills, and a set and
  // way result carries a maintenance or scrub action or none
  assign rule[9] = !(res_en && (res_kind == RES_MISS) != (res_act == ACT_FILL ||
      res_act == ACT_STASH_FILL || res_act == ACT_AT_FILL));
  assign rule[10] = !(res_en && (res_kind == RES_MNT) != (res_act == ACT_MNT_CLEAN ||
      res_act == ACT_MNT_INV || res_act == ACT_MNT_FLUSH || res_act == ACT_SCRUB ||
      (res_kind == RES_MNT && res_act == ACT_NONE)));

  // Cores answer only the snoops, data requests and lines they were sent
  assign rule[11] = !(snp_done_en && !snp_out);
  assign rule[12] = !(udat_event && !udat_expect);
  assign rule[13] = !(ack_en && !ack_expect);

  // Route core data by the entry's own flags, as the buffer does
  assign rule[14] = !(evb_wr_en && !udat_evb);
  assign rule[15] = !(wq_take_en && !(udat_arr && !udat_evb));
  assign rule[16] = !(buf_wr_en && !buf_wr_r && udat_evb);

  // Return a memory line only for an AR, and only to the places it was
  // offered. A line with an error never goes to the array.
  assign rule[17] = !(r_line && !ar_out);
  assign rule[18] = !(r_line && buf_wr_fwd && !fwd_ok);
  assign rule[19] = !(r_line && buf_wr_arr && (!arr_ok || buf_wr_err));

  // Release a buffer read only after data out took its line
  assign rule[20] = !(buf_release && !buf_out);
  assign rule[21] = !(buf_release && dout_owed && !dout_acc && !dout_seen);
  assign rule[22] = !(dout_acc && !dout_owed);

  // Report only the array writes and reads the entry asked for. Reads for
  // the requester also come from the pipeline, so a core read is not checked.
  assign rule[23] = !(wr_done_en && !arr_owed);
  assign rule[24] = !(d4_evb_en && !vrd_out);
  assign rule[25] = !(d4_scrub_en && !srd_out);
  assign rule[26] = !(d4_bad_en && !d4_core_en);
  assign rule[27] = !(mrg_done_en && !mrg_out);
  assign rule[28] = !(sdat_evb_en && !sevb_out);

  // Acknowledge a line read from the array only after the read returned
  assign rule[29] = !(ack_en && crd_out && !d4_core_en);

  // Give an atomic the atomic actions alone, send AT_DATA only to an entry
  // that expects it, and hand over an answer only when one is queued
  assign rule[30] = !(res_en && !wait_kind && ((res_act == ACT_AT_HIT ||
      res_act == ACT_AT_FILL) != at_op));
  assign rule[31] = !(at_in_en && !at_expect);
  assign rule[32] = !(ans_done_en && !ans_owed && !(mrg_done_en && at_op && !refetch_now));
  assign rule[33] = !(mrg_done_en && mrg_refetch && REFETCH == 0);
  assign rule[34] = !(active && ((ATOMICS == 0 && at_op) || (ATOMICS == 1 && !at_op)));

  logic limits_ok;
  assign limits_ok = !(|late) && retries <= RETRY_W'(LIM_RETRY) &&
      !(retry_now && retries >= RETRY_W'(LIM_RETRY));

  if (FORMAL != 0) begin : g_assume
    for (genvar r = 0; r < NUM_RULES; r++) begin : g_rule
      m_entry_rule :
      assume property (@(posedge clk) disable iff (!rst_n) rule[r]);
    end

    // Grant and answer within the stated limits
    if (LIMITS != 0) begin : g_limits
      m_entry_limits :
      assume property (@(posedge clk) disable iff (!rst_n) limits_ok);
    end
  end else begin : g_check
    // Check the rules as one property, which keeps the simulation fast
    a_entry_rules :
    assert property (@(posedge clk) disable iff (!rst_n) &rule)
    else $error("kl_fv_entry: input rules broken, %b", ~rule);
  end

  // Prove the safety properties apart from the bound, which keeps each proof
  // small. A simulation checks them all.
  if (FORMAL == 0 || LIMITS == 0) begin : g_safe
    // Retire only a busy entry, which then goes idle
    a_entry_retire_busy :
    assert property (@(posedge clk) disable iff (!rst_n) !rq_retire || active);

    a_entry_idle_after_retire :
    assert property (@(posedge clk) disable iff (!rst_n) !retiring_q || !active);

    // Become busy only by an allocation, and go idle only by a retirement
    a_entry_busy_from_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) !(active && !active_q) || alloc_q);

    a_entry_idle_from_retire :
    assert property (@(posedge clk) disable iff (!rst_n) !(active_q && !active) || retiring_q);

    a_entry_retire_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(retiring && retired));

    // Hold every request until its grant
    a_entry_request_held :
    assert property (@(posedge clk) disable iff (!rst_n) !(|(rq_q & ~gnt_q & ~rq)));

    // Send each message of a flow once: one response, snoop job, AR and
    // finish write per allocation
    a_entry_message_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(|(gnt & granted & PORTS_ONCE)));

    // Run again as a miss at most once per allocation
    a_entry_rerun_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(restart_seen && rerun_done));

    // Retire with no message or answer still owed to the entry
    a_entry_retire_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        !retiring || !(snp_out || ar_out || buf_out || arr_owed || vrd_out || srd_out ||
                       crd_out || mrg_out || sevb_out || udat_expect || ack_expect || look_pend ||
                       ans_owed));

    // Retire an atomic only after its AT_DATA and its one DATA_AT
    a_entry_at_after_opnd :
    assert property (@(posedge clk) disable iff (!rst_n) !(retiring && at_op && !opnd_seen));

    a_entry_at_answered :
    assert property (@(posedge clk) disable iff (!rst_n) !(retiring && at_op && !answered));

    a_entry_at_answer_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(answered && (ans_done_en || gnt_aerr)));

    // Never wait for a COMP_ACK on an atomic
    a_entry_at_no_ack :
    assert property (@(posedge clk) disable iff (!rst_n) !(at_op && ack_expect));

    // Ask for memory once per flow, and so at most twice with a re-run,
    // with the charge of the flow, and hold the charge until the grant
    a_entry_ask_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(rq_mem && !rq_q[2] && asked_flow));

    a_entry_ask_twice :
    assert property (@(posedge clk) disable iff (!rst_n) !(rq_mem && !rq_q[2] && asks == 2'd2));

    a_entry_ask_charge :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rq_mem || (mem_rd == exp_rd && mem_wr == exp_wr && (mem_rd || mem_wr)));

    a_entry_ask_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rq_q[2] && !gnt_q[2]) || (mem_rd == mem_rd_q && mem_wr == mem_wr_q));

    // Leave no flow that needs memory without its grant: not at retirement
    // and not at the next lookup result of a re-run
    a_entry_ask_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !((retiring || res_en) && (exp_rd || exp_wr) && !paid));

    a_entry_retire_no_ask :
    assert property (@(posedge clk) disable iff (!rst_n) !(retiring && rq_mem));

    // Let a device write that goes to memory into the eviction buffer only
    // after its grant
    a_entry_dev_commit_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rq_commit && final_act == ACT_DEV_MEM && !paid));

    // Reserve the eviction-buffer entry of such a write only after its grant
    a_entry_dev_ealloc_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rq_ealloc && final_act == ACT_DEV_MEM && !paid));

    // Release the victim line of a fill only, and only once every victim
    // snoop is answered and the victim's eviction-buffer entry is committed
    a_entry_vic_gone_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        !vic_gone || (active && (final_act == ACT_FILL || final_act == ACT_AT_FILL ||
                                 final_act == ACT_STASH_FILL)));

    a_entry_vic_gone_done :
    assert property (@(posedge clk) disable iff (!rst_n) !(vic_gone && (vic_owed || snp_owed)));
  end

  // Retire within the bound while the environment keeps to the limits
  if (FORMAL == 0 || LIMITS != 0) begin : g_bound
    a_entry_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(active && !over_limit && busy_count >= BUSY_W'(BOUND)))
    else $error("kl_fv_entry: busy for %0d cycles within the limits", busy_count);
  end

  // Covers serve the proof only
  if (FORMAL != 0) begin : g_cover
    // Show a retirement of every action, one after a retry, and one that takes
    // the whole bound
    for (genvar a = 0; a <= ACT_AT_FILL; a++) begin : g_act
      c_entry_retire_act :
      cover property (@(posedge clk) disable iff (!rst_n) retiring && final_act == ACT_W'(a));
    end

    c_entry_retire_retry :
    cover property (@(posedge clk) disable iff (!rst_n) retiring && retries != '0);

    c_entry_retire_late :
    cover property (@(posedge clk) disable iff (!rst_n) retiring && busy_count >= BUSY_W'(BOUND - 1));

    // Show a victim released while the ask waits, and asks of every charge
    c_entry_vic_gone_held :
    cover property (@(posedge clk) disable iff (!rst_n) vic_gone && rq_mem);

    for (genvar k = 1; k < 4; k++) begin : g_charge
      c_entry_ask_charge :
      cover property (@(posedge clk) disable iff (!rst_n) gnt_mem && {mem_rd, mem_wr} == 2'(k));
    end
  end

endmodule
