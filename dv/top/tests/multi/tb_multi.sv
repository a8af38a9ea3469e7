// Scenarios with many connections and sessions

module tb_multi;
  import cw_pkg::*;
  import cw_tb_pkg::*;
  import cw_top_model_pkg::*;

  `include "cw_top_bench.svh"

  `include "multi_sessions.svh"
  `include "multi_many.svh"
  `include "multi_table.svh"
  `include "multi_wrap.svh"
  `include "multi_ordering.svh"
  `include "multi_idle.svh"
  `include "multi_rate.svh"
  `include "multi_power.svh"
  `include "multi_ack.svh"
  `include "multi_line_rate.svh"
  `include "multi_receive_rate.svh"
  `include "multi_receive_stall.svh"
  `include "multi_receive_mix.svh"
  `include "multi_flood.svh"
  `include "multi_login_queue.svh"
  `include "multi_event_queue.svh"
  `include "multi_event_backlog.svh"
  `include "multi_exception_queue.svh"

  // Pick the scenario from the run line
  initial begin : main
    string scenario;
    scenario = "many";
    void'($value$plusargs("scenario=%s", scenario));
    $display("tb_multi: scenario %s", scenario);
    case (scenario)
      "many": scenario_many();
      "table_load": scenario_table_load();
      "table_pair": scenario_table_pair();
      "table_random": scenario_table_random();
      "cmdsn_wrap": scenario_cmdsn_wrap();
      "ordering": scenario_ordering();
      "idle_sessions": scenario_idle_sessions();
      "throughput": scenario_throughput();
      "command_rate": scenario_command_rate();
      "power": scenario_power();
      "delayed_ack": scenario_delayed_ack();
      "line_rate": scenario_line_rate();
      "ping_rate": scenario_ping_rate();
      "receive_rate": scenario_receive_rate();
      "receive_stall": scenario_receive_stall();
      "receive_mix": scenario_receive_mix();
      "flood": scenario_flood();
      "login_queue": scenario_login_queue();
      "event_queue": scenario_event_queue();
      "event_backlog": scenario_event_backlog();
      "exception_queue": scenario_exception_queue();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    // A scenario ends the run with $finish, which takes effect at the end of this time step
    repeat (2) @(posedge clk);
    $fatal(1, "scenario %s returned without a verdict", scenario);
  end
endmodule
