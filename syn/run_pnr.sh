#!/usr/bin/env bash
# Lay out the units of the default build on ASAP7, one at a time, and check the results
set -euo pipefail

build=$(realpath -m "${1:?usage: syn/run_pnr.sh BUILD_DIR}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}"
export TMPDIR=/tmp
cores=${NUM_CORES:-4}

flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk"
  NUM_CORES="$cores")

# Unit list
present=$("${flow[@]}" print-GL_UNITS_PRESENT 2>/dev/null | sed -n 's/^GL_UNITS_PRESENT: //p')
[ -n "$present" ] || { echo "pnr: cannot read the unit list from syn/config.mk" >&2; exit 1; }
units=${UNITS:-$present}
for unit in $units; do
  if ! grep -qw "$unit" <<<"$present"; then
    echo "pnr: $unit is not a unit of the default build ($present)" >&2
    exit 1
  fi
done

# Unit budgets against the netlist of make synth, before any layout
synth=${SYNTH_DIR:?SYNTH_DIR must name the make synth build that the budgets came from}
"$root/syn/unit_budgets.sh" --check "$synth" "$build/budget_check.log"

too_large=$("${flow[@]}" print-GL_UNITS_TOO_LARGE 2>/dev/null | sed -n 's/^GL_UNITS_TOO_LARGE: //p')

# Layouts, always from scratch
mkdir -p "$build"
for unit in $units; do
  work=$build/$unit
  rm -rf "$work"
  mkdir -p "$work"
  if grep -qw "$unit" <<<"$too_large"; then
    echo "over 40,000 cells at full size, with no size parameter to reduce" >"$work/not_laid_out.txt"
    echo "pnr: $unit not laid out, $(cat "$work/not_laid_out.txt")" >&2
    continue
  fi
  params=$("${flow[@]}" GL_UNIT="$unit" print-VERILOG_TOP_PARAMS 2>/dev/null |
    sed -n 's/^VERILOG_TOP_PARAMS: *//p')
  echo "${params:-whole}" >"$work/size.txt"
  start=$(date +%s)
  echo "pnr: $unit, log in $work/flow.log"
  if ! "${flow[@]}" GL_UNIT="$unit" WORK_HOME="$work" gl_macro_libs finish >"$work/flow.log" 2>&1; then
    grep -E "ERROR|[Ee]rror:" "$work/flow.log" | head -10 >&2 || true
    echo "pnr: $unit stopped in the flow, see $work/flow.log" >&2
  fi
  echo "pnr: $unit took $(($(date +%s) - start)) s"
done

# Results, which fail on anything missing, negative or unrouted
python3 "$root/syn/pnr_summary.py" "$build" $units
