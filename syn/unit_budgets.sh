#!/usr/bin/env bash
# Regenerate syn/unit_budgets.txt from the netlist of a make synth run, or with
# --check only check the table against that netlist
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
output=$root/syn/unit_budgets.txt
table=$output
if [ "${1:-}" = "--check" ]; then
  output=
  table=${GL_BUDGETS:-$table}
  shift
fi
synth=$(realpath -m "${1:?usage: syn/unit_budgets.sh [--check] SYNTH_BUILD_DIR [LOG]}")
log=$(realpath -m "${2:-$synth/unit_budgets.log}")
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

status=0
GL_NETLIST=$results/1_2_yosys.v GL_SDC=$results/1_synth.sdc GL_RESET=i_rst_n \
  GL_WC_LIBS=$(flow_var WC_LIB_FILES) GL_BC_LIBS=$(flow_var BC_LIB_FILES) \
  GL_UNITS=$(flow_var GL_UNITS_PRESENT) GL_OUTPUT="$output" GL_TABLE="$table" \
  sta -no_init -no_splash -exit "$root/syn/unit_budgets.tcl" >"$log" 2>&1 || status=$?
grep -E "^(unit budgets written|flagged|budget check)" "$log" || true
if [ "$status" -ne 0 ] || ! grep -q "^budget check .* 0 flagged$" "$log"; then
  grep "^Error" "$log" >&2 || tail -3 "$log" >&2
  echo "budgets: the check of $table failed or did not finish, see $log" >&2
  exit 1
fi
