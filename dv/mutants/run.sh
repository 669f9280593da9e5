#!/usr/bin/env bash
# ============================================================================
# run.sh : plant mutants in copies of the tree and run their tests
# ============================================================================
#
# Usage: dv/mutants/run.sh all | landed | ID...
#
# "landed" runs the rows whose unit is named in dv/mutants/landed.list. Each
# row is applied to a copy in build/mutants/ID and its catching test is run
# there. A row is killed when that test fails; a build error, a wall-clock
# time-out or a line that is gone is reported but is not a kill. A line is
# gone when its text is neither on its line nor exactly once elsewhere in
# the file. The run fails unless every row is killed or waived in
# dv/mutants/waived.list.

set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
landed=dv/mutants/landed.list
waived=dv/mutants/waived.list
out=${MUTANTS_BUILD:-build/mutants}
limit=${MUTANT_TIMEOUT:-900}
jobs=${JOBS:-4}

if [ $# -lt 1 ]; then
    echo "usage: $0 all | landed | ID..."
    exit 1
fi

# ----------------------------------------------------------------------------
# Rows to run
# ----------------------------------------------------------------------------

rows=$(mktemp)
trap 'rm -f "$rows"' EXIT
if [ -f "$table" ]; then
    awk -F'\t' '$1 ~ /^m[0-9]+$/' "$table" > "$rows"
fi

unit_of() {
    awk -F/ '{ print $2 }' <<< "$1"
}

selected=()
while IFS=$'\t' read -r id file _; do
    case $1 in
        all) selected+=("$id") ;;
        landed)
            if sed -e 's/#.*//' "$landed" 2> /dev/null | grep -qw -- "$(unit_of "$file")"; then
                selected+=("$id")
            fi
            ;;
        *)
            for want in "$@"; do
                [ "$want" = "$id" ] && selected+=("$id")
            done
            ;;
    esac
done < "$rows"

if [ "${#selected[@]}" -eq 0 ]; then
    echo "no mutant rows selected ($1)"
    echo "0 killed or waived, 0 not killed"
    exit 0
fi

# ----------------------------------------------------------------------------
# One row: copy, plant, build, run
# ----------------------------------------------------------------------------

run_row() {
    local id=$1
    local file line old new test
    IFS=$'\t' read -r _ file line _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$rows")
    local copy="$out/$id"
    local log="$out/$id.log"
    local verdict

    rm -rf "$copy"
    mkdir -p "$copy"
    git ls-files -z -co --exclude-standard | grep -zv '^build/' |
        xargs -0 cp --parents -t "$copy" 2> /dev/null || true

    # A line moved by edits above it is still the same line when its text
    # occurs exactly once in the file
    local at=$line
    if [ "$(sed -n "${line}p" "$copy/$file" 2> /dev/null)" != "$old" ]; then
        at=$(OLD=$old awk '$0 == ENVIRON["OLD"] { print NR }' "$copy/$file" 2> /dev/null || true)
        [ "$(wc -w <<< "$at")" -eq 1 ] || at=
    fi

    if [ -z "$at" ]; then
        verdict=line-gone
    else
        NEW=$new awk -v n="$at" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
            "$copy/$file" > "$copy/$file.new"
        mv "$copy/$file.new" "$copy/$file"

        read -r kind name seed args <<< "$test"
        local build_target run_target
        if [ "$kind" = unit ]; then
            build_target=(unit-build UNIT="$name")
            run_target=(unit-run UNIT="$name")
        else
            build_target=(top-build)
            run_target=(top-run TEST="$name")
        fi

        local rc=0
        if ! timeout "$limit" make -C "$copy" --no-print-directory "${build_target[@]}" > "$log" 2>&1; then
            verdict=build-error
        else
            timeout "$limit" make -C "$copy" --no-print-directory "${run_target[@]}" SEED="$seed" \
                ARGS="${args:-}" >> "$log" 2>&1 || rc=$?
            case $rc in
                0) verdict=survived ;;
                124) verdict=timeout ;;
                *) verdict=killed ;;
            esac
        fi
    fi

    if [ "$verdict" != killed ] && sed -e 's/#.*//' "$waived" 2> /dev/null | awk '{ print $1 }' | grep -qx -- "$id"; then
        verdict="$verdict(waived)"
    fi
    printf '%-18s %s  %s:%s  [%s]\n' "$verdict" "$id" "$file" "${at:-$line}" "$test"
    echo "$verdict" > "$out/$id.verdict"

    # A killed row needs no second look, so only its log is kept
    [ "$verdict" = killed ] && rm -rf "$copy"
    return 0
}
export -f run_row
export rows out limit waived root

mkdir -p "$out"
printf '%s\n' "${selected[@]}" | xargs -P "$jobs" -I{} bash -c 'run_row "$@"' _ {}

# ----------------------------------------------------------------------------
# Tally
# ----------------------------------------------------------------------------

killed=0
others=0
for id in "${selected[@]}"; do
    verdict=$(cat "$out/$id.verdict" 2> /dev/null || echo missing)
    case $verdict in
        killed | *"(waived)") killed=$((killed + 1)) ;;
        *) others=$((others + 1)) ;;
    esac
done
echo "$killed killed or waived, $others not killed"
[ "$others" -eq 0 ]
