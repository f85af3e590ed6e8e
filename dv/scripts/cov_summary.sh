#!/usr/bin/env bash
# cov_summary.sh BUILD_DIR
# Functional cover summary of the boot top-level tests of a run_tests.sh run. The boot top
# bench is built with --coverage-user, so each of its tests writes the samples of the
# environment's covergroups (dv/env/idn_cov.svh) to logs/<name>.cov.dat. Every such test that
# passed must have written its file; the files are merged into cov_top_boot.dat and
# verilator_coverage prints the summary, then this script prints, per cover point, the bins
# hit out of the bins defined and the names of the bins never hit. A passing test without
# its data file, a failed merge or a missing tool fails (exit 1). Nothing to do (exit 0)
# when the run has no boot top-level test.
set -u
build=$1
names=$(awk '$3 == "tb_idn_top" && $2 == "BOOT" {print $1}' "$build/tests.lst")
[ -n "$names" ] || exit 0
command -v verilator_coverage >/dev/null || { echo "cover: verilator_coverage not found"; exit 1; }
files=(); miss=0
for n in $names; do
  grep -q '^PASS' "$build/logs/$n.log.res" 2>/dev/null || continue
  if [ -s "$build/logs/$n.cov.dat" ]; then files+=("$build/logs/$n.cov.dat")
  else echo "cover: FAIL no coverage data from $n"; miss=1; fi
done
[ ${#files[@]} -gt 0 ] || { echo "cover: FAIL no coverage data file"; exit 1; }
out=$build/cov_top_boot.dat
verilator_coverage --write "$out" "${files[@]}" || { echo "cover: FAIL merge"; exit 1; }
echo "cover: ${#files[@]} boot top-level tests merged into $out"
verilator_coverage "$out" | grep -i covergroup
# Records: C '<\001key\002value ...>' count. The h key names group.point.bin.
LC_ALL=C awk -F"'" '/^C / {
    n = split($2, kv, "\001"); h = ""; ty = "";
    for (i = 1; i <= n; i++) { split(kv[i], p, "\002");
      if (p[1] == "h") h = p[2]; if (p[1] == "t") ty = p[2]; }
    if (ty != "covergroup" || h == "") next;
    cnt = $3 + 0; k = h; sub(/\.[^.]*$/, "", k); sub(/^.*__vlAnonCG_/, "", k);
    bin = h; sub(/^.*\./, "", bin);
    if (!(k in tot)) order[++no] = k;
    tot[k]++; if (cnt > 0) hit[k]++; else miss[k] = miss[k] " " bin;
  }
  END { for (i = 1; i <= no; i++) { k = order[i];
      printf "  %-28s %3d/%-3d bins hit%s\n", k, hit[k], tot[k],
        (k in miss) ? ", not hit:" miss[k] : "" } }' "$out"
exit $miss
