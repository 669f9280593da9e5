#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line and branch coverage of the RTL over the suite
# ============================================================================

set -euo pipefail
cd "$(dirname "$0")/.."

out=build/coverage
minimum=${COVERAGE_MIN:-90}

rm -rf "$out"
mkdir -p "$out"

# The suite runs on builds of its own, so the plain benches stay as they are
suite=0
make --no-print-directory test BUILD="$out/build" COVERAGE=1 || suite=$?

shopt -s nullglob
data=(build/suite/logs/*.dat)
if [ "${#data[@]}" -eq 0 ]; then
    echo "no coverage data written"
    exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}"
verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat"

# Only the files under rtl/ count, and each unit folder gets its own line
verdict=0
awk -v minimum="$minimum" -F'[:,]' '
    /^SF:/ {
        path = substr($0, 4)
        counted = (path ~ /(^|\/)rtl\//)
        unit = path
        sub(/^.*rtl\//, "", unit)
        sub(/\/.*$/, "", unit)
        if (counted && !(unit in seen)) { seen[unit] = 1; order[++units] = unit }
    }
    counted && /^DA:/ { lines++; unit_lines[unit]++; if ($3 > 0) { lines_hit++; unit_lines_hit[unit]++ } }
    counted && /^BRDA:/ {
        branches++; unit_branches[unit]++
        if ($5 != "-" && $5 > 0) { branches_hit++; unit_branches_hit[unit]++ }
    }
    END {
        for (i = 1; i <= units; i++) {
            u = order[i]
            printf "  %-12s lines %6d of %6d (%5.1f%%)  branches %6d of %6d (%5.1f%%)\n", u,
                   unit_lines_hit[u], unit_lines[u], unit_lines[u] ? 100 * unit_lines_hit[u] / unit_lines[u] : 0,
                   unit_branches_hit[u], unit_branches[u],
                   unit_branches[u] ? 100 * unit_branches_hit[u] / unit_branches[u] : 0
        }
        line_pct = lines ? 100 * lines_hit / lines : 0
        branch_pct = branches ? 100 * branches_hit / branches : 0
        printf "lines %d of %d (%.1f%%), branches %d of %d (%.1f%%)\n",
               lines_hit, lines, line_pct, branches_hit, branches, branch_pct
        exit (line_pct < minimum || branch_pct < minimum)
    }
' "$out/coverage.info" || verdict=1

# Cover points of the test plan and the tests that hit them
covers=0
dv/cover_table.sh build/suite/logs || covers=1

if [ "$suite" -ne 0 ]; then
    echo "the suite failed, so coverage is incomplete"
    exit 1
fi
if [ "$covers" -ne 0 ]; then
    echo "no cover point tally in the suite logs"
    exit 1
fi
if [ "$verdict" -ne 0 ]; then
    echo "coverage under $minimum%"
    exit 1
fi
