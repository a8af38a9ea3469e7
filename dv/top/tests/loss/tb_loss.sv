// Loss recovery scenarios of cw_toe

module tb_loss;
  import cw_pkg::*;
  import cw_tb_pkg::*;
  import cw_top_model_pkg::*;

  `include "cw_top_bench.svh"

  // Read the drop counters of the statistics block
  task automatic read_drop_counters(cw_top_env env, ref int unsigned counts[DropReasonCount]);
    bit [31:0] value;
    for (int reason = 0; reason < DropReasonCount; reason++) begin
      env.apb.read(16'(RegStatBase + 4 * reason), value);
      counts[reason] = value;
    end
  endtask

  // Move the block's microsecond time base forward, so a run reaches a TSval without waiting for it.
  // The divider counts on from each new value. The steps stay below a quarter of the range and are
  // spaced by 256 cycles, so the idle timer wheel follows them as it follows the time base.
  task automatic set_time_base(bit [31:0] now_us);
    bit [31:0] current;
    bit [31:0] step;
    do begin
      @(negedge clk);
      current = bench.dut.u_timer.u_base.now_q;
      step = now_us - current;
      if (step > 32'h4000_0000) step = 32'h4000_0000;
      bench.dut.u_timer.u_base.now_q = current + step;
      repeat (256) @(posedge clk);
    end while (step == 32'h4000_0000);
    $display("tb_loss: time base moved to 0x%08x", now_us);
  endtask

  `include "loss_check.svh"
  `include "loss_rules.svh"
  `include "loss_common.svh"
  `include "loss_mix.svh"
  `include "loss_recovery.svh"
  `include "loss_split.svh"
  `include "loss_drain.svh"
  `include "loss_sack_mtu.svh"
  `include "loss_zero_window.svh"
  `include "loss_paws.svh"
  `include "loss_lead.svh"
  `include "loss_selftest.svh"
  `include "loss_holes.svh"
  `include "loss_flood.svh"

  // Pick the scenario from the run line
  initial begin : main
    string scenario;
    scenario = "mix";
    void'($value$plusargs("scenario=%s", scenario));
    $display("tb_loss: scenario %s", scenario);
    case (scenario)
      "mix": scenario_mix();
      "recovery": scenario_recovery();
      "split": scenario_split();
      "drain": scenario_drain();
      "sack_mtu": scenario_sack_mtu();
      "zero_window": scenario_zero_window();
      "paws": scenario_paws();
      "lead": scenario_lead();
      "selftest": scenario_selftest();
      "holes": scenario_holes();
      "flood": scenario_flood();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    repeat (2) @(posedge clk);
    $fatal(1, "scenario %s returned without a verdict", scenario);
  end
endmodule
