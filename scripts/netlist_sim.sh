#!/usr/bin/env bash
# Simulation of the synthesized netlist of the reduced whole design
set -uo pipefail

build=$(realpath -m "${BUILD:-build}")
netlist=$build/synth-reduced/results/asap7/cw_toe/base/1_2_yosys.v
work=$build/netlist_sim
jobs=${JOBS:-2}
run_name=${NETLIST_RUN:-rw_v4_digests}
status=0

fail() {
  echo "netlist-sim: FAIL: $*"
  exit 1
}

# Check the tools and inputs
for tool in verilator iverilog vvp python3; do
  command -v "$tool" >/dev/null || fail "$tool not found on PATH"
done
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=$(ls "$cells"/*RVT*.v "$cells"/empty.v 2>/dev/null)
[[ -n $cell_models ]] || fail "no ASAP7 cell models in $cells"
[[ -f $netlist ]] || fail "no netlist at $netlist, run make synth SIZE=reduced first"
run_line=$(grep -E "^$run_name " dv/top/tests/top/runs) || fail "run top/$run_name not found"
mkdir -p "$work"

# Write the file lists: netlist, cell and macro models, then the testbench without the RTL
{
  echo "$netlist"
  echo "$cell_models"
  cat dv/lib/macros/macros.f
} >"$work/netlist.f"
# Take only the RTL packages that the bench imports, because the model list
# already names the testbench list
{
  echo "rtl/pkg/cw_pkg.sv"
  echo "rtl/fw/cw_fw_pkg.sv"
  grep -v -E '^-f (rtl|dv/sva)/' dv/top/model/model.f
  echo "+incdir+dv/top/tests/top"
  echo "dv/top/tests/top/tb_top.sv"
} >"$work/bench.f"

# Run one READ and WRITE test on the netlist in Verilator, with the seed of make test
echo "netlist-sim: building tb_top on the netlist with Verilator, log in $work/verilator_build.log"
if verilator --binary --timing --assert --x-assign unique --x-initial unique -j "$jobs" -Wno-fatal -Wno-lint \
  -Wno-style -Wno-SPECIFYIGN -DCW_SIZE_REDUCED -DCW_NETLIST -f "$work/netlist.f" -f "$work/bench.f" \
  --top-module tb_top -Mdir "$work/verilator" -o Vtb_top >"$work/verilator_build.log" 2>&1; then
  seed=$(python3 -c "import sys, zlib; print(zlib.crc32(sys.argv[1].encode()) % 0x7FFFFFFF + 1)" \
    "$run_line")
  read -r -a plusargs <<<"${run_line#"$run_name" }"
  mkdir -p "$work/$run_name"
  echo "netlist-sim: running top/$run_name on the netlist, log in $work/$run_name.log"
  if "$work/verilator/Vtb_top" "${plusargs[@]}" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    "+out_dir=$work/$run_name" >"$work/$run_name.log" 2>&1 && grep -q "TEST PASSED" "$work/$run_name.log"; then
    echo "netlist-sim: top/$run_name PASSED on the netlist"
  else
    tail -n 20 "$work/$run_name.log"
    echo "netlist-sim: top/$run_name FAILED on the netlist"
    status=1
  fi
else
  tail -n 20 "$work/verilator_build.log"
  echo "netlist-sim: the Verilator build FAILED"
  status=1
fi

# Leave reset from unknown state in Icarus
echo "netlist-sim: building the reset check with Icarus, log in $work/icarus_build.log"
if iverilog -g2012 -DCW_SIZE_REDUCED -o "$work/reset.vvp" rtl/pkg/cw_pkg.sv \
  dv/netlist/tb_netlist_reset.sv -c "$work/netlist.f" >"$work/icarus_build.log" 2>&1; then
  echo "netlist-sim: running the reset check, log in $work/reset.log"
  if vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1 && grep -q "TEST PASSED" "$work/reset.log"; then
    echo "netlist-sim: reset check PASSED"
  else
    tail -n 20 "$work/reset.log"
    echo "netlist-sim: reset check FAILED"
    status=1
  fi
else
  tail -n 20 "$work/icarus_build.log"
  echo "netlist-sim: the Icarus build FAILED"
  status=1
fi

exit $status
