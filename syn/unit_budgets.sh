#!/usr/bin/env bash
# Regenerate syn/unit_budgets.txt from the netlist of a make synth run
set -euo pipefail

synth=$(realpath -m "${1:?usage: syn/unit_budgets.sh SYNTH_BUILD_DIR [LOG]}")
log=$(realpath -m "${2:-$synth/unit_budgets.log}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"

flow_var() {
  local value
  value=$(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$synth" "print-$1" 2>/dev/null | sed -n "s/^$1: //p")
  [ -n "$value" ] || { echo "budgets: cannot read $1 from the flow configuration" >&2; exit 1; }
  echo "$value"
}

results=$(flow_var RESULTS_DIR)
mkdir -p "$(dirname "$log")"
for file in 1_2_yosys.v 1_synth.sdc; do
  [ -s "$results/$file" ] || { echo "budgets: no $results/$file, run make synth first" >&2; exit 1; }
done

GL_NETLIST=$results/1_2_yosys.v GL_SDC=$results/1_synth.sdc GL_RESET=i_rst_n \
  GL_WC_LIBS=$(flow_var WC_LIB_FILES) GL_BC_LIBS=$(flow_var BC_LIB_FILES) \
  GL_UNITS=$(flow_var GL_UNITS_PRESENT) GL_OUTPUT="$root/syn/unit_budgets.txt" \
  sta -no_init -no_splash -exit "$root/syn/unit_budgets.tcl" >"$log" 2>&1 || {
  tail -5 "$log" >&2
  echo "budgets: OpenSTA stopped, see $log" >&2
  exit 1
}
tail -1 "$log"
