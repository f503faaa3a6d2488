// Tracker step machines

module kl_trk_step #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    active,
    run,
    retiring,
    restart,
    res_en,
    res_vic_evb,
    start_merge_full,
    start_merge_vic,
    act,
    own,
    full,
    upgrade_comp,
    vic_dirty,
    snp_complete,
    snp_quiet,
    snp_data,
    vic_quiet,
    vic_done,
    buf_quiet,
    arr_done,
    r_got,
    r_err,
    evb_have,
    evb_idx,
    f_ealloc,
    f_commit,
    mem_quiet,
    evb_free_valid,
    evb_free_idx,
    evb_free_err,
    mrg_done_en,
    mrg_refetch,
    mrg_stuck,
    sdat_evb_en,
    gnt_sdat,
    gnt_stc,
    buf_arr_go,
    commit_go,
    ealloc_go,
    comp_go,
    crd_go,
    vrd_go,
    hs_ack,
    ss_end,
    ms_done,
    f_sdat,
    sdat_to_evb,
    f_stc,
    stc_resp,
    st_fail
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Tracker state and lookup result
  input wire active;
  input wire run;
  input wire retiring;
  input wire restart;
  input wire res_en;
  input wire res_vic_evb;
  input wire start_merge_full;
  input wire start_merge_vic;
  input wire [ACT_W-1:0] act;
  input wire own;
  input wire full;
  input wire upgrade_comp;
  input wire vic_dirty;

  // Progress of the shared flow
  input wire snp_complete;
  input wire snp_quiet;
  input wire snp_data;
  input wire vic_quiet;
  input wire vic_done;
  input wire buf_quiet;
  input wire arr_done;
  input wire r_got;
  input wire r_err;
  input wire evb_have;
  input wire [EVB_W-1:0] evb_idx;
  input wire f_ealloc;
  input wire f_commit;
  input wire mem_quiet;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  input wire evb_free_err;
  input wire mrg_done_en;
  input wire mrg_refetch;
  input wire mrg_stuck;
  input wire sdat_evb_en;
  input wire gnt_sdat;
  input wire gnt_stc;

  // Requests raised in the shared flow
  output reg buf_arr_go;
  output reg commit_go;
  output reg ealloc_go;
  output reg comp_go;
  output reg crd_go;
  output reg vrd_go;

  // Step state
  output wire hs_ack;
  output wire ss_end;
  output reg ms_done;
  output reg f_sdat;
  output reg sdat_to_evb;
  output reg f_stc;
  output reg [1:0] stc_resp;
  output reg st_fail;

  // Steps of a snooped hit
  localparam HS_W = 2;
  localparam [HS_W-1:0] HS_SNOOP = 2'd0;
  localparam [HS_W-1:0] HS_WRITE = 2'd1;
  localparam [HS_W-1:0] HS_ANSWER = 2'd2;
  localparam [HS_W-1:0] HS_ACK = 2'd3;

  // Steps of a stash line operation
  localparam SS_W = 4;
  localparam [SS_W-1:0] SS_WAIT = 4'd0;
  localparam [SS_W-1:0] SS_CORE = 4'd1;
  localparam [SS_W-1:0] SS_MERGE = 4'd2;
  localparam [SS_W-1:0] SS_EVB = 4'd3;
  localparam [SS_W-1:0] SS_ANSWER = 4'd4;
  localparam [SS_W-1:0] SS_END = 4'd5;
  localparam [SS_W-1:0] SS_FAIL = 4'd6;
  localparam [SS_W-1:0] SS_EALLOC = 4'd7;
  localparam [SS_W-1:0] SS_BRESP = 4'd8;
  localparam [SS_W-1:0] SS_GRANT = 4'd9;

  // Steps of a clean
  localparam MS_W = 2;
  localparam [MS_W-1:0] MS_SNOOP = 2'd0;
  localparam [MS_W-1:0] MS_WRITE = 2'd1;
  localparam [MS_W-1:0] MS_EVICT = 2'd2;
  localparam [MS_W-1:0] MS_READ = 2'd3;

  reg [HS_W-1:0] hs_step;
  reg [SS_W-1:0] ss_step;
  reg [MS_W-1:0] ms_step;

  reg [HS_W-1:0] hs_next;
  reg [SS_W-1:0] ss_next;
  reg [MS_W-1:0] ms_next;
  reg ms_done_next;
  reg sdat_set;
  reg sdat_evb_set;
  reg stc_set;
  reg [1:0] stc_resp_next;
  reg fail_set;

  wire stash_hit = act == ACT_STASH_HIT;
  wire stash_fill = act == ACT_STASH_FILL;
  wire is_snoop = (act == ACT_SNP_SHARED) | (act == ACT_SNP_INV);
  wire dev_rd_hit = (act == ACT_DEV_RD) & own;

  assign hs_ack = hs_step == HS_ACK;
  assign ss_end = ss_step == SS_END;

  // A whole line with nothing to wait for goes straight to the array. The
  // victim's eviction-buffer flag comes last, because it settles late.
  wire merge_early = full & start_merge_full;
  wire merge_now = merge_early & ~(start_merge_vic & res_vic_evb);

  // Advance the step of the running action
  always @* begin
    hs_next = hs_step;
    ss_next = ss_step;
    ms_next = ms_step;
    ms_done_next = ms_done;
    sdat_set = 1'b0;
    sdat_evb_set = 1'b0;
    stc_set = 1'b0;
    stc_resp_next = stc_resp;
    fail_set = 1'b0;
    buf_arr_go = 1'b0;
    commit_go = 1'b0;
    ealloc_go = 1'b0;
    comp_go = 1'b0;
    crd_go = 1'b0;
    vrd_go = 1'b0;

    // Device write to memory. Its line enters the eviction buffer only once
    // its memory ask is granted, so a held class holds its writes there.
    if (run & (act == ACT_DEV_MEM)) begin
      case (ss_step)
        SS_WAIT:
        if (evb_have) begin
          sdat_set = 1'b1;
          sdat_evb_set = 1'b1;
          ss_next = SS_EVB;
        end
        SS_EVB:
        if (sdat_evb_en & mem_quiet) begin
          commit_go = 1'b1;
          ss_next   = SS_ANSWER;
        end else if (sdat_evb_en) begin
          ss_next = SS_GRANT;
        end
        SS_GRANT:
        if (mem_quiet) begin
          commit_go = 1'b1;
          ss_next   = SS_ANSWER;
        end
        SS_ANSWER:
        if (~f_commit) begin
          stc_set = 1'b1;
          stc_resp_next = STC_OKAY;
          ss_next = SS_END;
        end
        default: ss_next = SS_END;
      endcase
    end

    // Device write into the array
    if (run & (stash_hit | stash_fill)) begin
      case (ss_step)
        // Wait for the snoops, the victim and, for a partial miss, memory
        SS_WAIT:
        if (snp_complete & vic_done & (stash_hit | full | r_got)) begin
          if (stash_fill & ~full & r_err) begin
            fail_set = 1'b1;
            ss_next  = SS_FAIL;
          end else if (stash_fill ? ~full : (snp_data & ~full)) begin
            buf_arr_go = 1'b1;
            ss_next = SS_CORE;
          end else begin
            sdat_set = 1'b1;
            ss_next  = SS_MERGE;
          end
        end
        SS_CORE:
        if (buf_quiet & arr_done) begin
          sdat_set = 1'b1;
          ss_next  = SS_MERGE;
        end
        // A refetch answers nothing, because the request runs again
        SS_MERGE:
        if (mrg_done_en & mrg_refetch) begin
          ss_next = SS_END;
        end else if (mrg_done_en & mrg_stuck) begin
          fail_set = 1'b1;
          ss_next  = SS_FAIL;
        end else if (mrg_done_en & snp_quiet & vic_quiet) begin
          stc_set = 1'b1;
          ss_next = SS_END;
        end else if (mrg_done_en) begin
          ss_next = SS_ANSWER;
        end
        SS_ANSWER:
        if (snp_quiet & vic_quiet) begin
          stc_set = 1'b1;
          ss_next = SS_END;
        end

        // The merge read failed: send the device bytes to memory alone
        SS_FAIL:
        if (vic_quiet) begin
          ealloc_go = 1'b1;
          ss_next   = SS_EALLOC;
        end
        SS_EALLOC:
        if (evb_have) begin
          sdat_set = 1'b1;
          sdat_evb_set = 1'b1;
          ss_next = SS_EVB;
        end
        SS_EVB:
        if (sdat_evb_en) begin
          commit_go = 1'b1;
          ss_next   = SS_BRESP;
        end
        SS_BRESP:
        if (~f_commit & evb_free_valid & (evb_free_idx == evb_idx)) begin
          stc_set = 1'b1;
          stc_resp_next = evb_free_err ? STC_SLVERR : STC_OKAY;
          ss_next = SS_END;
        end
        default: ss_next = SS_END;
      endcase
    end

    // Snooped hit: store dirty data, then answer
    if (run & (is_snoop | dev_rd_hit)) begin
      case (hs_step)
        HS_SNOOP:
        if (snp_complete) begin
          buf_arr_go = snp_data;
          hs_next = snp_data ? HS_WRITE : HS_ANSWER;
        end
        HS_WRITE: if (buf_quiet & arr_done) hs_next = HS_ANSWER;
        HS_ANSWER: begin
          comp_go = upgrade_comp;
          crd_go  = ~upgrade_comp;
          hs_next = HS_ACK;
        end
        default:  hs_next = HS_ACK;
      endcase
    end

    // Clean: store returned data in the array, then copy the line to the
    // eviction buffer when it was dirty
    if (run & (act == ACT_MNT_CLEAN) & ~ms_done) begin
      case (ms_step)
        MS_SNOOP:
        if (snp_complete) begin
          buf_arr_go = snp_data;
          ms_next = snp_data ? MS_WRITE : MS_EVICT;
        end
        MS_WRITE: if (buf_quiet & arr_done) ms_next = MS_EVICT;
        MS_EVICT: begin
          if (vic_dirty | snp_data) begin
            ealloc_go = 1'b1;
            ms_next   = MS_READ;
          end else begin
            ms_done_next = 1'b1;
          end
        end
        default:
        if (evb_have & ~f_ealloc) begin
          vrd_go = 1'b1;
          ms_done_next = 1'b1;
        end
      endcase
    end
  end

  // Step registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_step <= HS_SNOOP;
      ss_step <= SS_WAIT;
      ms_step <= MS_SNOOP;
      ms_done <= 1'b0;
      f_sdat <= 1'b0;
      sdat_to_evb <= 1'b0;
      f_stc <= 1'b0;
      stc_resp <= STC_OKAY;
      st_fail <= 1'b0;
    end else if (~active | retiring | restart) begin
      hs_step <= HS_SNOOP;
      ss_step <= SS_WAIT;
      ms_step <= MS_SNOOP;
      ms_done <= 1'b0;
      f_sdat <= 1'b0;
      f_stc <= 1'b0;
      stc_resp <= STC_OKAY;
      st_fail <= 1'b0;
    end else if (res_en) begin
      hs_step <= HS_SNOOP;
      ms_step <= MS_SNOOP;
      ms_done <= 1'b0;

      f_sdat <= merge_now;
      sdat_to_evb <= 1'b0;
      ss_step <= merge_now ? SS_MERGE : SS_WAIT;
    end else begin
      hs_step <= hs_next;
      ss_step <= ss_next;
      ms_step <= ms_next;
      ms_done <= ms_done_next;
      if (sdat_set) begin
        f_sdat <= 1'b1;
        sdat_to_evb <= sdat_evb_set;
      end else if (gnt_sdat) begin
        f_sdat <= 1'b0;
      end
      if (stc_set) begin
        f_stc <= 1'b1;
        stc_resp <= stc_resp_next;
      end else if (gnt_stc) begin
        f_stc <= 1'b0;
      end
      if (fail_set) st_fail <= 1'b1;
    end
  end

endmodule
