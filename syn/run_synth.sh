#!/usr/bin/env bash
# Synthesize the full-size LSU on ASAP7 and report area and pre-placement timing
set -euo pipefail

build=$(realpath -m "${1:?usage: syn/run_synth.sh BUILD_DIR}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
export TMPDIR=/tmp
cores=${NUM_CORES:-2}

fail() {
  echo "synth: $*" >&2
  exit 1
}

flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$build" NUM_CORES="$cores")

flow_var() {
  local value
  value=$("${flow[@]}" "print-$1" 2>/dev/null | sed -n "s/^$1: //p")
  [ -n "$value" ] || fail "cannot read $1 from the flow configuration"
  echo "$value"
}

# Synthesis, always from scratch
rm -rf "$build"/{logs,objects,reports,results,macro_libs} "$build"/*.rpt "$build/flow.log"
mkdir -p "$build"
start=$(date +%s)
echo "synth: running the flow, log in $build/flow.log"
if ! "${flow[@]}" gl_macro_libs synth >"$build/flow.log" 2>&1; then
  grep -E "ERROR|[Ee]rror:" "$build/flow.log" | head -20 >&2 || true
  fail "synthesis failed, see $build/flow.log"
fi
synth_time=$(($(date +%s) - start))

results=$(flow_var RESULTS_DIR)
reports=$(flow_var REPORTS_DIR)
units=$(flow_var GL_UNITS_PRESENT)
wc_libs=$(flow_var WC_LIB_FILES)
bc_libs=$(flow_var BC_LIB_FILES)
netlist=$results/1_2_yosys.v
[ -s "$netlist" ] || fail "no netlist at $netlist"
[ -s "$reports/synth_stat.txt" ] || fail "no synth_stat.txt from Yosys"
grep -qx '[0-9.]\+' "$results/clock_period.txt" ||
  fail "the flow found no clock period in the SDC, so ABC had no delay target"

# Timing and area
# Setup is checked with the slow (WC) libraries and hold with the fast (BC)
# ones, both with ideal clocks because there is no clock tree yet.
run_sta() {
  local check=$1 libs=$2 report=$3
  shift 3
  GL_NETLIST=$netlist GL_SDC="$results/1_synth.sdc" GL_LIBS="$libs" GL_UNITS="$units" \
    GL_CHECK=$check GL_PATHS=10 GL_RESET=i_rst_n \
    sta -no_init -no_splash -exit "$root/syn/synth_report.tcl" >"$report" 2>&1 ||
    fail "OpenSTA stopped on the $check check, see $report"
  if grep -E "^Error|^Warning [0-9]+: .*(not found|black box|unknown)" "$report" >&2; then
    fail "OpenSTA reported errors, see $report"
  fi
  for name in "$@" "worst $check paths" "$check summary" "failing $check routes" \
    "worst $check path detail" end; do
    grep -qx "== $name" "$report" || fail "section '$name' missing from $report"
  done
}
run_sta setup "$wc_libs" "$build/setup_wc.rpt" "area per unit (um2)" "predictor area share" "reset port" \
  "o_pred_value margin"
run_sta hold "$bc_libs" "$build/hold_bc.rpt"

section() {
  sed -n "/^== $2\$/,/^== /p" "$1" | sed '1d;$d'
}

slack_of() {
  echo "$1" | sed -n 's/^worst slack \(-\{0,1\}[0-9.]*\) ps$/\1/p'
}

# Summary
area=$(section "$build/setup_wc.rpt" "area per unit (um2)")
predictor=$(section "$build/setup_wc.rpt" "predictor area share")
setup=$(section "$build/setup_wc.rpt" "setup summary")
hold=$(section "$build/hold_bc.rpt" "hold summary")
setup_worst=$(slack_of "$setup")
hold_worst=$(slack_of "$hold")
pred_value=$(section "$build/setup_wc.rpt" "o_pred_value margin" | grep '^o_pred_value slack -\{0,1\}[0-9]' || true)
[ -n "$area" ] && [ -n "$setup_worst" ] && [ -n "$hold_worst" ] && [ -n "$predictor" ] &&
  [ -n "$pred_value" ] || fail "cannot parse the area, predictor, o_pred_value or slack summaries"

echo
echo "Area per unit (um2), ASAP7 slow corner libraries"
echo "$area"
echo
echo "Worst setup paths at WC"
section "$build/setup_wc.rpt" "worst setup paths"
echo
echo "Failing setup endpoints by route"
section "$build/setup_wc.rpt" "failing setup routes"
echo
echo "setup at WC: $(echo "$setup" | paste -sd ',')"
echo "hold at BC, ideal clocks: $(echo "$hold" | paste -sd ',')"
echo "$pred_value at WC"
if awk -v slack="$setup_worst" 'BEGIN { exit !(slack < 0) }'; then
  echo "setup at WC: NOT MET"
else
  echo "setup at WC: met"
fi
echo "reports: $build/setup_wc.rpt $build/hold_bc.rpt $reports/synth_stat.txt"
echo "synthesis took ${synth_time} s"

# Predictor area, against the specification's 10%
echo "predictor area: $predictor"
share=$(echo "$predictor" | sed -n 's/^share \([0-9.]*\) %.*/\1/p')
[ -n "$share" ] || fail "predictor area share not measured"
awk -v share="$share" 'BEGIN { exit !(share <= 10.0) }' ||
  fail "predictor area share ${share}% is over 10%"
