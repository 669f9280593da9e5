#!/usr/bin/env bash
# ============================================================================
# run_suite.sh : run the test list in parallel and tally
# ============================================================================
#
# Usage: dv/run_suite.sh [LIST]    (default dv/tests.list)
#
# A list line is "unit NAME SEED [ARGS...]" or "top TEST SEED [ARGS...]".
# A test is named NAME/SEED; dv/known_failing.list names tests (or a NAME
# for every seed) whose failure is reported but does not fail the run
# (KNOWN gives another list, /dev/null for none).

set -euo pipefail
cd "$(dirname "$0")/.."

list=${1:-dv/tests.list}
known=${KNOWN:-dv/known_failing.list}
out=${SUITE_OUT:-build/suite}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-1800}

rm -rf "$out"
mkdir -p "$out/logs" "$out/results"

mapfile -t tests < <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' -e '/^$/d' "$list")
if [ "${#tests[@]}" -eq 0 ]; then
    echo "no tests in $list"
    exit 1
fi

# ----------------------------------------------------------------------------
# Build every bench once, before any test starts
# ----------------------------------------------------------------------------

declare -A broken=()

# The top-level binary holds every FIC count and builds beside the unit benches
top_pid=
if printf '%s\n' "${tests[@]}" | awk '$1 == "top"' | grep -q .; then
    make --no-print-directory top-build > "$out/logs/build_top.log" 2>&1 &
    top_pid=$!
fi

build_unit() {
    if make --no-print-directory unit-build UNIT="$1" > "$out/logs/build_$1.log" 2>&1; then
        echo ok > "$out/logs/build_$1.status"
    else
        echo fail > "$out/logs/build_$1.status"
    fi
}
export -f build_unit
export out
units=$(printf '%s\n' "${tests[@]}" | awk '$1 == "unit" { print $2 }' | sort -u)
if [ -n "$units" ]; then
    printf '%s\n' $units | xargs -n 1 -P "${BUILD_JOBS:-4}" bash -c 'build_unit $1' _
fi
# A bench that fails to build beside the others is built once more alone.
# Precompiled header compiles were seen to exit with no message while several
# benches and the top-level binary built at once. The first log is kept.
for unit in $units; do
    if [ "$(cat "$out/logs/build_$unit.status" 2>/dev/null)" != ok ]; then
        echo "BUILD RETRY unit $unit (first attempt in $out/logs/build_${unit}_first.log)"
        mv "$out/logs/build_$unit.log" "$out/logs/build_${unit}_first.log"
        build_unit "$unit"
    fi
done
for unit in $units; do
    if [ "$(cat "$out/logs/build_$unit.status" 2>/dev/null)" != ok ]; then
        echo "BUILD FAIL unit $unit (see $out/logs/build_$unit.log)"
        broken["unit:$unit"]=1
    fi
done

if [ -n "$top_pid" ] && ! wait "$top_pid"; then
    echo "BUILD RETRY top (first attempt in $out/logs/build_top_first.log)"
    mv "$out/logs/build_top.log" "$out/logs/build_top_first.log"
    make --no-print-directory top-build > "$out/logs/build_top.log" 2>&1 || top_failed=1
fi
if [ -n "${top_failed:-}" ]; then
    echo "BUILD FAIL top (see $out/logs/build_top.log)"
    broken["top:"]=1
fi

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

run_one() {
    local index=$1 kind=$2 name=$3 seed=$4
    shift 4
    local args="$*"
    local id="$name/$seed"
    local log="$out/logs/$(printf '%03d' "$index")_${name}_$seed.log"
    local verdict=FAIL start=$SECONDS

    local key="$kind:$name"
    [ "$kind" = top ] && key="top:"
    if grep -qxF -- "$key" <<< "$BROKEN_KEYS"; then
        echo "bench did not build" > "$log"
    else
        case $kind in
            unit) target=(unit-run UNIT="$name") ;;
            top) target=(top-run TEST="$name") ;;
            *) target=() ;;
        esac
        # CPU seconds of the run go beside its log for the tally
        local TIMEFORMAT='%U %S'
        if [ "${#target[@]}" -gt 0 ] &&
            { time timeout "$limit" make --no-print-directory "${target[@]}" SEED="$seed" \
                ARGS="$args" LOG="$log.run" > "$log" 2>&1; } 2> "$log.cpu"; then
            verdict=PASS
        fi
    fi

    if awk -v id="$id" -v name="$name" '$1 == id || $1 == name { found = 1 } END { exit !found }' \
        <(sed -e 's/#.*//' "$known"); then
        [ "$verdict" = PASS ] && verdict=XPASS || verdict=KNOWN
    fi
    local cpu
    cpu=$(awk '{ printf "%d", $1 + $2 }' "$log.cpu" 2>/dev/null || true)
    printf '%-5s %-4s %-28s %4ds %5ss CPU  %s\n' "$verdict" "$kind" "$id $args" $((SECONDS - start)) "${cpu:-0}" "$log"
    echo "$verdict" > "$out/results/$(printf '%03d' "$index")"
}
export -f run_one
export out limit known
BROKEN_KEYS=$(printf '%s\n' "${!broken[@]}")
export BROKEN_KEYS

# The longest runs start first, so that none of them is left to run alone at
# the end. dv/test_times.list gives the seconds of the long runs, and the
# others follow in list order.
for i in "${!tests[@]}"; do
    echo "$i ${tests[$i]}"
done | awk -v times=dv/test_times.list '
    BEGIN {
        while ((getline line < times) > 0) {
            sub(/#.*/, "", line)
            count = split(line, field)
            if (count < 2) continue
            key = field[2]
            for (i = 3; i <= count; i++) key = key " " field[i]
            seconds[key] = field[1] + 0
        }
    }
    {
        key = $3 "/" $4
        for (i = 5; i <= NF; i++) key = key " " $i
        printf "%d\t%d\t%s\n", (key in seconds) ? seconds[key] : 0, NR, $0
    }
' | sort -t $'\t' -k1,1nr -k2,2n | cut -f 3 | xargs -d '\n' -n 1 -P "$jobs" bash -c 'run_one $1' _

# ----------------------------------------------------------------------------
# Tally
# ----------------------------------------------------------------------------

# Every unit bench must print its stimulus digest, and seeds must differ
digest_failed=0
dv/check_digests.sh "$list" "$out" || digest_failed=1

passed=$(cat "$out"/results/* | grep -cx 'PASS\|XPASS' || true)
failed=$(cat "$out"/results/* | grep -cx 'FAIL' || true)
known_failures=$(cat "$out"/results/* | grep -cx 'KNOWN' || true)
ran=$(ls "$out"/results | wc -l)

if [ "$ran" -ne "${#tests[@]}" ]; then
    echo "only $ran of ${#tests[@]} tests reported"
    failed=$((failed + ${#tests[@]} - ran))
fi
if [ "$known_failures" -gt 0 ]; then
    echo "$known_failures known failures (listed in $known)"
fi
cpu=$(cat "$out"/logs/*.cpu 2>/dev/null | awk '{ total += $1 + $2 } END { printf "%.1f", total / 60 }')
echo "the runs took $cpu CPU-minutes, builds not counted"
echo "$passed passed, $failed failed" | tee "$out/summary.txt"
if [ "$digest_failed" -ne 0 ]; then
    echo "stimulus digest check failed" | tee -a "$out/summary.txt"
fi
[ "$failed" -eq 0 ] && [ "$digest_failed" -eq 0 ]
