// Quiesce and reset rounds of cw_toe

module tb_quiesce;
  import cw_pkg::*;
  import cw_tb_pkg::*;
  import cw_top_model_pkg::*;

  `include "cw_top_bench.svh"

  `include "quiesce_monitor.svh"
  `include "quiesce_rounds.svh"

  // Pick the scenario from the run line
  initial begin : main
    string scenario;
    scenario = "quiesce";
    void'($value$plusargs("scenario=%s", scenario));
    $display("tb_quiesce: scenario %s", scenario);
    case (scenario)
      "quiesce": scenario_quiesce();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    // A scenario ends the run with $finish, which takes effect at the end of this time step
    repeat (2) @(posedge clk);
    $fatal(1, "scenario %s returned without a verdict", scenario);
  end
endmodule
