#!/usr/bin/env bash
# ============================================================================
# check_digests.sh : compare stimulus digests across seeds of a bench
# ============================================================================
#
# Usage: dv/check_digests.sh LIST OUT
#
# Reads the logs that dv/run_suite.sh wrote for LIST into OUT. Every unit run
# that passed must print a "stimulus digest" line. Every bench run with two
# or more seeds must print at least two different digests, and so must the
# seeds of one bench that share their arguments. dv/digest_exempt.list names
# the benches whose stimulus is fixed by design.

set -euo pipefail
cd "$(dirname "$0")/.."

list=$1
out=$2
exempt=dv/digest_exempt.list

sed -e 's/#.*//' -e 's/[[:space:]]*$//' -e '/^$/d' "$list" | awk -v out="$out" -v exempt="$exempt" '
    BEGIN {
        while ((getline line < exempt) > 0) {
            sub(/#.*/, "", line)
            if (split(line, field) > 0) fixed[field[1]] = 1
        }
    }
    {
        index_ = NR - 1
        if ($1 != "unit") next
        name = $2
        seed = $3
        args = ""
        for (i = 4; i <= NF; i++) args = args " " $i
        tag = sprintf("%03d", index_)
        log_file = out "/logs/" tag "_" name "_" seed ".log"
        verdict = ""
        getline verdict < (out "/results/" tag)
        digest = ""
        while ((getline line < log_file) > 0)
            if (line ~ /^stimulus digest /) {
                split(line, field)
                digest = field[3]
            }
        close(log_file)

        seeds[name]++
        if (digest == "") {
            if (verdict == "PASS" || verdict == "XPASS") {
                print "DIGEST MISSING " name "/" seed args
                bad++
            }
            next
        }
        printed[name]++
        if (!((name, digest) in seen)) { seen[name, digest] = 1; kinds[name]++ }
        group = name args
        in_group[group]++
        group_name[group] = name
        if (!((group, digest) in group_seen)) { group_seen[group, digest] = 1; group_kinds[group]++ }
    }
    END {
        for (name in seeds) {
            if (printed[name] == 0) {
                print "DIGEST MISSING " name ": no run printed one"
                bad++
            } else if (seeds[name] >= 2 && !(name in fixed) && kinds[name] < 2) {
                print "DIGEST SAME " name ": " printed[name] " runs, one stimulus"
                bad++
            }
        }
        for (group in in_group)
            if (in_group[group] >= 2 && !(group_name[group] in fixed) && group_kinds[group] < 2) {
                print "DIGEST SAME " group ": " in_group[group] " seeds, one stimulus"
                bad++
            }
        if (bad > 0) exit 1
        print "stimulus digests differ across the seeds of every bench"
    }
'
