#!/usr/bin/env bash
# run_faults.sh [BUILD_DIR]
# Planted-fault check. Every line of dv/faults/faults.txt names a deliberate test bug: a
# file, a Perl substitution that must match exactly once, and the test that must catch it.
# For each fault the repository's files (tracked and not ignored) are copied to
# BUILD_DIR/<id>, the substitution is applied to the copy (never to the product), and the
# test runs there through dv/scripts/run_tests.sh. A fault is caught only when the test builds and then
# fails by a check, an assertion or the cycle watchdog; a build error, a wall-clock limit
# or a substitution that does not match once is reported as NOT CAUGHT and fails the run.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${1:-$root/build/faults}
mkdir -p "$work"; work=$(cd "$work" && pwd)
list=$root/dv/faults/faults.txt
caught=0; missed=0
trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$1"; }
while IFS='|' read -r id file subst test; do
  case $id in ''|\#*) continue;; esac
  id=$(trim "$id"); file=$(trim "$file"); subst=$(trim "$subst"); test=$(trim "$test")
  dir=$work/$id
  rm -rf "$dir"; mkdir -p "$dir"
  (cd "$root" && git ls-files -z -co --exclude-standard | xargs -0 cp --parents -t "$dir")
  before=$(md5sum "$dir/$file" | cut -d' ' -f1)
  script='BEGIN{$n=0} $n += eval "s$ENV{IDN_S}g"; END{print STDERR "$n\n"}'
  cnt=$(IDN_S="$subst" perl -0777 -i -pe "$script" "$dir/$file" 2>&1 >/dev/null | tail -1)
  after=$(md5sum "$dir/$file" | cut -d' ' -f1)
  if [ "$cnt" != "1" ] || [ "$before" = "$after" ]; then
    echo "NOT CAUGHT $id: the substitution matched $cnt times in $file"
    missed=$((missed+1)); continue
  fi
  grep "^$test " "$root/dv/tests.txt" > "$dir/list.txt"
  [ -s "$dir/list.txt" ] || { echo "NOT CAUGHT $id: no test $test"; missed=$((missed+1)); continue; }
  (cd "$dir" && : > dv/known_issues.txt && \
    bash dv/scripts/run_tests.sh list.txt "$dir/build" 1 > "$dir/run.log" 2>&1)
  res=$(cat "$dir/build/logs/$test.log.res" 2>/dev/null || echo "no result")
  case $res in
    "FAIL $test (exit"*) echo "CAUGHT $id by $test: $(grep -m1 -E 'IDN-TEST FAIL|Assertion failed|%Error' \
        "$dir/build/logs/$test.log" | cut -c1-120)"; caught=$((caught+1));;
    *) echo "NOT CAUGHT $id by $test: $res"; missed=$((missed+1));;
  esac
done < "$list"
echo "$caught caught, $missed not caught"
[ $missed -eq 0 ]
