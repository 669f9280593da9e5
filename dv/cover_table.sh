#!/usr/bin/env bash
# ============================================================================
# cover_table.sh : cover points of the top-level tests and who hits them
# ============================================================================
#
# Usage: dv/cover_table.sh [LOGDIR]    (default build/suite/logs)
#
# Reads the "cover NAME COUNT" lines that every top-level run prints and
# lists, per cover point, the tests that hit it. A cover point no test hits
# fails the script, unless dv/coverage_exclusions.list gives it as
# unreachable ("cover NAME REASON"), and an excluded point that is hit fails
# it too.

set -euo pipefail
cd "$(dirname "$0")/.."

dir=${1:-build/suite/logs}

shopt -s nullglob
logs=()
for log in "$dir"/*.log; do
    grep -q '^Cover points hit:' "$log" && logs+=("$log")
done
if [ "${#logs[@]}" -eq 0 ]; then
    echo "no top-level run with cover points in $dir"
    exit 1
fi

awk '
    FILENAME == ARGV[1] {
        sub(/#.*/, "")
        if ($1 == "cover" && NF >= 3) excluded[$2] = 1
        next
    }
    FNR == 1 { test = "" }
    /^test [a-z_]+ seed [0-9]+/ && test == "" { test = $2 "/" $4 }
    $1 == "cover" && NF >= 3 {
        name = $2
        if (!(name in seen)) { seen[name] = 1; order[++points] = name }
        if ($3 > 0 && test != "") hits[name] = hits[name] " " test
    }
    END {
        missed = 0
        for (i = 1; i <= points; i++) {
            name = order[i]
            if (hits[name] != "") hit++
            if (name in excluded) {
                if (hits[name] != "") { stale++; printf "%-24s %s  (excluded as unreachable)\n", name, hits[name] }
                else printf "%-24s  not hit, excluded as unreachable\n", name
            } else if (hits[name] == "") { missed++; printf "%-24s  not hit\n", name }
            else printf "%-24s %s\n", name, hits[name]
        }
        printf "%d of %d cover points hit\n", hit, points
        exit (missed > 0 || stale > 0 || points == 0)
    }
' dv/coverage_exclusions.list "${logs[@]}"
