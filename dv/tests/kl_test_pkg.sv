// Top-level tests

package kl_test_pkg;
  import kl_ref_pkg::*;
  import kl_tb_pkg::*;

  `include "kl_msg.vh"
  `include "kl_regmap.vh"
  `include "kl_err_defs.vh"

  localparam int LINE_BITS = 512;

  `include "kl_test_base.svh"
  `include "kl_tests_basic.svh"
  `include "kl_tests_race.svh"
  `include "kl_tests_apb.svh"
  `include "kl_tests_perf.svh"
  `include "kl_tests_loop.svh"
  `include "kl_tests_cex.svh"
  `include "kl_tests_ded.svh"
  `include "kl_tests_stash.svh"
  `include "kl_mnt_seq.svh"
  `include "kl_tests_mnt.svh"
  `include "kl_tests_stash_slice.svh"
  `include "kl_tests_mnt_smoke.svh"
  `include "kl_tests_miss.svh"
  `include "kl_tests_fill.svh"
  `include "kl_tests_cover.svh"
  `include "kl_tests_wr_error.svh"
  `include "kl_tests_stress.svh"
  `include "kl_tests_corner.svh"
  `include "kl_tests_atomic.svh"
  `include "kl_tests_at_refetch.svh"
  `include "kl_tests_at_gaps.svh"
  `include "kl_tests_at_meet.svh"
  `include "kl_tests_at_cross.svh"
  `include "kl_tests_mbw_perf.svh"
  `include "kl_tests_mbw.svh"
  `include "kl_tests_bound.svh"

  // Test selection by name
  function automatic kl_test_base kl_make_test(string name);
    kl_test_base test;
    case (name)
      "smoke": begin
        kl_test_smoke t = new();
        test = t;
      end
      "hit_latency": begin
        kl_test_hit_latency t = new();
        test = t;
      end
      "random": begin
        kl_test_random t = new();
        test = t;
      end
      "backpressure": begin
        kl_test_backpressure t = new();
        test = t;
      end
      "min_credits": begin
        kl_test_min_credits t = new();
        test = t;
      end
      "mem_error": begin
        kl_test_mem_error t = new();
        test = t;
      end
      "dirty_victims": begin
        kl_test_dirty_victims t = new();
        test = t;
      end
      "reset_mid": begin
        kl_test_reset_mid t = new();
        test = t;
      end
      "narrow_random": begin
        kl_test_narrow_random t = new();
        test = t;
      end
      "narrow_mask": begin
        kl_test_narrow_mask t = new();
        test = t;
      end
      "same_set_race": begin
        kl_test_same_set_race t = new();
        test = t;
      end
      "upgrade_race": begin
        kl_test_upgrade_race t = new();
        test = t;
      end
      "backinv_upgrade": begin
        kl_test_backinv_upgrade t = new();
        test = t;
      end
      "fill_error": begin
        kl_test_fill_error t = new();
        test = t;
      end
      "mask_shrink": begin
        kl_test_mask_shrink t = new();
        test = t;
      end
      "apb_reset": begin
        kl_test_apb_reset t = new();
        test = t;
      end
      "stash_stream": begin
        kl_test_stash_stream t = new();
        test = t;
      end
      "stash_slice": begin
        kl_test_stash_slice t = new();
        test = t;
      end
      "apb": begin
        kl_test_apb t = new();
        test = t;
      end
      "hit_bandwidth": begin
        kl_test_hit_bandwidth t = new();
        test = t;
      end
      "hit_isolation": begin
        kl_test_hit_isolation t = new();
        test = t;
      end
      "miss_throughput": begin
        kl_test_miss_throughput t = new();
        test = t;
      end
      "evict_throughput": begin
        kl_test_evict_throughput t = new();
        test = t;
      end
      "dir_states": begin
        kl_test_dir_states t = new();
        test = t;
      end
      "errlog_kinds": begin
        kl_test_errlog_kinds t = new();
        test = t;
      end
      "clean_write_error": begin
        kl_test_clean_write_error t = new();
        test = t;
      end
      "device_write_error": begin
        kl_test_device_write_error t = new();
        test = t;
      end
      "mnt_mem_error": begin
        kl_test_mnt_mem_error t = new();
        test = t;
      end
      "quota_classes": begin
        kl_test_quota_classes t = new();
        test = t;
      end
      "proto_slice_id": begin
        kl_test_proto_slice_id t = new();
        test = t;
      end
      "miss_fwd_victim": begin
        kl_test_miss_fwd_victim t = new();
        test = t;
      end
      "miss_retire_gap": begin
        kl_test_miss_retire_gap t = new();
        test = t;
      end
      "miss_backinv_retire": begin
        kl_test_miss_backinv_retire t = new();
        test = t;
      end
      "miss_pool_full": begin
        kl_test_miss_pool_full t = new();
        test = t;
      end
      "fill_beat_error": begin
        kl_test_fill_beat_error t = new();
        test = t;
      end
      "fill_bank_busy": begin
        kl_test_fill_bank_busy t = new();
        test = t;
      end
      "fill_fwd_refused": begin
        kl_test_fill_fwd_refused t = new();
        test = t;
      end
      "miss_fwd_bound": begin
        kl_test_miss_fwd_bound t = new();
        test = t;
      end
      "miss_fwd_gap": begin
        kl_test_miss_fwd_gap t = new();
        test = t;
      end
      "miss_fwd_saturated": begin
        kl_test_miss_fwd_saturated t = new();
        test = t;
      end
      "loop_trace": begin
        kl_test_loop_trace t = new();
        test = t;
      end
      "loop_plain": begin
        kl_test_loop_plain t = new();
        test = t;
      end
      "loop_after_stream": begin
        kl_test_loop_after_stream t = new();
        test = t;
      end
      "chain_after_evict": begin
        kl_test_chain_after_evict t = new();
        test = t;
      end
      "two_chains": begin
        kl_test_two_chains t = new();
        test = t;
      end
      "victim_while_waiting": begin
        kl_test_victim_while_waiting t = new();
        test = t;
      end
      "evict_then_read": begin
        kl_test_evict_then_read t = new();
        test = t;
      end
      "chain_window": begin
        kl_test_chain_window t = new();
        test = t;
      end
      "evb_window": begin
        kl_test_evb_window t = new();
        test = t;
      end
      "noway_window": begin
        kl_test_noway_window t = new();
        test = t;
      end
      "finish_window": begin
        kl_test_finish_window t = new();
        test = t;
      end
      "ded_dirty_victim": begin
        kl_test_ded_dirty_victim t = new();
        test = t;
      end
      "ded_hit": begin
        kl_test_ded_hit t = new();
        test = t;
      end
      "stash_flag": begin
        kl_test_stash_flag t = new();
        test = t;
      end
      "stash_partial": begin
        kl_test_stash_partial t = new();
        test = t;
      end
      "stash_poison": begin
        kl_test_stash_poison t = new();
        test = t;
      end
      "epoch_leader": begin
        kl_test_epoch_leader t = new();
        test = t;
      end
      "stash_read_fail": begin
        kl_test_stash_read_fail t = new();
        test = t;
      end
      "stash_merge_fail": begin
        kl_test_stash_merge_fail t = new();
        test = t;
      end
      "stash_bad_burst": begin
        kl_test_stash_bad_burst t = new();
        test = t;
      end
      "stash_noalloc": begin
        kl_test_stash_noalloc t = new();
        test = t;
      end
      "stash_one_way": begin
        kl_test_stash_one_way t = new();
        test = t;
      end
      "stash_race": begin
        kl_test_stash_race t = new();
        test = t;
      end
      "stash_random": begin
        kl_test_stash_random t = new();
        test = t;
      end
      "stash_backpressure": begin
        kl_test_stash_backpressure t = new();
        test = t;
      end
      "stash_mem_error": begin
        kl_test_stash_mem_error t = new();
        test = t;
      end
      "stash_reset": begin
        kl_test_stash_reset t = new();
        test = t;
      end
      "stash_hol": begin
        kl_test_stash_hol t = new();
        test = t;
      end
      "stash_throughput": begin
        kl_test_stash_throughput t = new();
        test = t;
      end
      "errlog_resp": begin
        kl_test_errlog_resp t = new();
        test = t;
      end
      "mnt_regs": begin
        kl_test_mnt_regs t = new();
        test = t;
      end
      "mnt_sw_owned": begin
        kl_test_mnt_sw_owned t = new();
        test = t;
      end
      "mnt_range_inflight": begin
        kl_test_mnt_range_inflight t = new();
        test = t;
      end
      "mnt_clean_m": begin
        kl_test_mnt_clean_m t = new();
        test = t;
      end
      "mnt_inv_dirty": begin
        kl_test_mnt_inv_dirty t = new();
        test = t;
      end
      "mnt_inv_all": begin
        kl_test_mnt_inv_all t = new();
        test = t;
      end
      "mnt_all_random": begin
        kl_test_mnt_all_random t = new();
        test = t;
      end
      "mnt_done_wait": begin
        kl_test_mnt_done_wait t = new();
        test = t;
      end
      "mnt_evb_victim": begin
        kl_test_mnt_evb_victim t = new();
        test = t;
      end
      "mnt_reset": begin
        kl_test_mnt_reset t = new();
        test = t;
      end
      "mnt_late_victim": begin
        kl_test_mnt_late_victim t = new();
        test = t;
      end
      "mnt_done_bound": begin
        kl_test_mnt_done_bound t = new();
        test = t;
      end
      "mnt_ded_flush": begin
        kl_test_mnt_ded_flush t = new();
        test = t;
      end
      "scrub_ecc": begin
        kl_test_scrub_ecc t = new();
        test = t;
      end
      "scrub_tag": begin
        kl_test_scrub_tag t = new();
        test = t;
      end
      "tag_lookup": begin
        kl_test_tag_lookup t = new();
        test = t;
      end
      "scrub_owned": begin
        kl_test_scrub_owned t = new();
        test = t;
      end
      "mnt_flush_cycles": begin
        kl_test_mnt_flush_cycles t = new();
        test = t;
      end
      "mnt_flush_scrub": begin
        kl_test_mnt_flush_scrub t = new();
        test = t;
      end
      "mnt_smoke": begin
        kl_test_mnt_smoke t = new();
        test = t;
      end
      "scrub_smoke": begin
        kl_test_scrub_smoke t = new();
        test = t;
      end
      "mnt_traffic": begin
        kl_test_mnt_traffic t = new();
        test = t;
      end
      "mnt_flush_slice": begin
        kl_test_mnt_flush_slice t = new();
        test = t;
      end
      "stress": begin
        kl_test_stress t = new();
        test = t;
      end
      "epoch_fill": begin
        kl_test_epoch_fill t = new();
        test = t;
      end
      "evb_device": begin
        kl_test_evb_device t = new();
        test = t;
      end
      "mnt_range_chained": begin
        kl_test_mnt_range_chained t = new();
        test = t;
      end
      "stress_reset": begin
        kl_test_stress_reset t = new();
        test = t;
      end
      "victim_chain": begin
        kl_test_victim_chain t = new();
        test = t;
      end
      default: begin
        test = kl_make_at_test(name);
        if (test == null) test = kl_make_refetch_test(name);
      end
    endcase
    if (test == null) test = kl_make_at_gap_test(name);
    if (test == null) test = kl_make_at_meet_test(name);
    if (test == null) test = kl_make_at_cross_test(name);
    if (test == null) test = kl_make_mbw_perf_test(name);
    if (test == null) test = kl_make_mbw_test(name);
    if (test == null) test = kl_make_bound_test(name);
    if (test != null) test.name = name;
    return test;
  endfunction
endpackage
