#!/usr/bin/env bash
# cov_summary.sh BUILD_DIR [--strict]
# Functional cover summary of the top-level tests of a run_tests.sh run, per configuration.
# Both top benches are built with --coverage-user (IDN_COVERAGE=1), so each top-level test
# writes the samples of the environment's covergroups (dv/env/idn_cov.svh) to
# logs/<name>.cov.dat. Per configuration the files of its top-level tests are merged into
# cov_top_<config>.dat; this script prints, per cover point, the bins hit out of the bins
# defined and every bin never hit with its reason from the bin lines of
# dv/coverage_exclusions.txt (outside the configuration's range, or the test to add). A
# top-level test that ran without its data file, a failed merge or a missing tool fails
# (exit 1); with --strict (make coverage) a bin not hit without a reason fails too. A listed
# bin that is hit is reported (the line is stale). Nothing to do (exit 0) when the run has no
# top-level test.
set -u
build=$1; strict=${2:-}
excl=dv/coverage_exclusions.txt
grep -q 'tb_idn_top' "$build/tests.lst" 2>/dev/null || exit 0
command -v verilator_coverage >/dev/null || { echo "cover: verilator_coverage not found"; exit 1; }
rc=0
for cfg in BOOT DATACENTER; do
  names=$(awk -v c=$cfg '$3 == "tb_idn_top" && $2 == c {print $1}' "$build/tests.lst")
  [ -n "$names" ] || continue
  files=()
  for n in $names; do
    # A test that did not run (its build failed) has no data; run_tests.sh reports it.
    [ -f "$build/logs/$n.log.res" ] || continue
    grep -q '(build)' "$build/logs/$n.log.res" && continue
    if [ -s "$build/logs/$n.cov.dat" ]; then files+=("$build/logs/$n.cov.dat")
    elif grep -q '^FAIL' "$build/logs/$n.log.res" && grep -q "^$n " dv/known_issues.txt; then
      # A failing simulation stops before it writes its data (a listed known issue).
      echo "cover: NOTE no data from $n, a listed known issue that failed: not counted"
    else echo "cover: FAIL no coverage data from $n"; rc=1; fi
  done
  [ ${#files[@]} -gt 0 ] || { echo "cover: FAIL no coverage data file ($cfg)"; rc=1; continue; }
  lc=$(echo $cfg | tr 'A-Z' 'a-z')
  out=$build/cov_top_$lc.dat
  verilator_coverage --write "$out" "${files[@]}" ||
    { echo "cover: FAIL merge ($cfg)"; rc=1; continue; }
  echo "cover ($cfg): ${#files[@]} top-level tests merged into $out"
  # Records: C '<\001key\002value ...>' count. The h key names group.point.bin.
  LC_ALL=C awk -F"'" -v cfg=$cfg -v excl="$excl" -v strict="$strict" '
    BEGIN {
      while ((getline e < excl) > 0) {
        sub(/#.*/, "", e)
        if (e !~ /^bin[ \t]/) continue
        split(e, w, /[ \t]+/)
        if (w[2] != cfg) continue
        why = e; sub(/^bin[ \t]+[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", why)
        reason[w[3]] = why
      }
    }
    /^C / {
      n = split($2, kv, "\001"); h = ""; ty = ""
      for (i = 1; i <= n; i++) { split(kv[i], p, "\002")
        if (p[1] == "h") h = p[2]; if (p[1] == "t") ty = p[2] }
      if (ty != "covergroup" || h == "") next
      cnt = $3 + 0; k = h; sub(/\.[^.]*$/, "", k); sub(/^.*__vlAnonCG_/, "", k)
      bin = h; sub(/^.*\./, "", bin)
      if (!(k in tot)) order[++no] = k
      tot[k]++; T++
      if (cnt > 0) { hit[k]++; H++; if ((k "." bin) in reason) stale[++ns] = k "." bin }
      else { miss[++nm] = k "." bin }
    }
    END {
      printf "  covergroup bins hit: %d of %d\n", H, T
      for (i = 1; i <= no; i++) { k = order[i]
        printf "  %-28s %3d/%-3d bins hit\n", k, hit[k], tot[k] }
      for (i = 1; i <= nm; i++) {
        b = miss[i]
        if (b in reason) printf "  not hit: %s: %s\n", b, reason[b]
        else { printf "  not hit: %s: NO REASON LISTED\n", b; bad++ }
      }
      for (i = 1; i <= ns; i++) printf "  hit although listed as not hit: %s\n", stale[i]
      if (T == 0) { print "cover: FAIL no covergroup bin in the data"; exit 1 }
      exit (strict == "--strict" && bad) ? 1 : 0
    }' "$out" || rc=1
done
exit $rc
