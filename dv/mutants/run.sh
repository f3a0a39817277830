#!/bin/bash
# Run rows of mutants.tsv: run.sh [all | UNIT... | ID...]
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
SELF=$ROOT/dv/mutants/run.sh
TABLE=$ROOT/dv/mutants/mutants.tsv
TESTS_LIST=$ROOT/dv/tests/tests.list
OUT=${MUT_BUILD:-$ROOT/build/mut}
TIMEOUT=${MUT_TIMEOUT:-1800}
CORES=$(nproc)
JOBS=${MUT_JOBS:-$CORES}
BUILD_JOBS=${MUT_BUILD_JOBS:-$((CORES / JOBS > 0 ? CORES / JOBS : 1))}
BASE_JOBS=$((JOBS * BUILD_JOBS))
OPT=${MUT_OPT:-}
BASE=$OUT/base
RESULTS=$OUT/results.tsv
[ -f "$TABLE" ] || { echo "mutants: no table $TABLE"; exit 1; }

# Compiler cache: a row recompiles only the C++ files that its changed line reaches, and takes
# the rest from the build of the unmodified tree. Verilator's default output grouping follows the
# compile jobs, which differ between the base and the rows, so the groups are fixed here instead
OUTPUT_GROUPS=${MUT_OUTPUT_GROUPS:-8}
VERILATE="${VERILATOR:-verilator} --output-groups $OUTPUT_GROUPS"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$OUT/ccache CCACHE_BASEDIR=$OUT CCACHE_NOHASHDIR=1
else
  echo "mutants: no ccache on PATH, so every row builds its bench in full"
fi

now() { echo "${EPOCHREALTIME/./}"; }
seconds() { awk -v a="$1" -v b="$2" 'BEGIN { printf "%.1f", (b - a) / 1e6 }'; }
row_field() { awk -F'\t' -v id="$1" -v n="$2" '$1 == id { print $n }' "$TABLE"; }

# Bench of a test: a unit testbench (unit-dc:NAME:SEED and the like) or the harness that a
# tests.list entry picks with --tb (tb, tb_mdp0, ...)
bench_of() {
  case $1 in
    unit-*:*) echo "${1%%:*}" ;;
    *) awk -v t="$1" '$1 == t { for (i = 4; i < NF; i++) if ($i == "--tb") { print "tb_" $(i + 1); exit }
      print "tb"; exit }' "$TESTS_LIST" ;;
  esac
}

# Status column of one row, under a lock because rows finish in parallel
set_status() {
  (
    flock 9
    awk -F'\t' -v OFS='\t' -v id="$1" -v st="$2" '$1 == id { $10 = st } { print }' "$TABLE" > "$TABLE.tmp" &&
      mv "$TABLE.tmp" "$TABLE"
  ) 9> "$OUT/table.lock"
}

# Build one bench in a tree with a given number of compile jobs. A top-level row builds only
# the harness its test runs on
build() {
  local tree=$1 bench=$2 jobs=$3 opt=()
  case $bench in
    unit-dc)
      [ -n "$OPT" ] && opt=("DCU_OPT=$OPT")
      make -C "$tree" -f dv/unit/dc/unit.mk unit-dc-build BUILD_DIR="$tree/build" DCU_JOBS="$jobs" \
        VERILATOR="$VERILATE" "${opt[@]}" ;;
    unit-mdp)
      make -C "$tree" -f dv/unit/mdp/unit.mk unit-mdp-build BUILD_DIR="$tree/build" MDU_JOBS="$jobs" \
        VERILATOR="$VERILATE" ;;
    unit-vp)
      make -C "$tree" -f dv/unit/vp/unit.mk unit-vp-build BUILD_DIR="$tree/build" VPU_JOBS="$jobs" \
        VERILATOR="$VERILATE" ;;
    *)
      [ -n "$OPT" ] && opt=("TB_OPT=$OPT")
      make -C "$tree" -f dv/harness/harness.mk "$tree/build/$bench/tb_top" BUILD_DIR="$tree/build" \
        TB_JOBS="$jobs" VERILATOR="$VERILATE" "${opt[@]}" ;;
  esac > "$tree/build-$bench.log" 2>&1
}

# Program of a top-level test, - for a directed one
program_of() { awk -v t="$1" '$1 == t { print $2 }' "$BASE/dv/tests/tests.list"; }

# Run a test of the table in a built tree; the exit status is the test's
run_test() {
  local tree=$1 test=$2 log=$3 bench name seed program words options=() files=()
  bench=$(bench_of "$test")
  case $bench in
    unit-dc | unit-mdp)
      IFS=: read -r _ name seed <<< "$test"
      timeout "$TIMEOUT" "$tree/build/${bench/-/_}/${bench#unit-}_tb" --test "$name" --seed "$seed" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1 ;;
    unit-vp)
      IFS=: read -r _ name seed <<< "$test"
      timeout "$TIMEOUT" "$tree/build/unit_vp/vp_tb" +test="$name" +seed="$seed" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1 ;;
    *)
      read -r _ program seed words <<< "$(awk -v t="$test" '$1 == t' "$BASE/dv/tests/tests.list")"
      [ -n "${seed:-}" ] || { echo "no test $test" > "$log"; return 2; }
      [ "$program" != "-" ] && files=(--elf "$OUT/programs/$program.elf" --log "$OUT/programs/$program.log")
      set -f
      # shellcheck disable=SC2086
      set -- $words
      set +f
      while [ $# -gt 0 ]; do
        if [ "$1" = --tb ]; then shift; else options+=("$1"); fi
        shift
      done
      # A mutant's run stops at a few times the cycles of the unmodified run, unless the test
      # sets its own limit; that limit is the harness's own check, so reaching it is a kill
      if [ -s "$BASE/cycles/$test" ] && [[ " ${options[*]} " != *" --max-cycles "* ]]; then
        options+=(--max-cycles "$(cat "$BASE/cycles/$test")")
      fi
      timeout "$TIMEOUT" "$tree/build/$bench/tb_top" --name "$test" --seed "$seed" "${files[@]}" "${options[@]}" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1 ;;
  esac
}

# The line that holds the old text: its own line, else the one line of the file with that
# text after edits above it moved it, else 0. Failing an exact match, spacing is ignored,
# because the formatter realigns a line when its neighbours change
locate() {
  OLD=$2 awk -v n="$3" 'function bare(text) { gsub(/[ \t]+/, " ", text); sub(/^ /, "", text); sub(/ $/, "", text); return text }
    BEGIN { old = ENVIRON["OLD"]; loose = bare(old) }
    $0 == old { count++; at = NR; if (NR == n) exact = 1 }
    bare($0) == loose { loose_count++; loose_at = NR; if (NR == n) loose_exact = 1 }
    END { print exact ? n : count == 1 ? at : count ? 0 : loose_exact ? n : loose_count == 1 ? loose_at : 0 }' "$1"
}

# One row, run by xargs in its own process
if [ "${1:-}" = --row ]; then
  id=$2
  IFS=$'\t' read -r _ unit file line old new _ _ test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  dir=$OUT/$id
  start=$(now)
  built=""
  where=$(locate "$BASE/$file" "$old" "$line")
  rm -rf "$dir" && mkdir -p "$dir"
  if [ "$where" = 0 ]; then
    status=line-gone
  elif [ "$(cat "$BASE/ok/$test")" != 0 ]; then
    status=base-fails
  else
    cp -r "$BASE/rtl" "$BASE/dv" "$dir/"
    NEW=$new awk -v n="$where" 'NR == n { $0 = ENVIRON["NEW"] } { print }' "$BASE/$file" > "$dir/$file"
    if ! build "$dir" "$(bench_of "$test")" "$BUILD_JOBS"; then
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
  fi

  # A survivor with a proof in eqy/ is equivalent once eqy proves it
  proof=$BASE/dv/mutants/eqy/$id.eqy
  if [ "$status" = survived ] && [ -f "$proof" ]; then
    sed -e "s|@GOLD@|$BASE|g" -e "s|@GATE@|$dir|g" "$proof" > "$dir/$id.eqy"
    if (cd "$dir" && timeout "$TIMEOUT" eqy -f -d "$dir/eqy" -j "$BUILD_JOBS" "$id.eqy" > "$dir/eqy.log" 2>&1) &&
      [ -f "$dir/eqy/PASS" ]; then
      status=equivalent
    fi
  fi
  end=$(now)
  set_status "$id" "$status"
  build_time=$(seconds "$start" "${built:-$end}")
  test_time=$(seconds "${built:-$end}" "$end")
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$where" "$status" "$build_time" "$test_time" >> "$RESULTS"
  moved=""
  [ "$where" != 0 ] && [ "$where" != "$line" ] && moved=", now line $where"
  echo "$id $unit $test: $status (build $build_time s, test $test_time s$moved)"
  # Keep the logs, drop the copy and its build
  rm -rf "$dir/rtl" "$dir/dv" "$dir/build"
  exit 0
fi

# Rows picked by id or unit (all when none given)
pick=" ${*:-all} "
selected() { [ "$pick" = " all " ] || [[ "$pick" == *" $1 "* ]] || [[ "$pick" == *" $2 "* ]]; }
rows=$(awk -F'\t' 'NR > 1' "$TABLE" | while IFS=$'\t' read -r id unit _; do
  if selected "$id" "$unit"; then echo "$id"; fi
done)
tests=$(for id in $rows; do row_field "$id" 9; done | sort -u)
benches=$(for test in $tests; do bench_of "$test"; done | sort -u)
started=$(now)

# One snapshot of the tree for the whole run, its benches built side by side
rm -rf "$BASE" && mkdir -p "$BASE/ok" "$BASE/cycles" "$BASE/time" "$OUT/programs" && cp -r "$ROOT/rtl" "$ROOT/dv" "$BASE/"
: > "$RESULTS"
for bench in $benches; do
  build "$BASE" "$bench" "$BASE_JOBS" &
done
programs=$(for test in $tests; do [[ $test == unit-*:* ]] || program_of "$test"; done | grep -v '^-$' | sort -u)
if [ -n "$programs" ]; then
  # shellcheck disable=SC2046
  make -C "$BASE" -f dv/tests/programs.mk BUILD_DIR="$OUT/programs" -j "$BASE_JOBS" \
    $(for program in $programs; do echo "$OUT/programs/$program.elf $OUT/programs/$program.log"; done) \
    > "$BASE/programs.log" 2>&1 || { wait; echo "mutants: test programs do not build ($BASE/programs.log)"; exit 1; }
fi
failed=0
for job in $(jobs -p); do wait "$job" || failed=1; done
if [ $failed != 0 ]; then
  echo "mutants: the unmodified tree does not build ($BASE/build-*.log)"
  exit 1
fi

# Every test of the picked rows on the unmodified tree; a row whose test fails
# there is base-fails, because its mutant's failure would prove nothing
for test in $tests; do
  (
    start=$(now)
    run_test "$BASE" "$test" "$BASE/$test.log" && grep -q '^PASS' "$BASE/$test.log"
    echo $? > "$BASE/ok/$test"
    seconds "$start" "$(now)" > "$BASE/time/$test"
    cycles=$(sed -n 's/^PASS .* cycles=\([0-9]*\).*/\1/p' "$BASE/$test.log")
    [ -n "$cycles" ] && echo $((4 * cycles + 10000)) > "$BASE/cycles/$test"
  ) &
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
wait
for test in $tests; do
  [ "$(cat "$BASE/ok/$test")" = 0 ] || echo "mutants: $test fails on the unmodified tree ($BASE/$test.log)"
done
echo "mutants: base built and tested in $(seconds "$started" "$(now)") s, $JOBS rows at a time, $BUILD_JOBS compile jobs each"

# Longest rows first: top-level rows, then the unit benches, each by the time of its test
# on the unmodified tree
for id in $rows; do
  test=$(row_field "$id" 9)
  case $(bench_of "$test") in tb*) rank=1 ;; *) rank=0 ;; esac
  echo "$rank $(cat "$BASE/time/$test") $id"
done | sort -k1,1nr -k2,2gr | awk '{ print $3 }' | xargs -r -P "$JOBS" -n 1 "$SELF" --row
echo "mutants: rows done in $(seconds "$started" "$(now)") s"

# Summary over the picked rows. A row that is neither killed nor waived fails
# the run unless dv/tests/known_failures.txt lists its id with a reason; at
# most two rows of the table carry a waiver
KNOWN=$ROOT/dv/tests/known_failures.txt
[ -f "$KNOWN" ] || { echo "mutants: known-failures list $KNOWN is missing"; exit 1; }
awk -F'\t' -v pick="$pick" '
  FILENAME != ARGV[2] { if ($0 ~ /^m[0-9]+[ \t]/) { split($0, word, /[ \t]+/); known[word[1]] = 1 } next }
  FNR == 1 { next }
  $11 != "" { waived_all++ }
  pick != " all " && index(pick, " " $1 " ") == 0 && index(pick, " " $2 " ") == 0 { next }
  { count[$10]++; rows++ }
  $10 == "survived" && $11 != "" { waived++; next }
  $10 == "equivalent" { next }
  $10 != "killed" && ($1 in known) { listed++; print "mutants: " $1 " " $10 ", listed as a known failure"; next }
  $10 == "killed" && ($1 in known) { print "mutants: " $1 " is killed but listed as a known failure: update the list" }
  $10 != "killed" { open_rows++; print "mutants: " $1 " " $10 }
  END {
    other = rows - count["killed"] - count["equivalent"] - count["survived"] - count["no-build"] - count["line-gone"]
    printf "mutants: %d rows, %d killed, %d equivalent, %d survived (%d waived), %d no-build, %d line-gone, %d other, %d known failures\n",
      rows, count["killed"], count["equivalent"], count["survived"], waived, count["no-build"], count["line-gone"], other, listed
    if (count["no-build"] + count["line-gone"] > 0) print "mutants: rows to replace with draw.py"
    if (waived_all > 2) { print "mutants: more than two waivers"; exit 1 }
    exit rows == 0 || open_rows > 0
  }' "$KNOWN" "$TABLE"
