#!/usr/bin/env bash
# ============================================================================
# run.sh
# Build and run the protocol models
# ============================================================================
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=${PROTOCOL_BUILD:-$root/${BUILD:-build}/protocol}
limit=${PROTOCOL_LIMIT:-300}
threads=${PROTOCOL_THREADS:-${VJOBS:-0}}
only=${1:-}
mkdir -p "$work"

for tool in rumur cc timeout stdbuf; do
  if ! command -v "$tool" > /dev/null; then
    echo "run.sh: $tool not found (the model checker is Debian package rumur)" >&2
    exit 1
  fi
done

failures=0
report=()

# ----------------------------------------------------------------------------
# One configuration
# ----------------------------------------------------------------------------
# check NAME MODEL EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or a pattern for the property or assertion that the run
# must report. The threads of the search race, so a fault that breaks more
# than one property may be reported under any of them. BOUND=n limits the
# search to n rules from the start state. A configuration with a rule
# reverted to its first wording must still fail, so the model is known to see
# the fault the rule fixes.

check() {
  local name=$1 model=$2 expect=$3
  shift 3
  if [ -n "$only" ] && [ "$only" != "$name" ]; then
    return
  fi

  local source="$work/$name.m"
  cp "$here/$model" "$source"
  local setting key value bound=0
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if [ "$key" = BOUND ]; then
      bound=$value
      continue
    fi
    if ! grep -Eq "^  $key +: " "$source"; then
      echo "run.sh: $name: no constant $key in $model" >&2
      exit 1
    fi
    sed -i -E "s/^(  $key +: )[^;]+;/\1$value;/" "$source"
  done

  if ! rumur --quiet --deadlock-detection stuck --pack-state off --bound "$bound" \
      --threads "$threads" --output "$work/$name.c" "$source" > "$work/$name.gen.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread \
      > "$work/$name.cc.log" 2>&1; then
    report+=("$name: BUILD FAILED")
    failures=$((failures + 1))
    return
  fi

  local start status seconds states verdict
  start=$(date +%s)
  timeout "$limit" stdbuf -oL "$work/$name" > "$work/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$work/$name.log" | tail -1 | tr -dc 0-9)

  if [ "$status" -eq 124 ]; then
    verdict="FAIL (over ${limit} s)"
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$work/$name.log"; then
      verdict=pass
    else
      verdict="FAIL ($(grep -m1 -E 'failed|Assertion|deadlock' "$work/$name.log" | sed 's/^[[:space:]]*//'))"
    fi
  else
    if [ "$status" -ne 0 ] && grep -qE "$expect" "$work/$name.log"; then
      verdict="pass (fails as expected: $(grep -m1 -oE "$expect" "$work/$name.log"))"
    else
      verdict="FAIL (expected a failure matching: $expect)"
    fi
  fi

  case $verdict in
    FAIL*) failures=$((failures + 1)) ;;
  esac
  report+=("$(printf '%-24s %-10s %5s s  %s' "$name" "${states:-?}" "$seconds" "$verdict")")
}

# ----------------------------------------------------------------------------
# Configurations
# ----------------------------------------------------------------------------

RESTART="FLOWS=1 QUEUE_MAX=1 FLOW_CAP=1 GRANT=1 PACKET=1 WINDOW=2 MODULUS=8
HALF=4 STALE=1 DATA_SLOTS=1 LOSE_DATA=0 CHECK_STARVE=0 CHECK_LIVE=0 LIFETIME=1
ROUNDING=1"
ORDERED="LOSE_CONTROL=0 DUPLICATE=0"
SCHEDULER="FLOWS=2 LOSE_CONTROL=0 DUPLICATE=0 LOSE_DATA=0 QUEUE_MAX=2 STALE=1
PACKET=2 FLOW_CAP=2 DATA_SLOTS=1 CONTROL_SLOTS=1 STARVE_BOUND=3 CHECK_STARVE=1
CHECK_LIVE=0 BOUND=40"
GIVE_WAY="FLOWS=3 ACTIVE_LIMIT=1 LOSE_CONTROL=1 DUPLICATE=0 LOSE_DATA=0
QUEUE_MAX=2 STALE=1 PACKET=2 FLOW_CAP=2 GRANT=2 QUANTUM=2 PAD_PAGES=2
DATA_SLOTS=1 CONTROL_SLOTS=1 STARVE_BOUND=8 CHECK_STARVE=1 CHECK_LIVE=0
SPLIT_CLASS=1 BOUND=16"
PAIR="FLOWS=3 ACTIVE_LIMIT=2 LOSE_CONTROL=0 DUPLICATE=0 LOSE_DATA=0
QUEUE_MAX=2 STALE=1 PACKET=2 FLOW_CAP=2 GRANT=2 QUANTUM=2 PAD_PAGES=2
DATA_SLOTS=1 CONTROL_SLOTS=1 STARVE_BOUND=8 CHECK_STARVE=1 CHECK_LIVE=0
BOUND=16"
EXPIRY="FLOWS=1 LOSE_CONTROL=0 DUPLICATE=0 LOSE_DATA=1 LATE_NAMING=1
PACKET=2 CHECK_LIVE=0 LIFETIME=1 SOURCE_WAIT=1 DATA_SLOTS=1 CONTROL_SLOTS=1
FLOW_CAP=2 BOUND=30"
OPEN="open packets bounded by the active limit"
LATE="loss counted within 2E ticks"
STARVE="needy flow waits a bounded number of grants"
ENTRY="lower class enters within the active limit of higher entries"
BACK="a flow that gave way takes its place back"
FAULT="counters of both cards belong to one session|grant leaves a balance"
FAULT="$FAULT|status reports more than was granted|data cell beyond the credit"

# messages with loss, reordering and wrap, and liveness
check credit            credit.m pass PACKET=2 FLOW_CAP=2 DATA_SLOTS=1 \
                        DUPLICATE=0

# two flows on one port with one active place
check scheduler         credit.m pass $SCHEDULER
check starvation        credit.m "$STARVE" $SCHEDULER FIX_ROTATION=0
check active_in_flight  credit.m "$OPEN" $SCHEDULER FIX_ACTIVE=0

# three flows on one port with one active place, one flow in a lower
# class, closing grants under loss
check give_way          credit.m pass $GIVE_WAY
check closing_regrant   credit.m "$STARVE" $SCHEDULER FIX_GIVE_WAY=0

# three flows on one port with two active places
check give_way_pair     credit.m pass $PAIR

# the lower class keeps a place and is handed the places the higher frees
check places            credit.m pass $PAIR SPLIT_CLASS=1
check strict_places     credit.m "$ENTRY" $GIVE_WAY FIX_PLACES=0

# the lower class gives way to a shut-out flow of the higher one that can
# take the place
check strict_give_way   credit.m pass $SCHEDULER SPLIT_CLASS=1
check strict_shut_out   credit.m "$STARVE" $SCHEDULER SPLIT_CLASS=1 FIX_YIELD_UP=0
check needless_strict   credit.m "$BACK" $PAIR SPLIT_CLASS=1 FIX_YIELD_ROOM=0 \
                        CHECK_STARVE=0 BOUND=23

# losses named late or never, cells waiting at the source, timed expiry
check expiry            credit.m pass $EXPIRY
check early_expiry      credit.m "$FAULT" $EXPIRY EXPIRY=0
check late_cell         credit.m "$FAULT|$OPEN" $EXPIRY EXPIRY=2
check expiry_preload    credit.m pass $EXPIRY PRELOAD=1 BOUND=22
check mark_renewal      credit.m "$LATE" $EXPIRY PRELOAD=1 FIX_RENEW=0 \
                        BOUND=22

# one reset of either card in mid-traffic, entries reordered
check restart_source    credit.m pass $RESTART $ORDERED RESETS=1 RESET_MASK=1 \
                        BOUND=30
check restart_egress    credit.m pass $RESTART $ORDERED RESETS=1 RESET_MASK=2 \
                        BOUND=30

# resets under loss and duplication, and two resets, to a bounded depth
check restart_lossy     credit.m pass $RESTART RESETS=1 RESET_MASK=3 BOUND=26
check restart_twice     credit.m pass $RESTART $ORDERED RESETS=2 RESET_MASK=3 \
                        BOUND=26

# restart rules in their first wording
check stale_grant       credit.m "$FAULT" \
                        $RESTART $ORDERED RESETS=1 RESET_MASK=1 FIX_DROP_CONTROL=0
check quarantine_edge   credit.m "$FAULT" \
                        $RESTART RESETS=1 RESET_MASK=3 FIX_MARGIN=0
check window_reopen     credit.m "$FAULT" \
                        $RESTART RESETS=1 RESET_MASK=2 DUPLICATE=0 FIX_WINDOW=0
check double_reset      credit.m "$FAULT" \
                        $RESTART $ORDERED RESETS=2 RESET_MASK=1 FIX_HOLDOFF=0
check both_reset        credit.m "$FAULT" \
                        $RESTART $ORDERED RESETS=2 RESET_MASK=3 FIX_MARK_UP=0
check staggered_reset   credit.m "$FAULT" \
                        $RESTART $ORDERED RESETS=2 RESET_MASK=3 STAGGER=1 \
                        FIX_REQUESTING=0
check partial_clear     credit.m "$FAULT" \
                        $RESTART $ORDERED RESETS=1 RESET_MASK=1 FIX_CLEAR=0
check silent_rounding   credit.m "$FAULT" \
                        $RESTART $ORDERED RESETS=2 RESET_MASK=1 FIX_SILENT=0

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

printf '%-24s %-10s %7s  %s\n' configuration states time result
for line in "${report[@]}"; do
  echo "$line"
done
if [ "$failures" -ne 0 ]; then
  echo "run.sh: $failures configuration(s) failed" >&2
  exit 1
fi
