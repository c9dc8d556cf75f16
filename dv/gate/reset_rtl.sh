#!/usr/bin/env bash
# Reset test on the 64-channel RTL
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
work=${RESET_WORK:-build/reset}
rtl=${RESET_RTL:-rtl}
limit=${RESET_LIMIT:-1800}
seed=${RESET_SEED:-1}
stop=${RESET_STOP:-0}
defines="-DGBF_ASAP7_MACROS -DGBF_ARRAY_ROWS=1 -DGBF_ARRAY_COLS=64"
mkdir -p "$work"
summary=$work/summary.txt
echo "64-channel RTL from $rtl at commit $(git rev-parse --short HEAD 2>/dev/null || echo unknown)" >"$summary"

# Stop at once with the cause
fail_now() {
  echo "FAIL tb_gate_reset (rtl): $1" | tee -a "$summary"
  exit 1
}

# Check the tools, the limits and every input
echo "reset_rtl: checking tools and inputs"
for tool in iverilog vvp timeout sed python3; do
  command -v "$tool" >/dev/null 2>&1 || fail_now "$tool not found on PATH"
done
[[ $limit =~ ^[1-9][0-9]*$ ]] || fail_now "RESET_LIMIT '$limit' is not a positive number"
[[ $seed =~ ^[1-9][0-9]*$ ]] || fail_now "RESET_SEED '$seed' is not a positive number"
[ -f "$rtl/gbf_sim.f" ] || fail_now "$rtl/gbf_sim.f not found"
for file in dv/gate/tb_gate_reset.sv dv/gate/reset_case.py dv/tests/cases/reset/reset_1x64.json; do
  [ -f "$file" ] || fail_now "$file not found"
done

# Write the registers, tables, payload and expected plane with the model
echo "reset_rtl: generating the case with the model"
rm -rf "$work/case"
if ! PYTHONPATH="${PYDEPS:-$root/build/pydeps}${PYTHONPATH:+:$PYTHONPATH}" timeout -k 10 600 \
  python3 dv/gate/reset_case.py dv/tests/cases/reset/reset_1x64.json "$work/case" >"$work/case.log" 2>&1; then
  fail_now "the case generator failed ($(tail -n 1 "$work/case.log")), see $work/case.log"
fi
cat "$work/case.log"

# Point the file list at the RTL folder, which can be a copy with a planted
# fault, and check every file that it names
files=$work/files.f
{
  echo "+incdir+$rtl/include"
  sed -e '/^+incdir+/d' -e '/^-f /d' -e "s#^rtl/#$rtl/#" "$rtl/gbf.f"
  sed -e '/^-f /d' -e "s#^rtl/#$rtl/#" "$rtl/gbf_sim.f"
} | grep -v '^$' >"$files"
while read -r entry; do
  case $entry in
    +*) ;;
    *) [ -f "$entry" ] || fail_now "$entry not found" ;;
  esac
done <"$files"

# Build
echo "reset_rtl: building with Icarus"
start=$SECONDS
rm -f "$work/tb_gate_reset.vvp" "$work/tb_gate_reset.log"
# shellcheck disable=SC2086
timeout -k 10 "$limit" iverilog -g2012 $defines -o "$work/tb_gate_reset.vvp" -s tb_gate_reset -f "$files" \
  dv/gate/tb_gate_reset.sv >"$work/build.log" 2>&1
status=$?
build_seconds=$((SECONDS - start))
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  fail_now "Icarus build not finished in $limit s"
elif [ $status -ne 0 ] || [ ! -s "$work/tb_gate_reset.vvp" ]; then
  fail_now "Icarus build failed, see $work/build.log"
fi
echo "reset_rtl: Icarus build took $build_seconds s"

# Run, showing the progress lines and the first errors
start=$SECONDS
plusargs="+seed=$seed +case=$work/case"
[ "$stop" = 1 ] && plusargs="$plusargs +stop_on_error"
# shellcheck disable=SC2086
timeout -k 10 "$limit" vvp -n "$work/tb_gate_reset.vvp" $plusargs >"$work/tb_gate_reset.log" 2>&1
status=$?
run_seconds=$((SECONDS - start))
grep -v '^ERROR' "$work/tb_gate_reset.log"
grep -m 20 '^ERROR' "$work/tb_gate_reset.log"
pass_line=$(grep -m 1 '^PASS tb_gate_reset' "$work/tb_gate_reset.log")
reset_checks=$(sed -n 's/.*[^0-9]\([0-9][0-9]*\) checks.*/\1/p' <<<"$pass_line")
clock_line=$(grep -m 1 '^traffic:' "$work/tb_gate_reset.log")
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  echo "FAIL tb_gate_reset (rtl): not finished in $limit s" >>"$summary"
elif [ $status -ne 0 ] || [ -z "$pass_line" ]; then
  echo "FAIL tb_gate_reset (rtl): $(grep -m 1 '^FAIL' "$work/tb_gate_reset.log" || echo "exit status $status, no PASS line")" |
    sed 's/: FAIL tb_gate_reset:/:/' >>"$summary"
elif [ -z "$reset_checks" ]; then
  echo "FAIL tb_gate_reset (rtl): no number of checks in '$pass_line'" >>"$summary"
elif [ "$reset_checks" -eq 0 ]; then
  echo "FAIL tb_gate_reset (rtl): no bit checked ('$pass_line')" >>"$summary"
elif [ -z "$clock_line" ]; then
  echo "FAIL tb_gate_reset (rtl): no traffic line in $work/tb_gate_reset.log" >>"$summary"
else
  echo "$pass_line (rtl): seed $seed, Icarus build $build_seconds s, run $run_seconds s" >>"$summary"
fi
echo "reset_rtl: summary in $summary"
cat "$summary"
grep -q '^PASS' "$summary" || exit 1
