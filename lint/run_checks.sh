#!/usr/bin/env bash
# run_checks.sh KIND BUILD_DIR JOBS
# Runs one static check on every lint harness of lint/tops.txt in both shipped
# configurations and on both shipped tops, JOBS at a time. KIND: verilator (lint -Wall),
# slang, or elab (Yosys read_slang: no latch; check -assert: no combinational loop, no
# undriven or multiply driven net). Each run logs to BUILD_DIR/<kind>/<top>.<cfg>.log and
# reports its wall-clock and CPU seconds; any failure, or a missing tool, fails the whole
# check and its log is printed. IDN_CHECK_ONLY (a shell pattern on "top cfg", e.g.
# "idn_lint_codec *") limits a run to the matching items, for timing one of them.
# slang also reads every synthesis and layout unit top of syn/tops in both configurations
# with an unconnected port of its unit an error, so a unit's new port cannot be left out of
# the top that make synth and make pnr build.
set -u
kind=$1; build=$2; jobs=${3:-2}
case $kind in
  verilator) tool=verilator;; slang) tool=slang;; elab) tool=yosys;;
  *) echo "unknown check: $kind"; exit 1;;
esac
command -v "$tool" >/dev/null || { echo "$tool not found"; exit 1; }
out=$build/$kind
mkdir -p "$out"
# Longest runs first (as measured with Verilator): the datacenter top, then the datacenter
# codec, scheduler and lane harnesses and the boot top; the short harnesses run beside them.
items=("idn_top_datacenter SHIP" "idn_lint_codec DATACENTER" "idn_lint_sched DATACENTER"
  "idn_lint_lane DATACENTER" "idn_top_boot SHIP")
for cfg in DATACENTER BOOT; do
  for top in $(sed -e 's/#.*//' lint/tops.txt); do
    case " ${items[*]/%/;} " in *" $top $cfg; "*) ;; *) items+=("$top $cfg");; esac
  done
done
if [ "$kind" = slang ]; then
  for cfg in DATACENTER BOOT; do
    for f in syn/tops/idn_syn_*.sv; do
      top=$(basename "$f" .sv)
      [ "$top" = idn_syn_pkg ] || items+=("$top SYN_$cfg")
    done
  done
fi

if [ -n "${IDN_CHECK_ONLY:-}" ]; then
  sel=()
  for it in "${items[@]}"; do case "$it" in $IDN_CHECK_ONLY) sel+=("$it");; esac; done
  items=("${sel[@]}")
  [ ${#items[@]} -gt 0 ] || { echo "no check matches $IDN_CHECK_ONLY"; exit 1; }
fi

one() {  # top cfg
  local top=$1 cfg=$2 log="$out/$1.$2.log" src rc t
  local TIMEFORMAT='%R %U %S'
  { time run_one "$top" "$cfg" "$log"; } 2>"$log.time"
  rc=$?
  # Wall-clock and CPU seconds of each run, for the CI time estimate
  t=$(awk '{printf "%d s, cpu %d s", $1, $2 + $3}' "$log.time")
  if [ $rc -eq 0 ]; then echo "PASS $kind $top ($cfg) ($t)"
  else echo "FAIL $kind $top ($cfg), exit $rc ($t)"; tail -30 "$log"; fi
}

run_one() {  # top cfg log
  local top=$1 cfg=$2 log=$3 src def
  if [ "$cfg" = SHIP ]; then src=(-f rtl/rtl.f -f rtl/top/top.f); def=()
  elif [ "${cfg#SYN_}" != "$cfg" ]; then
    src=(-Werror=unconnected-input-port -Werror=unconnected-output-port -f rtl/rtl.f
      syn/tops/idn_syn_pkg.sv "syn/tops/$top.sv")
    def=("-DIDN_CFG=IDN_CFG_${cfg#SYN_}")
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
}
export -f one run_one; export kind out
printf '%s\n' "${items[@]}" | xargs -P "$jobs" -L 1 bash -c 'one "$@"' _ | tee "$out/summary.txt"
n=$(grep -c '^PASS' "$out/summary.txt"); f=$(grep -c '^FAIL' "$out/summary.txt")
echo "$kind: $n passed, $f failed of ${#items[@]}"
[ "$f" -eq 0 ] && [ "$n" -eq ${#items[@]} ]
