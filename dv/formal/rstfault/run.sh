#!/usr/bin/env bash
# Reset fault miter proof
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
id=${1:?usage: run.sh ID}
here=$root/dv/formal/rstfault
out=${RSTFAULT_OUT:-$root/build/formal}
src=$out/rstfault_src/$id
work=$out/rstfault.$id
mkdir -p "$out"
export TMPDIR=/tmp

# Unit, sources, planted register and the registers compared at the start only.
# The control faults are caught by the reset test, so their miters must fail, and
# so must f11.wlast, which compares WLAST of gbf_cmp_axi while WVALID is low, and
# f07.count, which lets a frame of gbf_lnk count while the ports have no slot. The
# read proofs (f14.read, f16.read) check the unit as built and plant nothing. The
# gbf_lnk miter cuts the FIFO outputs and the high-water mark that the core
# domain reads, so that it holds for any link clock.
cmp_files="rtl/common/gbf_ram_1r1w.v rtl/common/gbf_ram_1r1w_macro.v rtl/cmp/gbf_cmp_axi.v"
cpd_files="rtl/common/gbf_ram_1r1w.v rtl/common/gbf_ram_1r1w_macro.v rtl/common/gbf_fifo.v
  rtl/cmp/gbf_cmp_cpd_issue.v rtl/cmp/gbf_cmp_mrg.v rtl/cmp/gbf_cmp_cpd_write.v rtl/cmp/gbf_cmp_cpd.v"
scv_files="rtl/common/gbf_ram_1r1w.v rtl/common/gbf_ram_1r1w_macro.v rtl/common/gbf_fifo.v
  rtl/common/gbf_sat_count.v rtl/scv/gbf_scv_map.v rtl/scv/gbf_scv_interp.v rtl/scv/gbf_scv_cap.v
  rtl/scv/gbf_scv_plane.v rtl/scv/gbf_scv.v"
lnk_files="rtl/common/gbf_rst_sync.v rtl/common/gbf_rst_cross.v rtl/common/gbf_sync2.v rtl/common/gbf_afifo.v rtl/common/gbf_fifo.v
  rtl/common/gbf_sat_count.v rtl/lnk/gbf_lnk_rx.v rtl/lnk/gbf_lnk_port.v rtl/lnk/gbf_lnk_rec.v rtl/lnk/gbf_lnk.v"
lnk_loose=('lnk_dl_count' 'g_port\[0\]\.u_port\.lnk_frame_in_event')
lnk_cuts="w:*.u_data_fifo.rd_data w:*.u_data_fifo.rd_empty w:*.u_hdr_fifo.rd_data w:*.u_hdr_fifo.rd_empty
  w:*.lnk_hwm_gray"
scv_loose=('u_map\.g_iter\[\d+\]\.tag' 'u_map\.scv_tag_\w+' 'u_interp\.scv_tag_\w+')
loose=()
cuts=
control=
expect=PASS
depth=1
defines=
fault=${id%%.*}
task=
case $id in
  f14.read | f16.read)
    task=${id/./_}
    ;;
  f10 | f11 | f11.wlast)
    top=rstfault_cmp_axi files=$cmp_files
    ;;
  f13 | f14)
    top=rstfault_cmp_cpd files=$cpd_files
    ;;
  f07 | f07.count)
    top=rstfault_lnk files=$lnk_files loose=("${lnk_loose[@]}") cuts=$lnk_cuts
    ;;
  f15 | f16)
    top=rstfault_scv files=$scv_files loose=("${scv_loose[@]}")
    ;;
  *)
    echo "FAIL rstfault.$id: no miter for this fault"
    exit 1
    ;;
esac
case $id in
  f07) planted=lnk_evt_open ;;
  f07.count) planted=lnk_evt_open control=count expect=FAIL depth=6 ;;
  f10) planted=cmp_w_valid expect=FAIL ;;
  f11) planted=cmp_w_beat ;;
  f11.wlast) planted=cmp_w_beat defines=-DRSTFAULT_WLAST expect=FAIL ;;
  f13) planted=cpd_ar_valid expect=FAIL ;;
  f14) planted=cpd_tbl_rbeat ;;
  f15) planted=scv_issuing expect=FAIL depth=3 ;;
  f16) planted=scv_px ;;
esac
for tool in yosys sby python3; do
  command -v $tool >/dev/null 2>&1 || { echo "FAIL rstfault.$id: $tool not found on PATH"; exit 1; }
done

# Run a read proof on the unit as built
if [ -n "$task" ]; then
  echo "rstfault: $id started"
  start=$(date +%s)
  (cd "$here" && timeout -k 10 "${RSTFAULT_TIMEOUT:-1800}" sby -f -d "$work" rstfault.sby "$task") >"$work.log" 2>&1
  status=$?
  verdict=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
  echo "rstfault: $id ${verdict:-no verdict} (rc $status, $(($(date +%s) - start)) s)"
  if [ "$status" -ne 0 ] || [ "$verdict" != PASS ]; then
    grep -E 'summary|ERROR|failed' "$work.log" | tail -5
    echo "FAIL rstfault.$id"
    exit 1
  fi
  echo "PASS rstfault.$id"
  exit 0
fi

# Plant the fault in a copy
rm -rf "$src"
mkdir -p "$src"
echo "rstfault: $id planting"
bash "$here/plant.sh" "$fault" "$src" || { echo "FAIL rstfault.$id: not planted"; exit 1; }
fault_file=$(ls "$src"/*_fault.v)

# Let a frame count while the ports have no slot, in both copies, so that the
# planted event flag reaches the ports
if [ "$control" = count ]; then
  echo "rstfault: $id planting the control in gbf_lnk_port"
  cp "$root/rtl/lnk/gbf_lnk_port.v" "$src/gbf_lnk_port.v"
  python3 "$root/dv/mutants/locate.py" apply "$src/gbf_lnk_port.v" 150 \
    "wire lnk_counts = lnk_closing && lnk_live && lnk_cur_in_event && lnk_slot_live;" \
    "wire lnk_counts = lnk_closing && lnk_live && lnk_cur_in_event;" ||
    { echo "FAIL rstfault.$id: control not planted"; exit 1; }
  files=${files/rtl\/lnk\/gbf_lnk_port.v/}
  fault_file="$fault_file $src/gbf_lnk_port.v"
fi
read_files="$(for file in $files; do echo -n "$root/$file "; done)$fault_file $here/$top.sv"

# List the registers of both copies and write their lemmas
echo "rstfault: $id listing registers"
yosys -q -l "$src/list.log" -p "read_slang -I $root/rtl/include -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 \
  -D RSTFAULT_LIST $defines $read_files --top $top; proc; write_rtlil $src/design.il" >/dev/null 2>&1 ||
  { echo "FAIL rstfault.$id: Yosys could not read the miter (see $src/list.log)"; exit 1; }
python3 "$here/lemmas.py" "$src/design.il" "$src/rstfault_state.vh" "$planted" "${loose[@]}" ||
  { echo "FAIL rstfault.$id: no lemmas"; exit 1; }

# Cut the RAM read data, or the wires listed for the unit, in both copies
cut_lines() {
  if [ -n "$cuts" ]; then
    echo "# Cut the link-domain outputs read in the core domain"
    for wire in $cuts; do
      echo "select -assert-count 2 $top/$wire"
      echo "cutpoint $top/$wire"
    done
  else
    echo "# Cut the read data of every RAM wrapper in both copies"
    echo "select -assert-min 2 $top/w:*.g_behavioural.rd_data_s1"
    echo "cutpoint $top/w:*.g_behavioural.rd_data_s1"
  fi
}

# Write the proof
cat >"$src/rstfault.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
smtbmc bitwuzla

[script]
read_slang -I $root/rtl/include -I $src -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 $defines $read_files --top $top
prep -top $top

# Turn ROMs into logic, because the induction leaves memory contents free
memory_map -rom-only

$(cut_lines)

# Turn the planted reset branch into a hold, and leave no other async load
select -assert-min 1 t:\$aldff w:fault.$planted %ci1:+[Q] %i
techmap -map $here/hold_map.v t:\$aldff w:fault.$planted %ci1:+[Q] %i
opt_dff
select -assert-none t:\$aldff t:\$aldffe %u
opt_clean
SBY

# Prove
echo "rstfault: $id proof started, $expect expected"
start=$(date +%s)
timeout -k 10 "${RSTFAULT_TIMEOUT:-1800}" sby -f -d "$work" "$src/rstfault.sby" >"$work.log" 2>&1
status=$?
verdict=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
echo "rstfault: $id ${verdict:-no verdict} (rc $status, $(($(date +%s) - start)) s)"
if [ "$verdict" != "$expect" ]; then
  grep -E 'summary|ERROR|failed' "$work.log" | tail -5
  echo "FAIL rstfault.$id: $expect expected"
  exit 1
fi
if [ "$expect" = FAIL ]; then
  grep -m 1 'failed assertion' "$work.log"
  grep -q 'returned FAIL for basecase' "$work.log" ||
    { echo "FAIL rstfault.$id: no counterexample from reset"; exit 1; }
fi
echo "PASS rstfault.$id"
