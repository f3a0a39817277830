#!/bin/bash
# Rumur runs of the L1D protocol and load-pipe models (make model).
#
# usage: model/run.sh [BUILD_DIR] [--counterexamples]
#        ONLY=name,name model/run.sh ...   runs only the named entries
#
# Every configuration must finish inside five minutes on two threads with no
# error. With --counterexamples each fix of doc/protocol_models.rst is taken
# out of a copy of its model, and that copy must fail with the listed message.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=build/model
mode=check
for arg in "$@"; do
  case $arg in
    --counterexamples) mode=counterexamples ;;
    *) build=$arg ;;
  esac
done
mkdir -p "$build" || exit 1
build=$(cd "$build" && pwd)

LIMIT=300
THREADS=2
MAX_ERRORS=1

for tool in rumur cc timeout perl; do
  if ! command -v $tool > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

# configurations: name, model, constants, covers allowed to stay unhit
names=()
declare -A model_of constants_of allowed_of
config() {
  names+=("$1")
  model_of[$1]=$2
  constants_of[$1]=$3
  allowed_of[$1]=$4
}

faults="store discarded after an ownership error,fill with error"
no_stores="miss waits for a write-back,miss replays as its write-back completes,drain asks for ownership again,aged drain takes a bank from loads,upgrade answered with data"
no_loads="merge refused after the first beat,proposed victim refused in LS4,miss replays as its write-back completes,miss replays as a resource frees,load replays after a fill race,miss merges into last cycle's allocation,miss merges into the other pipe's allocation,miss waits for a write-back,miss waits for an MSHR or a victim"
no_lr="LR does not restart the hold-off"
no_snoops="drain asks for ownership again,upgrade answered with data"
no_prefetch="committed store updates a value entry,amo updates a value entry,prefetch return dropped"
no_drain="committed store updates a value entry,snoop takes the copy of an upgrade,upgrade answered with data"
config protocol_lines gl_l1l2_protocol.m "" ""
config protocol_credits2 gl_l1l2_protocol.m "CREDITS=2 PREFETCH=false" "$no_prefetch"
config protocol_credits2_prefetch gl_l1l2_protocol.m "CREDITS=2 STORES=false" \
  "$no_drain,store discarded after an ownership error"
config protocol_alias gl_l1l2_protocol.m "LINES=2 COLOURS=2 FAULTS=false PREFETCH=false" \
  "$faults,$no_prefetch"
config protocol_alias_prefetch gl_l1l2_protocol.m "LINES=2 COLOURS=2 FAULTS=false STORES=false" \
  "$faults,$no_drain"
config protocol_uncached gl_l1l2_protocol.m "NC_ACCESS=true FAULTS=false PREFETCH=false" \
  "$faults,$no_prefetch"
config pipe_loads gl_load_pipe.m "STORES=false" \
  "$no_stores,miss waits for an MSHR or a victim,miss replays as a resource frees,$no_lr"
config pipe_drain gl_load_pipe.m "LOADS=1 SNOOPS=false" \
  "miss merges into the other pipe's allocation,$no_snoops,$no_lr"
config pipe_snoop gl_load_pipe.m "LOADS=1 LINES=2" \
  "miss merges into the other pipe's allocation,miss replays as a resource frees,$no_lr"
config pipe_poll gl_load_pipe.m "POLL=true LOADS=1 LINES=2" \
  "$no_loads,upgrade answered with data,$no_lr"
config pipe_lr gl_load_pipe.m "LR=true LR_SPIN=true LOADS=1 LINES=2 STORES=false" \
  "$no_loads,$no_stores"

# counterexamples: name, configuration, text taken out, text put in, message
cx_names=()
declare -A cx_config cx_old cx_new cx_message
counterexample() {
  cx_names+=("$1")
  cx_config[$1]=$2
  cx_old[$1]=$3
  cx_new[$1]=$4
  cx_message[$1]=$5
}

counterexample grant_ack_first protocol_lines \
  "    mshr[m].busy & mshr[m].phase = MP_SEND & request.n < CREDITS & !ack_waiting()" \
  "    mshr[m].busy & mshr[m].phase = MP_SEND & request.n < CREDITS" \
  'liveness property "outstanding work completes" violated'
counterexample miss_waits_for_write_back protocol_lines \
  "  return !mshr_on_line(l) & !(wb.busy & wb.line = l);" \
  "  return !mshr_on_line(l);" \
  'invariant "write-back entry is the only copy of its line" failed'
counterexample write_back_kept_only_for_owner protocol_lines \
  "    if dir[l2wb.line].l1 = D_OWN & dir[l2wb.line].colour = l2wb.colour then" \
  "    if true then" \
  'write-back overwrites newer data'
counterexample write_back_kept_while_snooped protocol_lines \
  "    if dir[l2wb.line].l1 = D_OWN & dir[l2wb.line].colour = l2wb.colour then" \
  "    if dir[l2wb.line].l1 = D_OWN & dir[l2wb.line].colour = l2wb.colour & tracker[l2wb.line].phase = T_IDLE then" \
  'second hart reads stale data'
counterexample upgrade_answered_by_directory protocol_lines \
  "  t.with_data := !(t.kind = UPGRADE & dir[l].l1 = D_S & dir[l].colour = t.colour);" \
  "  t.with_data := t.kind != UPGRADE;" \
  'unexpected Grant'
counterexample no_snoop_before_grant_ack protocol_lines \
  "    tracker[l].phase = T_IDLE & (unique | !hart2_shared[l])" \
  "    (tracker[l].phase = T_IDLE | tracker[l].phase = T_WAIT_ACK) & (unique | !hart2_shared[l])" \
  'invariant "frame holds the newest data" failed'
counterexample ownership_error_clears_value_entry protocol_lines \
  $'begin\n  if vt.valid & vt.line = sb.line then undefine vt; vt.valid := false; endif;\n  undefine sb;' \
  $'begin\n  undefine sb;' \
  'invariant "value entry holds the newest data" failed'
counterexample ownership_error_frees_store_buffer protocol_lines \
  "      discard_store();" \
  "      sb.waiting := true;" \
  'liveness property "outstanding work completes" violated'
counterexample prefetch_checks_store_buffer protocol_lines \
  $'  if sb_covers(l) then\n    undefine pf;' \
  $'  if false then\n    undefine pf;' \
  'invariant "value entry holds the newest data" failed'
counterexample prefetch_dropped_after_snoop protocol_lines \
  $'  if vt.valid & vt.line = l then undefine vt; vt.valid := false; endif;\n  if pf.phase = PF_READ & pf.line = l then pf.poisoned := true; endif;' \
  "  if vt.valid & vt.line = l then undefine vt; vt.valid := false; endif;" \
  'invariant "value entry only for a present line" failed'
counterexample prefetch_dropped_after_store protocol_lines \
  $'    if vt.valid & vt.line = l then vt.store_bytes := true; endif;\n    if pf.phase = PF_READ & pf.line = l then pf.poisoned := true; endif;' \
  "    if vt.valid & vt.line = l then vt.store_bytes := true; endif;" \
  'invariant "value entry holds the newest data" failed'
counterexample alias_dirty_victim_held protocol_alias \
  $'\n    & !(frame[f].state = ST_M & mshr_on_line(frame[f].line));' \
  ";" \
  'invariant "write-back entry is the only copy of its line" failed'
counterexample last_allocation_compare pipe_loads \
  "      elsif o.last_alloc.valid & o.last_alloc.line = l then" \
  "      elsif false then" \
  'invariant "no two valid ways hold one line" failed'
counterexample drain_pin_from_lookup_cycle pipe_drain \
  $'  return w != pinning\n' \
  $'  return true\n' \
  'two MSHRs fill one way'
counterexample victim_recheck_in_ls4 pipe_drain \
  "        if m != MSHRS & w != WAYS & victim_ok(o, w, pinning) then" \
  "        if m != MSHRS & w != WAYS then" \
  'two MSHRs fill one way'
counterexample merge_refused_after_first_beat pipe_loads \
  "        if o.mshr[x.mshr].phase = MP_WAIT & o.mshr[x.mshr].beats = 0 then" \
  "        if o.mshr[x.mshr].phase != MP_FREE then" \
  'invariant "a load waits on a busy MSHR" failed'
counterexample drain_write_yields_to_snoop pipe_snoop \
  $'\n         & !(snooped & snoop_line = l) then' \
  " then" \
  'load returns stale data'
counterexample park_sees_same_cycle_wake pipe_drain \
  "      elsif o.wb.busy & o.wb.line = l & o.wb_ack then" \
  "      elsif false then" \
  'invariant "a load waits on a busy write-back entry" failed'
counterexample drain_age_priority pipe_poll \
  "  aged := st.sb.phase = SB_WRITE & st.sb.age = AGE_LIMIT;" \
  "  aged := false;" \
  'liveness property "store buffer drains" violated'
counterexample lr_holdoff_yields_to_snoop pipe_lr \
  "      if !(o.snoop.valid & o.snoop.line = l) then" \
  "      if true then" \
  'liveness property "every snoop is served" violated'

# copy a model into the build folder with its constants set
prepare() {
  local name=$1 model=$2 constants=$3
  cp "$here/$model" "$build/$name.m" || return 1
  for kv in $constants; do
    local key=${kv%%=*} value=${kv#*=}
    if ! grep -q "^  $key: " "$build/$name.m"; then
      echo "model: $name: no constant $key" >&2
      return 1
    fi
    sed -i -E "s/^(  $key: )[^;]*;/\1$value;/" "$build/$name.m"
  done
}

# generate, compile and run one model copy; the log is left in the build folder
verify() {
  local name=$1
  rumur --threads $THREADS --deadlock-detection stuck --colour off --max-errors $MAX_ERRORS \
    --output "$build/$name.c" "$build/$name.m" > "$build/$name.rumur.log" 2>&1 || {
    echo "model: $name: rumur failed, see $build/$name.rumur.log" >&2
    return 2
  }
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || return 2
  local start end
  start=$(date +%s)
  timeout $LIMIT "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  end=$(date +%s)
  seconds=$((end - start))
  states=$(sed -n -E 's/^\s+([0-9]+) states, .*/\1/p' "$build/$name.log")
  errors=$(sed -n -E 's/^\s+([0-9]+) error\(s\) found\./\1/p' "$build/$name.log")
  return 0
}

failed=0
report() {
  printf '%-34s %-5s %10s states %5s s  %s\n' "$1" "$2" "${3:-?}" "${4:-?}" "${5:-}"
  [ "$2" = pass ] || failed=1
}

# pass when nothing failed but the covers this configuration may leave unhit
judge() {
  local name=$1 allowed=$2
  if [ $rc -eq 124 ]; then
    report "$name" fail "$states" "$seconds" "over five minutes"
    return
  fi
  if ! grep -q "State Space Explored" "$build/$name.log"; then
    report "$name" fail "$states" "$seconds" "no summary in $name.log"
    return
  fi
  local bad="" count=0 cover
  while IFS= read -r cover; do
    [ -z "$cover" ] && continue
    count=$((count + 1))
    case ",$allowed," in
      *",$cover,"*) ;;
      *) bad="$bad cover \"$cover\" not hit;" ;;
    esac
  done <<< "$(sed -n -E 's/^\s+cover "(.*)" not hit$/\1/p' "$build/$name.log")"
  if grep -q "error trace for" "$build/$name.log"; then
    bad="$bad $(grep -A2 'error trace for' "$build/$name.log" | sed -n 3p | sed 's/^\s*//')"
  elif [ "${errors:-0}" -ne $count ]; then
    bad="$bad ${errors:-?} errors for $count unhit covers"
  fi
  if [ -n "$bad" ]; then
    report "$name" fail "$states" "$seconds" "$bad"
  else
    report "$name" pass "$states" "$seconds"
  fi
}

if [ $mode = check ]; then
  for name in "${names[@]}"; do
    case ",${ONLY:-$name}," in *",$name,"*) ;; *) continue ;; esac
    prepare "$name" "${model_of[$name]}" "${constants_of[$name]}" || { report "$name" fail; continue; }
    verify "$name" || { report "$name" fail; continue; }
    judge "$name" "${allowed_of[$name]}"
  done
else
  # report every error, so a cover that the change leaves unhit hides nothing
  MAX_ERRORS=1000
  for name in "${cx_names[@]}"; do
    case ",${ONLY:-$name}," in *",$name,"*) ;; *) continue ;; esac
    config=${cx_config[$name]}
    prepare "$name" "${model_of[$config]}" "${constants_of[$config]}" || { report "$name" fail; continue; }
    if ! OLD="${cx_old[$name]}" NEW="${cx_new[$name]}" perl -0777 -pi -e \
      '$n += s/\Q$ENV{OLD}\E/$ENV{NEW}/g; END { exit($n == 1 ? 0 : 1) }' "$build/$name.m"; then
      report "$name" fail "" "" "text to take out not found exactly once"
      continue
    fi
    # Rumur checks no liveness once a cover has failed, and a change can leave
    # covers unhit, so the copy keeps only its properties.
    perl -0777 -pi -e 's/^[ \t]*cover "[^"]*"[^;]*;\n//gm' "$build/$name.m"
    verify "$name" || { report "$name" fail; continue; }
    if [ $rc -ne 124 ] && grep -qF "${cx_message[$name]}" "$build/$name.log"; then
      report "$name" pass "$states" "$seconds" "${cx_message[$name]}"
    else
      report "$name" fail "$states" "$seconds" "expected: ${cx_message[$name]}"
    fi
  done
fi

exit $failed
