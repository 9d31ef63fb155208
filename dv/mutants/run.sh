#!/usr/bin/env bash
# =============================================================================
# run.sh : run the mutant table against the active tests
# =============================================================================
#
# Usage: dv/mutants/run.sh target...
#
# A row's test is a make target, optionally narrowed to some of its cases as
# target:case+case, which runs the target with TB_ONLY set to those cases.
# Rows whose target is not named are pending, and so are rows left out of
# MUTANTS_ONLY when it lists row ids or units. MUTANTS_RECORD=1 writes the status of
# every row back into the table. Baselines and rows run as the targets of
# one make, in the job slots of the calling make or else MUTANTS_JOBS at a
# time. At most MUTANTS_SLOTS copies exist at once.

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=${MUTANTS_WORK:-$root/build/mutants}
mkdir -p "$work"

# A top-level build can take 2 GB, so one copy per 2 GB of free memory
memory_gb=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
slots=${MUTANTS_SLOTS:-$(( memory_gb / 2 ))}
[ "$slots" -ge 1 ] 2> /dev/null || slots=1
jobs=${MUTANTS_JOBS:-$(nproc)}
export MUTANTS_SLOTS=$slots MUTANTS_JOBS=$jobs

field() { awk -F '\t' -v id="$1" -v n="$2" '$1 == id { print $n }' "$table"; }

# Lines that now hold a row's old text, for a row whose line has moved
moved_to() {
  grep -nxF -- "$(field "$1" 6)" "$root/$(field "$1" 4)" | cut -d : -f 1 | tr '\n' ' '
}

# Make target and cases of a test
test_target() { echo "${1%%:*}"; }
test_cases() { case $1 in *:*) echo "${1#*:}" | tr '+' ' ' ;; esac; }

copy_tree() {
  rm -rf "$1" && mkdir -p "$1" && cp -r "$root/rtl" "$root/dv" "$root/syn" "$root/Makefile" "$1/"
}

# Waits for one of the copy slots and holds it on file descriptor 9 until
# the calling process ends
take_slot() {
  local i
  while :; do
    for i in $(seq 1 "$slots"); do
      exec 9> "$work/slot.$i"
      flock -n 9 && return
      exec 9>&-
    done
    sleep 1
  done
}

# Prints passed, killed, crashed, no-build or timeout. Make names the targets
# whose recipes failed, so a failure outside the test target and its own
# runs (target-name) is a build error. A kill needs the testbench to report
# it: an assertion, a check or its cycle watchdog, all of which end in
# %Error, %Fatal or a FAIL line, where an expected failure (XFAIL) is no
# kill. The test binary leaves out the line
# coverage of make coverage, which checks nothing. Copies run at a lower
# priority, so that the proofs and their time-outs are not starved when
# make ci runs everything at once.
run_test() {
  local dir=$1 test=$2 log=$3 limit=$4 rc target name
  local only=()
  name=$(test_target "$test")
  [ -n "$(test_cases "$test")" ] && only=(TB_ONLY="$(test_cases "$test")")
  timeout "$limit" nice -n 10 make -S -C "$dir" --no-print-directory BUILD="$dir/build" JOBS="$MUTANTS_JOBS" \
    TB_LINE_COVERAGE= "$name" "${only[@]}" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then echo passed; return; fi
  if [ $rc -eq 124 ]; then echo timeout; return; fi
  for target in $(grep -o '\*\*\* \[[^]]*\] Error' "$log" | sed 's/.*: \(.*\)\] Error/\1/'); do
    case $target in "$name" | "$name"-*) ;; *) echo no-build; return ;; esac
  done
  if grep -q -E '^%(Error|Fatal)|(^|[^X])FAIL' "$log"; then echo killed; else echo crashed; fi
}

# Equivalence of the mutated module with the original one, for a row whose
# test is equiv. eqy's partitioned run did not finish on the larger units in
# ten minutes, so the same Yosys equivalence passes run on the whole module.
run_equiv() {
  local dir=$1 file=$2 log=$3 limit=$4 top
  top=$(basename "$file" .sv)
  cat "$root/rtl/rfl_rdc.f" "$root/dv/models/models.f" | sed "s|^|$root/|" > "$dir/gold.f"
  cat "$root/rtl/rfl_rdc.f" "$root/dv/models/models.f" | sed "s|^|$dir/|" > "$dir/gate.f"
  cat > "$dir/equiv.ys" <<EOF
read_slang -D SYNTHESIS -f $dir/gold.f --top $top
hierarchy -top $top
proc; memory; flatten; opt_clean
rename $top gold
design -stash gold
read_slang -D SYNTHESIS -f $dir/gate.f --top $top
hierarchy -top $top
proc; memory; flatten; opt_clean
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
EOF
  timeout "$limit" nice -n 10 yosys -q -s "$dir/equiv.ys" > "$log" 2>&1
  case $? in
    0) echo equivalent ;;
    124) echo timeout ;;
    *) if grep -q 'unproven' "$log"; then echo not-equivalent; else echo crashed; fi ;;
  esac
}

# =============================================================================
# One baseline or one mutant, called back through make
# =============================================================================

# The unmutated tree must pass first. Rows of one target share a baseline
# that runs every case their tests name. A mutant gets four times the
# baseline wall-clock time plus two minutes, and a time-out is reported, not
# counted as a kill.
if [ "${1:-}" = --baseline ]; then
  test=$2
  base=$work/base-$(test_target "$test")
  take_slot
  start=$SECONDS
  copy_tree "$base"
  status=$(run_test "$base" "$test" "$base.log" 3600)
  rm -rf "$base"
  echo "$status" > "$base.status"
  echo $((4 * (SECONDS - start) + 120)) > "$base.limit"
  echo "baseline $test $status $((SECONDS - start)) s"
  exit 0
fi

if [ "${1:-}" = --mutant ]; then
  id=$2
  file=$(field "$id" 4)
  line=$(field "$id" 5)
  test=$(field "$id" 8)
  dir=$work/$id
  if [ "$test" != equiv ] && [ "$(cat "$work/base-$(test_target "$test").status")" != passed ]; then
    exit 0
  fi
  take_slot
  start=$SECONDS
  copy_tree "$dir"
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$(field "$id" 6)" ]; then
    status=line-gone
    echo "$id: line $line of $file no longer holds the old text, found at: $(moved_to "$id")"
  else
    NEW=$(field "$id" 7) awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
      "$dir/$file" > "$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"
    if [ "$test" = equiv ]; then
      status=$(run_equiv "$dir" "$file" "$work/$id.log" 900)
    else
      status=$(run_test "$dir" "$test" "$work/$id.log" "$(cat "$work/base-$(test_target "$test").limit")")
      [ "$status" = passed ] && status=survived
    fi
  fi
  rm -rf "$dir"
  printf '%s\t%s\t%s\n' "$id" "$status" $((SECONDS - start)) > "$work/$id.result"
  echo "$id $status $((SECONDS - start)) s"
  exit 0
fi

# =============================================================================
# Baselines
# =============================================================================

active=" $* "
rows=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { print $1 }' "$table")
run_ids=""
declare -A cases
for id in $rows; do
  test=$(field "$id" 8)
  target=$(test_target "$test")
  [ -z "${MUTANTS_ONLY:-}" ] || case " $MUTANTS_ONLY " in *" $id "* | *" $(field "$id" 2) "*) ;; *) continue ;; esac
  case $active in *" $target "*) ;; *) continue ;; esac
  run_ids="$run_ids $id"
  [ "$test" != equiv ] || continue
  if [ "$test" = "$target" ]; then
    cases[$target]=all
  elif [ "${cases[$target]:-}" != all ]; then
    cases[$target]="${cases[$target]:-} $(test_cases "$test")"
  fi
done
[ -n "$run_ids" ] || { echo "mutants: no active row"; exit 1; }

tests=""
for target in "${!cases[@]}"; do
  if [ "${cases[$target]}" = all ]; then
    tests="$tests $target"
  else
    tests="$tests $target:$(printf '%s\n' ${cases[$target]} | sort -u | paste -s -d +)"
  fi
done

# Baselines and rows as targets, the longest rows first so that the slots
# end close together. A row waits for the baseline of its target, and does
# not run if the baseline fails.
order="test-top unit-sova-ref unit-sova unit-timing unit-outbuf equiv"
rows_mk=$work/rows.mk
self=$root/dv/mutants/run.sh
{
  printf 'all:'
  for target in $order; do
    for id in $run_ids; do
      [ "$(test_target "$(field "$id" 8)")" = "$target" ] && printf ' %s' "$work/$id.result"
    done
  done
  for id in $run_ids; do
    case " $order " in *" $(test_target "$(field "$id" 8)") "*) ;; *) printf ' %s' "$work/$id.result" ;; esac
  done
  printf '\n'
  for test in $tests; do
    printf '%s:\n\t@"%s" --baseline "%s"\n' "$work/base-$(test_target "$test").status" "$self" "$test"
  done
  for id in $run_ids; do
    test=$(field "$id" 8)
    if [ "$test" = equiv ]; then
      printf '%s:\n' "$work/$id.result"
    else
      printf '%s: %s\n' "$work/$id.result" "$work/base-$(test_target "$test").status"
    fi
    printf '\t@"%s" --mutant %s\n' "$self" "$id"
  done
} > "$rows_mk"

parallel=()
case " ${MAKEFLAGS:-} " in *jobserver*) ;; *) parallel=(-j "$jobs") ;; esac
echo "mutants: at most $slots copies at a time"
start=$SECONDS
rm -f "$work"/base-*.status "$work"/m*.result
make -k --no-print-directory -f "$rows_mk" "${parallel[@]}"

failed=0
for test in $tests; do
  if [ "$(cat "$work/base-$(test_target "$test").status" 2> /dev/null)" != passed ]; then
    echo "mutants: $test fails on the unmutated tree, log in $work/base-$(test_target "$test").log"
    failed=1
  fi
done
[ $failed -eq 0 ] || exit 1

# =============================================================================
# Verdict
# =============================================================================

waivers=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ && $10 != ""' "$table" | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers waivers, at most two are allowed"
  failed=1
fi

: > "$work/results.tsv"
for id in $rows; do
  if [ -f "$work/$id.result" ]; then
    read -r _ status seconds < "$work/$id.result"
  else
    status=pending
    seconds=0
    if [ "$(sed -n "$(field "$id" 5)p" "$root/$(field "$id" 4)")" != "$(field "$id" 6)" ]; then
      status=pending-line-gone
      echo "$id: line $(field "$id" 5) of $(field "$id" 4) no longer holds the old text, found at: $(moved_to "$id")"
    fi
  fi
  reason=$(field "$id" 10)
  verdict=ok
  case $status in
    killed | equivalent | pending | pending-line-gone) ;;
    survived) [ -n "$reason" ] && verdict=waived || verdict=FAIL ;;
    *) verdict=FAIL ;;
  esac
  [ $verdict = FAIL ] && failed=1
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$(field "$id" 8)" "$status" "$seconds" "$verdict" >> "$work/results.tsv"
done
column -t -s $'\t' "$work/results.tsv"

if [ "${MUTANTS_RECORD:-0}" = 1 ]; then
  awk -F '\t' 'BEGIN { OFS = "\t" }
    NR == FNR { status[$1] = $3; next }
    $1 in status { $9 = status[$1] }
    { print }' "$work/results.tsv" "$table" > "$work/table.tsv" && cp "$work/table.tsv" "$table"
fi

killed=$(awk -F '\t' '$3 == "killed"' "$work/results.tsv" | wc -l)
ran=$(printf '%s\n' $run_ids | wc -l)
echo "mutants: $killed of $ran active rows killed in $((SECONDS - start)) s"
exit $failed
