#!/usr/bin/env bash
# Elaboration check in Yosys
set -euo pipefail
export TMPDIR=/tmp

out=build/elab
top=gbf_top
filelist=rtl/gbf.f
shipped=()
for define in ${DEFINES-GBF_ASAP7_MACROS}; do
  shipped+=(-D "$define")
done
small=("${shipped[@]}" -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64)
jobs=${JOBS:-$(nproc)}
latches='t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u'

# Remove unused logic before the net check, because a loop variable or function
# variable shared by several processes is otherwise reported as multiply driven.
checks="tee -q -o $out/NAME.latches select -list $latches %x:+[Q]; select -assert-none $latches;
  opt_clean; check -assert"

# Select the reset network for syn/reset_structure.py: the flops with an
# asynchronous reset, their clocks, the gates back from their reset pins and
# from the srst_n of every gbf_rst_cross, and the cells that the top-level
# reset inputs reach
flops='t:$aldff t:$aldffe t:$adff t:$adffe t:$dffsr t:$dffsre t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u %u %u %u %u %u %u'
gates='$pos,$buf,$not,$logic_not,$and,$logic_and,$reduce_and,$or,$logic_or,$reduce_or,$reduce_bool[A,B,Y]'
reset_net="select -set flops $flops; select -set clocks @flops %ci:+[CLK];
  select -set cone @flops %ci:+[ALOAD,ARST,SET,CLR] %ci*:+$gates %ci;
  select -set srst @flops a:src=*gbf_rst_cross.v* %i %ci:+[D] %ci*:+$gates %ci;
  select -set fanout i:*rst* %co*:+$gates %co;
  select @flops @clocks @cone @srst @fanout i:* %u %u %u %u %u; write_json -selected NAME"

shopt -s nullglob
macros=(rtl/common/macros/*.v)
read_macros=""
[ ${#macros[@]} -gt 0 ] && read_macros="read_verilog -lib -I rtl/include ${macros[*]};"

# Run one Yosys script and print what it found
check_design() {
  local name=$1 script=$2
  if yosys -q -l "$out/$name.log" -p "$script" >/dev/null 2>&1; then
    return 0
  fi
  echo "FAIL elab $name (log in $out/$name.log):"
  if [ -s "$out/$name.latches" ]; then
    echo "  latch cells and their outputs:"
    sed 's/^/    /' "$out/$name.latches"
  fi
  grep -E -A3 '^(Warning|ERROR):' "$out/$name.log" | sed 's/^/  /' | head -40
  return 1
}

# Check one module of the full-size build with its children as black boxes
check_module() {
  local module=$1 others=()
  while read -r other; do
    [ "$other" != "$module" ] && others+=(--blackboxed-module "$other")
  done <"$out/modules.txt"
  check_design "1024.$module" "$read_macros read_slang -f $filelist ${shipped[*]} --top $module ${others[*]};
    hierarchy -top $module; proc; ${checks//NAME/1024.$module}"
}

# Check the reset structure of one build of an RTL folder, such as a copy
# with a planted fault
check_reset() {
  local rtl=$1 work=$2 defines=$3 files
  mkdir -p "$work"
  files=$work/files.f
  sed -e "s#^+incdir+rtl/#+incdir+$rtl/#" -e "s#^rtl/#$rtl/#" "$rtl/gbf.f" >"$files"
  echo "elab: reset structure of $rtl"
  yosys -q -l "$work/reset.log" -p "read_verilog -lib -I $rtl/include $rtl/common/macros/*.v;
    read_slang -f $files --top $top $defines; hierarchy -top $top; proc; opt_clean;
    ${reset_net//NAME/$work/reset.json}" >/dev/null 2>&1 ||
    { echo "FAIL reset_structure: Yosys failed on $rtl (log in $work/reset.log)"; return 1; }
  python3 syn/reset_structure.py "$work/reset.json"
}

# Check the tools
for tool in yosys slang python3; do
  command -v "$tool" >/dev/null || { echo "FAIL elab: $tool not found on PATH"; exit 1; }
done

case "${1:-}" in
  --module) check_module "$2"; exit $? ;;
  --reset) check_reset "$2" "${3:-$out/reset}" "${small[*]}"; exit $? ;;
  --reset-full) check_reset "$2" "${3:-$out/reset_full}" "${shipped[*]}"; exit $? ;;
esac

rm -rf "$out"
mkdir -p "$out"
[ -f "$filelist" ] || { echo "FAIL elab: $filelist not found"; exit 1; }

# Elaborate the whole 64-channel design, which read_slang flattens
echo "elab: 64-channel build, whole design"
status=0
check_design 64 "$read_macros read_slang -f $filelist --top $top ${small[*]};
  hierarchy -top $top; proc; ${checks//NAME/64}; tee -q -o $out/64.stat stat;
  ${reset_net//NAME/$out/64.reset.json}" || status=1
if [ $status -eq 0 ]; then
  echo "elab: 64-channel build has $(awk '/cells$/ { n = $1 } END { print n + 0 }' "$out/64.stat") cells"
fi

# Check that each reset input reaches its flops through its synchronizers
echo "elab: reset structure of the 64-channel build"
python3 syn/reset_structure.py "$out/64.reset.json" || status=1

# List the modules under the top level, one per file
libraries=()
for macro in "${macros[@]}"; do
  libraries+=(-v "$macro")
done
slang -q -f "$filelist" "${shipped[@]}" "${libraries[@]}" --top "$top" --parse-only \
  --Mmodule "$out/files.txt" --depfile-trim >"$out/slang.log" 2>&1 ||
  { echo "FAIL elab: slang could not list the design files"; cat "$out/slang.log"; exit 1; }
grep -v '^rtl/common/macros/' "$out/files.txt" | xargs grep -h -o -E '^[[:space:]]*module[[:space:]]+[A-Za-z_][A-Za-z0-9_]*' |
  awk '{ print $2 }' | sort -u >"$out/modules.txt"

# Check every module of the 1024-channel build on its own
echo "elab: 1024-channel build, $(wc -l <"$out/modules.txt") modules without flattening"
xargs -P "$jobs" -n 1 bash "$0" --module <"$out/modules.txt" || status=1

if [ $status -eq 0 ]; then
  echo "elab: no latch, combinational loop, undriven or multiply driven net"
fi
exit $status
