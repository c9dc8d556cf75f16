#!/usr/bin/env bash
# Gate-level checks of the 64-channel top
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
work=build/gate
netlist=${GATE_NETLIST:-build/top/results/asap7/gbf_top/64/1_2_yosys.v}
reset_limit=${GATE_RESET_LIMIT:-7200}
checks=${GATE_CHECKS:-siri reset}
cells=$flow_home/platforms/asap7/verilog/stdcell
summary=$work/summary.txt
commit=$(git rev-parse HEAD)
mkdir -p "$work"
: >"$summary"

# Synthesize the top unless a netlist is there
if [ ! -f "$netlist" ]; then
  if [ -n "${GATE_NETLIST:-}" ]; then
    echo "FAIL gate: netlist $netlist not found"
    exit 1
  fi
  echo "gate: no netlist in $netlist, synthesizing the top"
  SYNTH_STEP=synth bash syn/synth_top.sh || {
    echo "FAIL gate: synthesis of the top failed"
    exit 1
  }
fi
ln -sf "$(realpath "$netlist")" $work/gbf_top.v
echo "gate: netlist $netlist ($(grep -c -E '^ *[A-Za-z0-9_]+_ASAP7_75t_R |^ *fake' "$netlist") cells), commit $commit"

# Run the model-checked top-level test on the netlist with Verilator
if [[ " $checks " != *" siri "* ]]; then
  echo "LEFT OUT siri_1x64 (gate), not in GATE_CHECKS" | tee -a "$summary"
else
  echo "gate: siri_1x64 on the netlist with Verilator"
  start=$SECONDS
  memory_kb=$((${GATE_MEMORY_GB:-8} * 1024 * 1024))
  libs=$flow_home/platforms/asap7/lib/NLDM
  macros=$(ls rtl/common/macros/*.v | tr '\n' ' ')

  # Replace each cell by its Liberty function and flatten the top into one
  # module, because Verilator is far slower on half a million cell instances
  # than on the same logic in one module
  (
    ulimit -v $memory_kb
    yosys -q -l $work/cells.log -p "read_liberty -ignore_miss_func $(ls "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz "$libs"/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib | tr '\n' ' ');
      write_verilog -noattr $work/cells.v" &&
      yosys -q -l $work/flat.log -p "read_verilog $work/cells.v; proc; opt -purge; read_verilog -lib $macros;
        read_verilog $work/gbf_top.v; hierarchy -top gbf_top; flatten -noscopeinfo; opt_clean -purge;
        write_verilog -noattr $work/gbf_top_flat.v"
  )
  if [ $? -ne 0 ] || [ ! -s $work/gbf_top_flat.v ]; then
    echo "FAIL siri_1x64 (gate): flat netlist not written, see $work/flat.log" | tee -a "$summary"
  else
    echo "gate: flat netlist written ($((SECONDS - start)) s)"

    # Build without coverage and keep every process of the run under the memory limit
    (
      ulimit -v $memory_kb
      TEST_LIST=dv/gate/tests.list OUT=$work/tests FIGURES=$work/figures.txt KNOWN_ISSUES=/dev/null \
        COVERAGE=0 CXX_OPT=${GATE_CXX_OPT:--O1} BUILD_JOBS=${GATE_BUILD_JOBS:-4} JOBS=1 bash dv/run_tests.sh
    )
    if [ $? -eq 0 ]; then
      echo "PASS siri_1x64 (gate)" >>"$summary"
    else
      echo "FAIL siri_1x64 (gate): $(cut -f3 $work/tests/results.tsv | head -n 1)" >>"$summary"
    fi
    echo "gate: siri_1x64 took $((SECONDS - start)) s"
  fi
fi

# Build and run the reset test from unknown state with Icarus
if [[ " $checks " != *" reset "* ]]; then
  echo "LEFT OUT tb_gate_reset, not in GATE_CHECKS" | tee -a "$summary"
else
  echo "gate: tb_gate_reset on the netlist with Icarus"
  start=$SECONDS
  if ! iverilog -g2012 -o $work/tb_gate_reset.vvp -s tb_gate_reset $work/gbf_top.v "$cells"/*RVT*.v \
    "$cells"/empty.v rtl/common/macros/*.v dv/gate/tb_gate_reset.sv >$work/tb_gate_reset.build.log 2>&1; then
    echo "FAIL tb_gate_reset: Icarus build failed, see $work/tb_gate_reset.build.log" | tee -a "$summary"
  else
    echo "gate: Icarus build took $((SECONDS - start)) s"
    timeout -k 10 "$reset_limit" vvp -n $work/tb_gate_reset.vvp >$work/tb_gate_reset.log 2>&1
    status=$?
    grep -v '^ERROR' $work/tb_gate_reset.log
    grep -m 20 '^ERROR' $work/tb_gate_reset.log
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      echo "FAIL tb_gate_reset: not finished in $reset_limit s" >>"$summary"
    elif [ $status -ne 0 ] || ! grep -q '^PASS tb_gate_reset' $work/tb_gate_reset.log; then
      echo "FAIL tb_gate_reset: $(grep -m 1 '^FAIL' $work/tb_gate_reset.log || echo "exit status $status")" |
        sed 's/: FAIL tb_gate_reset:/:/' >>"$summary"
    else
      grep '^PASS tb_gate_reset' $work/tb_gate_reset.log >>"$summary"
    fi
    echo "gate: reset test took $((SECONDS - start)) s"
  fi
fi

echo "gate: summary in $summary"
cat "$summary"
if grep -q '^FAIL' "$summary"; then
  echo "FAIL gate"
  exit 1
fi
if grep -q '^LEFT OUT' "$summary"; then
  echo "gate: no check failed, but not every check ran"
  exit 0
fi
echo "PASS gate"
