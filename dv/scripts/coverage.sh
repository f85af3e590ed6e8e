#!/usr/bin/env bash
# coverage.sh BUILD_DIR [COV_MIN [LIST]]
# Code coverage report of a run_tests.sh run (make coverage: the run of make test). The run
# built every bench with Verilator's --coverage-user, and every bench but the datacenter top
# with --coverage-line too (IDN_COVERAGE=1), and each test wrote logs/<name>.cov.dat; this
# script only merges and reports, it builds and runs nothing. Scope: the sources under rtl/
# (dv/scripts/cov_scope.vlt keeps the testbench out of the instrumentation; points outside
# rtl/ are dropped here too), less the exclusions of dv/coverage_exclusions.txt, each with
# its reason (kinds file, guard, match and func).
#
# Metrics, per unit (rtl/<unit>) and in total, over both configurations and every bench
# built with line coverage (a source point counts once: hit when any bench, instance or
# parameter specialization of its module executed it). run_tests.sh builds the datacenter
# top bench with covergroups only (its line and branch points cost more build and run time
# than the target needs); its tests are counted and named in the report, their RTL lines and
# branches are not:
#   line    an RTL source line that Verilator attributes to a coverage point (the S line set
#           of a point: the statements of a process or function body, of an if, else or
#           else-if arm, of a case item, or the line of a ?: operator); hit when at least
#           one point attributed to it was executed.
#   branch  one arm of a decision: the if arm and the else arm of every procedural if (the
#           else arm also when no else is written), each case item (a missing default has
#           no point), and the two arms of every ?: operator in a procedural or continuous
#           assignment (Verilator's v_branch points if, else, cond_then, cond_else and its
#           v_line points of kind case); hit when executed at least once.
# Not measured: expression (condition) coverage (--coverage-expr), toggle and FSM coverage.
#
# The target COV_MIN (default 90, percent) applies to the total lines and the total
# branches; each is printed with MET or MISSED. Also printed: every covergroup bin not hit
# per configuration with its reason (cov_summary.sh --strict). Writes BUILD_DIR/coverage/:
# merged.dat, report.txt and misses.txt (every line and branch not hit, file:line).
# Fails (exit 1): a test of the run without its coverage data file, a test of LIST that did
# not run, a bench built without any instrumentation, a failed merge, a record or exclusion line
# that does not parse, a bin not hit without a reason, or a target MISSED (after the full
# report is printed).
set -u
build=$1; min=${2:-90}; list=${3:-}
excl=dv/coverage_exclusions.txt
out=$build/coverage
fail=0
command -v verilator_coverage >/dev/null ||
  { echo "coverage: FAIL verilator_coverage not found"; exit 1; }
[ -f "$build/tests.lst" ] ||
  { echo "coverage: FAIL no run in $build (run make test first)"; exit 1; }
[ -f "$excl" ] || { echo "coverage: FAIL $excl not found"; exit 1; }
case $min in ''|*[!0-9.]*) echo "coverage: FAIL COV_MIN '$min' is not a number"; exit 1;; esac
mkdir -p "$out"
mapfile -t tests < <(awk '{print $1, $2, $3}' "$build/tests.lst")
# The run must be the list's (make coverage: all of make test).
if [ -n "$list" ]; then
  if ! diff -q <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list" | awk '{print $1}' | sort) \
    <(awk '{print $1}' "$build/tests.lst" | sort) >/dev/null; then
    echo "coverage: FAIL the run in $build is not the test list $list"; fail=1
  fi
fi
files=(); nrun=0; nmiss=0; nknown=0; nuser=0
declare -A userb
for t in "${tests[@]}"; do
  read -r name cfg top <<<"$t"
  res=$(cat "$build/logs/$name.log.res" 2>/dev/null)
  case $res in
    "") echo "coverage: FAIL $name did not run"; fail=1; continue;;
    *"(build)"*) echo "coverage: FAIL $name did not run (its build failed)"; fail=1; continue;;
  esac
  nrun=$((nrun + 1))
  if ! grep -q -- --coverage-user "$build/$top.$cfg/coverage" 2>/dev/null; then
    echo "coverage: FAIL $top ($cfg) was built without coverage (IDN_COVERAGE=1)"
    fail=1; continue
  fi
  # A bench that run_tests.sh builds with covergroups only (no line or branch points)
  # adds nothing to the line and branch figures: its tests are counted and named here.
  if ! grep -q -- --coverage-line "$build/$top.$cfg/coverage"; then
    nuser=$((nuser + 1)); userb["$top ($cfg)"]=1; continue
  fi
  if [ -s "$build/logs/$name.cov.dat" ]; then files+=("$build/logs/$name.cov.dat")
  elif [ "${res%% *}" = FAIL ] && grep -q "^$name " dv/known_issues.txt; then
    # A failing simulation stops before it writes its data: a test of the known-issues list
    # that failed adds nothing to the figures (said here, not hidden).
    echo "coverage: NOTE no data from $name, a listed known issue that failed: not counted"
    nknown=$((nknown + 1))
  else echo "coverage: FAIL no coverage data from $name ($res)"; nmiss=$((nmiss + 1)); fail=1; fi
done
[ ${#files[@]} -gt 0 ] || { echo "coverage: FAIL no coverage data file"; exit 1; }
# Every line of every data file is a header comment or a point record (the merge skips
# what it cannot read).
LC_ALL=C awk '!/^#/ && !/^C '\''.*'\'' [0-9]+$/ {
    printf "coverage: FAIL unparsed line %d of %s\n", FNR, FILENAME; bad = 1; nextfile }
  END { exit bad }' "${files[@]}" || fail=1
verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1 ||
  { echo "coverage: FAIL merge (see $out/merge.log)"; exit 1; }

# Exclusions: kind file (a source glob), guard (the lines between `ifndef MACRO and its
# `else or `endif), match (a source glob and a line regular expression), func (a source glob
# and a function name: its body); bin lines are read by cov_summary.sh.
LC_ALL=C awk -v excl="$excl" -v min="$min" -v misses="$out/misses.txt" -F"'" '
  function glob2re(g) { gsub(/[.+^$(){}|]/, "\\\\&", g); gsub(/\*/, "[^ ]*", g);
    gsub(/\?/, ".", g); return "^" g "$" }
  function bad(msg) { print "coverage: FAIL " msg; badn++ }
  # Lines of FILE inside a guard of macro M: guarded[FILE, line] = 1
  function scan(f,   ln, n, txt, d, st, i, m) {
    scanned[f] = 1; ln = 0; d = 0; inf = 0
    while ((getline txt < f) > 0) {
      ln++
      if (match(txt, /^[ \t]*`(ifdef|ifndef)[ \t]+[A-Za-z_0-9]+/)) {
        m = txt; sub(/^[ \t]*`(ifdef|ifndef)[ \t]+/, "", m); sub(/[^A-Za-z_0-9].*/, "", m)
        # gk: 1 `ifndef of a guard macro (guarded until `else), 2 `ifdef (guarded after)
        d++; gk[d] = (m in guard) ? ((txt ~ /`ifndef/) ? 1 : 2) : 0; st[d] = (gk[d] == 1)
      } else if (txt ~ /^[ \t]*`else/ && d > 0) {
        st[d] = (gk[d] == 2)
      } else if (txt ~ /^[ \t]*`endif/ && d > 0) { d--; continue }
      in_g = 0; for (i = 1; i <= d; i++) if (st[i]) in_g = 1
      if (in_g) guarded[f, ln] = 1
      for (i = 1; i <= nmatch; i++)
        if (f ~ mfile[i] && txt ~ mre[i]) { matched[f, ln] = i }
      # The body of an excluded function, from its header to endfunction
      if (!inf) for (i = 1; i <= nfunc; i++)
        if (f ~ ffile[i] && txt ~ ("function[ \t].*[ \t]" fname[i] "[ \t]*\\(")) {
          inf = 1; fused[i] = 1 }
      if (inf) infunc[f, ln] = 1
      if (inf && txt ~ /endfunction/) inf = 0
    }
    close(f)
  }
  BEGIN {
    while ((getline e < excl) > 0) {
      el++; sub(/#.*/, "", e); if (e ~ /^[ \t]*$/) continue
      n = split(e, w, /[ \t]+/); k = w[1]; if (k == "") { k = w[2]; off = 1 } else off = 0
      if (k == "file" && n >= 3 + off) { nfile++; fre[nfile] = glob2re(w[2 + off]) }
      else if (k == "guard" && n >= 3 + off) guard[w[2 + off]] = 1
      else if (k == "match" && n >= 4 + off) {
        nmatch++; mfile[nmatch] = glob2re(w[2 + off]); rx = e
        # the regular expression is the third field, written between slashes
        if (!match(rx, /\/[^\/]+\//)) { bad(excl ":" el ": match needs /REGEX/"); continue }
        mre[nmatch] = substr(rx, RSTART + 1, RLENGTH - 2)
      }
      else if (k == "func" && n >= 4 + off) {
        nfunc++; ffile[nfunc] = glob2re(w[2 + off]); fname[nfunc] = w[3 + off]
        fline[nfunc] = el }
      else if (k == "bin" && n >= 4 + off) ;
      else bad(excl ":" el ": not an exclusion line (kind file, guard, match, func or bin)")
    }
  }
  /^#/ { next }
  !/^C '\''.*'\'' [0-9]+$/ { bad("unparsed record: " substr($0, 1, 80)); next }
  {
    n = split($2, kv, "\001"); delete a
    for (i = 1; i <= n; i++) { if (kv[i] == "") continue; split(kv[i], p, "\002"); a[p[1]] = p[2] }
    f = a["f"]; if (f !~ /^rtl\//) next
    t = a["t"]; o = a["o"]; l = a["l"]; cnt = $3 + 0
    if (t != "line" && t != "branch" || l !~ /^[0-9]+$/ || a["n"] == "") {
      bad("unparsed point " f ":" l " type " t); next }
    unit = f; sub(/^rtl\//, "", unit); sub(/\/.*/, "", unit); u[unit] = 1
    if (!(f in scanned)) scan(f)
    ex = 0
    for (i = 1; i <= nfile; i++) if (f ~ fre[i]) ex = 1
    if (guarded[f, l]) ex = 2
    if ((f, l) in matched) ex = 3
    if ((f, l) in infunc) ex = 4
    if (ex) { exn[ex]++; next }
    # Branch points: keyed by source position and kind (merged over specializations)
    if (t == "branch" || o == "case") {
      k = f SUBSEP l SUBSEP a["n"] SUBSEP o
      if (!(k in bt)) { bt[k] = unit; bu[unit]++ }
      if (cnt > 0 && !(k in bh)) { bh[k] = 1; bhu[unit]++ }
    }
    # Lines: the S line set (ranges a-b separated by commas)
    s = a["S"]; if (s == "") next
    if (s !~ /^[0-9]+(-[0-9]+)?(,[0-9]+(-[0-9]+)?)*$/) {
      bad("unparsed line set " f ":" l " " s); next }
    m = split(s, r, ","); for (j = 1; j <= m; j++) {
      lo = r[j]; hi = r[j]; if (r[j] ~ /-/) { split(r[j], q, "-"); lo = q[1]; hi = q[2] }
      for (L = lo + 0; L <= hi + 0; L++) {
        if (guarded[f, L] || ((f, L) in infunc)) continue
        k = f SUBSEP L
        if (!(k in lt)) { lt[k] = unit; lu[unit]++ }
        if (cnt > 0 && !(k in lh)) { lh[k] = 1; lhu[unit]++ }
      }
    }
  }
  function pct(h, n) { return n ? 100.0 * h / n : 100.0 }
  END {
    printf "%-11s %15s %7s %17s %7s\n", "unit", "lines hit/all", "%", "branches hit/all", "%"
    nu = 0; for (x in u) uu[++nu] = x
    for (i = 1; i <= nu; i++) for (j = i + 1; j <= nu; j++) if (uu[j] < uu[i]) {
      x = uu[i]; uu[i] = uu[j]; uu[j] = x }
    for (i = 1; i <= nu; i++) { x = uu[i]
      printf "%-11s %7d/%-7d %6.1f%% %8d/%-8d %6.1f%%\n", "rtl/" x, lhu[x], lu[x],
        pct(lhu[x], lu[x]), bhu[x], bu[x], pct(bhu[x], bu[x])
      LH += lhu[x]; LT += lu[x]; BH += bhu[x]; BT += bu[x] }
    printf "%-11s %7d/%-7d %6.1f%% %8d/%-8d %6.1f%%\n", "total", LH, LT, pct(LH, LT), BH, BT,
      pct(BH, BT)
    printf "excluded points: %d in excluded files, %d in guarded blocks, %d on matched lines," \
      " %d in excluded functions\n", exn[1], exn[2], exn[3], exn[4]
    # An exclusion that excludes nothing is stale: its source moved or went
    for (i = 1; i <= nfunc; i++) if (!fused[i])
      printf "note: exclusion %s:%d matches no function of the data\n", excl, fline[i]
    lm = (pct(LH, LT) >= min) ? "MET" : "MISSED"; bm = (pct(BH, BT) >= min) ? "MET" : "MISSED"
    printf "target %s%% lines: %.1f%% %s\n", min, pct(LH, LT), lm
    printf "target %s%% branches: %.1f%% %s\n", min, pct(BH, BT), bm
    for (k in lt) if (!(k in lh)) { split(k, z, SUBSEP); print z[1] ":" z[2] " line" > misses }
    for (k in bt) if (!(k in bh)) { split(k, z, SUBSEP)
      print z[1] ":" z[2] " branch " z[4] " (column " z[3] ")" > misses }
    close(misses)
    if (LT == 0 || BT == 0) bad("no RTL line or branch point in the data")
    exit (badn ? 2 : (lm == "MET" && bm == "MET") ? 0 : 3)
  }' "$out/merged.dat" >"$out/report.txt"
rc=$?
touch "$out/misses.txt"
sort -t: -k1,1 -k2,2n -o "$out/misses.txt" "$out/misses.txt"
echo "coverage: $nrun tests run, ${#files[@]} data files merged into $out/merged.dat" \
  "($nknown failing known issues without data, not counted)"
if [ "$nuser" -gt 0 ]; then
  echo "coverage: lines and branches not counted from $nuser tests of benches built with" \
    "covergroups only: ${!userb[*]}"
fi
cat "$out/report.txt"
echo "lines and branches not hit: $out/misses.txt ($(wc -l <"$out/misses.txt") entries);" \
  "per file:"
awk -F: '{n[$1]++} END {for (f in n) printf "  %5d %s\n", n[f], f}' "$out/misses.txt" |
  sort -k1,1nr | head -25
case $rc in 0) ;; 3) fail=1;; *) echo "coverage: FAIL report (exit $rc)"; fail=1;; esac
bash dv/scripts/cov_summary.sh "$build" --strict || fail=1
[ $fail -eq 0 ] || echo "coverage: FAIL (see above)"
exit $fail
