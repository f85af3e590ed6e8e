#!/usr/bin/env bash
# run_formal.sh [WORK_DIR] [JOBS]
# Runs every task of every .sby file in dv/formal with SymbiYosys, JOBS at a time (default
# 2). A task passes only when SymbiYosys reports PASS; a failed, undecided (UNKNOWN, ERROR),
# timed-out (IDN_FORMAL_TIMEOUT seconds of wall clock, default 1,200: the longest proof,
# s4_slots, takes about 200 CPU-seconds and ran past 600 s of wall clock on a loaded
# machine) or crashed proof, or a missing tool, fails the run. One line per task: PASS or
# FAIL, the engine, its depth (PDR: the highest frame reached before the invariant closed;
# k-induction: the induction length k and the base case depth; a bounded check: its depth,
# marked bounded; a cover run: its depth, every cover statement reached) and the wall-clock
# and CPU seconds. Work directories go under WORK_DIR (default build/formal).
set -u
here=$(cd "$(dirname "$0")" && pwd)
work=${1:-build/formal}
jobs=${2:-2}
limit=${IDN_FORMAL_TIMEOUT:-1200}
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 timeout; do
  command -v "$tool" >/dev/null || { echo "FAIL: $tool not found"; exit 1; }
done
mkdir -p "$work"
work=$(cd "$work" && pwd)
export TMPDIR=/tmp

# Task list: "file task" per line, in file order.
items=()
for sby_file in "$here"/*.sby; do
  mapfile -t tasks < <(awk '/^\[tasks\]/{t=1; next} /^\[/{t=0} t && NF && !/^#/ {print $1}' \
    "$sby_file")
  [ ${#tasks[@]} -gt 0 ] || tasks=("-")
  for task in "${tasks[@]}"; do items+=("$(basename "$sby_file") $task"); done
done
[ ${#items[@]} -gt 0 ] || { echo "FAIL: no .sby file in $here"; exit 1; }

one() {  # file task
  local file=$1 task=$2 base dir log rc engine mode depth result t
  base=${file%.sby}
  [ "$task" = - ] && task=""
  dir="$work/${base}${task:+_$task}"
  log="$dir.log"
  local TIMEFORMAT='%R %U %S'
  # The [files] sections name paths relative to this directory.
  { time (cd "$here" && timeout "$limit" sby -f -d "$dir" "$file" $task >"$log" 2>&1); } \
    2>"$log.time"
  rc=$?
  t=$(awk '{printf "%d s, cpu %d s", $1, $2 + $3}' "$log.time")
  engine=$(awk '/^\[engines\]/{e=1; next} /^\[/{e=0} e && NF && !/^#/ {print; exit}' \
    "$here/$file")
  mode=$(awk '$1 == "mode" {print $2; exit}' "$here/$file")
  case "$engine" in
    *pdr*)
      # The highest frame reached (over the anytime passes of a multi-output run).
      depth=$(grep -oE 'engine_0: +[0-9]+ :' "$log" | grep -oE '[0-9]+ :' | tr -d ' :' |
        sort -n | tail -1)
      depth="frame ${depth:-?}";;
    smtbmc*)
      if [ "$mode" = cover ]; then
        depth="cover, all reached within depth $(awk '$1 == "depth" {print $2; exit}' \
          "$here/$file")"
      elif [ "$mode" = prove ]; then
        local d s
        d=$(grep -oE 'Trying induction in step [0-9]+' "$log" | head -1 | grep -oE '[0-9]+$')
        s=$(grep -oE 'Trying induction in step [0-9]+' "$log" | tail -1 | grep -oE '[0-9]+$')
        if [ -n "$d" ] && [ -n "$s" ]; then depth="k=$((d - s)), base case depth $d"
        else depth="k=?"; fi
      else
        depth="depth $(awk '$1 == "depth" {print $2; exit}' "$here/$file"), bounded"
      fi;;
    *) depth="depth ?";;
  esac
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    result=PASS
  else
    result="FAIL ($(grep -o "DONE ([A-Z]*" "$log" | tail -1 | cut -d'(' -f2))"
    [ $rc -eq 124 ] && result="FAIL (timeout ${limit} s)"
    [ "$result" = "FAIL ()" ] && result="FAIL (no result, exit $rc)"
  fi
  local see=""
  [ "$result" = PASS ] || see=", see $log"
  echo "$result ${base} ${task:-(one task)}: ${engine}, ${depth} (${t})${see}"
}
export -f one
export work here limit

printf '%s\n' "${items[@]}" | xargs -P "$jobs" -L 1 bash -c 'one "$@"' _ >"$work/summary.txt"
# Summary in task order.
for it in "${items[@]}"; do
  set -- $it
  t=$2; [ "$t" = - ] && t="(one task)"
  grep -E "^(PASS|FAIL[^ ]*( \([^)]*\))?) ${1%.sby} ${t//(/\\(}:" "$work/summary.txt" ||
    echo "FAIL ${1%.sby} $t: no result line"
done | tee "$work/summary_ordered.txt"
pass=$(grep -c '^PASS' "$work/summary_ordered.txt")
fail=$(grep -c '^FAIL' "$work/summary_ordered.txt")
echo "$pass proofs passed, $fail failed of ${#items[@]}"
[ "$fail" -eq 0 ] && [ "$pass" -eq ${#items[@]} ]
