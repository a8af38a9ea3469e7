// Top-level error recovery scenarios of cw_toe

module tb_erl;
  import cw_pkg::*;
  import cw_tb_pkg::*;
  import cw_top_model_pkg::*;

  `include "cw_top_bench.svh"

  `include "erl_common.svh"
  `include "erl_digest.svh"
  `include "erl_snack.svh"
  `include "erl_credit.svh"
  `include "erl_header.svh"
  `include "erl_level2.svh"
  `include "erl_review.svh"
  `include "erl_storage.svh"
  `include "erl_random.svh"
  `include "erl_retain.svh"
  `include "erl_write.svh"
  `include "erl_rebase.svh"
  `include "erl_window.svh"
  `include "erl_stop.svh"
  `include "erl_abort.svh"
  `include "erl_share.svh"
  `include "erl_small.svh"
  `include "erl_flood.svh"
  `include "erl_fw_error.svh"
  `include "erl_itt.svh"
  `include "erl_itt_set.svh"
  `include "multi_login_queue.svh"
  `include "multi_exception_queue.svh"
  `include "erl_exception_queue.svh"
  `include "erl_immediate_digest.svh"

  // Pick the scenario from the run line
  initial begin : main
    string scenario;
    scenario = "datain_digest";
    void'($value$plusargs("scenario=%s", scenario));
    $display("tb_erl: scenario %s", scenario);
    case (scenario)
      "datain_digest": scenario_datain_digest();
      "dataout_digest": scenario_dataout_digest();
      "dataout_gap": scenario_dataout_gap();
      "command_retry": scenario_command_retry();
      "status_snack": scenario_status_snack();
      "r2t_snack": scenario_r2t_snack();
      "dataack": scenario_dataack();
      "snack_gone": scenario_snack_gone();
      "credit_deadlock": scenario_credit_deadlock();
      "control_slots": scenario_control_slots();
      "header_digest": scenario_header_digest();
      "drop": scenario_drop();
      "header_digest_in": scenario_header_digest_in();
      "immediate_ping": scenario_immediate_ping();
      "drop_reuse": scenario_drop_reuse();
      "backend_reset": scenario_backend_reset();
      "ping_reserved": scenario_ping_reserved();
      "immediate_reserve": scenario_immediate_reserve();
      "reassign_full": scenario_reassign_full();
      "drop_text": scenario_drop_text();
      "reject_snack": scenario_reject_snack();
      "login_data": scenario_login_data();
      "too_long": scenario_too_long();
      "random": scenario_random();
      "retain": scenario_retain();
      "write_shuffle": scenario_write_shuffle();
      "write_shuffle_random": scenario_write_shuffle_random();
      "forbidden_unsolicited": scenario_forbidden_unsolicited();
      "r2t_window": scenario_r2t_window();
      "dataout_digest_burst": scenario_dataout_digest_burst();
      "reassign_segment": scenario_reassign_segment();
      "read_residual": scenario_read_residual();
      "quota_overbook": scenario_quota_overbook();
      "quota_exact": scenario_quota_exact();
      "idle_sessions": scenario_idle_sessions();
      "window_check_selftest": scenario_window_check_selftest();
      "ping_each_conn": scenario_ping_each_conn();
      "ping_old_expstatsn": scenario_ping_old_expstatsn();
      "window_first": scenario_window_first();
      "session_reuse": scenario_session_reuse();
      "stop_frames": scenario_stop_frames();
      "index_reuse": scenario_index_reuse();
      "ring_two_slots": scenario_ring_two_slots();
      "session_abort": scenario_session_abort();
      "share_mcs": scenario_share_mcs();
      "share_churn": scenario_share_churn();
      "share_staggered": scenario_share_staggered();
      "share_idle_start": scenario_share_idle_start();
      "small_records": scenario_small_records();
      "small_digest0": scenario_small_digest0();
      "small_residual": scenario_small_residual();
      "flood_drop": scenario_flood_drop();
      "flood_logout": scenario_flood_logout();
      "flood_snack": scenario_flood_snack();
      "flood_session_abort": scenario_flood_session_abort();
      "flood_digest": scenario_flood_digest();
      "fw_read_error": scenario_fw_read_error();
      "itt_share": scenario_itt_share();
      "itt_set": scenario_itt_set();
      "itt_set_timing": scenario_itt_set_timing();
      "exception_queue_drop": scenario_exception_queue_drop();
      "immediate_digest": scenario_immediate_digest();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    // A scenario ends the run with $finish, which takes effect at the end of this time step
    repeat (2) @(posedge clk);
    $fatal(1, "scenario %s returned without a verdict", scenario);
  end
endmodule
