#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines and faults into the mutant table
# =============================================================================
#
# Usage: dv/mutants/draw.sh [seed] [control count] [data count] [unit...]
#
# The first draw writes the table. A later draw only appends rows, on lines
# that no row holds yet, with a new seed. Naming units limits a later draw
# to them, to replace a row that left the table.

set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=${1:-riffle-1}
control_count=${2:-15}
data_count=${3:-15}
units="frontend timing equalizer sova framer outbuf regs sequencer"
only=${*:4}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Seeded byte stream, so that every shuf of a draw can be repeated
stream() { openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"$seed/$1" < /dev/zero 2> /dev/null; }
draw() { shuf -n "$1" --random-source=<(stream "$2"); }

# =============================================================================
# Candidate lines and their faults
# =============================================================================

# A candidate is a logic line of a unit file that holds an operator of the
# fixed list. Comments, declarations, module headers, instance connections,
# loop headers, generate conditions, reset conditions, strings and `ifndef
# SYNTHESIS blocks are left out. A line is control when it is an if, case or
# while condition, when it sets a one-bit constant, when its target is named
# as control state (valid, ready, pop, push, full, empty, pointer, counter,
# state, flag and the like), or when it holds a logical, comparison or
# negation operator. Every other line is data.
#
# Fixed operator list: == and != swapped, < to <=, <= (inside parentheses,
# so never the assignment) to <, > to >=, >= to >, && and || swapped, + and -
# swapped outside brackets, 1'b1 and 1'b0 swapped, an increment's 1 to 2,
# ! or ~ removed, >>> to >>, a literal bit index moved by one.
files=$(cd rtl && ls rfl_frontend.sv rfl_timing.sv rfl_tim_*.sv rfl_equalizer.sv rfl_eq_*.sv rfl_sova.sv \
  rfl_sova_*.sv rfl_framer*.sv rfl_outbuf.sv rfl_ob_*.sv rfl_regs*.sv rfl_cdc_fifo.sv \
  rfl_sequencer.sv rfl_seq_*.sv | grep -v '^rfl_sova_pkg\.sv$')

(cd rtl && awk '
  function unit_of(name) {
    if (name ~ /^rfl_(timing|tim_)/) return "timing"
    if (name ~ /^rfl_sova/) return "sova"
    if (name ~ /^rfl_framer/) return "framer"
    if (name ~ /^rfl_(outbuf|ob_)/) return "outbuf"
    if (name ~ /^rfl_(regs|cdc_fifo)/) return "regs"
    if (name ~ /^rfl_seq/) return "sequencer"
    if (name ~ /^rfl_(equalizer|eq_)/) return "equalizer"
    return "frontend"
  }
  function emit(pos, len, text, op) {
    count++
    new[count] = substr(line, 1, pos - 1) text substr(line, pos + len)
    if (op) logical = 1
  }
  function scan(s,    i, n, c, two, three, rest, depth, bracket, lit) {
    n = length(s); depth = 0; bracket = 0
    for (i = 1; i <= n; i++) {
      c = substr(s, i, 1); two = substr(s, i, 2); three = substr(s, i, 3); rest = substr(s, i + 1)
      if (c == "(") depth++
      if (c == ")") depth--
      if (c == "]") bracket--
      if (c == "[") {
        bracket++
        if (match(substr(s, i), /^\[[0-9]+\]/)) {
          lit = substr(s, i + 1, RLENGTH - 2) + 0
          emit(i + 1, RLENGTH - 2, lit > 0 ? lit - 1 : lit + 1, 0)
        }
        continue
      }
      if (three == ">>>") { emit(i, 3, ">>", 0); i += 2; continue }
      if (three == "<<<" || three == "===" || three == "!==") { i += 2; continue }
      if (two ~ /^(<<|>>|->|\+\+|--|\+:|-:|\+=|-=|~\^|~&|~\||\^~)$/) { i++; continue }
      if (two == "==") { emit(i, 2, "!=", 1); i++; continue }
      if (two == "!=") { emit(i, 2, "==", 1); i++; continue }
      if (two == "&&") { emit(i, 2, "||", 1); i++; continue }
      if (two == "||") { emit(i, 2, "&&", 1); i++; continue }
      if (two == "<=") { if (depth > 0) emit(i, 2, "<", 1); i++; continue }
      if (two == ">=") { emit(i, 2, ">", 1); i++; continue }
      if (c == "<") { emit(i, 1, "<=", 1); continue }
      if (c == ">") { emit(i, 1, ">=", 1); continue }
      if (c == "!") { emit(i, 1, "", 1); continue }
      if (c == "~") { emit(i, 1, "", 0); continue }
      if (substr(s, i, 4) ~ /^1.b[01]$/ && substr(s, i - 1, 1) !~ /[0-9A-Za-z_]/ && substr(s, i + 1, 1) == "'\''") {
        emit(i, 4, substr(s, i + 3, 1) == "1" ? "1'\''b0" : "1'\''b1", 0)
        i += 3
        continue
      }
      if ((c == "+" || c == "-") && bracket == 0) {
        emit(i, 1, c == "+" ? "-" : "+", 0)
        if (c == "+" && match(rest, /^[ \t]*1'\''b1/)) emit(i + RLENGTH - 3, 4, "2'\''d2", 0)
        else if (c == "+" && match(rest, /^[ \t]*1([^0-9A-Za-z_'\''.]|$)/)) emit(i + index(rest, "1"), 1, "2", 0)
        else if (c == "+" && match(rest, /^[ \t]*[0-9]*'\''[sS]?[dh]1([^0-9A-Za-z_]|$)/)) {
          lit = substr(rest, 1, RLENGTH)
          sub(/[^0-9A-Za-z_]$/, "", lit)
          emit(i + length(lit), 1, "2", 0)
        }
      }
    }
  }
  FNR == 1 { skip = 0; header = 0; record = 0; unit = unit_of(FILENAME) }
  {
    line = $0; code = line
    sub(/\/\/.*/, "", code)
    if (code ~ /^[ \t]*`ifndef[ \t]+SYNTHESIS/) { skip = 1; next }
    if (skip) {
      if (code ~ /^[ \t]*`if/) skip++
      if (code ~ /^[ \t]*`endif/) skip--
      next
    }
    if (code ~ /^[ \t]*module[ \t]/) header = 1
    if (header) { if (code ~ /^[ \t]*\);/) header = 0; next }
    if (code ~ /^[ \t]*typedef[ \t]+(struct|enum|union)/) record = 1
    if (record) { if (code ~ /}/) record = 0; next }
    if (code ~ /^[ \t]*$/ || code ~ /"/ || code ~ /^[ \t]*`/) next
    if (code ~ /^[ \t]*(logic|wire|reg|bit|int|integer|longint|byte|localparam|parameter|typedef|input|output|inout|genvar|import|function|task)[ \t\[;]/) next
    if (code ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_]*_[te][ \t\[]/) next
    if (code ~ /^[ \t]*(\.|#\(|\)[ \t]*[a-z_])/) next
    if (code ~ /(assert|assume|cover|property|sequence|\|->|\|=>|\$display|\$error|\$fatal|\$warning)/) next
    if (code ~ /^[ \t]*(end[ \t]+)?(else[ \t]+)?for[ \t]*\(/) next
    if (code ~ /if[ \t]*\([ \t]*![A-Za-z0-9_]*rst_n[A-Za-z0-9_]*[ \t]*\)/) next
    if (code ~ /^[ \t]*if[ \t]*\(.*begin[ \t]*:/) next

    count = 0; logical = 0
    scan(code)
    if (count == 0) next
    class = logical ? "control" : "data"
    if (code ~ /^[ \t]*(end[ \t]+)?(else[ \t]+)?(if|case|unique[ \t]+case|priority[ \t]+case|while)[ \t]*\(/) class = "control"
    target = code
    sub(/^[ \t]*(assign[ \t]+)?/, "", target)
    sub(/[^A-Za-z0-9_.].*/, "", target)
    if (code ~ /=[ \t]*1'\''b[01][ \t]*;/) class = "control"
    if (target ~ /(state|valid|ready|pop|push|full|empty|ptr|head|tail|count|cnt|idx|index|flag|fire|done|busy|lock|start|first|last|open|close|sel|enable|gate|abort|pending|active|sticky)/) class = "control"
    for (k = 1; k <= count; k++) print unit "\t" class "\t" FILENAME "\t" FNR "\t" line "\t" new[k]
  }
' $files) > "$work/sites.tsv"

cut -f 1-4 "$work/sites.tsv" | uniq > "$work/lines.tsv"
if [ -f "$table" ]; then
  awk -F '\t' '!/^#/ && $1 != "id" { print $4 "\t" $5 }' "$table" > "$work/taken.tsv"
  awk -F '\t' 'NR == FNR { taken[$0] = 1; next } !(($3 "\t" $4) in taken)' \
    "$work/taken.tsv" "$work/lines.tsv" > "$work/free.tsv"
  mv "$work/free.tsv" "$work/lines.tsv"
fi
if [ -n "$only" ]; then
  awk -F '\t' -v only=" $only " 'index(only, " " $1 " ")' "$work/lines.tsv" > "$work/only.tsv"
  mv "$work/only.tsv" "$work/lines.tsv"
fi

# =============================================================================
# Draw
# =============================================================================

# The first draw takes one control and one data line from every unit, or two
# of one class where the unit has no line of the other. The rest of each
# class is drawn from all units together.
: > "$work/picked.tsv"
if [ ! -f "$table" ]; then
  for unit in $units; do
    for class in control data; do
      other=$([ $class = control ] && echo data || echo control)
      pick=$(awk -F '\t' -v u=$unit -v c=$class '$1 == u && $2 == c' "$work/lines.tsv" | draw 1 "$unit/$class")
      [ -n "$pick" ] || pick=$(awk -F '\t' -v u=$unit -v c=$other '$1 == u && $2 == c' "$work/lines.tsv" |
        grep -vxFf <(cat "$work/picked.tsv" /dev/null) | draw 1 "$unit/$class/other")
      [ -n "$pick" ] || { echo "draw: unit $unit has no candidate line" >&2; exit 1; }
      echo "$pick" >> "$work/picked.tsv"
    done
  done
fi

for class in control data; do
  want=$([ $class = control ] && echo "$control_count" || echo "$data_count")
  have=$(awk -F '\t' -v c=$class '$2 == c' "$work/picked.tsv" | wc -l)
  awk -F '\t' -v c=$class '$2 == c' "$work/lines.tsv" | grep -vxFf <(cat "$work/picked.tsv" /dev/null) |
    draw $((want > have ? want - have : 0)) "fill/$class" >> "$work/picked.tsv"
done

# =============================================================================
# Faults and table rows
# =============================================================================

if [ ! -f "$table" ]; then
  {
    echo "# Riffle-RDC mutant table. Every row is a deliberate test bug, applied to a copy of"
    echo "# the tree by dv/mutants/run.sh and never to the product. Status is written after a run."
    echo "# A waiver needs a reason. A row leaves only when it does not build or its line is gone."
    printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\tstatus\treason\n'
  } > "$table"
fi
last=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

sort -t $'\t' -k 3,3 -k 4,4n "$work/picked.tsv" | while IFS=$'\t' read -r unit class file line; do
  last=$((last + 1))
  case $unit in
    timing | outbuf | sova) test=unit-$unit ;;
    *) test=test-top ;;
  esac
  awk -F '\t' -v f="$file" -v l="$line" '$3 == f && $4 == l' "$work/sites.tsv" | draw 1 "$file/$line" |
    awk -F '\t' -v id="$(printf 'm%02d' $last)" -v test=$test 'BEGIN { OFS = "\t" }
      { print id, $1, $2, "rtl/" $3, $4, $5, $6, test, "", "" }'
done >> "$table"
