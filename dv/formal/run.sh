#!/bin/bash
# SymbiYosys runs of dv/formal (make formal)
#
# usage: dv/formal/run.sh BUILD_DIR
#        FORMAL_JOBS=N   runs at a time (2)
#        FORMAL_LIMIT=S  seconds allowed for one run (600)
#        ONLY=name,name  runs only the named rows (file or file:task)

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/formal}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_LIMIT:-600}
mkdir -p "$build" || exit 1
build=$(cd "$build" && pwd)

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v $tool > /dev/null; then
    echo "formal: $tool not found" >&2
    exit 1
  fi
done

# One row per task of every .sby file, or one for a file without tasks
rows=()
for file in "$here"/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(awk '/^\[/ { inside = ($0 == "[tasks]"); next } inside && NF { print $1 }' "$file")
  if [ -z "$tasks" ]; then
    rows+=("$name")
  else
    for task in $tasks; do
      rows+=("$name:$task")
    done
  fi
done

if [ -n "${ONLY:-}" ]; then
  picked=()
  for row in "${rows[@]}"; do
    case ",$ONLY," in
      *",$row,"* | *",${row%%:*},"*) picked+=("$row") ;;
    esac
  done
  rows=("${picked[@]}")
fi
if [ ${#rows[@]} -eq 0 ]; then
  echo "formal: no run selected" >&2
  exit 1
fi

# One run: its result, seconds, mode and depth go to a row file
run_one() {
  local row=$1 name=${1%%:*} task= dir start result seconds
  if [ "$row" != "$name" ]; then task=${row#*:}; fi
  dir=$build/${row/:/_}
  rm -rf "$dir" "$dir.row"
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$name.sby" $task > "$dir.log" 2>&1)
  local rc=$?
  seconds=$(($(date +%s) - start))
  if [ $rc -eq 124 ]; then
    result=TIMEOUT
  elif [ -f "$dir/status" ]; then
    result=$(awk '{ print $1; exit }' "$dir/status")
  else
    result=ERROR
  fi
  local mode depth
  mode=$(awk '$1 == "mode" { print $2; exit }' "$dir/config.sby" 2> /dev/null)
  depth=$(awk '$1 == "depth" { print $2; exit }' "$dir/config.sby" 2> /dev/null)
  echo "$row ${mode:-?} ${depth:-?} ${result:-ERROR} $seconds" > "$dir.row"
}
export -f run_one
export here build limit

printf '%s\n' "${rows[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# Expected failures, one a line: the row, then the reason
known=$here/known_failures.txt
passed=0
failed=0
printf '%-28s %-6s %5s %-12s %6s\n' "run" "mode" "depth" "result" "time"
for row in "${rows[@]}"; do
  line=$(cat "$build/${row/:/_}.row" 2> /dev/null || echo "$row ? ? ERROR 0")
  read -r _ mode depth result seconds <<< "$line"
  listed=0
  if [ -f "$known" ] && grep -q "^$row[[:space:]]" "$known"; then listed=1; fi
  shown=$result
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    if [ $listed -eq 1 ]; then shown=XPASS; fi
  elif [ $listed -eq 1 ]; then
    shown="XFAIL($result)"
  else
    failed=$((failed + 1))
  fi
  printf '%-28s %-6s %5s %-12s %5ss\n' "$row" "$mode" "$depth" "$shown" "$seconds"
  if [ "$result" != PASS ] && [ $listed -eq 0 ]; then
    echo "  log: $build/${row/:/_}.log"
  fi
done
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
