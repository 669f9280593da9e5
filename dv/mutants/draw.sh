#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines from a unit and add them to the table
# ============================================================================
#
# Usage: dv/mutants/draw.sh UNIT COUNT SEED ["unit NAME SEED" | "top TEST SEED ARGS"]
#
# Lines are drawn once with shuf from the unit's own RTL files, half of them
# from control logic. Each line gets one fault from the fixed operator list.
# Rows are appended to dv/mutants/mutants.tsv (or $MUTANTS_TABLE); rows
# already there are never changed.

set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -lt 3 ]; then
    echo "usage: $0 UNIT COUNT SEED [CATCHING TEST]"
    exit 1
fi
unit=$1
count=$2
seed=$3
catcher=${4:-unit $unit 1}
table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}

if [ -f "rtl/$unit/$unit.f" ]; then
    list="rtl/$unit/$unit.f"
elif [ -f "rtl/$unit.f" ]; then
    list="rtl/$unit.f"
else
    echo "no file list for $unit"
    exit 1
fi

# Same seed, same bytes: the random source of every shuf call
seeded_stream() {
    openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# ----------------------------------------------------------------------------
# Candidate lines: file, line, class (control or data), text
# ----------------------------------------------------------------------------

files=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e '/^[+-]/d' "$list" | grep -v '^rtl/pkg/' || true)
if [ -z "$files" ]; then
    echo "no RTL files in $list"
    exit 1
fi

candidates=$(mktemp)
trap 'rm -f "$candidates" "$candidates".*' EXIT

for file in $files; do
    awk -v file="$file" '
        function count_words(text, word,    n, rest) {
            n = 0
            rest = text
            while (match(rest, "(^|[^A-Za-z0-9_$])" word "([^A-Za-z0-9_$]|$)")) {
                n++
                rest = substr(rest, RSTART + RLENGTH - 1)
            }
            return n
        }

        # Control: a branch condition, the reset branch, a handshake, enable or
        # state signal, a flag set to a constant, or a one-bit decision built
        # from logic and compares (continuation lines included).
        # Data: every other value the logic computes or moves.
        function classify(text,    lhs, rhs, top, name, field, parts, n, i) {
            if (in_always && text ~ /^[[:space:]]*(end[[:space:]]+)?(else[[:space:]]+)?(if|(unique[[:space:]]+|priority[[:space:]]+)?case)[[:space:]]*\(/)
                return "control"
            if (text ~ /^[[:space:]]*(&&|\|\||==|!=|<|>)/)
                return "control"
            sub(/^[[:space:]]*[A-Za-z_][A-Za-z0-9_]*[[:space:]]*:[[:space:]]/, "", text)
            if (match(text, /^[[:space:]]*\.[A-Za-z_][A-Za-z0-9_]*/)) {
                lhs = substr(text, RSTART, RLENGTH)
                rhs = ""
            } else if (match(text, /^[[:space:]]*(assign[[:space:]]+)?[A-Za-z_][A-Za-z0-9_.]*(\[([^][]|\[[^]]*\])*\])*(\.[A-Za-z_][A-Za-z0-9_]*(\[([^][]|\[[^]]*\])*\])*)*[[:space:]]*<?=[^=]/)) {
                lhs = substr(text, RSTART, RLENGTH - 1)
                rhs = substr(text, RSTART + RLENGTH - 1)
                sub(/^[[:space:]]*(assign[[:space:]]+)?/, "", lhs)
                sub(/<?=[[:space:]]*$/, "", lhs)
            } else {
                # a continuation line: a condition unless it selects values
                if (text !~ /\?/ && text ~ /(&&|\|\||==|!=| < | > | >= | <= )/)
                    return "control"
                return "data"
            }
            # the signal or field written, not the record holding it
            name = lhs
            gsub(/\[([^][]|\[[^]]*\])*\]/, "", name)
            field = name ~ /\./
            sub(/^.*\./, "", name)
            n = split(name, parts, /[_[:space:]]+/)
            for (i = 1; i <= n; i++) {
                if (parts[i] ~ /^(valid|ready|state|enable|en|we|re|push|pop|take|accept|grant|req|ack|stall|step|busy|wait|fire|load|start|done|hold|pick|sel|select|eligible|hit|irq)$/)
                    return "control"
            }
            if (!field && rhs ~ /^[[:space:]]*1'\''b[01][[:space:]]*;/)
                return "control"
            # a decision at the top level of the right side, outside brackets
            top = rhs
            while (gsub(/\([^()]*\)|\[[^][]*\]/, "", top) > 0) {
            }
            if (top !~ /\?/ && top ~ /(&&|\|\||==|!=| < | > | >= | <= |^[[:space:]]*!)/)
                return "control"
            return "data"
        }
        {
            text = $0
            sub(/\/\/.*/, "", text)
        }
        # assertions and simulation-only code are not RTL
        text ~ /^[[:space:]]*`ifndef[[:space:]]+SYNTHESIS/ { skip++; next }
        skip > 0 && text ~ /^[[:space:]]*`(ifdef|ifndef)/ { skip++; next }
        skip > 0 && text ~ /^[[:space:]]*`endif/ { skip--; next }
        skip > 0 { next }

        # constant functions run at elaboration only
        text ~ /^[[:space:]]*function/ { in_function = 1 }
        text ~ /^[[:space:]]*endfunction/ { in_function = 0; next }
        in_function { next }

        text ~ /^[[:space:]]*always_(ff|comb)/ { in_always = 1; depth = 0; opened = 0 }
        {
            if (in_always) {
                opens = count_words(text, "begin") + count_words(text, "case")
                closes = count_words(text, "end") + count_words(text, "endcase")
                depth += opens - closes
                if (opens > 0) opened = 1
            }
        }
        text ~ /^[[:space:]]*(logic|bit|int|integer|localparam|parameter|input|output|inout|typedef|wire|reg|genvar|module|function|import|`)/ { next }
        # generate branches pick the structure, not the logic
        text ~ /begin[[:space:]]*:/ { next }
        !in_always && text ~ /^[[:space:]]*(end[[:space:]]+)?(else[[:space:]]+)?if[[:space:]]*\(/ { next }
        # loop bounds are constants, so a changed bound only indexes past an array
        text ~ /^[[:space:]]*for[[:space:]]*\(/ { next }
        text ~ /(==|!=|&&|\|\||[^<=!] < | >= | > | \+ | - |1'\''b[01]|~[A-Za-z_(]|![A-Za-z_(]|if \(| & | \| )/ {
            printf "%s\t%d\t%s\t%s\n", file, NR, classify(text), $0
        }
        {
            if (in_always && opened && depth <= 0) in_always = 0
        }
    ' "$file"
done > "$candidates"

# ----------------------------------------------------------------------------
# Table and the lines it already holds
# ----------------------------------------------------------------------------

if [ ! -f "$table" ]; then
    mkdir -p "$(dirname "$table")"
    {
        echo "# Deliberate test bugs: each row is planted in a copy of the tree, never in the tree itself."
        printf 'id\tfile\tline\tclass\told\tnew\ttest\n'
    } > "$table"
fi

awk -F'\t' 'NR > 0 && $1 ~ /^m[0-9]+$/ { print $2 "\t" $3 }' "$table" | sort > "$candidates.taken"
awk -F'\t' -v taken_file="$candidates.taken" '
    FILENAME == taken_file { taken[$1 "\t" $2] = 1; next }
    !(($1 "\t" $2) in taken)
' "$candidates.taken" "$candidates" > "$candidates.free"

last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

# ----------------------------------------------------------------------------
# Fixed operator list
# ----------------------------------------------------------------------------

mutate() {
    awk -v op="$1" '
        {
            # only the code before a trailing comment is changed
            line = $0
            comment = ""
            if (match(line, /\/\//)) {
                comment = substr(line, RSTART)
                line = substr(line, 1, RSTART - 1)
            }
            if (op == 1) sub(/==/, "!=", line)
            else if (op == 2) sub(/!=/, "==", line)
            else if (op == 3) sub(/&&/, "||", line)
            else if (op == 4) sub(/\|\|/, "\\&\\&", line)
            else if (op == 5) sub(/ < /, " <= ", line)
            else if (op == 6) sub(/ >= /, " > ", line)
            else if (op == 7) sub(/ > /, " >= ", line)
            else if (op == 8) sub(/ \+ /, " - ", line)
            else if (op == 9) sub(/ - /, " + ", line)
            else if (op == 10) {
                if (match(line, /1'\''b[01]/)) {
                    bit = substr(line, RSTART + 3, 1) == "0" ? "1" : "0"
                    line = substr(line, 1, RSTART + 2) bit substr(line, RSTART + 4)
                }
            }
            else if (op == 11) { if (match(line, /~[A-Za-z_(]/)) line = substr(line, 1, RSTART - 1) substr(line, RSTART + 1) }
            else if (op == 12) { if (match(line, /![A-Za-z_(]/)) line = substr(line, 1, RSTART - 1) substr(line, RSTART + 1) }
            else if (op == 13) {
                if (match(line, /if \(.*\) begin/)) {
                    cond = substr(line, RSTART + 4, RLENGTH - 4 - 7)
                    line = substr(line, 1, RSTART - 1) "if (!(" cond ")) begin" substr(line, RSTART + RLENGTH)
                }
            }
            else if (op == 14) sub(/ & /, " | ", line)
            else if (op == 15) sub(/ \| /, " \\& ", line)
            print line comment
        }'
}

# ----------------------------------------------------------------------------
# Draw: lines that at least one operator changes, control and data apart
# ----------------------------------------------------------------------------

operators=15

applicable_ops() {
    local text=$1 op changed
    for op in $(seq 1 $operators); do
        changed=$(printf '%s\n' "$text" | mutate "$op")
        if [ "$changed" != "$text" ]; then
            echo "$op"
        fi
    done
}

# one pass per operator over every free line, a column of changed flags each
cut -f4- "$candidates.free" > "$candidates.text"
for op in $(seq 1 $operators); do
    mutate "$op" < "$candidates.text" | paste -d'\n' "$candidates.text" - |
        awk 'NR % 2 == 1 { text = $0; next } { print ($0 != text) }' > "$candidates.op$op"
done
paste "$candidates.free" $(for op in $(seq 1 $operators); do echo "$candidates.op$op"; done) |
    awk -F'\t' -v ops="$operators" '
        { hit = 0; for (i = NF - ops + 1; i <= NF; i++) hit += $i }
        hit > 0 { NF -= ops; print }' OFS='\t' > "$candidates.mutable"

# Control rows are drawn so that the whole table stays half control: this
# draw takes what brings the control count to half the rows, rounded up.
read -r rows_before control_before < <(awk -F'\t' '
    $1 ~ /^m[0-9]+$/ { rows++; if ($4 == "control") control++ }
    END { print rows + 0, control + 0 }' "$table")
control_wanted=$(((rows_before + count + 1) / 2 - control_before))
[ "$control_wanted" -lt 0 ] && control_wanted=0
[ "$control_wanted" -gt "$count" ] && control_wanted=$count

grep -P '\tcontrol\t' "$candidates.mutable" | shuf -n "$control_wanted" --random-source=<(seeded_stream "$seed-control") > "$candidates.drawn" || true
have=$(wc -l < "$candidates.drawn")
grep -P '\tdata\t' "$candidates.mutable" | shuf -n $((count - have)) --random-source=<(seeded_stream "$seed-data") >> "$candidates.drawn" || true
have=$(wc -l < "$candidates.drawn")
if [ "$have" -lt "$count" ]; then
    echo "only $have lines to draw from in $unit"
fi

# ----------------------------------------------------------------------------
# One fault per line, from the fixed operator list
# ----------------------------------------------------------------------------

id=$last
while IFS=$'\t' read -r file line class text; do
    mapfile -t applicable < <(applicable_ops "$text")
    id=$((id + 1))
    pick=$(printf '%s\n' "${applicable[@]}" | shuf -n 1 --random-source=<(seeded_stream "$seed-$id"))
    new=$(printf '%s\n' "$text" | mutate "$pick")
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$class" "$text" "$new" "$catcher" >> "$table"
    echo "m$(printf '%03d' "$id") $class $file:$line"
done < "$candidates.drawn"
