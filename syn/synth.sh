#!/usr/bin/env bash
# synth.sh BUILD_DIR [RUN...]: synthesis and timing at the slow corner (make synth).
# A run is a folder of syn/ with a config.mk; without RUN arguments every run of
# syn/runs.txt, one after the other. Per run: the stock OpenROAD flow's synthesis
# ($FLOW_HOME, Yosys with the slang frontend), then OpenSTA (syn/sta.tcl) on the netlist
# with the slow-corner Liberty files and syn/idn.sdc. Logs and reports go to
# BUILD_DIR/syn/RUN; the table to BUILD_DIR/syn/results.md and stdout. A run whose flow,
# timing or report fails is a FAIL row; any FAIL row or negative setup slack makes the
# script exit non-zero.
set -u
build=${1:?usage: synth.sh BUILD_DIR [RUN...]}
shift
root=$(pwd)
runs=("$@")
if [ ${#runs[@]} -eq 0 ]; then
  mapfile -t runs < <(sed -e 's/#.*//' -e '/^\s*$/d' syn/runs.txt)
fi
for tool in make yosys sta; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found"; exit 1; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "synth: FLOW_HOME is not the OpenROAD flow"; exit 1; }
out=$build/syn
mkdir -p "$out"
table=$out/results.md
header() {
  echo "Written by make synth (syn/synth.sh): synthesis (stock OpenROAD flow, Yosys with"
  echo "the slang frontend) and OpenSTA setup timing at the slow corner (WC) of the"
  echo "netlist with syn/idn.sdc. Area in square micrometers, macros included; WNS in ps;"
  echo "depth: cells on the worst path; synthesis: flow run time and peak memory."
  echo
  echo "| run | top | cells | macros | area | WNS | worst path start -> end | depth | synthesis |"
  echo "|-----|-----|------:|-------:|-----:|----:|-------------------------|------:|----------:|"
}
failed=0
violated=0

for run in "${runs[@]}"; do
  cfg=$root/syn/$run/config.mk
  dir=$out/$run
  mkdir -p "$dir"
  rm -f "$dir/row.md"
  if [ ! -f "$cfg" ]; then
    echo "| $run | - | FAIL: no syn/$run/config.mk | | | | | | |" >"$dir/row.md"
    failed=1
    continue
  fi
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$cfg" WORK_HOME="$root/$dir"
    NUM_CORES="${NUM_CORES:-3}")
  top=$("${flow[@]}" -s print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
  nick=$("${flow[@]}" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p')
  libs=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  res=$dir/results/asap7/$nick/base
  rep=$dir/reports/asap7/$nick/base
  echo "synth: $run ($top) started $(date -u +%H:%M:%S) UTC, log $dir/synth.log"
  start=$(date +%s)
  TMPDIR=${TMPDIR:-/tmp} /usr/bin/time -f "%e s, %M kB peak" -o "$dir/synth.time" \
    "${flow[@]}" synth >"$dir/synth.log" 2>&1
  rc=$?
  mins=$(( ($(date +%s) - start + 59) / 60 ))
  if [ $rc -ne 0 ] || [ ! -s "$res/1_2_yosys.v" ] || [ ! -s "$rep/synth_stat.txt" ]; then
    echo "| $run | $top | FAIL: synthesis, exit $rc | | | | | | ${mins} min |" >"$dir/row.md"
    tail -20 "$dir/synth.log"
    failed=1
    continue
  fi
  IDN_LIBS=$libs IDN_NETLIST=$res/1_2_yosys.v IDN_TOP=$top IDN_SDC=$root/syn/idn.sdc \
    IDN_OUT=$dir/$run sta -no_init -no_splash -exit syn/sta.tcl >"$dir/sta.log" 2>&1
  rc=$?
  mins=$(( ($(date +%s) - start + 59) / 60 ))
  # Flow run time and peak memory from the flow's own step logs (also when make found the
  # netlist up to date and only the timing ran again).
  flowrun=$(sed -n 's/^Elapsed time: \([0-9:.]*\)\[h:\]min:sec.*Peak memory: \([0-9]*\)KB.*/\1 \2/p' \
    "$dir"/logs/asap7/"$nick"/base/1_*.log | awk '{n = split($1, t, ":"); s = 0
      for (i = 1; i <= n; i++) s = s * 60 + t[i]; tot += s; if ($2 > m) m = $2}
      END {printf "%d min, %.1f GB", (tot + 59) / 60, m / 1e6}')
  sum=$dir/$run.summary
  field() { sed -n "s/^$1 //p" "$sum" 2>/dev/null; }
  # A hierarchical netlist's statistics end with the whole design's counts ("including
  # submodules"); a flat one has one section. Cells and macros come from that last section.
  stat=$dir/stat_total.txt
  awk '/Count including submodules/ {n = 0; delete l} {l[n++] = $0}
    END {for (i = 0; i < n; i++) print l[i]}' "$rep/synth_stat.txt" >"$stat"
  cells=$(sed -nE 's/^ *([0-9]+) +[0-9.E+-]+ +cells$/\1/p' "$stat" | head -1)
  macros=$(awk '$NF ~ /^fake(ram|regfile)/ {n += $1} END {print n + 0}' "$stat")
  area=$(sed -nE 's/^ *Chip area for (top )?module .*: *([0-9.]+)$/\2/p' \
    "$rep/synth_stat.txt" | tail -1)
  wns=$(field wns)
  if [ $rc -ne 0 ] || [ -z "$cells" ] || [ -z "$area" ] || [ -z "$wns" ] ||
    [ "$(field checks)" != 0 ]; then
    echo "| $run | $top | FAIL: timing or report (sta exit $rc, setup check findings" \
      "$(field checks)) | | | | | | $flowrun |" >"$dir/row.md"
    tail -20 "$dir/sta.log"
    failed=1
    continue
  fi
  awk -v w="$wns" 'BEGIN {exit !(w < 0)}' && violated=1
  # A hierarchical run's statistics have one section per kept module ("=== MODULE ===")
  # with the module's own cells and area (on its "cells" line, sub-modules excluded) and
  # its sub-module instances (under "submodules"). Each module's cells, times its instance
  # count (the top once, any other module the sum over its parents), are summed per unit
  # instance below the shipped top's idn_top: a module idn_x$idn_top_boot.u_top.u_top.u_sched...
  # belongs to u_sched, g_chan[1] to g_chan[*], a module outside every unit (idn_top's own
  # glue, the shipped top) to (top). The rows go to BUILD_DIR/syn/RUN/units.md; a flat run
  # (one unit) has none. The sum over all modules must be the design's cell count (the
  # whole-design section), else the per-unit table is a FAIL row.
  if ! awk -v run="$run" -v total="$cells" '
    /^=== .* ===$/ {
      mod = substr($0, 5, length($0) - 8)
      if (mod == "design hierarchy") mod = ""; else seen[mod] = 1
      kid = 0
      next
    }
    mod == "" { next }
    /^ *$/ { kid = 0; next }
    NF == 3 && $3 == "cells" && !kid { cells[mod] = $1; area[mod] = $2; next }
    NF == 3 && $3 == "submodules" { kid = 1; next }
    kid && NF == 3 { nkid[mod, $3] = $1; child[$3] = 1; next }
    function inst(m,   p, t) {
      if (m in ninst) return ninst[m]
      if (!(m in child)) return ninst[m] = 1
      t = 0
      for (p in seen) if ((p, m) in nkid) t += nkid[p, m] * inst(p)
      return ninst[m] = t
    }
    END {
      for (m in seen) {
        u = "(top)"
        if (index(m, "$") > 0) {
          n = split(substr(m, index(m, "$") + 1), e, ".")
          for (i = 2; i <= n; i++) if (e[i] != "u_top") { u = e[i]; break }
        }
        sub(/\[[0-9]+\]$/, "[*]", u)
        k = inst(m)
        c[u] += k * cells[m]; a[u] += k * area[m]; sum += k * cells[m]
      }
      if (sum != total) {
        printf "| %s | FAIL: module cells sum to %d, the design has %d | | |\n", run, sum, total
        exit 1
      }
      nu = 0
      for (u in c) nu++
      if (nu > 1) for (u in c) printf "| %s | %s | %d | %.0f |\n", run, u, c[u], a[u]
    }' "$rep/synth_stat.txt" >"$dir/units.tmp"; then
    failed=1
  fi
  sort -t'|' -k4,4nr "$dir/units.tmp" >"$dir/units.md"
  rm -f "$dir/units.tmp"
  echo "| $run | $top | $cells | $macros | $area | $wns | $(field start) -> $(field end)" \
    "| $(field depth) | $flowrun |" >"$dir/row.md"
done

{
  header
  for run in "${runs[@]}"; do
    cat "$out/$run/row.md"
  done
} >"$table"
# Per-unit rows of the hierarchical runs that have any.
if cat "$out"/*/units.md >/dev/null 2>&1 && [ -n "$(cat "$out"/*/units.md)" ]; then
  {
    echo
    echo "Cells per unit of the hierarchical runs (each kept module's own cells times its"
    echo "instances, summed per unit instance of idn_top; [*] sums the instances of a"
    echo "generate loop; (top): the glue outside the units):"
    echo
    echo "| run | unit | cells | area |"
    echo "|-----|------|------:|-----:|"
    for run in "${runs[@]}"; do
      [ -s "$out/$run/units.md" ] && cat "$out/$run/units.md"
    done
  } >>"$table"
fi
cat "$table"
[ $failed -eq 0 ] || { echo "synth: a run failed (FAIL rows above)"; exit 1; }
[ $violated -eq 0 ] || { echo "synth: negative setup slack (WNS column)"; exit 1; }
echo "synth: all runs meet setup timing"
