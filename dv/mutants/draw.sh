#!/usr/bin/env bash
# Draw RTL lines for mutation testing
set -euo pipefail

count=${1:-30}
seed=${2:-20261220}
# Draw only from these units when UNITS is set (for example UNITS="rxd win")
only_units=${UNITS:-}
table=dv/mutants/mutants.tsv
mapping=dv/mutants/unit_tests.tsv
operators="eq ne lt gt ge add sub and or one zero not index"
# A line is control when it holds an if or case condition, or when a word of the
# signal it assigns, split at underscores, is one of these. Other lines are datapath.
control_words="state valid v vld ready rdy en enable ptr pointer count cnt req ack grant busy done start stop stall last first full empty err error fault pending retry armed abort hold seen mode sel flag irq"
work=build/mutants/draw
mkdir -p "$work"

# Apply one operator to the code part of a line, or print nothing
mutate_awk='
function swap(text, from, to,   at) {
  at = index(text, from)
  return at ? substr(text, 1, at - 1) to substr(text, at + length(from)) : ""
}
function close_of(text, open_at, opener, closer,   i, depth, c) {
  depth = 0
  for (i = open_at; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == opener) depth++
    if (c == closer && --depth == 0) return i
  }
  return 0
}
function negate_if(text,   at, open_at, close_at) {
  at = match(text, /(^|[^A-Za-z0-9_])if \(/)
  if (!at) return ""
  open_at = at + RLENGTH - 1
  close_at = close_of(text, open_at, "(", ")")
  if (!close_at) return ""
  return substr(text, 1, open_at) "!(" substr(text, open_at + 1, close_at - open_at - 1) ")" substr(text, close_at)
}
function shift_index(text,   i, close_at, inner) {
  for (i = 1; i <= length(text); i++) {
    if (substr(text, i, 1) != "[") continue
    close_at = close_of(text, i, "[", "]")
    if (!close_at) return ""
    inner = substr(text, i + 1, close_at - i - 1)
    if (inner !~ /:/ && inner !~ /^[0-9]+$/ && inner != "" && substr(text, close_at + 1, 1) != ".")
      return substr(text, 1, close_at - 1) " + 1" substr(text, close_at)
  }
  return ""
}
function mutate(op, text,   code, comment, at, result) {
  code = text
  comment = ""
  at = index(text, "//")
  if (at) {
    code = substr(text, 1, at - 1)
    comment = substr(text, at)
  }
  if (op == "eq") result = swap(code, " == ", " != ")
  else if (op == "ne") result = swap(code, " != ", " == ")
  else if (op == "lt") result = swap(code, " < ", " <= ")
  else if (op == "gt") result = swap(code, " > ", " >= ")
  else if (op == "ge") result = swap(code, " >= ", " > ")
  else if (op == "add") result = swap(code, " + ", " - ")
  else if (op == "sub") result = swap(code, " - ", " + ")
  else if (op == "and") result = swap(code, " && ", " || ")
  else if (op == "or") result = swap(code, " || ", " && ")
  else if (op == "one") result = swap(code, "1'\''b1", "1'\''b0")
  else if (op == "zero") result = swap(code, "1'\''b0", "1'\''b1")
  else if (op == "not") result = negate_if(code)
  else if (op == "index") result = shift_index(code)
  return result == "" ? "" : result comment
}
'

# List candidate lines with their class
units=$(find rtl -mindepth 1 -maxdepth 1 -type d ! -name common ! -name include | sort)
if [ -n "$only_units" ]; then
  units=$(for unit in $only_units; do
    [ -d "rtl/$unit" ] || { echo "draw: no RTL folder rtl/$unit" >&2; exit 1; }
    echo "rtl/$unit"
  done) || exit 1
fi
[ -n "$units" ] || { echo "draw: no unit RTL under rtl/"; exit 1; }
find $units -name '*.v' | sort | xargs awk -v ops="$operators" -v words="$control_words" "$mutate_awk"'
  BEGIN {
    n_ops = split(ops, op_list, " ")
    split(words, word_list, " ")
    for (i in word_list) control[word_list[i]] = 1
  }
  FNR == 1 { in_comment = 0 }
  {
    text = $0
    sub(/^[ \t]+/, "", text)
    sub(/[ \t]+$/, "", text)
    if (in_comment) {
      if (index(text, "*/")) in_comment = 0
      next
    }
    if (text ~ /^\/\*/) {
      if (!index(text, "*/")) in_comment = 1
      next
    }
    if (text == "" || text ~ /^\/\//) next
    if (text ~ /^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|endfunction|generate|endgenerate|for)([^A-Za-z0-9_]|$)/) next
    if (text ~ /^`/ || text ~ /\t/ || text ~ /if \(!rst_n\)/) next
    applies = 0
    for (i = 1; i <= n_ops; i++) if (mutate(op_list[i], text) != "") applies = 1
    if (!applies) next

    # Classify by condition or by the name of the assigned signal
    kind = "datapath"
    if (text ~ /(^|[^A-Za-z0-9_])(if|case) \(/) kind = "control"
    target = text
    sub(/^assign /, "", target)
    sub(/^[A-Za-z0-9_'\'']+( *, *[A-Za-z0-9_'\'']+)* *: /, "", target)
    if (match(target, /^[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])* (<=|=) /)) {
      target = substr(target, 1, RLENGTH)
      sub(/[[ ].*/, "", target)
      n_words = split(target, name_words, "_")
      for (i = 1; i <= n_words; i++) if (name_words[i] in control) kind = "control"
    }
    print FILENAME "\t" FNR "\t" kind "\t" text
  }
' >"$work/candidates.tsv"

# Start the table, and leave out lines it already holds
if [ ! -f "$table" ]; then
  {
    echo "# Generated by dv/mutants/draw.sh. Deliberate bugs planted one at a time in copies of the RTL for mutation testing, never in rtl/."
    echo "# id	file	line	old	new	test	status	above	below"
  } >"$table"
fi
python3 dv/mutants/locate.py check "$table" >"$work/located.tsv"
if awk -F '\t' '$2 != "ok" { print "draw: " $1 " " $2 ": " $5; bad = 1 } END { exit !bad }' "$work/located.tsv"; then
  echo "draw: set every row on its line with dv/mutants/run.sh --repoint first"
  exit 1
fi
awk -F '\t' 'NR == FNR { taken[$3 "\t" $4] = 1; next } !(($1 "\t" $2) in taken)' \
  "$work/located.tsv" "$work/candidates.tsv" >"$work/fresh.tsv"
last_id=$(awk -F '\t' '!/^#/ { sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }' "$table")

# Draw half of the lines from each class
: >"$work/drawn.tsv"
for kind in control datapath; do
  want=$((count / 2))
  [ "$kind" = control ] && want=$((count - count / 2))
  have=$(awk -F '\t' -v kind=$kind '$3 == kind' "$work/fresh.tsv" | wc -l)
  [ "$have" -lt "$want" ] && echo "draw: only $have $kind lines for $want"
  awk -F '\t' -v kind=$kind '$3 == kind' "$work/fresh.tsv" |
    shuf -n "$want" --random-source=<(yes "$seed") >>"$work/drawn.tsv"
done

# Pick each line's fault and append its row
id=$last_id
while IFS=$'\t' read -r file line kind text; do
  id=$((id + 1))
  unit=$(cut -d/ -f2 <<<"$file")
  tests=$(awk -v unit="$unit" '$1 == unit { print $2 }' "$mapping" 2>/dev/null)
  new=""
  for op in $(tr ' ' '\n' <<<"$operators" | shuf --random-source=<(yes "$seed-$id")); do
    new=$(TEXT=$text awk -v op="$op" "$mutate_awk"'BEGIN { print mutate(op, ENVIRON["TEXT"]) }')
    [ -n "$new" ] && break
  done
  context=$(python3 dv/mutants/locate.py context "$file" "$line" "$text")
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$text" "$new" "${tests:--}" drawn "$context" >>"$table"
  printf 'm%02d  %-8s %s:%s  %s  ->  %s\n' "$id" "$kind" "$file" "$line" "$text" "$new"
done <"$work/drawn.tsv"
echo "draw: $((id - last_id)) rows added to $table"
