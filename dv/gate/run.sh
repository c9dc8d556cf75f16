#!/usr/bin/env bash
# Gate-level checks of the 64-channel top
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
work=build/gate
top_netlist=build/top/results/asap7/gbf_top/64/1_2_yosys.v
top_record=build/top/netlist.txt
netlist=${GATE_NETLIST:-$top_netlist}
checks=${GATE_CHECKS:-siri reset}
reset_limit=${GATE_RESET_LIMIT:-7200}
flat_limit=${GATE_FLAT_LIMIT:-3600}
memory_gb=${GATE_MEMORY_GB:-8}
cxx_opt=${GATE_CXX_OPT:--O1}
pydeps=${PYDEPS:-$root/build/pydeps}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
summary=$work/summary.txt
build_record=$work/siri_1x64.build.txt
commit=$(git rev-parse --short HEAD 2>/dev/null || echo unknown)
git diff --quiet HEAD -- rtl dv syn 2>/dev/null || commit="$commit+"
mkdir -p "$work"
echo "64-channel gbf_top at commit $commit" >"$summary"

# Stop at once with the cause
fail_now() {
  echo "FAIL gate: $1" | tee -a "$summary"
  exit 1
}

# Digest the files and folders given
digest_of() {
  find "$@" -type f -print0 | sort -z | xargs -0 md5sum | md5sum | cut -d ' ' -f 1
}

# Print why the netlist of build/top is not of the current sources, or
# nothing when it is
netlist_stale() {
  local recorded_commit recorded_sources recorded_digest recorded_netlist
  [ -f "$top_netlist" ] || {
    echo "no netlist in $top_netlist"
    return
  }
  [ -f "$top_record" ] || {
    echo "$top_netlist has no record of its sources ($top_record)"
    return
  }
  recorded_commit=$(sed -n 's/^commit //p' "$top_record")
  recorded_sources=$(sed -n 's/^sources //p' "$top_record")
  recorded_digest=$(sed -n 's/^digest //p' "$top_record")
  recorded_netlist=$(sed -n 's/^netlist //p' "$top_record")
  if [ -z "$recorded_sources" ] || [ -z "$recorded_digest" ] || [ -z "$recorded_netlist" ]; then
    echo "$top_record cannot be read"
  elif [ "$(md5sum <"$top_netlist" | cut -d ' ' -f 1)" != "$recorded_netlist" ]; then
    echo "$top_netlist is not the netlist that $top_record records"
  elif [ "$(digest_of $recorded_sources)" != "$recorded_digest" ]; then
    echo "$top_netlist was synthesized on commit $recorded_commit from other sources"
  fi
}

# Read the checks and limits
run_siri=0
run_reset=0
for check in $checks; do
  case $check in
    siri) run_siri=1 ;;
    reset) run_reset=1 ;;
    *) fail_now "unknown check '$check' in GATE_CHECKS (siri, reset)" ;;
  esac
done
[ $((run_siri + run_reset)) -gt 0 ] || fail_now "GATE_CHECKS names no check"
for setting in "GATE_RESET_LIMIT $reset_limit" "GATE_FLAT_LIMIT $flat_limit" "GATE_MEMORY_GB $memory_gb"; do
  [[ ${setting#* } =~ ^[1-9][0-9]*$ ]] || fail_now "${setting% *} '${setting#* }' is not a positive number"
done
memory_kb=$((memory_gb * 1024 * 1024))

# Check the tools and inputs of every check before the long steps
echo "gate: checking tools and inputs"
tools="git timeout md5sum realpath"
compiler=${CXX:-c++}
[ $run_siri = 1 ] && tools="$tools yosys verilator make ${compiler%% *} python3"
[ $run_reset = 1 ] && tools="$tools iverilog vvp python3"
for tool in $tools; do
  command -v "$tool" >/dev/null 2>&1 || fail_now "$tool not found on PATH"
done
[ -n "${FLOW_HOME:-}" ] || fail_now "FLOW_HOME is not set, it must point to the OpenROAD flow"
inputs=(rtl/common/macros/*.v)
if [ $run_siri = 1 ]; then
  verilator_version=$(verilator --version 2>/dev/null)
  [[ $verilator_version =~ ^Verilator\ ([0-9]+\.[0-9]+) ]] &&
    [ "$(printf '%s\n' 5.052 "${BASH_REMATCH[1]}" | sort -V | head -n 1)" = 5.052 ] ||
    fail_now "$(command -v verilator) is not Verilator 5.052 or later ('$verilator_version')"
  inputs+=("$libs"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz "$libs"/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib)
  inputs+=(dv/gate/files.f dv/gate/tests.list dv/run_tests.sh)
  inputs+=($(grep -v -E '^\+|gbf_top_flat\.v' dv/gate/files.f))
fi
if [ $run_reset = 1 ]; then
  inputs+=("$cells"/*RVT*.v "$cells"/empty.v dv/gate/tb_gate_reset.sv dv/gate/reset_case.py)
  inputs+=(dv/tests/cases/reset/reset_1x64.json)
fi
for file in "${inputs[@]}"; do
  [ -f "$file" ] || fail_now "$file not found"
done

# Generate each case of the test list with the model, with the Python path
# that the test runner gives the testbench
if [ $run_siri = 1 ]; then
  for model in $(grep -o -E '\+model=[^,[:space:]]+' dv/gate/tests.list | cut -d = -f 2); do
    case_dir=$work/precheck/$(basename "$model" .json)
    rm -rf "$case_dir"
    mkdir -p "$case_dir"
    if ! PYTHONPATH="$pydeps${PYTHONPATH:+:$PYTHONPATH}" timeout -k 10 600 \
      python3 dv/model/gbf_model.py gen "$model" "$case_dir" >"$case_dir/gen.log" 2>&1; then
      fail_now "the case generator failed on $model ($(tail -n 1 "$case_dir/gen.log")), see $case_dir/gen.log"
    fi
    echo "gate: case generator ran on $model"
  done
fi

# Write the case of the reset test with the model before the long steps
if [ $run_reset = 1 ]; then
  rm -rf $work/reset_case
  if ! PYTHONPATH="$pydeps${PYTHONPATH:+:$PYTHONPATH}" timeout -k 10 600 \
    python3 dv/gate/reset_case.py dv/tests/cases/reset/reset_1x64.json $work/reset_case >$work/reset_case.log 2>&1; then
    fail_now "the reset case generator failed ($(tail -n 1 $work/reset_case.log)), see $work/reset_case.log"
  fi
  echo "gate: reset case written to $work/reset_case"
fi

# Use the netlist of build/top when it was made from the current sources,
# and synthesize the top otherwise
if [ -n "${GATE_NETLIST:-}" ]; then
  [ -f "$netlist" ] || fail_now "netlist $netlist not found"
  origin="given by GATE_NETLIST, sources not recorded"
else
  stale=$(netlist_stale)
  if [ -n "$stale" ]; then
    echo "gate: $stale, synthesizing the top"
    SYNTH_STEP=synth bash syn/synth_top.sh || fail_now "synthesis of the top failed, see build/top/summary.txt"
    stale=$(netlist_stale)
    [ -z "$stale" ] || fail_now "$stale after synthesis"
    origin="synthesized in this run"
  else
    origin="synthesized on commit $(sed -n 's/^commit //p' "$top_record") from the same sources"
  fi
fi
grep -q -E '^module gbf_top[ (]' "$netlist" || fail_now "no module gbf_top in $netlist"
tail -c 4096 "$netlist" | grep -q '^endmodule' || fail_now "$netlist ends before its last endmodule"
cell_count=$(grep -c -E '^ *[A-Za-z0-9_]+_ASAP7_75t_R |^ *fake' "$netlist")
[ "$cell_count" -gt 0 ] || fail_now "no ASAP7 cell in $netlist"
ln -sf "$(realpath "$netlist")" $work/gbf_top.v
echo "netlist $netlist, $origin, $cell_count cells" >>"$summary"
echo "gate: netlist $netlist ($cell_count cells), $origin"

# Run the model-checked top-level test on the netlist with Verilator
if [ $run_siri = 0 ]; then
  echo "LEFT OUT siri_1x64 (gate), not in GATE_CHECKS" | tee -a "$summary"
else
  echo "gate: siri_1x64 on the netlist with Verilator"
  start=$SECONDS
  macros=$(ls rtl/common/macros/*.v | tr '\n' ' ')

  # Replace each cell by its Liberty function and flatten the top into one
  # module, because Verilator is far slower on half a million cell instances
  # than on the same logic in one module
  rm -f $work/cells.v $work/gbf_top_flat.v
  (
    ulimit -v $memory_kb
    timeout -k 10 "$flat_limit" yosys -q -l $work/cells.log -p "read_liberty -ignore_miss_func $(ls "$libs"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz "$libs"/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib | tr '\n' ' ');
      write_verilog -noattr $work/cells.v" &&
      timeout -k 10 "$flat_limit" yosys -q -l $work/flat.log -p "read_verilog $work/cells.v; proc; opt -purge; read_verilog -lib $macros;
        read_verilog $work/gbf_top.v; hierarchy -top gbf_top; flatten -noscopeinfo; opt_clean -purge;
        write_verilog -noattr $work/gbf_top_flat.v"
  )
  status=$?
  flat_seconds=$((SECONDS - start))
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "FAIL siri_1x64 (gate): flat netlist not written in $flat_limit s (GATE_FLAT_LIMIT)" | tee -a "$summary"
  elif [ $status -ne 0 ] || [ ! -s $work/gbf_top_flat.v ]; then
    echo "FAIL siri_1x64 (gate): flat netlist not written, see $work/cells.log and $work/flat.log" | tee -a "$summary"
  else
    echo "gate: flat netlist written ($flat_seconds s)"

    # Reuse the Verilator build only when it was made from this flat netlist
    # and testbench, because the runner's key covers neither
    build_digest=$({
      digest_of $work/gbf_top_flat.v dv/gate/files.f dv/gate/tests.list dv/tb rtl/include rtl/common/macros \
        dv/lint/waivers.vlt dv/run_tests.sh
      echo "$verilator_version $cxx_opt"
    } | md5sum | cut -d ' ' -f 1)
    reuse=0
    if [ "${REUSE_BUILDS:-0}" = 1 ]; then
      if [ "$(cat "$build_record" 2>/dev/null)" = "$build_digest" ]; then
        reuse=1
        echo "gate: reusing the Verilator build of this flat netlist and testbench (REUSE_BUILDS=1)"
      else
        echo "gate: REUSE_BUILDS=1, but no Verilator build of this flat netlist and testbench is kept, building"
      fi
    fi
    [ $reuse = 1 ] || rm -f "$build_record"

    # Build without coverage and keep every process of the run under the memory limit
    rm -rf $work/tests/siri_1x64 $work/tests/results.tsv $work/tests/plan.tsv
    (
      ulimit -v $memory_kb
      REUSE_BUILDS=$reuse TEST_LIST=dv/gate/tests.list OUT=$work/tests FIGURES=$work/figures.txt \
        KNOWN_ISSUES=/dev/null COVERAGE=0 CXX_OPT=$cxx_opt BUILD_JOBS=${GATE_BUILD_JOBS:-4} JOBS=1 \
        bash dv/run_tests.sh
    ) 2>&1 | tee $work/siri_1x64.log
    status=${PIPESTATUS[0]}
    key=$(awk -F '\t' '$1 == "siri_1x64" { print $8 }' $work/tests/plan.tsv 2>/dev/null)
    build_seconds=$(sed -n 's/^build .* for siri_1x64: ok (\([0-9]*\) s)$/\1/p' $work/siri_1x64.log)
    if [ $reuse = 1 ] && grep -q "^build  $key reused from an earlier run" $work/siri_1x64.log; then
      build_note="Verilator build reused (REUSE_BUILDS=1)"
    elif [ -n "$key" ] && [ -n "$build_seconds" ] && [ "$(cat $work/tests/obj/"$key"/status 2>/dev/null)" = ok ]; then
      echo "$build_digest" >"$build_record"
      build_note="Verilator build $build_seconds s"
    else
      build_note="no Verilator build"
    fi
    IFS=$'\t' read -r verdict run_seconds reason <$work/tests/siri_1x64/result 2>/dev/null ||
      verdict=none
    if [ "$verdict" = PASS ] && [ $status -eq 0 ]; then
      echo "PASS siri_1x64 (gate): flat netlist $flat_seconds s, $build_note, run $run_seconds s" >>"$summary"
    elif [ "$verdict" = none ]; then
      echo "FAIL siri_1x64 (gate): the runner left no result, see $work/siri_1x64.log" >>"$summary"
    else
      echo "FAIL siri_1x64 (gate): ${reason:-runner exit status $status}, $build_note" >>"$summary"
    fi
    echo "gate: siri_1x64 took $((SECONDS - start)) s"
  fi
fi

# Build and run the reset test from unknown state with Icarus
if [ $run_reset = 0 ]; then
  echo "LEFT OUT tb_gate_reset, not in GATE_CHECKS" | tee -a "$summary"
else
  echo "gate: tb_gate_reset on the netlist with Icarus"
  start=$SECONDS
  rm -f $work/tb_gate_reset.vvp $work/tb_gate_reset.log
  timeout -k 10 "$reset_limit" iverilog -g2012 -o $work/tb_gate_reset.vvp -s tb_gate_reset $work/gbf_top.v \
    "$cells"/*RVT*.v "$cells"/empty.v rtl/common/macros/*.v dv/gate/tb_gate_reset.sv >$work/tb_gate_reset.build.log 2>&1
  status=$?
  build_seconds=$((SECONDS - start))
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "FAIL tb_gate_reset: Icarus build not finished in $reset_limit s" | tee -a "$summary"
  elif [ $status -ne 0 ] || [ ! -s $work/tb_gate_reset.vvp ]; then
    echo "FAIL tb_gate_reset: Icarus build failed, see $work/tb_gate_reset.build.log" | tee -a "$summary"
  else
    echo "gate: Icarus build took $build_seconds s"
    start=$SECONDS
    timeout -k 10 "$reset_limit" vvp -n $work/tb_gate_reset.vvp +case=$work/reset_case >$work/tb_gate_reset.log 2>&1
    status=$?
    run_seconds=$((SECONDS - start))
    grep -v '^ERROR' $work/tb_gate_reset.log
    grep -m 20 '^ERROR' $work/tb_gate_reset.log
    pass_line=$(grep -m 1 '^PASS tb_gate_reset' $work/tb_gate_reset.log)
    reset_checks=$(sed -n 's/.*[^0-9]\([0-9][0-9]*\) checks.*/\1/p' <<<"$pass_line")
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      echo "FAIL tb_gate_reset: not finished in $reset_limit s" >>"$summary"
    elif [ $status -ne 0 ] || [ -z "$pass_line" ]; then
      echo "FAIL tb_gate_reset: $(grep -m 1 '^FAIL' $work/tb_gate_reset.log || echo "exit status $status, no PASS line")" |
        sed 's/: FAIL tb_gate_reset:/:/' >>"$summary"
    elif [ -z "$reset_checks" ]; then
      echo "FAIL tb_gate_reset: no number of checks in '$pass_line'" >>"$summary"
    elif [ "$reset_checks" -eq 0 ]; then
      echo "FAIL tb_gate_reset: no bit checked ('$pass_line')" >>"$summary"
    else
      echo "$pass_line: Icarus build $build_seconds s, run $run_seconds s" >>"$summary"
    fi
    echo "gate: reset test took $run_seconds s"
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
