#!/usr/bin/env bash
# run_formal.sh [WORK_DIR]
# Runs every task of every .sby file in dv/formal with SymbiYosys. A task passes only when
# SymbiYosys reports PASS (proved); a failed, undecided (UNKNOWN), timed-out or crashed
# proof, or a missing tool, fails the run. Work directories go under WORK_DIR
# (default build/formal); run from the repository root or anywhere else.
set -u
here=$(cd "$(dirname "$0")" && pwd)
work=${1:-build/formal}
limit=${IDN_FORMAL_TIMEOUT:-900}
for tool in sby yosys yosys-abc; do
  command -v "$tool" >/dev/null || { echo "$tool not found"; exit 1; }
done
mkdir -p "$work"
work=$(cd "$work" && pwd)
export TMPDIR=${TMPDIR:-/tmp}
# The [files] sections name paths relative to this directory.
cd "$here" || exit 1
pass=0; fail=0
for sby_file in "$here"/*.sby; do
  base=$(basename "$sby_file" .sby)
  # Task names: the lines of the [tasks] section.
  mapfile -t tasks < <(awk '/^\[tasks\]/{t=1; next} /^\[/{t=0} t && NF {print $1}' "$sby_file")
  [ ${#tasks[@]} -gt 0 ] || tasks=("")
  for task in "${tasks[@]}"; do
    dir="$work/${base}${task:+_$task}"
    start=$(date +%s)
    timeout "$limit" sby -f -d "$dir" "$sby_file" $task >"$dir.log" 2>&1
    rc=$?
    secs=$(( $(date +%s) - start ))
    if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$dir.log"; then
      pass=$((pass + 1)); echo "PASS ${base} ${task} (${secs} s)"
    else
      fail=$((fail + 1))
      status=$(grep -o "DONE ([A-Z]*" "$dir.log" | tail -1 | cut -d'(' -f2)
      echo "FAIL ${base} ${task}: ${status:-no result, exit $rc} (${secs} s), see $dir.log"
    fi
  done
done
echo "$pass proofs passed, $fail failed"
[ $fail -eq 0 ]
