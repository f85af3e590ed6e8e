#!/usr/bin/env bash
# objcache.sh COMPILER ARGS...
# The OBJCACHE command of the bench builds (Verilator's generated make calls it in front of
# every C++ compile). An object of the Verilator run-time library (a source under the
# Verilator include folder) is compiled once per cache folder IDN_OBJCACHE and copied into
# each later build that compiles it with the same command: every bench links the same
# run-time objects, and compiling them takes about 18 of the 25 CPU-seconds of a small bench.
# The key is the whole command (compiler, flags, defines) with the source and the main
# run-time header; any other compile, or no IDN_OBJCACHE, runs the command unchanged.
set -u
src=${*: -1}
root=${IDN_VERILATOR_ROOT:-}
case $src in
  "$root"/include/*.cpp) ;;
  *) exec "$@" ;;
esac
[ -n "${IDN_OBJCACHE:-}" ] && [ -n "$root" ] && command -v flock >/dev/null || exec "$@"
out=
prev=
for a in "$@"; do
  [ "$prev" = -o ] && out=$a
  prev=$a
done
[ -n "$out" ] || exec "$@"
key=$( { printf '%s\n' "$@"; cat "$src" "$root/include/verilated.h"; } | sha256sum | cut -c1-32)
entry=$IDN_OBJCACHE/$key
mkdir -p "$IDN_OBJCACHE"
# Two builds that need the same object at once: the second waits for the first's compile.
exec 9>"$entry.lock"
flock 9
dep=${out%.o}.d
if [ -f "$entry/done" ]; then
  cp "$entry/obj" "$out" && cp "$entry/dep" "$dep"
  exit
fi
"$@" || exit
mkdir -p "$entry"
cp "$out" "$entry/obj" && cp "$dep" "$entry/dep" && touch "$entry/done"
