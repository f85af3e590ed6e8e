#!/usr/bin/env bash
# run_checks.sh KIND BUILD_DIR JOBS
# Runs one static check on every lint harness of lint/tops.txt in both shipped
# configurations and on both shipped tops, JOBS at a time. KIND: verilator (lint -Wall),
# slang, or elab (Yosys read_slang: no latch; check -assert: no combinational loop, no
# undriven or multiply driven net). Each run logs to BUILD_DIR/<kind>/<top>.<cfg>.log; any
# failure, or a missing tool, fails the whole check and its log is printed.
set -u
kind=$1; build=$2; jobs=${3:-2}
case $kind in
  verilator) tool=verilator;; slang) tool=slang;; elab) tool=yosys;;
  *) echo "unknown check: $kind"; exit 1;;
esac
command -v "$tool" >/dev/null || { echo "$tool not found"; exit 1; }
out=$build/$kind
mkdir -p "$out"
# The shipped tops first: the datacenter top is the longest run, so it starts at once and the
# harnesses run beside it.
items=("idn_top_datacenter SHIP" "idn_top_boot SHIP")
for cfg in DATACENTER BOOT; do
  for top in $(sed -e 's/#.*//' lint/tops.txt); do items+=("$top $cfg"); done
done

one() {  # top cfg
  local top=$1 cfg=$2 log="$out/$1.$2.log" src
  if [ "$cfg" = SHIP ]; then src=(-f rtl/rtl.f -f rtl/top/top.f); def=()
  else src=(-f rtl/rtl.f "lint/harness/$top.sv"); def=("-DIDN_CFG=IDN_CFG_$cfg"); fi
  case $kind in
    verilator)
      verilator --lint-only -Wall -Irtl/common lint/verilator.vlt "${src[@]}" \
        ${def[@]/#-D/+define+} --top-module "$top" >"$log" 2>&1;;
    slang)
      slang -q -Irtl/common "${src[@]}" "${def[@]}" --top "$top" >"$log" 2>&1;;
    elab)
      TMPDIR=/tmp yosys -q -l "$log.yosys" -p "
        read_slang -Irtl/common ${src[*]} ${def[*]} -DSYNTHESIS --top $top;
        hierarchy -check -top $top; proc; flatten; opt_clean;
        select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
        check -assert" >"$log" 2>&1;;
  esac
  local rc=$?
  if [ $rc -eq 0 ]; then echo "PASS $kind $top ($cfg)"
  else echo "FAIL $kind $top ($cfg), exit $rc"; tail -30 "$log"; fi
}
export -f one; export kind out
printf '%s\n' "${items[@]}" | xargs -P "$jobs" -L 1 bash -c 'one "$@"' _ | tee "$out/summary.txt"
n=$(grep -c '^PASS' "$out/summary.txt"); f=$(grep -c '^FAIL' "$out/summary.txt")
echo "$kind: $n passed, $f failed of ${#items[@]}"
[ "$f" -eq 0 ] && [ "$n" -eq ${#items[@]} ]
