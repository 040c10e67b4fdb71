// Every top-level test package behind one run task, so that one build serves them all.
package abt_top_all_tests_pkg;
  import abt_tb_pkg::*;

  // The names are those of each package's own run task. A name missing here falls through to
  // the link package, which fails it as unknown.
  task automatic run(abt_env env, string name);
    case (name)
      "retrain_rate_down", "retrain_rate_up", "retrain_capture", "snap_corrupt",
          "snap_window_busy", "clip_burst", "cable_swap", "restore_recheck", "thp_commit_race",
          "retrain_trained", "mse_jump", "mse_step", "retrain_sweep", "restore_stop", "jump_stop",
          "jump_thaw", "snap_stale", "wander_lift", "tx_peak":
      abt_top_corner_tests_pkg::run(env, name);
      "parts_link", "parts_change": abt_top_partition_tests_pkg::run(env, name);
      "gear_write", "capture_in_gear", "agc_window", "freeze_hold", "refill", "freeze_rate":
      abt_top_review_tests_pkg::run(env, name);
      "spec_restore_request", "spec_mode_change", "spec_snap_valid", "spec_commands",
          "spec_capture_rules", "spec_freeze_rules", "spec_check_freeze_limit", "spec_stop_rules",
          "spec_training_modes", "spec_irq_rules", "spec_announce", "spec_capture_tail",
          "spec_slave_proceed", "spec_window_rules":
      abt_top_spec_tests_pkg::run(env, name);
      default: abt_top_tests_pkg::run(env, name);
    endcase
  endtask
endpackage
