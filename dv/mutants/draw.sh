#!/usr/bin/env bash
# Mutant draw
#
# dv/mutants/draw.sh [--since REV] [COUNT [CLASS]]
#
# Draws COUNT new RTL lines with shuf from the unit files of
# dv/mutants/units.txt as committed at HEAD, half of them control logic, picks
# one fault for each line from the fixed operator list and appends the rows to
# dv/mutants/mutants.tsv. Lines already in the table are never drawn again.
# With CLASS (control or data) all COUNT lines are of that class, which keeps
# the halves when rows whose lines are gone are replaced. With --since, only
# lines added or changed between REV and HEAD are drawn, so a new feature gets
# rows on its own lines.
set -euo pipefail
cd "$(dirname "$0")/../.."

since=
if [[ ${1:-} == --since ]]; then
    since=$2
    shift 2
fi
count=${1:-30}
only_class=${2:-}
table=dv/mutants/mutants.tsv
units=dv/mutants/units.txt
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Fixed operator list, old and new text separated by '#'
operators=(
    '==#!=' '!=#==' '&&#||' '||#&&' ' >= # > ' ' > # >= ' ' < # <= '
    ' + 1# - 1' ' - 1# + 1' "1'b1#1'b0" "1'b0#1'b1" "'0#'1" "'1#'0"
    '!(#(' '&& !#&& ' ' & # | ' ' | # & ' ' ^ # | ' '~#'
)

# Check that every unit file of the design is listed
commit=$(git rev-parse --short=12 HEAD)
missing=0
for file in $(git ls-tree --name-only HEAD rtl/ | grep -E '\.sv$'); do
    case $file in
        *_pkg.sv | rtl/evb_top.sv) continue ;;
    esac
    if ! awk -v f="$file" '$1 == f { found = 1 } END { exit !found }' "$units"; then
        echo "draw: $file is not in $units" >&2
        missing=1
    fi
done
[[ $missing -eq 0 ]] || exit 1

# Start the table with its header
if [[ ! -s $table ]]; then
    {
        echo "# Deliberate test bugs. Each row is one RTL fault that run.sh plants in a copy of the tree, never in the tree itself, and the tests of its folder must catch it."
        echo "# Old and new lines are shown without indentation, and the line number is where the old line stood in the commit of the draw."
        printf 'id\tfile\tline\tclass\tfolder\tcommit\told\tnew\n'
    } > "$table"
fi
rows=$(awk -F'\t' '$1 ~ /^[0-9]+$/' "$table" | wc -l)
last_id=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 > max { max = $1 } END { print max + 0 }' "$table")
seed="brandenburg-evb-mutants-$rows"
head -c 1048576 < <(yes "$seed") > "$work/seed"

# List candidate lines as file, line, class and text. Comments, declarations,
# the module header, generate structure, loop headers, flop reset tests,
# assertion macros, property blocks, code under `ifndef SYNTHESIS and
# functions that only compute parameters are left out.
while read -r file folder; do
    [[ -z $file || $file == \#* ]] && continue
    git show "HEAD:$file" > "$work/source"
    gawk -v file="$file" '
        BEGIN {
            state_name = "[A-Za-z0-9_.]*(valid|ready|req|grant|state|enable|busy|full|empty|stall|hold|push|pop|done|last|first|take|start|select|drop|retry|open|closed|count|pointer|credit|deficit|pending|active|flag|mode|phase|inflight)[A-Za-z0-9_]*(\\[[^]]*\\])*[ \t]*<?="
        }
        function strip(text) {
            sub(/\/\/.*/, "", text)
            return text
        }
        function count(text, char,    copy) {
            copy = text
            return gsub(char, "", copy)
        }

        # First pass: functions that feed parameters
        NR == FNR {
            code = strip($0)
            if (match(code, /function[^(]*[ \t]([A-Za-z_][A-Za-z0-9_]*)[ \t]*\(/)) {
                head = substr(code, RSTART, RLENGTH)
                sub(/[ \t]*\($/, "", head)
                sub(/.*[ \t]/, "", head)
                current = head
            }
            if (code ~ /endfunction/) current = ""
            if (code ~ /^[ \t]*(localparam|parameter)\>/) in_param = 1
            if (in_param || current != "") {
                rest = code
                while (match(rest, /[A-Za-z_][A-Za-z0-9_]*[ \t]*\(/)) {
                    name = substr(rest, RSTART, RLENGTH)
                    sub(/[ \t]*\($/, "", name)
                    if (in_param) elab[name] = 1
                    else if (name != current) calls[current, name] = 1
                    rest = substr(rest, RSTART + RLENGTH)
                }
            }
            if (in_param && code ~ /;/) in_param = 0
            next
        }

        FNR == 1 {
            changed = 1
            while (changed) {
                changed = 0
                for (pair in calls) {
                    split(pair, part, SUBSEP)
                    if ((part[1] in elab) && !(part[2] in elab)) {
                        elab[part[2]] = 1
                        changed = 1
                    }
                }
            }
        }

        {
            line = $0

            # Block comments
            if (in_comment) {
                if (line !~ /\*\//) next
                sub(/.*\*\//, "", line)
                in_comment = 0
            }
            gsub(/\/\*([^*]|\*[^\/])*\*\//, "", line)
            if (line ~ /\/\*/) {
                sub(/\/\*.*/, "", line)
                in_comment = 1
            }
            code = strip(line)

            # Conditional compilation, where only `ifndef SYNTHESIS hides code
            if (code ~ /^[ \t]*`(ifdef|ifndef)/) {
                depth++
                hidden[depth] = (code ~ /`ifndef[ \t]+SYNTHESIS/)
                next
            }
            if (code ~ /^[ \t]*`else/) {
                if (hidden[depth] == 1) hidden[depth] = 2
                else if (hidden[depth] == 2) hidden[depth] = 1
                next
            }
            if (code ~ /^[ \t]*`endif/) {
                delete hidden[depth]
                depth--
                next
            }
            skip = 0
            for (level = 1; level <= depth; level++) {
                if (hidden[level] == 1) skip = 1
            }
            if (skip) next

            # Assertion macros and property blocks
            if (open_parens > 0) {
                open_parens += count(code, "\\(") - count(code, "\\)")
                next
            }
            if (code ~ /`EVB_(ASSERT|ASSUME|COVER)/ || code ~ /\<(assert|assume|cover)\>/) {
                open_parens = count(code, "\\(") - count(code, "\\)")
                next
            }
            if (code ~ /^[ \t]*(property|sequence|covergroup)\>/) { in_block = 1; next }
            if (in_block) {
                if (code ~ /\<(endproperty|endsequence|endgroup)\>/) in_block = 0
                next
            }

            # Module header and declarations
            if (code ~ /^[ \t]*module\>/) { in_header = 1; next }
            if (in_header) {
                if (code ~ /^[ \t]*\);/) in_header = 0
                next
            }
            if (in_decl) {
                if (code ~ /;/) in_decl = 0
                next
            }
            if (code ~ /^[ \t]*(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|typedef|struct|enum|input|output|inout|import|package|`include|`define)\>/ ||
                code ~ /^[ \t]*([A-Za-z_][A-Za-z0-9_]*::)?[A-Za-z_][A-Za-z0-9_]*_[te]([ \t]|\[|$)/) {
                if (code !~ /;/) in_decl = 1
                next
            }

            # Functions that only compute parameters
            if (match(code, /function[^(]*[ \t]([A-Za-z_][A-Za-z0-9_]*)[ \t]*\(/)) {
                head = substr(code, RSTART, RLENGTH)
                sub(/[ \t]*\($/, "", head)
                sub(/.*[ \t]/, "", head)
                in_elab = (head in elab)
                if (code !~ /;/) in_decl = 1
                next
            }
            if (code ~ /endfunction/) { in_elab = 0; next }
            if (in_elab) next

            # Generate structure, loop headers, flop reset tests and checker calls
            if (in_reset) {
                if (code ~ /^[ \t]*end\>/ && reset_depth == 1) {
                    in_reset = 0
                } else {
                    reset_depth += count(code, "\\<begin\\>") - count(code, "\\<end\\>")
                    if (code !~ ("^[ \t]*" state_name)) next
                }
            }
            if (code ~ /^[ \t]*if[ \t]*\(![ \t]*rst_n[A-Za-z0-9_]*\)/) {
                in_reset = (code ~ /\<begin\>/)
                reset_depth = 1
                next
            }
            if (code ~ /begin[ \t]*:[ \t]*gen_/ || code ~ /\<for[ \t]*\(/) next
            if (code ~ /\$(display|error|fatal|warning|info|finish|stop|past|rose|fell|stable|changed|isunknown)/) next

            # Keep lines that hold an operator of the list
            if (code !~ /(==|!=|&&|\|\|| >= | > | < | \+ 1| - 1|1\047b[01]|\047[01]|!\(|&& !| & | \| | \^ |~)/) next
            control = (code ~ /(\<(if|case|casez|unique|priority)\>|\?|==|!=|&&|\|\||>=| > | < )/ ||
                       code ~ ("^[ \t]*(assign[ \t]+)?" state_name) || in_reset)
            text = $0
            sub(/^[ \t]+/, "", text)
            sub(/[ \t]+$/, "", text)
            print file "\t" FNR "\t" (control ? "control" : "data") "\t" text
        }' "$work/source" "$work/source"
done < "$units" > "$work/candidates"

# Keep only the lines changed since REV, from the hunks of the diff
if [[ -n $since ]]; then
    git diff -U0 "$since" HEAD -- rtl/ |
        gawk '/^\+\+\+ b\// { file = substr($0, 7); next }
              /^@@/ {
                  match($0, /\+([0-9]+)(,([0-9]+))?/, hunk)
                  lines = (hunk[3] == "") ? 1 : hunk[3]
                  for (k = 0; k < lines; k++) print file "\t" hunk[1] + k
              }' > "$work/changed"
    awk -F'\t' 'NR == FNR { changed[$1 "\t" $2] = 1; next }
                (($1 "\t" $2) in changed)' "$work/changed" "$work/candidates" > "$work/kept"
    mv "$work/kept" "$work/candidates"
    echo "draw: $(wc -l < "$work/candidates") candidate lines changed since $since"
fi

# Leave out lines drawn before, matched by file and text
awk -F'\t' 'NR == FNR { if ($1 ~ /^[0-9]+$/) drawn[$2 "\t" $7] = 1; next }
            !(($1 "\t" $4) in drawn)' "$table" "$work/candidates" > "$work/pool"
for class in control data; do
    echo "draw: $(awk -F'\t' -v c="$class" '$3 == c' "$work/pool" | wc -l) $class lines to draw from"
done

# Draw each class and pick one applicable fault per line
next_id=$((last_id + 1))
for class in control data; do
    picks=$((count / 2))
    if [[ -n $only_class ]]; then
        picks=0
        [[ $class == "$only_class" ]] && picks=$count
    fi
    shuf --random-source="$work/seed" -n "$picks" \
        < <(awk -F'\t' -v c="$class" '$3 == c' "$work/pool") > "$work/picked"
    while IFS=$'\t' read -r file line _ text; do
        folder=$(awk -v f="$file" '$1 == f { print $2 }' "$units")
        code=${text%%//*}
        applicable=()
        for operator in "${operators[@]}"; do
            [[ $code == *"${operator%%#*}"* ]] && applicable+=("$operator")
        done
        operator=$(printf '%s\n' "${applicable[@]}" |
            shuf --random-source=<(yes "$seed $file $text" | head -c 65536) -n 1)
        old=${operator%%#*}
        new=${operator#*#}
        mutated=${text/"$old"/"$new"}
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$class" \
            "$folder" "$commit" "$text" "$mutated" >> "$table"
        echo "draw: $next_id $file:$line $class '$old' -> '$new'"
        next_id=$((next_id + 1))
    done < "$work/picked"
done
echo "draw: $table has $((next_id - 1 - last_id + rows)) rows"
