#!/usr/bin/env bash
# ============================================================================
# run_suite.sh : run the test list in parallel and tally
# ============================================================================
#
# Usage: dv/run_suite.sh [LIST]    (default dv/tests.list)
#
# A list line is "unit NAME SEED [ARGS...]" or "top TEST SEED [ARGS...]".
# A test is named NAME/SEED. dv/known_failing.list names tests (or a NAME for
# every seed) with the failure they are known for (KNOWN gives another list,
# /dev/null for none). Such a run is KNOWN and does not fail the suite only
# when it ended by itself and every failure line of its log matches the
# listed pattern. Any other failure of the run is a FAIL.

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
# Known failures
# ----------------------------------------------------------------------------

# A line of the known list is NAME/SEED (or NAME), the failure pattern in
# double quotes (an extended regular expression), then the reason. This
# prints the pattern of the first line naming the test, "-" for a line
# without a pattern, and nothing when no line names it.
known_pattern() {
    local id=$1 name=$2 line test
    while IFS= read -r line; do
        [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
        test=${line%%[[:space:]]*}
        [ "$test" = "$id" ] || [ "$test" = "$name" ] || continue
        if [[ $line =~ ^[^[:space:]]+[[:space:]]+\"([^\"]+)\"([[:space:]]|$) ]]; then
            printf '%s\n' "${BASH_REMATCH[1]}"
        else
            echo -
        fi
        return
    done < "$known"
}

# Failure lines of every bench: the top-level bench's error and verdict
# lines, the packet model's errors, the unit benches' verdicts and findings,
# and the simulator's errors. The simulator's stop notice only follows a
# $fatal or an assertion, which are judged by their own lines.
failure_lines='^FAIL|^FINDING: |^\[[0-9]+\] error: |^model: error: |%Error|%Fatal'
stop_notice='^%Error: .*: Verilog \$stop$'

# Messages of make or the shell for a run that ended on a signal
crash_lines='Segmentation fault|Aborted|Killed|Bus error|core dumped|Illegal instruction|Floating point exception|Terminated'

# Judge a failed run of a listed test: prints KNOWN, or FAIL and the cause
judge_known() {
    local kind=$1 log=$2 status=$3 pattern=$4 failures status_line shown total

    if [ "$pattern" = - ]; then
        echo "FAIL its known-list line has no pattern"
        return
    fi
    if [ "$status" -eq 124 ]; then
        echo "FAIL timed out"
        return
    fi
    if grep -qE "$crash_lines" "$log"; then
        echo "FAIL crashed"
        return
    fi

    # The bench's own exit code: run_bench prints it for a unit bench, and
    # make reports it for the top-level run
    if [ "$kind" = unit ]; then
        status_line=$(sed -n 's/^exit code \([0-9]*\)$/\1/p' "$log" | tail -n 1)
        status_line=${status_line:-0}
    else
        status_line=$(sed -n 's/^make.*\*\*\* \[.*top_run\] Error \([0-9]*\)$/\1/p' "$log" | tail -n 1)
    fi
    if [ "$status_line" != 0 ] && [ "$status_line" != 1 ]; then
        echo "FAIL exit code ${status_line:-unknown}"
        return
    fi

    failures=$(grep -E "$failure_lines" "$log" | grep -vE "$stop_notice" || true)
    if grep -qE '%Error.*Assertion failed' <<< "$failures"; then
        echo "FAIL assertion failed"
        return
    fi
    if grep -qi watchdog <<< "$failures"; then
        echo "FAIL watchdog"
        return
    fi

    # The top-level bench prints its first errors and then the total
    shown=$(grep -cE '^\[[0-9]+\] error: ' "$log" || true)
    total=$(sed -n 's/^\([0-9]*\) errors, [0-9]* shown$/\1/p' "$log" | tail -n 1)
    if [ "$shown" -gt 0 ] && [ -z "$total" ]; then
        echo "FAIL no error total"
        return
    fi
    if [ -n "$total" ] && [ "$shown" -lt "$total" ]; then
        echo "FAIL $shown of $total errors shown"
        return
    fi

    if ! grep -qE -- "$pattern" <<< "$failures"; then
        echo "FAIL the listed failure is missing"
        return
    fi
    if grep -vqE -- "$pattern" <<< "$failures"; then
        echo "FAIL another failure: $(grep -vE -- "$pattern" <<< "$failures" | head -n 1)"
        return
    fi
    echo KNOWN
}

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

run_one() {
    local index=$1 kind=$2 name=$3 seed=$4
    shift 4
    local args="$*"
    local id="$name/$seed"
    local log="$out/logs/$(printf '%03d' "$index")_${name}_$seed.log"
    local verdict=FAIL start=$SECONDS status=1 note=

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
        if [ "${#target[@]}" -gt 0 ]; then
            status=0
            { time timeout "$limit" make --no-print-directory "${target[@]}" SEED="$seed" \
                ARGS="$args" LOG="$log.run" > "$log" 2>&1; } 2> "$log.cpu" || status=$?
            [ "$status" -eq 0 ] && verdict=PASS
        fi
    fi

    local pattern
    pattern=$(known_pattern "$id" "$name")
    if [ -n "$pattern" ]; then
        if [ "$verdict" = PASS ]; then
            verdict=XPASS
        else
            read -r verdict note < <(judge_known "$kind" "$log" "$status" "$pattern")
            [ -n "$note" ] && note=" (listed, $note)"
        fi
    fi
    local cpu
    cpu=$(awk '{ printf "%d", $1 + $2 }' "$log.cpu" 2>/dev/null || true)
    printf '%-5s %-4s %-28s %4ds %5ss CPU  %s%s\n' "$verdict" "$kind" "$id $args" $((SECONDS - start)) \
        "${cpu:-0}" "$log" "$note"
    echo "$verdict" > "$out/results/$(printf '%03d' "$index")"
}
export -f run_one known_pattern judge_known
export out limit known failure_lines stop_notice crash_lines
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
