#!/usr/bin/env bash
# run_mutants.sh [BUILD_DIR [JOBS]]    run every mutant of dv/mutants/mutants.txt
# run_mutants.sh --candidates          list the candidate lines the mutants were drawn from
# The mutants are deliberate test bugs (see the header of mutants.txt). Each is applied to a
# copy of the repository's files (tracked and not ignored) in BUILD_DIR/<id>/src, never to the
# product: its old text must occur exactly once in its file. The copy builds the mutant's test
# bench and runs its test through dv/scripts/run_tests.sh (the same build line as make test),
# JOBS mutants at a time. The Verilator run-time objects are compiled once for all mutants
# (one objcache folder shared by every copy, as dv/scripts/objcache.sh does for make test).
# Verdicts: killed = the test built and then failed by its own check, an assertion or its
# cycle watchdog; survived = the test passed; build error = the mutant did not build;
# no verdict = the wall-clock limit (IDN_MUTANT_TIMEOUT, default 900 s per test) or an exit
# without a failure message (a crash). A row with "proof: eqy FILE TOP" runs no test: eqy
# compares TOP (FILE, over rtl/rtl.f) of the product with that of the copy, and the mutant is
# equivalent only when eqy proves it. IDN_MUTANTS="ID ..." runs only those rows. The run
# fails unless every mutant is killed, proved equivalent or is a survivor on a waived row (at
# most two) or on a row listed as a known issue ("known: REASON": a survivor still without a
# new test or a proof, reported and counted on its own).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.txt

candidates() {  # FILE:LINE:TEXT of every logic line of rtl/ (see the header of mutants.txt)
  cd "$root" || exit 1
  git ls-files 'rtl/*.sv' 'rtl/*.svh' |
    grep -v -e '^rtl/codec/tables/' -e '^rtl/codec/gen/' -e '/idn_pkg.sv$' | sort |
    xargs awk '
    FNR == 1 { depth = 0; ports = 0; enm = 0 }
    {
      raw = $0; line = $0
      sub(/\/\/.*/, "", line)
      # Conditional text (simulation-only checks, synthesis-only or macro variants) is out.
      if (line ~ /^[ \t]*`(ifdef|ifndef)/) { depth++; next }
      if (line ~ /^[ \t]*`endif/) { depth--; next }
      if (line ~ /^[ \t]*`/ || depth > 0) next
      # Parameter and port lists, from "module" to the first line opening with ");".
      if (line ~ /^[ \t]*module[ \t]/) ports = 1
      if (ports) { if (line ~ /^[ \t]*\);/) ports = 0; next }
      if (line ~ /^[ \t]*$/) next
      # Enumerations and structures: declarations.
      if (enm) { if (line ~ /}/) enm = 0; next }
      if (line ~ /^[ \t]*typedef[ \t]+(enum|struct)/ && line !~ /}/) { enm = 1; next }
      decl = "^[ \t]*(localparam|parameter|typedef|input|output|inout|logic|wire|reg|bit|int|"
      decl = decl "integer|genvar|module|endmodule|import|package|endpackage|function|endfunction|"
      decl = decl "task|endtask|initial|end|begin|endcase|endgenerate|default:[ \t]*;)"
      decl = decl "([^A-Za-z0-9_$]|$)"
      if (line ~ decl) next
      # Instance connections and closing brackets; elaboration checks.
      if (line ~ /^[ \t]*[.)]/) next
      if (line ~ /\$(error|fatal|info|warning|display)|g_check/) next
      ops = "(assign[ \t]|<=|[^=!<>]=[^=]|==|!=|&&|\\|\\||[?]|[^A-Za-z0-9_]if[ \t]*\\(|"
      ops = ops "^[ \t]*if[ \t]*\\(|case[ \t]*\\(|for[ \t]*\\(|[-+^~!&|<>])"
      if (line ~ ops) {
        gsub(/\t/, " ", raw)
        print FILENAME ":" FNR ":" raw
      }
    }'
}
if [ "${1:-}" = --candidates ]; then candidates; exit; fi

work=${1:-$root/build/mutants}
jobs=${2:-2}
limit=${IDN_MUTANT_TIMEOUT:-900}
mkdir -p "$work"; work=$(cd "$work" && pwd)
mkdir -p "$work/objcache"

# Table records: "key: value" lines, one blank line between records.
ids=(); declare -A mfile mold mnew mtest mwaive mproof mknown
id=
while IFS= read -r l; do
  case $l in
    \#*) continue;;
    id:*) id=$(sed -e 's/^id:[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$l"); ids+=("$id");;
    file:*) mfile[$id]=$(sed -e 's/^file:[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$l");;
    old:*) mold[$id]=${l#old: };;
    new:*) mnew[$id]=${l#new: };;
    test:*) mtest[$id]=$(sed -e 's/^test:[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$l");;
    waive:*) mwaive[$id]=${l#waive: };;
    known:*) mknown[$id]=${l#known: };;
    proof:*) mproof[$id]=${l#proof: };;
  esac
done <"$table"
[ ${#ids[@]} -gt 0 ] || { echo "no mutants in $table"; exit 1; }
# IDN_MUTANTS="ID ...": run only these rows (while working on a row; make mutants runs all).
if [ -n "${IDN_MUTANTS:-}" ]; then
  sel=()
  for id in $IDN_MUTANTS; do
    [ -n "${mfile[$id]:-}" ] || { echo "no mutant $id in $table"; exit 1; }
    sel+=("$id")
  done
  ids=("${sel[@]}")
fi
[ ${#mwaive[@]} -le 2 ] || { echo "${#mwaive[@]} waived rows: at most two are allowed"; exit 1; }

run_mutant() {  # id: writes $work/<id>/verdict (one line) and cpu (CPU-seconds)
  local id=$1 dir=$work/$1 f=${mfile[$1]} t=${mtest[$1]} res log cpu=0
  rm -rf "$dir"; mkdir -p "$dir/src" "$dir/build"
  (cd "$root" && git ls-files -z -co --exclude-standard | xargs -0 cp --parents -t "$dir/src")
  local n
  n=$(OLD=${mold[$id]} NEW=${mnew[$id]} python3 -c '
import os, sys
p = sys.argv[1]; s = open(p).read(); o = os.environ["OLD"]; w = os.environ["NEW"]
n = s.count(o) if o and o != w else 0
if n == 1:
    open(p, "w").write(s.replace(o, w))
print(n)' "$dir/src/$f" 2>&1)
  if [ "$n" != 1 ]; then
    echo "build error  $id: the old text occurs $n times in $f" >"$dir/verdict"; return
  fi
  if [ -n "${mproof[$id]:-}" ]; then prove "$id"; return; fi
  grep "^$t " "$dir/src/dv/tests.txt" >"$dir/src/list.txt"
  [ -s "$dir/src/list.txt" ] || { echo "build error  $id: no test $t" >"$dir/verdict"; return; }
  ln -s "$work/objcache" "$dir/build/objcache"
  # The mutant benches are built without coverage instrumentation (IDN_COVERAGE=0): a verdict
  # needs no coverage data. Measured (CPU-seconds of builds and tests, one job, loaded
  # machine): mutants m07, m21, m02 and m19 took 420 without it against 471 with it.
  (cd "$dir/src" && : >dv/known_issues.txt &&
    IDN_COVERAGE=0 IDN_TEST_TIMEOUT=$limit bash dv/scripts/run_tests.sh list.txt "$dir/build" 1 \
      >"$dir/run.log" 2>&1)
  log=$dir/build/logs/$t.log
  res=$(cat "$log.res" 2>/dev/null || echo "no result")
  cpu=$(cat "$dir"/build/*/build.time "$log.cpu" 2>/dev/null |
    awk 'NF == 3 {s += $2 + $3} NF == 2 {s += $1 + $2} END {print int(s)}')
  echo "$cpu" >"$dir/cpu"
  local why
  why=$(grep -m1 -E 'IDN-TEST FAIL|Assertion failed|%Error|%Fatal' "$log" 2>/dev/null | cut -c1-110)
  case $res in
    PASS*) if [ -n "${mwaive[$id]:-}" ]; then
             echo "survived     $id ($t, cpu $cpu s) waived: reason in the table"
           elif [ -n "${mknown[$id]:-}" ]; then
             echo "survived     $id ($t, cpu $cpu s) known issue: reason in the table"
           else echo "survived     $id ($t, cpu $cpu s)"; fi;;
    *"(build)"*) echo "build error  $id ($t): see $dir/build";;
    *"wall-clock limit"*) echo "no verdict   $id ($t): wall-clock limit of $limit s";;
    *"(exit"*) if [ -n "$why" ]; then echo "killed       $id by $t (cpu $cpu s): $why"
               else echo "no verdict   $id ($t): $res without a failure message"; fi;;
    *) echo "no verdict   $id ($t): $res";;
  esac >"$dir/verdict"
  # Keep the logs, drop the models (about 100 MB a bench).
  find "$dir/build" -mindepth 1 -maxdepth 1 -type d ! -name logs ! -name objcache \
    -exec rm -rf {} +
}

flist() {  # ROOT: the files and include folders of rtl/rtl.f, with absolute paths
  python3 -c '
import os, sys
def expand(root, f, out):
    for l in open(os.path.join(root, f)):
        l = l.split("//")[0].strip()
        if l.startswith("-f "): expand(root, l[3:].strip(), out)
        elif l.startswith("+incdir+"): out.append("-I" + os.path.join(root, l[8:]))
        elif l: out.append(os.path.join(root, l))
out = []; expand(sys.argv[1], "rtl/rtl.f", out); print(" ".join(out))' "$1"
}

prove() {  # id: eqy of the product (gold) against the copy (gate)
  local id=$1 dir=$work/$1 wrap top rc cpu side
  read -r _ wrap top <<<"${mproof[$id]}"
  for side in gold gate; do
    local r=$root; [ $side = gate ] && r=$dir/src
    printf '[%s]\nread_slang %s %s --top %s\nprep -flatten -top %s\nmemory_map\n\n' \
      "$side" "$(flist "$r")" "$r/$wrap" "$top" "$top"
  done >"$dir/eq.eqy"
  # Induction of depth 2 per partition (yosys sat): a partition that it cannot prove fails.
  printf '[strategy sat]\nuse sat\ndepth 2\n' >>"$dir/eq.eqy"
  local TIMEFORMAT='%U %S'
  { time (cd "$dir" && TMPDIR=/tmp timeout "$limit" eqy -f -j 1 eq.eqy >eqy.log 2>&1); } \
    2>"$dir/eqy.time"
  rc=$?
  cpu=$(awk '{print int($1 + $2)}' "$dir/eqy.time"); echo "$cpu" >"$dir/cpu"
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
    echo "equivalent   $id (eqy $top, cpu $cpu s)"
  elif [ $rc -eq 124 ]; then echo "no verdict   $id (eqy $top): wall-clock limit of $limit s"
  else echo "survived     $id (eqy $top: not proved equivalent, see $dir/eqy.log)"
  fi >"$dir/verdict"
  rm -rf "$dir/eq"
}

t0=$(date +%s)
running=0
for id in "${ids[@]}"; do
  if [ "$running" -ge "$jobs" ]; then wait -n; running=$((running - 1)); fi
  run_mutant "$id" &
  running=$((running + 1))
done
wait
bad=0; killed=0; equiv=0; waived=0; known=0; cpu=0
for id in "${ids[@]}"; do
  v=$(cat "$work/$id/verdict" 2>/dev/null || echo "no verdict   $id: no result")
  echo "$v"
  case $v in
    killed*) killed=$((killed + 1));;
    equivalent*) equiv=$((equiv + 1));;
    survived*waived:*) waived=$((waived + 1));;
    survived*"known issue:"*) known=$((known + 1));;
    *) bad=$((bad + 1));;
  esac
  cpu=$((cpu + $(cat "$work/$id/cpu" 2>/dev/null || echo 0)))
done
echo "mutants: ${#ids[@]}, killed $killed, equivalent $equiv, waived survivors $waived," \
  "survivors listed as known issues $known," \
  "failing $bad;" \
  "wall $(($(date +%s) - t0)) s at $jobs jobs, cpu $cpu s (builds and tests)"
[ $bad -eq 0 ]
