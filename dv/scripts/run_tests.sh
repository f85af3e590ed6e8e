#!/usr/bin/env bash
# run_tests.sh LIST BUILD_DIR JOBS
# Builds each testbench named in LIST once per configuration with Verilator (assertions on,
# random initial state) and runs its tests in parallel. A test passes only when the
# simulation exits 0 and prints "IDN-TEST PASS <name>"; a build error, a crash, a missing
# line or the wall-clock limit is a failure. Tests listed in dv/known_issues.txt run and are
# reported, but their failure does not fail the run; a known issue that passes is reported.
# LIST lines: name config top filelist [plusargs...]   (config: DATACENTER or BOOT)
set -u
list=$1; build=$2; jobs=${3:-2}
limit=${IDN_TEST_TIMEOUT:-1800}
known=dv/known_issues.txt
mkdir -p "$build/logs"
command -v verilator >/dev/null || { echo "verilator not found"; exit 1; }
mapfile -t tests < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list")
[ ${#tests[@]} -gt 0 ] || { echo "no tests in $list"; exit 1; }

build_one() {  # top cfg filelist
  local top=$1 cfg=$2 fl=$3 dir="$build/$1.$2" copt=()
  mkdir -p "$dir"
  # The datacenter top model is about 180 MB of C++: it is left in many small files
  # (--output-groups 0, instead of one file per build job) so that the C++ build spreads over
  # the cores, with -O1 for the evaluation code and -O0 for the constructors (OPT_SLOW).
  # Measured on 8 cores: -O1 builds in about 6 minutes; -O2 takes 10 and runs slower.
  # The boot top bench writes the environment's covergroups (cov_summary.sh).
  case "$top.$cfg" in tb_idn_top.DATACENTER)
    copt=(--output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1");;
    tb_idn_top.BOOT) copt=(--coverage-user);; esac
  local TIMEFORMAT='%R %U %S' rc
  { time verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -Irtl/common -f rtl/rtl.f -f "$fl" \
    +define+IDN_CFG=IDN_CFG_"$cfg" --top-module "$top" -Mdir "$dir" "${copt[@]}" \
    -O2 --build-jobs "${bjobs:-2}" >"$dir/build.log" 2>&1; } 2>"$dir/build.time"
  rc=$?
  # Wall-clock and CPU seconds of the build, for the CI time estimate
  awk -v b="$top ($cfg)" '{printf "build %s: %d s, cpu %d s\n", b, $1, $2 + $3}' \
    "$dir/build.time"
  if [ $rc -eq 0 ]; then echo ok >"$dir/built"
  else echo "build failed: $top ($cfg), see $dir/build.log"; fi
}
export -f build_one; export build

run_one() {  # name cfg top filelist plusargs...
  local name=$1 cfg=$2 top=$3; shift 4
  local dir="$build/$top.$cfg" log="$build/logs/$name.log"
  if [ ! -f "$dir/built" ]; then echo "FAIL $name (build)" >"$log.res"; return; fi
  # Random initial state: a +verilator+seed+N or +verilator+rand+reset+N on the test's line
  # is used as given; otherwise the seed is derived from the test name.
  local seed vargs=()
  seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)
  case " $* " in *" +verilator+rand+reset+"*) ;; *) vargs+=(+verilator+rand+reset+2);; esac
  case " $* " in *" +verilator+seed+"*) ;; *) vargs+=(+verilator+seed+$((seed % 1000 + 1)));; esac
  rm -f "$build/logs/$name.cov.dat"
  [ "$top.$cfg" = tb_idn_top.BOOT ] && vargs+=(+verilator+coverage+file+"$build/logs/$name.cov.dat")
  local t0; t0=$(date +%s)
  local TIMEFORMAT='%U %S'
  { time timeout "$limit" "$dir/V$top" "${vargs[@]}" "$@" >"$log" 2>&1; } 2>"$log.cpu"
  local rc=$? t; t="$(($(date +%s) - t0)) s, cpu $(awk 'END {print int($1 + $2)}' "$log.cpu") s"
  if [ $rc -eq 0 ] && grep -q "^IDN-TEST PASS $name\b" "$log"; then
    echo "PASS $name ($t)" >"$log.res"
  elif [ $rc -eq 124 ]; then echo "FAIL $name (wall-clock limit, $t)" >"$log.res"
  else echo "FAIL $name (exit $rc, $t)" >"$log.res"; fi
}
export -f run_one; export limit

# Build each (top, config) once; the tests of a build start as soon as it is built. A build
# appends its tests to a FIFO, one line per write (so lines of two builds never mix), and
# one pool of JOBS test slots reads it. The datacenter top and codec benches (the longest
# compiles) build two at a time with all cores each; the others JOBS at a time.
ncpu=$(nproc)
queue="$build/queue"
printf '%s\n' "${tests[@]}" >"$build/tests.lst"
rm -f "$queue"
mkfifo "$queue"
queue_tests() {  # top cfg
  local line
  while IFS= read -r line; do printf '%s\n' "$line" >"$queue"; done \
    < <(awk -v t="$1" -v c="$2" '$3 == t && $2 == c' "$build/tests.lst")
}
export -f queue_tests; export queue
builds=$(printf '%s\n' "${tests[@]}" | awk '{print $3, $2, $4}' | sort -u)
big=$(echo "$builds" | grep -E '^tb_idn_(top|codec) DATACENTER' || true)
small=$(echo "$builds" | grep -vE '^tb_idn_(top|codec) DATACENTER' || true)
start_builds() {  # list parallel build_jobs
  [ -n "$1" ] || return 0
  echo "$1" | bjobs=$3 xargs -P "$2" -L 1 bash -c \
    'rm -f "$build/$0.$1/built"; build_one "$0" "$1" "$2"; queue_tests "$0" "$1"'
}
# The FIFO is held open here until every build has queued its tests, so the pool sees its
# end only then.
exec 3<>"$queue"
# (the children do not inherit that descriptor: each open of the FIFO is its own)
xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$queue" 3>&- &
pool_pid=$!
start_builds "$big" 2 "$ncpu" 3>&- &
big_pid=$!
start_builds "$small" "$jobs" 2 3>&-
wait "$big_pid"
exec 3>&-
wait "$pool_pid"
rm -f "$queue"

pass=0; fail=0; kfail=0; kpass=0
for t in "${tests[@]}"; do
  name=$(echo "$t" | awk '{print $1}')
  res=$(cat "$build/logs/$name.log.res" 2>/dev/null || echo "FAIL $name (no result)")
  if grep -q "^$name\b" "$known" 2>/dev/null; then
    case $res in PASS*) kpass=$((kpass+1)); echo "$res (listed as a known issue)";;
      *) kfail=$((kfail+1)); echo "$res (known issue: $(grep "^$name\b" "$known" | cut -d' ' -f2-))";;
    esac
  else
    case $res in PASS*) pass=$((pass+1));; *) fail=$((fail+1)); tail -5 "$build/logs/$name.log" 2>/dev/null;; esac
    echo "$res"
  fi
done
echo "known issues: $kfail failed, $kpass passed (not counted below)"
echo "$pass passed, $fail failed"
cov=0; bash dv/scripts/cov_summary.sh "$build" || cov=1
[ $fail -eq 0 ] && [ $cov -eq 0 ]
