// Loimaa-MC random tests and test list

package lmc_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;
  import lmc_ordering_tests_pkg::*;
  import lmc_system_tests_pkg::*;
  import lmc_config_tests_pkg::*;
  import lmc_maintenance_tests_pkg::*;
  import lmc_timing_tests_pkg::*;
  import lmc_conformance_tests_pkg::*;
  import lmc_reconfig_tests_pkg::*;
  import lmc_target_tests_pkg::*;
  import lmc_policy_tests_pkg::*;
  import lmc_bank_policy_tests_pkg::*;
  import lmc_power_switch_tests_pkg::*;
  import lmc_power_window_tests_pkg::*;
  import lmc_admission_tests_pkg::*;
  import lmc_dram_rule_tests_pkg::*;
  import lmc_wait_bound_tests_pkg::*;

  // Random mixed traffic with backpressure
  class test_random extends lmc_test;
    int unsigned layers;
    bit          merged;
    bit          half_rate;
    bit          in_order;

    function new(input int unsigned layers, input bit merged, input bit half_rate = 1'b0,
                 input bit in_order = 1'b0);
      this.layers    = layers;
      this.merged    = merged;
      this.half_rate = half_rate;
      this.in_order  = in_order;
    endfunction

    virtual task run();
      int bursts;
      if (!$value$plusargs("bursts=%d", bursts)) begin
        bursts = 3000;
      end
      configure(layers, merged, half_rate);
      env.cfg.in_order = in_order;
      env.boot();
      env.traffic.window_lines   = 512;
      env.traffic.hot_percent    = 25;
      env.traffic.beyond_percent = 1;
      random_traffic(bursts);
      env.finish();
    endtask
  endclass

  function automatic lmc_test lmc_test_factory(input string name);
    test_random random_test;
    case (name)
      "random_indep4": begin
        random_test = new(4, 1'b0);
        return random_test;
      end
      "random_indep8": begin
        random_test = new(8, 1'b0);
        return random_test;
      end
      "random_merged4": begin
        random_test = new(4, 1'b1);
        return random_test;
      end
      "random_merged8": begin
        random_test = new(8, 1'b1);
        return random_test;
      end
      "random_indep2_half": begin
        random_test = new(2, 1'b0, 1'b1);
        return random_test;
      end
      "random_merged4_half": begin
        random_test = new(4, 1'b1, 1'b1);
        return random_test;
      end
      "random_indep4_in_order": begin
        random_test = new(4, 1'b0, 1'b0, 1'b1);
        return random_test;
      end
      "ordering_read_after_b": begin
        test_read_after_b test = new();
        return test;
      end
      "ordering_overlap": begin
        test_overlap test = new();
        return test;
      end
      "ordering_merge_partial": begin
        test_merge_partial test = new();
        return test;
      end
      "ordering_forward_unstrobed": begin
        test_forward_unstrobed test = new();
        return test;
      end
      "ordering_many_ids": begin
        test_many_ids test = new();
        return test;
      end
      "decerr_capacity": begin
        test_decerr test = new();
        return test;
      end
      "exclusive_okay": begin
        test_exclusive test = new();
        return test;
      end
      "ordering_partial_merge_at_issue": begin
        test_partial_merge_at_issue test = new();
        return test;
      end
      "ordering_pinned_fill": begin
        test_pinned_fill test = new();
        return test;
      end
      "ordering_narrow_write_read": begin
        test_narrow_write_read test = new();
        return test;
      end
      "ordering_fill_during_drain": begin
        test_fill_during_drain test = new();
        return test;
      end
      "ecc_dbe_in_rmw": begin
        test_ecc_dbe_in_rmw test = new();
        return test;
      end
      "ecc_read_reports": begin
        test_ecc_read_reports test = new();
        return test;
      end
      "slot_turnaround_last_slot": begin
        test_turnaround_last_slot test = new();
        return test;
      end
      "sched_write_stream_age_cap": begin
        test_write_stream_age_cap test = new();
        return test;
      end
      "sched_refresh_age_cap": begin
        test_refresh_age_cap test = new();
        return test;
      end
      "phy_spurious_valid": begin
        test_phy_spurious_valid test = new();
        return test;
      end
      "phy_missing_beat": begin
        test_phy_missing_beat test = new();
        return test;
      end
      "reset_core_mid_traffic": begin
        test_reset_core test = new();
        return test;
      end
      "reset_apb_mid_traffic": begin
        test_reset_apb test = new();
        return test;
      end
      "scoreboard_self_check": begin
        test_scoreboard_self_check test = new();
        return test;
      end
      "perf_slot_use": begin
        test_slot_use test = new();
        return test;
      end
      "perf_read_latency": begin
        test_read_latency test = new();
        return test;
      end
      "commit_sched_fields": begin
        test_commit_sched_fields test = new();
        return test;
      end
      "commit_addr_map": begin
        test_commit_addr_map test = new();
        return test;
      end
      "phy_retrain_mid_traffic": begin
        test_phy_retrain test = new();
        return test;
      end
      "refresh_temperature_rate": begin
        test_refresh_temperature test = new();
        return test;
      end
      "refresh_reenable_debt": begin
        test_refresh_reenable test = new();
        return test;
      end
      "refresh_debt_forced_chain": begin
        test_refresh_forced_chain test = new();
        return test;
      end
      "scrub_under_traffic": begin
        test_scrub_under_traffic test = new();
        return test;
      end
      "scrub_poison_pattern": begin
        test_scrub_under_traffic test = new(1'b1);
        return test;
      end
      "power_down_self_refresh": begin
        test_power_down_self_refresh test = new();
        return test;
      end
      "refresh_all_bank_mode": begin
        test_refresh_all_bank test = new();
        return test;
      end
      "error_log_overflow": begin
        test_error_log_overflow test = new();
        return test;
      end
      "timing_exact_pairs": begin
        test_timing_exact test = new();
        return test;
      end
      "queue_outstanding_64_64": begin
        test_queue_full_both test = new();
        return test;
      end
      "counters_occupancy_slots": begin
        test_counters_occupancy_slots test = new();
        return test;
      end
      "counters_errors_interrupts": begin
        test_counters_interrupts test = new();
        return test;
      end
      "reset_each_domain_first_cycle": begin
        test_reset_domains test = new();
        return test;
      end
      "ordering_partial_at_selection": begin
        test_partial_at_selection test = new();
        return test;
      end
      "queue_pinned_forward_free": begin
        test_pinned_forward_free test = new();
        return test;
      end
      "perf_slot_use_merged4": begin
        test_slot_use_merged test = new();
        return test;
      end
      "queue_held_direction": begin
        test_queue_held_direction test = new();
        return test;
      end
      "sched_forced_refresh_late_qos": begin
        test_forced_refresh_late_qos test = new();
        return test;
      end
      "sched_hot_row_merged": begin
        test_hot_row test = new(1'b0);
        return test;
      end
      "sched_idle_close_fast_path": begin
        test_idle_close_fast_path test = new();
        return test;
      end
      "sched_hot_row_bank_misses": begin
        test_hot_row test = new(1'b1);
        return test;
      end
      "sched_hit_conflict_classes": begin
        test_hit_conflict_classes test = new();
        return test;
      end
      "sched_fill_conflict_sweep": begin
        test_fill_conflict_sweep test = new();
        return test;
      end
      "sched_hit_limit_arrival": begin
        test_hit_limit_arrival test = new();
          return test;
        end
      "sched_hot_row_bank_misses_org": begin
        test_hot_row test = new(1'b1, 1'b1);
        return test;
      end
      default: begin
        lmc_test test;
        test = lmc_target_test_factory(name);
        if (test == null) test = lmc_power_switch_test_factory(name);
        if (test == null) test = lmc_power_window_test_factory(name);
        if (test == null) test = lmc_admission_test_factory(name);
        if (test == null) test = lmc_dram_rule_test_factory(name);
        if (test == null) test = lmc_wait_bound_test_factory(name);

        // Take name_seedN as name, so that the list can run a test under further seeds
        for (int cut = name.len() - 6; (test == null) && (cut > 0); cut--) begin
          if (name.substr(cut, cut + 4) == "_seed") test = lmc_test_factory(name.substr(0, cut - 1));
        end
        return test;
      end
    endcase
  endfunction

endpackage
