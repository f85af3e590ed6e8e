#!/usr/bin/env bash
# run_tests.sh LIST BUILD_DIR JOBS
# Builds each testbench named in LIST once per configuration with Verilator (assertions on,
# random initial state) and runs its tests in parallel. A test passes only when the
# simulation exits 0 and prints "IDN-TEST PASS <name>"; a build error, a crash, a missing
# line or the wall-clock limit is a failure. Tests listed in dv/known_issues.txt run and are
# reported, but their failure does not fail the run; a known issue that passes is reported.
# LIST lines: name config top filelist [plusargs...]   (config: DATACENTER or BOOT)
# Coverage (IDN_COVERAGE, default 1): every bench is built once with the covergroups
# (--coverage-user) and, all but the datacenter top bench, with Verilator's line and branch
# coverage of the RTL (--coverage-line; dv/scripts/cov_scope.vlt turns it off for the
# testbench and the Verilator library), and every test writes logs/<name>.cov.dat;
# dv/scripts/coverage.sh merges and reports them. IDN_COVERAGE=0
# builds without instrumentation and writes no data, to measure its cost: the run's cover
# summary and coverage.sh then fail.
set -u
list=$1; build=$2; jobs=${3:-2}
export IDN_COVERAGE=${IDN_COVERAGE:-1}
limit=${IDN_TEST_TIMEOUT:-1800}
known=dv/known_issues.txt
mkdir -p "$build/logs"
command -v verilator >/dev/null || { echo "verilator not found"; exit 1; }
mapfile -t tests < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list")
[ ${#tests[@]} -gt 0 ] || { echo "no tests in $list"; exit 1; }
printf "%s\n" "${tests[@]}" >"$build/tests.lst"

build_one() {  # top cfg filelist
  local top=$1 cfg=$2 fl=$3 dir="$build/$1.$2" copt=()
  mkdir -p "$dir"
  # The datacenter top model is about 230 MB of C++ in 540 files (with the covergroups only,
  # below). It is compiled in eight groups (--output-groups 8: each group reads the model's
  # headers once, not once per file, and eight still spread over eight cores), -O1 for the
  # evaluation code and -O0 for the constructors (OPT_SLOW). Measured (user+sys CPU-seconds
  # of the build, on the shared machine with other builds beside it): 1,281 with eight
  # groups, of which 176 in Verilator; one file per class (--output-groups 0) had taken 600
  # CPU-seconds of C++ for the first half of the C++ bytes when it was stopped. An earlier
  # measurement on 8 cores: -O1 builds in about 6 minutes; -O2 takes 10 and runs slower.
  # The other benches compile their evaluation code at -O1 too instead of Verilator's -Os:
  # measured (user CPU-seconds of the build), 65 against 54 on the channel smoke bench, 30
  # against 23 on the boot Chien bench, 67 for both on the boot channel bench; the channel
  # smoke test runs in the same 0.4 CPU-seconds.
  case "$top.$cfg" in
    tb_idn_top.DATACENTER)
      copt=(--output-groups 8 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1");;
    *) copt=(-MAKEFLAGS "OPT_FAST=-O1");;
  esac
  # The options are written to the build folder: coverage.sh reads which builds are
  # instrumented.
  # The datacenter top bench gets the covergroups only: its line and branch points cost
  # build and run time in the longest chain of the run. make coverage then counts the line
  # and branch points of the other benches only (the boot top bench runs the same RTL
  # modules, the unit benches their datacenter configurations); coverage.sh names the
  # benches it does not count.
  local cov=()
  if [ "$IDN_COVERAGE" = 1 ]; then
    case "$top.$cfg" in
      tb_idn_top.DATACENTER) cov=(--coverage-user);;
      *) cov=(--coverage-line --coverage-user dv/scripts/cov_scope.vlt);;
    esac
  fi
  echo "${cov[*]}" >"$dir/coverage"
  copt+=("${cov[@]}")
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
  [ -s "$dir/coverage" ] && vargs+=(+verilator+coverage+file+"$build/logs/$name.cov.dat")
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

# Scheduling: JOBS slots shared by builds and tests. Every build and test has an estimated
# cost in CPU-seconds (dv/scripts/costs.txt, measured; a build or test not listed there gets a
# default); a build's priority is its cost plus that of its longest test, a test's its cost.
# Whenever a slot is free the highest priority item that can start takes it: a build at any
# time, a test once its build is done. So the longest chain (the datacenter top model and its
# tests) starts first and nothing waits behind short items. A small build takes one slot
# (two C++ jobs, the second mostly idle); a large one (estimated over 300 CPU-seconds) takes a
# quarter of the slots and compiles with JOBS jobs, since its Verilation runs on one core.
# The first build in that order (the chain) and its tests run at normal priority and everything
# else at nice 10, and the chain's tests start before any other test: the longest chain gets
# every core it can use, the rest fills the idle ones.
# The Verilator run-time objects are compiled once and shared (dv/scripts/objcache.sh).
costs=dv/scripts/costs.txt
declare -A cost
if [ -f "$costs" ]; then
  while read -r kind a b c; do
    case $kind in build) cost["b:$a.$b"]=$c;; test) cost["t:$a"]=$b;; esac
  done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$costs")
fi
export IDN_VERILATOR_ROOT IDN_OBJCACHE OBJCACHE
IDN_VERILATOR_ROOT=$(verilator --getenv VERILATOR_ROOT)
IDN_OBJCACHE="$(cd "$build" && pwd)/objcache"
OBJCACHE="bash $(pwd)/dv/scripts/objcache.sh"
declare -A bfl bslots bjob btests tbuild tline prio
bkeys=()
for t in "${tests[@]}"; do
  read -r name cfg top fl _ <<<"$t"
  k="$top.$cfg"
  if [ -z "${bfl[$k]:-}" ]; then bkeys+=("$k"); bfl[$k]="$top $cfg $fl"; fi
  tbuild[$name]=$k; tline[$name]=$t; btests[$k]+=" $name"
  prio["t:$name"]=${cost["t:$name"]:-30}
done
quarter=$(( jobs / 4 > 0 ? jobs / 4 : 1 ))
for k in "${bkeys[@]}"; do
  c=${cost["b:$k"]:-60}; m=0
  for n in ${btests[$k]}; do [ "${prio["t:$n"]}" -gt "$m" ] && m=${prio["t:$n"]}; done
  prio["b:$k"]=$((c + m))
  if [ "$c" -gt 300 ]; then bslots[$k]=$quarter; bjob[$k]=$jobs; else bslots[$k]=1; bjob[$k]=2; fi
done
# Pending items, highest priority first (sort is stable: equal costs keep the list order).
mapfile -t pending < <({
  for k in "${bkeys[@]}"; do echo "${prio["b:$k"]} b:$k"; done
  for t in "${tests[@]}"; do n=${t%% *}; echo "${prio["t:$n"]} t:$n"; done
} | sort -s -k1,1nr | awk '{print $2}')
declare -A done_b running
free=$jobs
chain=
for it in "${pending[@]}"; do case $it in b:*) chain=${it#b:}; break;; esac; done
# The chain's tests go before every other test (in their list order).
mapfile -t pending < <(
  for it in "${pending[@]}"; do
    case $it in t:*) [ "${tbuild[${it#t:}]}" = "$chain" ] && echo "$it";; esac
  done
  for it in "${pending[@]}"; do
    case $it in t:*) [ "${tbuild[${it#t:}]}" = "$chain" ] || echo "$it";; *) echo "$it";; esac
  done)
start_item() {  # item
  local it=$1 k n nice=10
  case $it in
    b:*) k=${it#b:}; rm -f "$build/$k/built"
         [ "$k" = "$chain" ] && nice=0
         bjobs=${bjob[$k]} nice -n "$nice" bash -c 'build_one "$@"' _ ${bfl[$k]} &
         running[$!]="$it ${bslots[$k]}"; free=$((free - bslots[$k]));;
    t:*) n=${it#t:}; [ "${tbuild[$n]}" = "$chain" ] && nice=0
         nice -n "$nice" bash -c 'run_one "$@"' _ ${tline[$n]} &
         running[$!]="$it 1"; free=$((free - 1));;
  esac
}
while [ ${#pending[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  rest=()
  for it in "${pending[@]}"; do
    case $it in
      *) need=1; ready=0;;&
      b:*) need=${bslots[${it#b:}]}; ready=1;;
      t:*) need=1; ready=${done_b[${tbuild[${it#t:}]}]:-0};;
    esac
    if [ "$ready" = 1 ] && [ "$need" -le "$free" ]; then start_item "$it"
    else rest+=("$it"); fi
  done
  pending=("${rest[@]}")
  [ ${#running[@]} -gt 0 ] || break
  wait -n -p pid
  read -r it n <<<"${running[$pid]}"
  unset "running[$pid]"
  free=$((free + n))
  case $it in b:*) done_b[${it#b:}]=1;; esac
done
# Measured costs of this run, in the format of dv/scripts/costs.txt
{
  for k in "${bkeys[@]}"; do
    [ -f "$build/$k/build.time" ] &&
      awk -v b="${k%.*} ${k##*.}" '{printf "build %s %d\n", b, $2 + $3}' "$build/$k/build.time"
  done
  for t in "${tests[@]}"; do
    n=${t%% *}
    [ -f "$build/logs/$n.log.cpu" ] &&
      awk -v n="$n" 'END {printf "test %s %d\n", n, $1 + $2}' "$build/logs/$n.log.cpu"
  done
} >"$build/costs.txt"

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
