#!/bin/bash
# Run rows of mutants.tsv: run.sh [all | UNIT... | ID...]
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
TABLE=$ROOT/dv/mutants/mutants.tsv
OUT=${MUT_BUILD:-$ROOT/build/mut}
TIMEOUT=${MUT_TIMEOUT:-1800}
BASE=$OUT/base
RESULTS=$OUT/results.tsv
[ -f "$TABLE" ] || { echo "mutants: no table $TABLE"; exit 1; }

# Rows picked by id or unit (all when none given)
pick=" ${*:-all} "
selected() { [ "$pick" = " all " ] || [[ "$pick" == *" $1 "* ]] || [[ "$pick" == *" $2 "* ]]; }
rows=$(awk -F'\t' 'NR > 1' "$TABLE" | while IFS=$'\t' read -r id unit _; do
  if selected "$id" "$unit"; then echo "$id"; fi
done)

now() { echo "${EPOCHREALTIME/./}"; }
seconds() { awk -v a="$1" -v b="$2" 'BEGIN { printf "%.1f", (b - a) / 1e6 }'; }

# Status column of one row, under a lock so that runs may share the table
set_status() {
  (
    flock 9
    awk -F'\t' -v OFS='\t' -v id="$1" -v st="$2" '$1 == id { $10 = st } { print }' "$TABLE" > "$TABLE.tmp" &&
      mv "$TABLE.tmp" "$TABLE"
  ) 9> "$OUT/table.lock"
}

# Build the bench of a test in a tree: unit-dc or the top-level harness
build() {
  if [[ $2 == unit-dc:* ]]; then
    make -C "$1" -f dv/unit/dc/unit.mk unit-dc-build BUILD_DIR="$1/build" > "$1/build.log" 2>&1
  else
    make -C "$1" -f dv/harness/harness.mk harness BUILD_DIR="$1/build" TB_JOBS=2 > "$1/build.log" 2>&1
  fi
}

# Run a test of the table in a built tree; the exit status is the test's
run_test() {
  local tree=$1 test=$2 log=$3 name seed program options files=""
  if [[ $test == unit-dc:* ]]; then
    IFS=: read -r _ name seed <<< "$test"
    timeout "$TIMEOUT" "$tree/build/unit_dc/dc_tb" --test "$name" --seed "$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  else
    read -r _ program seed options <<< "$(awk -v t="$test" '$1 == t' "$BASE/dv/tests/tests.list")"
    [ -n "${seed:-}" ] || { echo "no test $test" > "$log"; return 2; }
    if [ "$program" != "-" ]; then
      make -C "$BASE" -f dv/tests/programs.mk BUILD_DIR="$OUT/programs" \
        "$OUT/programs/$program.elf" "$OUT/programs/$program.log" > "$log.programs" 2>&1 || return 2
      files="--elf $OUT/programs/$program.elf --log $OUT/programs/$program.log"
    fi
    # shellcheck disable=SC2086
    timeout "$TIMEOUT" "$tree/build/tb/tb_top" --name "$test" --seed "$seed" $files $options \
      +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  fi
}

# One snapshot of the tree for the whole run, built and tested unmodified first
rm -rf "$BASE" && mkdir -p "$BASE" && cp -r "$ROOT/rtl" "$ROOT/dv" "$BASE/"
declare -A base_ok
for id in $rows; do
  test=$(awk -F'\t' -v id="$id" '$1 == id { print $9 }' "$TABLE")
  bench=top
  [[ $test == unit-dc:* ]] && bench=unit-dc
  if [ -z "${base_ok[$bench]:-}" ]; then
    build "$BASE" "$test" || { echo "mutants: the unmodified tree does not build ($bench, $BASE/build.log)"; exit 1; }
    base_ok[$bench]=1
  fi
  if [ -z "${base_ok[$test]:-}" ]; then
    run_test "$BASE" "$test" "$BASE/$test.log" && grep -q '^PASS' "$BASE/$test.log"
    base_ok[$test]=$?
  fi
done

for id in $rows; do
  IFS=$'\t' read -r _ unit file line old new _ _ test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  dir=$OUT/$id
  start=$(now)
  built=""
  rm -rf "$dir" && mkdir -p "$dir" && cp -r "$BASE/rtl" "$BASE/dv" "$dir/"

  # One-line change, only where the old text is still exactly on its line
  if ! OLD=$old NEW=$new awk -v n="$line" \
    'NR == n { if ($0 != ENVIRON["OLD"]) bad = 1; else $0 = ENVIRON["NEW"] } { print } END { exit bad }' \
    "$BASE/$file" > "$dir/$file"; then
    status=line-gone
  elif [ "${base_ok[$test]}" != 0 ]; then
    status=base-fails
  elif ! build "$dir" "$test"; then
    status=no-build
  else
    built=$(now)
    run_test "$dir" "$test" "$dir/run.log"
    # A time-out is no kill, and a pass needs its PASS line
    case $? in
      0) if grep -q '^PASS' "$dir/run.log"; then status=survived; else status=killed; fi ;;
      124) status=timeout ;;
      *) status=killed ;;
    esac
  fi
  end=$(now)
  set_status "$id" "$status"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$status" "$(seconds "$start" "${built:-$end}")" \
    "$(seconds "${built:-$end}" "$end")" >> "$RESULTS"
  echo "$id $unit $test: $status (build $(seconds "$start" "${built:-$end}") s, test $(seconds "${built:-$end}" "$end") s)"
  # Keep the logs, drop the copy and its build
  rm -rf "$dir/rtl" "$dir/dv" "$dir/build"
done

# Summary over the picked rows; survivors need a waiver, at most two in the table
awk -F'\t' -v pick="$pick" '
  NR == 1 { next }
  $11 != "" { waived_all++ }
  pick != " all " && index(pick, " " $1 " ") == 0 && index(pick, " " $2 " ") == 0 { next }
  { count[$10]++; rows++ }
  $10 == "survived" && $11 != "" { waived++ }
  END {
    other = rows - count["killed"] - count["survived"] - count["no-build"] - count["line-gone"]
    printf "mutants: %d rows, %d killed, %d survived (%d waived), %d no-build, %d line-gone, %d other\n",
      rows, count["killed"], count["survived"], waived, count["no-build"], count["line-gone"], other
    if (count["no-build"] + count["line-gone"] > 0) print "mutants: rows to replace with draw.py"
    if (waived_all > 2) { print "mutants: more than two waivers"; exit 1 }
    exit rows == 0 || rows - count["killed"] - waived > 0
  }' "$TABLE"
