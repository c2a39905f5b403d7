#!/usr/bin/env bash
# Gate-level run of one build
set -uo pipefail

build=$1
out=$2
shift 2
py=${PY:-python3}
limit=${GLS_TIMEOUT:-3600}
memory=${GLS_MEMORY_MB:-11000}
here=$(dirname "$0")

fail() {
  echo "gls: $build: FAILED, $1"
  exit 1
}

rm -rf "$out"
mkdir -p "$out"
command -v iverilog >/dev/null || fail "iverilog not found"
command -v vvp >/dev/null || fail "vvp not found"

# Build the stimulus
echo "gls: $build: stimulus"
"$py" "$here/gls_cases.py" "$build" "$out" || fail "the stimulus script stopped"

# Compile and simulate under a memory limit, so that a netlist too large for
# this machine stops with an error instead of waking the kernel's OOM killer
ulimit -v $((memory * 1024))
defines="${GLS_DEFINES:-}"
if [ "$build" = ingress ]; then
  defines="$defines -DSK_GLS_INGRESS"
fi
echo "gls: $build: iverilog, limit $memory MB"
# shellcheck disable=SC2086
/usr/bin/time -f "%e %M" -o "$out/compile.time" \
  iverilog -g2012 -o "$out/sim.vvp" -s sk_gls_tb $defines "$here/sk_gls_tb.v" "$@" \
  >"$out/compile.log" 2>&1 || {
  grep -v -e "warning: Timing checks are not supported" -e "sorry: ifnone" "$out/compile.log" | tail -5
  read -r seconds kbytes < <(tail -n 1 "$out/compile.time") || true
  fail "iverilog stopped after ${seconds:-?} s at ${kbytes:-?} KB"
}
read -r seconds kbytes < <(tail -n 1 "$out/compile.time")
echo "gls: $build: compiled in $seconds s, $((kbytes / 1024)) MB"

# Simulate under a time limit
echo "gls: $build: vvp, limit $limit s"
status=0
/usr/bin/time -f "%e %M" -o "$out/sim.time" \
  timeout "$limit" vvp -n "$out/sim.vvp" +STIM="$out" +OUT="$out/out.txt" >"$out/sim.log" 2>&1 || status=$?
grep -E "^gls: (reset|traffic|STATUS|stimulus|ERROR|[0-9]+ (cycles|fetches)|control)" "$out/sim.log"
[ "$status" -eq 124 ] && fail "vvp ran past $limit s"
[ "$status" -ne 0 ] && fail "vvp exited with $status"
read -r seconds kbytes < <(tail -n 1 "$out/sim.time")
echo "gls: $build: simulated in $seconds s, $((kbytes / 1024)) MB"

# Read the verdict of the testbench
summary=$(grep -E "^gls: [0-9]+ cycles, [0-9]+ errors$" "$out/sim.log")
[ -n "$summary" ] || fail "no summary line in $out/sim.log"
grep -q -E "^gls: reset check: [0-9]+ samples after" "$out/sim.log" || fail "no reset check in the log"
[ "${summary##*, }" = "0 errors" ] || fail "the testbench reported ${summary##*, }"

# Check the output against the independent implementations
if [ "$build" = egress ]; then
  echo "gls: $build: esp_check.py"
  "$py" "$here/../scripts/esp_check.py" "$out/out.txt" || fail "esp_check.py found errors"
else
  echo "gls: $build: ingress output against the fixed cases"
  "$py" "$here/gls_cases.py" check "$out" || fail "the output check found errors"
fi
echo "gls: $build: passed"
