#!/bin/sh
# Icarus run of the synthesized gl_lsu from unknown state, once for each reset length given
#
# usage: reset.sh NETLIST BUILD_DIR RESET_CYCLES...
set -eu

if [ $# -lt 3 ]; then
  echo "usage: reset.sh NETLIST BUILD_DIR RESET_CYCLES..." >&2
  exit 2
fi
netlist=$1
build=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
cells=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}/platforms/asap7/verilog/stdcell

fail() {
  echo "gls-reset: $*" >&2
  exit 1
}

[ -s "$netlist" ] || fail "no netlist at $netlist (run make synth or set GLS_NETLIST)"
command -v iverilog > /dev/null && command -v vvp > /dev/null || fail "Icarus Verilog is not installed"
models=$(ls "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" 2> /dev/null) || fail "no cell models in $cells"
mkdir -p "$build"

# Compile
# The sequential cell file has timing arcs that Icarus cannot read. It says so with "sorry: ifnone"
# and ignores them, because this run has no delays. Any other message stops the run.
start=$(date +%s)
# shellcheck disable=SC2086
if ! iverilog -g2012 -s gl_lsu_reset_tb -o "$build/reset.vvp" "$here/gl_lsu_reset_tb.sv" "$netlist" \
  "$here/fakeram_256x64.sv" "$here/fakeregfile_128x64.sv" "$here/fakeregfile_64x64.sv" \
  "$here/gl_regfile_model.sv" $models > "$build/compile.log" 2>&1; then
  tail -n 20 "$build/compile.log" >&2
  fail "Icarus could not compile the netlist, see $build/compile.log"
fi
unexpected=$(grep -v -e "sorry: ifnone with an edge-sensitive path is not supported" "$build/compile.log" || true)
if [ -n "$unexpected" ]; then
  echo "$unexpected" | head -n 20 >&2
  fail "unexpected compiler messages, see $build/compile.log"
fi
echo "gls-reset: compiled in $(($(date +%s) - start)) s"

# Run
status=0
for cycles in "$@"; do
  log=$build/reset_$cycles.log
  start=$(date +%s)
  vvp -n "$build/reset.vvp" "+reset_cycles=$cycles" > "$log" 2>&1 || true
  seconds=$(($(date +%s) - start))
  result=$(grep -E "^gls-reset: (PASS|FAIL)" "$log" | tail -n 1)
  grep -E "^gls-reset: (cycle|reset held|[0-9])" "$log" | head -n 30 || true
  case $result in
    "gls-reset: PASS") echo "gls-reset: reset of $cycles cycles passed in $seconds s" ;;
    "gls-reset: FAIL"*)
      echo "gls-reset: reset of $cycles cycles failed in $seconds s, see $log"
      status=1
      ;;
    *)
      echo "gls-reset: reset of $cycles cycles gave no result line, see $log"
      status=1
      ;;
  esac
done
# A run without reset must find unknown control outputs, or the bench could not fail
log=$build/reset_none.log
vvp -n "$build/reset.vvp" "+reset_cycles=0" > "$log" 2>&1 || true
if grep -q "^gls-reset: FAIL" "$log" && grep -q "unknown" "$log"; then
  echo "gls-reset: a run without reset finds unknown outputs, as it must"
else
  echo "gls-reset: a run without reset found no unknown output, see $log"
  status=1
fi
exit $status
