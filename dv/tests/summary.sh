#!/bin/sh
# Closing summary of make test: counts of both benches and the measured targets
#
# usage: summary.sh TB_RESULTS_DIR UNIT_DC_RESULTS_DIR [UNIT_RESULTS_DIR...]
# Exit status 1 when a bench left no results, a test failed or a figure was not measured.
set -u

if [ $# -lt 2 ]; then
  echo "usage: summary.sh TB_RESULTS_DIR UNIT_DC_RESULTS_DIR [UNIT_RESULTS_DIR...]" >&2
  exit 2
fi
tb=$1
dc=$2
shift 2
status=0

# Counts from the runner's TOTAL lines
total() {
  if [ -f "$1/results.txt" ] && grep -q '^TOTAL ' "$1/results.txt"; then
    grep '^TOTAL ' "$1/results.txt" | tail -n 1
  else
    echo "summary: no results in $1" >&2
    echo "TOTAL 0 1 0 0 0"
    return 1
  fi
}
tb_total=$(total "$tb") || status=1
dc_total=$(total "$dc") || status=1

# Value of KEY=... on the result line of a test, without units
figure() {
  awk -v name="$2" -v key="$3" '$2 == name {
      for (i = 4; i <= NF; i++) if (index($i, key "=") == 1) {
        value = substr($i, length(key) + 2); sub(/[^0-9.].*$/, "", value); print value; exit
      }
    }' "$1/results.txt" 2>/dev/null
}

# One target line: what, test, figure, its unit, the target and whether it is a floor or a ceiling
report() {
  what=$1 test=$2 value=$3 unit=$4 target=$5 sense=$6
  if [ -z "$value" ]; then
    printf '  %s (%s): NOT MEASURED, the test left no figure\n' "$what" "$test"
    status=1
    return
  fi
  verdict=$(awk -v v="$value" -v t="$target" -v s="$sense" 'BEGIN {
      met = s == "min" ? v + 0 >= t + 0 : v + 0 <= t + 0; print met ? "met" : "BELOW TARGET" }')
  bound=$([ "$sense" = min ] && echo "at least" || echo "at most")
  printf '  %s (%s): %s%s, target %s %s%s: %s\n' "$what" "$test" "$value" "$unit" "$bound" "$target" "$unit" "$verdict"
}

# Fill bandwidth as bytes per cycle and as a share of the 32-byte path
bandwidth() {
  what=$1 test=$2 bytes=$3
  if [ -z "$bytes" ]; then
    report "$what" "$test" "" "" 80 min
    return
  fi
  share=$(awk -v v="$bytes" 'BEGIN { printf "%.1f", 100 * v / 32 }')
  report "$what" "$test" "$share" "%" 80 min
  printf '    (%s B/cycle of 32)\n' "$bytes"
}

# Fill bandwidth from first request to last beat, as the unit bench prints it
unit_bandwidth() {
  sed -n 's/.* bytes: \([0-9.]*\) B\/cycle from first request.*/\1/p' "$dc/$1.log" 2>/dev/null | head -n 1
}

echo "Measured targets (L2 model at 30 cycles)"
report "load-to-use on the dependent chain" perf_load_to_use \
  "$(figure "$tb" perf_load_to_use load_to_use)" " cycles" 4 max
report "loads per cycle on the bank-conflict-free stream" perf_bank_stream \
  "$(figure "$tb" perf_bank_stream lpc_window)" "" 2 min
report "stores per cycle on the bank-conflict-free stream" perf_bank_stream \
  "$(figure "$tb" perf_bank_stream spc_window)" "" 1 min
bandwidth "fill bandwidth on the streaming-miss stream" perf_fill_bw_rotate \
  "$(figure "$tb" perf_fill_bw_rotate fill_bw)"
bandwidth "fill bandwidth on the streaming-miss stream" "unit-dc bw_stream_miss:1" "$(unit_bandwidth bw_stream_miss:1)"
# The unit-stride stream has no target of its own and is printed for comparison
comparison() {
  what=$1 test=$2 bytes=$3
  if [ -z "$bytes" ]; then
    printf '  %s (%s): NOT MEASURED, the test left no figure\n' "$what" "$test"
    status=1
    return
  fi
  printf '  %s (%s): %s B/cycle of 32, for comparison\n' "$what" "$test" "$bytes"
}

comparison "fill bandwidth on the unit-stride stream" perf_fill_bw_unit "$(figure "$tb" perf_fill_bw_unit fill_bw)"
comparison "fill bandwidth on the unit-stride stream" "unit-dc bw_unit_stride:1" "$(unit_bandwidth bw_unit_stride:1)"
echo "  The two 8-byte load pipes cap a unit-stride stream at 16 B/cycle (50%), as the specification notes."

# Value predictor: coverage on each strided-array kernel and on the one-load loop, accuracy over the
# used predictions of every trace run. A figure that no test measured fails the summary, unless every
# test that should have measured it is an expected failure
echo "Value predictor (used predictions on committed loads, checked against the model)"
coverage_tests=$(awk '$2 ~ /^vp_stride_/ || $2 == "vp_tight_loop" { print $2 }' "$tb/results.txt" 2>/dev/null)
unexplained=$(awk '($2 ~ /^vp_stride_/ || $2 == "vp_tight_loop") && $1 != "XFAIL" { print $2 }' "$tb/results.txt" 2>/dev/null)
if [ -z "$coverage_tests" ]; then
  echo "  coverage on the strided-array kernels: NOT MEASURED, no vp_stride_ test ran"
  status=1
fi
for test in $coverage_tests; do
  value=$(figure "$tb" "$test" vp_coverage)
  if [ -z "$value" ] && [ -z "$unexplained" ]; then
    printf '  coverage (%s): not measured, the test is an expected failure\n' "$test"
  else
    report "coverage" "$test" "$value" "%" 40 min
  fi
done
accuracy=$(awk '{
    used = ""; correct = ""
    for (i = 4; i <= NF; i++) {
      if (index($i, "vp_used=") == 1) used = substr($i, 9)
      if (index($i, "vp_correct=") == 1) correct = substr($i, 12)
    }
    if (used != "") { runs++; all += used; right += correct }
  } END { if (all > 0) printf "%.3f %d %d %d", 100 * right / all, right, all, runs; else printf "- 0 0 %d", runs }' \
  "$tb/results.txt" 2>/dev/null)
read -r acc_value acc_right acc_used acc_runs <<END
$accuracy
END
if [ "${acc_value:-}" = "-" ] && [ -z "$unexplained" ] && [ -n "$coverage_tests" ]; then
  printf '  accuracy (all %s trace runs): not measured, no run used a prediction and the coverage tests are expected failures\n' "${acc_runs:-0}"
elif [ "${acc_value:-}" = "-" ] || [ -z "${acc_value:-}" ]; then
  report "accuracy" "all ${acc_runs:-0} trace runs" "" "%" 99.5 min
else
  report "accuracy" "all $acc_runs trace runs" "$acc_value" "%" 99.5 min
  printf '    (%s of %s used predictions correct)\n' "$acc_right" "$acc_used"
fi
# Further unit benches, each named by its results directory
others=""
other_pass=0 other_fail=0 other_xfail=0 other_xpass=0
for dir in "$@"; do
  bench=$(basename "$(dirname "$dir")" | tr _ -)
  other_total=$(total "$dir") || status=1
  set -- $other_total
  other_pass=$((other_pass + $2)) other_fail=$((other_fail + $3))
  other_xfail=$((other_xfail + $4)) other_xpass=$((other_xpass + $5))
  others="$others, $bench $2/$3/$4/$5"
done

# Flush requests of the ordering checks, as the core model counted them in trace runs
awk '{ for (i = 4; i <= NF; i++) {
         if (index($i, "violations=") == 1) { v += substr($i, 12); runs++ }
         if (index($i, "exposed=") == 1) e += substr($i, 9)
       } }
     END { printf "Ordering flushes: %d store-load violations and %d exposed-load flushes in %d trace runs\n", v, e, runs }' \
  "$tb/results.txt" 2>/dev/null

set -- $tb_total
tb_pass=$2 tb_fail=$3 tb_xfail=$4 tb_xpass=$5
set -- $dc_total
dc_pass=$2 dc_fail=$3 dc_xfail=$4 dc_xpass=$5
[ $((tb_fail + dc_fail + other_fail)) -eq 0 ] || status=1
printf 'test: %d passed, %d failed, %d expected failures, %d unexpected passes (tb-tests %d/%d/%d/%d, unit-dc %d/%d/%d/%d%s)\n' \
  $((tb_pass + dc_pass + other_pass)) $((tb_fail + dc_fail + other_fail)) \
  $((tb_xfail + dc_xfail + other_xfail)) $((tb_xpass + dc_xpass + other_xpass)) \
  "$tb_pass" "$tb_fail" "$tb_xfail" "$tb_xpass" "$dc_pass" "$dc_fail" "$dc_xfail" "$dc_xpass" "$others"
exit $status
