#!/bin/sh
# Runs one bench's tests in parallel and sorts the results against the known-failures list
#
# usage: run_tests.sh BENCH RESULTS_DIR KNOWN_FAILURES JOBS TIMEOUT_SECONDS < LIST
# LIST has one test a line: its name, then the command that runs it. KNOWN_FAILURES has one test a
# line: its name, the figures it misses (comma-separated, as in --target FIGURE), then the reason.
# Exit status 1 when the program of a test is missing or a test fails other than as listed, 2 on a
# usage error.
set -u

if [ $# -lt 5 ] || { [ $# -ne 5 ] && [ "${RUN_TESTS_ONE:-}" != 1 ]; }; then
  echo "usage: run_tests.sh BENCH RESULTS_DIR KNOWN_FAILURES JOBS TIMEOUT_SECONDS < LIST" >&2
  exit 2
fi
bench=$1
results=$2
known=$3
jobs=$4
limit=$5
shift 5

# One test: its log, then a status file with the verdict, the wall time and the result line.
# A zero exit without a PASS line, a crash and a time-out all count as failures, and the verdict
# ABORT marks those so that a known failure cannot hide them. The command is split into words
# without globbing or redirection, because options such as fill_bw_pct>=80 hold shell characters
run_one() {
  name=$1
  command=$2
  log=$results/$name.log
  start=$(date +%s)
  set -f
  timeout "$limit" $command > "$log" 2>&1
  rc=$?
  set +f
  seconds=$(( $(date +%s) - start ))
  line=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    verdict=ABORT
    line="FAIL $name: wall-clock time-out after $limit s"
  elif [ -z "$line" ]; then
    verdict=ABORT
    line="FAIL $name: no result line, exit status $rc"
  elif [ $rc -eq 0 ] && [ "${line%% *}" = PASS ]; then
    verdict=PASS
  elif [ $rc -eq 1 ] && [ "${line%% *}" = FAIL ]; then
    verdict=FAIL
  else
    verdict=ABORT
    line="FAIL $name: exit status $rc after the line: $line"
  fi
  printf '%s %s %s\n' "$verdict" "$seconds" "$line" > "$results/$name.status"
  printf '%5ss %s\n' "$seconds" "$line"
}

if [ "${RUN_TESTS_ONE:-}" = 1 ]; then
  run_one "$1" "$2"
  exit 0
fi

if [ ! -f "$known" ]; then
  echo "$bench: known-failures list $known is missing" >&2
  exit 2
fi
mkdir -p "$results"
list=$results/list.txt
grep -v '^[[:space:]]*$' > "$list"
if [ ! -s "$list" ]; then
  echo "$bench: no tests to run" >&2
  exit 2
fi
rm -f "$results"/*.status

# Every test's program must be there before anything runs, so a harness that was not built fails the
# run instead of showing up as one failing test among many
missing=0
while read -r name command; do
  program=${command%% *}
  if [ ! -x "$program" ]; then
    echo "$bench: $program, which $name runs, is missing" >&2
    missing=$((missing + 1))
  fi
done < "$list"
if [ "$missing" -ne 0 ]; then
  echo "$bench: $missing tests name a program that is missing, nothing was run" >&2
  exit 1
fi

started=$(date +%s)
while read -r name command; do
  printf '%s\n%s\n' "$name" "$command"
done < "$list" | tr '\n' '\0' |
  RUN_TESTS_ONE=1 xargs -0 -n 2 -P "$jobs" sh "$0" "$bench" "$results" "$known" "$jobs" "$limit"

# A listed failure is expected only when the run names its failing checks (CHECK-FAILED lines before the
# result line), they add up to the failure count of the result line, and each one is the target of a
# listed figure. Prints what else failed, or the listed figures that the run met
expected_failure() {
  awk -v name="$1" -v figures="$2" '
    BEGIN { count = split(figures, figure, ","); for (i = 1; i <= count; i++) listed["target:" figure[i]] = 1 }
    $1 == "CHECK-FAILED" && $2 == name && NF == 4 && $4 ~ /^[0-9]+$/ {
      checks += $4
      if ($3 in listed) missed[$3] = 1
      else other = other " " $3
    }
    /^(PASS|FAIL) / { result = $0 }
    END {
      failures = -1
      if (match(result, /: [0-9]+ failures, first: /)) failures = substr(result, RSTART + 2, RLENGTH - 2) + 0
      if (checks == 0) { print "the run names no failing check"; exit 1 }
      if (checks != failures) { print "the run names " checks " failing checks of " failures; exit 1 }
      if (other != "") { print "also failed:" other; exit 1 }
      for (check in listed) if (!(check in missed)) met = met " " substr(check, 8)
      if (met != "") print "now meets:" met
    }' "$3"
}

# Sort against the known-failures list, in list order
passed=0
failed=0
expected=0
unexpected=0
failed_names=""
summary=$results/results.txt
: > "$summary"
while read -r name command; do
  entry=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ /, ""); print; exit }' "$known")
  listed=$(awk -v name="$name" '$1 == name { print "yes"; exit }' "$known")
  figures=${entry%% *}
  reason=${entry#"$figures"}
  reason=${reason# }
  if [ -f "$results/$name.status" ]; then
    read -r verdict seconds line < "$results/$name.status"
  else
    verdict=FAIL
    seconds=0
    line="FAIL $name: the runner left no status"
  fi
  note=""
  if [ "$verdict" = PASS ] && [ -n "$listed" ]; then
    verdict=XPASS
    unexpected=$((unexpected + 1))
  elif [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif [ "$verdict" = FAIL ] && [ -n "$listed" ] && note=$(expected_failure "$name" "$figures" "$results/$name.log"); then
    verdict=XFAIL
    expected=$((expected + 1))
  else
    verdict=FAIL
    failed=$((failed + 1))
    failed_names="$failed_names $name"
  fi
  printf '%s %s %s\n' "$verdict" "$name" "$line" >> "$summary"
  case $verdict in
    XFAIL) printf 'XFAIL %s, known to miss %s: %s\n      seen: %s\n' "$name" "$figures" "$reason" "$line"
           [ -z "$note" ] || printf '      %s, update the list\n' "$note" ;;
    XPASS) printf 'XPASS %s passes but is listed in %s as a known failure: update the list\n' "$name" "$known" ;;
    FAIL) printf 'FAIL  %s\n' "${line#FAIL }"
          [ -z "$note" ] || printf '      listed for %s, but %s\n' "$figures" "$note" ;;
  esac
done < "$list"

elapsed=$(( $(date +%s) - started ))
counts="$passed passed, $failed failed, $expected expected failures, $unexpected unexpected passes"
printf '%s: %s in %s s%s\n' "$bench" "$counts" "$elapsed" "${failed_names:+ (failed:$failed_names)}"
printf 'TOTAL %s %s %s %s %s\n' "$passed" "$failed" "$expected" "$unexpected" "$elapsed" >> "$summary"
[ "$failed" -eq 0 ]
