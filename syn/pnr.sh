#!/usr/bin/env bash
# pnr.sh BUILD_DIR [RUN...]: layout (make pnr). A run is a folder of syn/ with a config.mk
# that includes syn/pnr.mk; without RUN arguments every run of syn/pnr_runs.txt, one after
# the other. Per run: the stock OpenROAD flow ($FLOW_HOME) from synthesis to its final
# report, in BUILD_DIR/pnr/RUN (skipped with PNR_REPORT_ONLY=1), then the run's row read
# from the flow's reports. A hierarchical run (its config sets BLOCKS, the stock flow's
# block mode) first lays out each block (syn/RUN/BLOCK/config.mk) to its final report and
# its abstract (LEF view and a timing model per corner), PNR_JOBS blocks at a time (1 when
# unset; a block whose abstract is complete from an earlier run that finished is not run
# again), then the parent, which places the blocks as macros; each block has its row
# (RUN/BLOCK) and the parent its own. Writes the table to BUILD_DIR/pnr/results.md and
# stdout; exits non-zero when a run did not finish, a report or section is missing, a
# figure does not parse, a block's abstract is missing, a net is unrouted, the router left
# a DRC violation, a constraint check has a finding, or a setup or hold slack (reset
# recovery and removal included) is negative at either corner.
set -u
build=${1:?usage: pnr.sh BUILD_DIR [RUN...]}
shift
root=$(pwd)
runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  mapfile -t runs < <(sed -e 's/#.*//' -e '/^\s*$/d' syn/pnr_runs.txt)
fi
for tool in make python3 /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "pnr: $tool not found"; exit 1; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "pnr: FLOW_HOME is not the OpenROAD flow"; exit 1; }
out=$build/pnr
mkdir -p "$out"
# One table row from a run's reports; FAIL with the figures that could be read when the
# run did not finish, a report, section or figure is missing, or a check fails.
# STEM names the run's exit status, time and log files in DIR (flow for a run, the block's
# name for a block of a hierarchical run).
row() {
  local run=$1 dir=$2 nick=$3 stem=$4
  local rep=$dir/reports/asap7/$nick/base log=$dir/logs/asap7/$nick/base
  local why=() k v
  local rc; rc=$(cat "$dir/$stem.rc" 2>/dev/null)
  [ "$rc" = 0 ] || why+=("flow exit ${rc:-none}")
  [ -s "$log/6_report.log" ] || why+=("no final report")
  # Figures of the final step's metrics (the flow's 6_report.json).
  local json=$log/6_report.json cells area util
  metric() {
    python3 -c 'import json, sys
v = json.load(open(sys.argv[1])).get(sys.argv[2])
sys.exit(1) if v is None else print(v)' "$json" "$1" 2>/dev/null
  }
  cells=$(metric finish__design__instance__count__stdcell)
  area=$(metric finish__design__instance__area)
  util=$(metric finish__design__instance__utilization)
  num='^-?[0-9]+(\.[0-9]+)?(e[-+]?[0-9]+)?$'
  for k in cells area util; do
    [[ ${!k} =~ $num ]] || { why+=("no $k"); printf -v "$k" '%s' "-"; }
  done
  [ "$util" = - ] || util=$(awk -v u="$util" 'BEGIN {printf "%.1f%%", 100 * u}')
  [ "$area" = - ] || area=$(awk -v a="$area" 'BEGIN {printf "%.0f", a}')
  # Slacks per corner, routing and constraint checks (syn/pnr_report.tcl).
  local fig=$rep/6_idn_pnr.txt
  field() { sed -n "s/^$1 //p" "$fig" 2>/dev/null; }
  [ "$(field complete)" = 1 ] || why+=("no slack report")
  local slack=()
  for k in wns_WC whs_WC wns_BC whs_BC; do
    v=$(field "$k")
    if [[ $v =~ $num ]]; then
      awk -v s="$v" 'BEGIN {exit !(s < 0)}' && why+=("$k negative")
    else
      why+=("no $k")
      v=-
    fi
    slack+=("$v")
  done
  # The reset recovery and removal checks alone (already within WNS and WHS): each must be
  # a figure, or "none" in a unit without an asynchronous reset check.
  for k in rec_WC rem_WC rec_BC rem_BC; do
    v=$(field "$k")
    if [[ $v =~ $num ]]; then
      awk -v s="$v" 'BEGIN {exit !(s < 0)}' && why+=("$k negative")
    elif [ "$v" != none ]; then
      why+=("no $k")
    fi
  done
  [ "$(field routed)" = 1 ] || why+=("unrouted nets")
  [ "$(field checks)" = 0 ] || why+=("constraint check findings $(field checks)")
  # DRC: violations in the detailed router's report (one "violation type" line each),
  # which must agree with the router's own count in its metrics.
  local drc=- drcm
  if [ -f "$rep/5_route_drc.rpt" ]; then
    drc=$(grep -c 'violation type' "$rep/5_route_drc.rpt")
    json=$log/5_2_route.json
    drcm=$(metric detailedroute__route__drc_errors)
    [[ $drcm =~ ^[0-9]+$ ]] || why+=("no router DRC count")
    [[ $drcm =~ ^[0-9]+$ ]] && [ "$drcm" != "$drc" ] && why+=("DRC report $drc, router $drcm")
    [ "$drc" = 0 ] || why+=("DRC violations")
  else
    why+=("no DRC report")
  fi
  # Run time and peak memory of the flow (GNU time around the whole flow).
  local time=-
  if [ -s "$dir/$stem.time" ]; then
    time=$(awk '/s, .* kB peak/ {printf "%d min, %.1f GB", ($1 + 59) / 60, $3 / 1e6}' \
      "$dir/$stem.time")
  fi
  [ -n "$time" ] && [ "$time" != - ] || { why+=("no run time"); time=-; }
  # A block of a hierarchical run: its abstract, the LEF view and both corners' models.
  if [ "$stem" != flow ]; then
    local res=$dir/results/asap7/$nick/base
    for k in "$stem.lef" "${stem}_WC.lib" "${stem}_BC.lib"; do
      [ -s "$res/$k" ] || why+=("no abstract $k")
    done
  fi
  local status=$run
  if [ ${#why[@]} -gt 0 ]; then
    status="$run FAIL: $(IFS=';'; echo "${why[*]}" | sed 's/;/; /g')"
  fi
  echo "| $status | $cells | $area | $util | ${slack[0]} | ${slack[1]} | ${slack[2]}" \
    "| ${slack[3]} | $drc | $time |"
}

# One flow run in the background-safe form: make TARGET with CONFIG, its status, time and
# log in DIR/STEM.rc, .time and .log.
flow_run() {
  local cfg=$1 dir=$2 stem=$3 target=$4
  TMPDIR=${TMPDIR:-/tmp} /usr/bin/time -f "%e s, %M kB peak" -o "$dir/$stem.time" \
    make -C "$FLOW_HOME" DESIGN_CONFIG="$cfg" WORK_HOME="$dir" NUM_CORES="${NUM_CORES:-3}" \
    "$target" >"$dir/$stem.log" 2>&1
  echo "$?" >"$dir/$stem.rc"
}

failed=0
rows=()
for run in "${runs[@]}"; do
  cfg=$root/syn/$run/config.mk
  case $out in
    /*) dir=$out/$run ;;
    *) dir=$root/$out/$run ;;
  esac
  mkdir -p "$dir"
  if [ ! -f "$cfg" ]; then
    rows+=("| $run FAIL: no syn/$run/config.mk | - | - | - | - | - | - | - | - | - |")
    failed=1
    continue
  fi
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$cfg" WORK_HOME="$dir" NUM_CORES="${NUM_CORES:-3}")
  nick=$("${flow[@]}" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p')
  read -r -a blocks <<<"$("${flow[@]}" -s print-BLOCKS | sed -n 's/^BLOCKS: //p')"
  if [ "${PNR_REPORT_ONLY:-0}" != 1 ]; then
    # Blocks first, at most PNR_JOBS at a time.
    jobs_max=${PNR_JOBS:-1}
    for b in "${blocks[@]}"; do
      bres=$dir/results/asap7/${nick}_$b/base
      if [ "$(cat "$dir/$b.rc" 2>/dev/null)" = 0 ] && [ -s "$bres/$b.lef" ] &&
        [ -s "$bres/${b}_WC.lib" ] && [ -s "$bres/${b}_BC.lib" ]; then
        echo "pnr: $run block $b complete from an earlier run, not run again"
        continue
      fi
      while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
        wait -n
      done
      echo "pnr: $run block $b started $(date -u +%H:%M:%S) UTC, log $dir/$b.log"
      flow_run "$root/syn/$run/$b/config.mk" "$dir" "$b" generate_abstract &
    done
    wait
    # The parent only on complete blocks (else the stock flow would lay a failed block out
    # again, inside the parent's run).
    bad=()
    for b in "${blocks[@]}"; do
      [ "$(cat "$dir/$b.rc" 2>/dev/null)" = 0 ] || bad+=("$b")
    done
    if [ ${#bad[@]} -gt 0 ]; then
      echo "not run: blocks ${bad[*]} failed" >"$dir/flow.rc"
      echo "pnr: $run not run, blocks ${bad[*]} failed"
    else
      echo "pnr: $run started $(date -u +%H:%M:%S) UTC, log $dir/flow.log"
      flow_run "$cfg" "$dir" flow finish
      echo "pnr: $run ended $(date -u +%H:%M:%S) UTC, exit $(cat "$dir/flow.rc")"
    fi
  fi
  for b in "${blocks[@]}"; do
    rows+=("$(row "$run/$b" "$dir" "${nick}_$b" "$b")")
    case ${rows[-1]} in *FAIL*) failed=1 ;; esac
  done
  rows+=("$(row "$run" "$dir" "$nick" flow)")
  case ${rows[-1]} in *FAIL*) failed=1 ;; esac
done
{
  echo "Written by make pnr (syn/pnr.sh): layout of the boot configuration's units with the"
  echo "stock OpenROAD flow (asap7). Area in square micrometers (design area of the final"
  echo "report, macros included); utilization of the core; slacks in ps of the routed"
  echo "design with its extracted parasitics, setup WNS and hold WHS per corner (reset"
  echo "recovery and removal included); DRC: violations left by the detailed router; time:"
  echo "the flow's run time and the peak memory of its largest step. A hierarchical run's"
  echo "blocks have rows RUN/BLOCK; the parent's row counts its own standard cells (the"
  echo "glue), its area includes the blocks as macros, and its time is its own flow's."
  echo
  echo "| run | cells | area | util | WNS WC | WHS WC | WNS BC | WHS BC | DRC | time |"
  echo "|-----|------:|-----:|-----:|-------:|-------:|-------:|-------:|----:|-----:|"
  printf '%s\n' "${rows[@]}"
} >"$out/results.md"
cat "$out/results.md"
[ $failed -eq 0 ] || { echo "pnr: a run failed (FAIL rows above)"; exit 1; }
echo "pnr: every run routed, DRC clean, no negative slack at WC and BC"
