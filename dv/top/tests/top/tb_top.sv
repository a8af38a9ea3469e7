// Top-level scenarios of cw_toe

module tb_top;
  import cw_pkg::*;
  import cw_tb_pkg::*;
  import cw_top_model_pkg::*;

  `include "cw_top_bench.svh"

  `include "top_rw.svh"
  `include "top_random.svh"
  `include "top_reset.svh"
  `include "top_corpus.svh"
  `include "top_perf.svh"
  `include "top_ordering.svh"
  `include "top_tail_loss.svh"
  `include "top_late_ack.svh"
  `include "top_acks.svh"
  `include "top_digest_retry.svh"
  `include "top_dataout_digest.svh"
  `include "top_axi_error.svh"
  `include "top_drain_error.svh"
  `include "top_backend_enable.svh"
  `include "top_latency_mid.svh"
  `include "top_tcp_limits.svh"
  `include "top_command_pair.svh"
  `include "top_cq_reset.svh"
  `include "top_quiesce.svh"

  // Pick the scenario from the run line
  initial begin : main
    string scenario;
    scenario = "rw";
    void'($value$plusargs("scenario=%s", scenario));
    $display("tb_top: scenario %s", scenario);
    case (scenario)
      "rw": scenario_rw();
      "random": scenario_random();
      "reset": scenario_reset();
      "corpus": scenario_corpus();
      "perf": scenario_perf();
      "ordering": scenario_ordering();
      "tail_loss": scenario_tail_loss();
      "late_ack": scenario_late_ack();
      "acks": scenario_acks();
      "digest_retry": scenario_digest_retry();
      "dataout_digest": scenario_dataout_digest();
      "axi_error": scenario_axi_error();
      "drain_error": scenario_drain_error();
      "backend_enable": scenario_backend_enable();
      "latency_mid": scenario_latency_mid();
      "tcp_limits": scenario_tcp_limits();
      "command_pair": scenario_command_pair();
      "cq_reset": scenario_cq_reset();
      "quiesce": scenario_quiesce();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    // A scenario ends the run with $finish, which takes effect at the end of this time step
    repeat (2) @(posedge clk);
    $fatal(1, "scenario %s returned without a verdict", scenario);
  end
endmodule
