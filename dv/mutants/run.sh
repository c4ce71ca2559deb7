#!/usr/bin/env bash
# Mutant runs
#
# dv/mutants/run.sh [ID...]
#
# Applies each mutant of dv/mutants/mutants.tsv to its own copy of the tree
# below build/mutants and runs the tests of its folder there, one at a time,
# until one fails at run time, which kills the row. A build error or a
# wall-clock time-out is no kill and ends the row. A row whose old line is no
# longer in its file is reported as gone. A survivor listed in
# dv/mutants/equivalent.txt counts as equivalent when eqy has proved the
# mutated module equal to the original, in the build of its folder, on the
# inputs whose key the list gives, and as a survivor otherwise. A survivor
# named in dv/known_issues.list (as mutants/ID) is reported but does not fail
# the run. Without IDs it runs the rows whose folder is listed in
# dv/mutants/ci_units.txt.
#
# MUTANT_JOBS     mutants run at once (default: every core)
# MUTANT_TREE     "work" copies the working tree, "head" the last commit
# MUTANT_TIMEOUT  wall-clock limit of one test in seconds (default 300)
# MUTANT_TABLE    another table to run (default dv/mutants/mutants.tsv)
# MUTANT_PROOF_TIMEOUT  wall-clock limit of one proof in seconds (default 900)
# MUTANT_PROOF_JOBS     partitions one proof checks at once (default 2)
# MUTANT_PROVE    run the eqy proofs of the listed survivors; a proof counts
#                 once its key is entered in dv/mutants/equivalent.txt
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waived.txt
known=dv/known_issues.list
equivalents=$PWD/dv/mutants/equivalent.txt
ci_units=dv/mutants/ci_units.txt
out=$PWD/build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
tree=${MUTANT_TREE:-work}
test_timeout=${MUTANT_TIMEOUT:-300}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-900}
proof_jobs=${MUTANT_PROOF_JOBS:-2}
waivers_allowed=2

# Keep the make flags of a calling make away from the runs in the copies
unset MAKEFLAGS MFLAGS MAKELEVEL

if [[ ! -f $table ]]; then
    echo "mutants: no table $table" >&2
    exit 1
fi
mkdir -p "$out"

# Check the waivers
waiver_count=$(grep -c -E '^[0-9]+[[:space:]]+[^[:space:]]' "$waivers" 2>/dev/null || true)
if [[ ${waiver_count:-0} -gt $waivers_allowed ]]; then
    echo "mutants: $waivers holds $waiver_count waivers, more than $waivers_allowed" >&2
    exit 1
fi

# Choose the rows
if [[ $# -gt 0 ]]; then
    ids=("$@")
else
    if [[ ! -f $ci_units ]]; then
        echo "mutants: no $ci_units" >&2
        exit 1
    fi
    mapfile -t ids < <(awk -F'\t' 'NR == FNR { if ($1 !~ /^#/ && NF) ci[$1] = 1; next }
                                   $1 ~ /^[0-9]+$/ && ($5 in ci) { print $1 }' \
                       "$ci_units" "$table")
fi
start=$(date +%s)
echo "mutants: ${#ids[@]} rows to run, $jobs at a time, from the $tree tree"

# Copy the tree into one folder
copy_tree() {
    local copy=$1
    mkdir -p "$copy"
    if [[ $tree == head ]]; then
        git archive HEAD | tar -xf - -C "$copy"
    else
        # Leave out untracked files at the top and in hidden folders, which
        # are other tools' scratch files
        {
            git ls-files -z --cached
            git ls-files -z --others --exclude-standard | grep -z -v -E '^(\.|[^/]+$)'
        } | tar --null --ignore-failed-read -T - -cf - 2> /dev/null | tar -xf - -C "$copy"
    fi
}

# List the RTL files a module is built from: the packages that it and its
# packages name, the assertion macros, its own file and those of every module
# below it. Packages that the module never names are left out, so that an
# edit of an unrelated package keeps a proof valid.
proof_sources() {
    local copy=$1 file=$2
    local queue=("$file") seen=" " next module files=() text pkg wanted=" " changed=1
    while [[ ${#queue[@]} -gt 0 ]]; do
        next=${queue[0]}
        queue=("${queue[@]:1}")
        [[ $seen == *" $next "* ]] && continue
        seen+="$next "
        files+=("$next")
        for module in $(sed -n -E 's/^[[:space:]]*([a-z][a-z0-9_]*)[[:space:]]+(#[[:space:]]*\(|[a-z_0-9]+[[:space:]]*\().*/\1/p' \
            "$copy/$next" | sort -u); do
            for candidate in "rtl/$module.sv" "rtl/macros/$module.sv"; do
                [[ -f $copy/$candidate ]] && queue+=("$candidate")
            done
        done
    done

    # Follow the package names until no new package is named
    text=$(cd "$copy" && cat "${files[@]}")
    while [[ $changed -eq 1 ]]; do
        changed=0
        for pkg in $(grep -E '_pkg\.sv$' "$copy/rtl/evb.f"); do
            [[ $wanted == *" $pkg "* ]] && continue
            if grep -q -E "\<$(basename "$pkg" .sv)::" <<< "$text"; then
                wanted+="$pkg "
                text+=$'\n'$(cat "$copy/$pkg")
                changed=1
            fi
        done
    done
    for pkg in $(grep -E '_pkg\.sv$' "$copy/rtl/evb.f"); do
        [[ $wanted == *" $pkg "* ]] && echo "$pkg"
    done
    echo rtl/evb_assert.svh
    printf '%s\n' "${files[@]}"
}

# List the RAM wrappers below a module. A proof keeps them as black boxes,
# because they are the same on both sides and their arrays are far larger
# than the logic under proof.
proof_blackboxes() {
    local copy=$1 file=$2
    proof_sources "$copy" "$file" | grep -E '^rtl/evb_ram_1(rw|r1w)\.sv$' |
        grep -v -x -F "$file" | sed -E 's|^rtl/(.*)\.sv$|\1|'
}

# List the signals that a row of the equivalence list leaves unmatched, as
# nomatch=NAME,NAME in its third field. A signal whose value differs only
# while nothing reads it cannot be matched by name.
proof_nomatch() {
    local id=$1
    awk -v id="$id" '$1 == id && $3 ~ /^nomatch=/ { sub(/^nomatch=/, "", $3); gsub(/,/, "\n", $3); print $3 }' \
        "$equivalents" 2> /dev/null
}

# Steps that each side of a proof takes after elaboration, and how the
# partitions are grouped. They and the register map are part of the key, so a
# proof taken another way is not counted.
proof_map=dv/mutants/next_state.v
proof_steps() {
    local map=$1
    echo "flatten"
    echo "dffunmap"
    echo "expose -dff -cut"
    echo "techmap -map $map"
    echo "setundef -zero"
    echo 'select -assert-none t:$*ff* t:$*latch* t:$mem*'
}
proof_merge='/(?!(.*\.)?u_[A-Za-z0-9_]*$).*/'

# Name a proof by its inputs: the module's sources before the fault, the
# build defines, the fault itself, the proof steps, and the black boxes and
# unmatched signals where there are any
proof_key() {
    local copy=$1 file=$2 folder=$3 new=$4 id=$5
    local blackboxes nomatch
    blackboxes=$(proof_blackboxes "$copy" "$file")
    nomatch=$(proof_nomatch "$id")
    {
        proof_sources "$copy" "$file" | while read -r source; do
            if [[ $source == "$file" ]]; then
                cat "$copy/gold.sv"
            else
                cat "$copy/$source"
            fi
        done
        grep -o -E '\+define\+[A-Za-z0-9_]+' "$copy/dv/units/$folder/files.f"
        echo "$file"
        echo "$new"
        proof_steps MAP
        cat "$copy/$proof_map"
        echo "$proof_merge"
        [[ -n $blackboxes ]] && echo "blackbox $blackboxes"
        [[ -n $nomatch ]] && echo "nomatch $nomatch"
    } | sha256sum | cut -c1-16
}

# Prove the mutated module equal to the original with eqy, with the defines
# of the folder's build, and print PROVED or the reason it was not.
#
# Every register is cut into an input for its present value and an output for
# its next value, reset included, both matched by name on the two sides. The
# proof is then combinational: equal registers and inputs give equal outputs
# and equal next registers, which by induction from reset makes the modules
# equal. All partitions but the black-box instances are merged into one, so
# structural hashing folds the logic that the fault leaves alike before PDR
# searches, and a wide register written at a computed index costs nothing.
# One SAT job per partition had not finished on the 4,096-bit allocation map.
# Instances stay out of the merge because the partitioner stops on them.
#
# The don't-care values that elaboration leaves in reset branches are set to
# zero on both sides. Otherwise the gate's are made free inputs while the
# gold's stay unknown, and PDR has to search two different 4,096-bit cones.
prove_equal() {
    local id=$1 copy=$2 file=$3 folder=$4
    local top defines packages work side source blackbox_args name
    if ! command -v eqy > /dev/null; then
        echo "eqy is not installed"
        return
    fi
    top=$(sed -n -E 's/^module[[:space:]]+([A-Za-z0-9_]+).*/\1/p' "$copy/$file" | head -n 1)
    defines=$(grep -o -E '\+define\+[A-Za-z0-9_]+' "$copy/dv/units/$folder/files.f" |
        sed 's/^+define+/-D/' | tr '\n' ' ')
    packages=$(grep -E '_pkg\.sv$' "$copy/rtl/evb.f" | sed "s|^|$copy/|" | tr '\n' ' ')
    blackbox_args=$(proof_blackboxes "$copy" "$file" | sed 's/^/--blackboxed-module /' | tr '\n' ' ')
    work=$copy/proof
    mkdir -p "$work"
    {
        for side in gold gate; do
            source=$copy/$file
            [[ $side == gold ]] && source=$copy/gold.sv
            echo "[$side]"
            echo "read_slang -DSYNTHESIS $defines -I $copy/rtl -y $copy/rtl -y $copy/rtl/macros" \
                "--libext .sv $blackbox_args--top $top $packages $source"
            echo "prep -top $top"
            proof_steps "$copy/$proof_map"
            echo
        done
        echo "[match *]"
        for name in $(proof_nomatch "$id"); do
            echo "gold-nomatch $name"
            echo "gate-nomatch $name"
        done
        echo
        echo "[partition $top]"
        echo "merge $proof_merge"
        echo
        echo "[strategy sby]"
        echo "use sby"
        echo "engine abc pdr"
    } > "$work/m$id.eqy"
    (cd "$work" && timeout --kill-after=10 "$proof_timeout" eqy -j "$proof_jobs" -f "m$id.eqy") \
        > "$out/m$id.eqy.log" 2>&1
    case $? in
        0)
            if grep -q "Successfully proved designs equivalent" "$out/m$id.eqy.log"; then
                echo PROVED
            else
                echo "eqy ended without a proof"
            fi ;;
        124 | 137) echo "eqy timed out after $proof_timeout s" ;;
        *) echo "eqy found no proof" ;;
    esac
}

# Run one mutant in its own copy and record its verdict
run_one() {
    local id=$1
    local row file line folder commit old new copy log result rank found indent list verdict test
    local proof key
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
    log=$out/m$id.log
    result=$out/m$id.result
    if [[ -z $row ]]; then
        echo "mutant $id: no such row"
        echo "$id error -" > "$result"
        return
    fi
    IFS=$'\t' read -r _ file line _ folder commit old new <<< "$row"
    copy=$out/m$id
    rm -rf "$copy"
    copy_tree "$copy"
    : > "$log"

    # Find the old line. Where the file holds as many copies of it as at the
    # draw, take the copy of the same rank, or else the one nearest to where
    # it was drawn, so that edits elsewhere in the file move nothing.
    rank=$(git show "$commit:$file" 2> /dev/null | awk -v text="$old" -v want="$line" '
        {
            trimmed = $0
            sub(/^[ \t]+/, "", trimmed)
            sub(/[ \t]+$/, "", trimmed)
            if (trimmed == text) {
                copies++
                if (NR == want) rank = copies
            }
        }
        END { if (rank) print rank, copies }')
    found=$(awk -v text="$old" -v want="$line" -v rank="${rank% *}" -v copies="${rank#* }" '
        {
            trimmed = $0
            sub(/^[ \t]+/, "", trimmed)
            sub(/[ \t]+$/, "", trimmed)
            if (trimmed == text) {
                seen++
                at[seen] = NR
                distance = (NR > want) ? NR - want : want - NR
                if (nearest == "" || distance < nearest_distance) {
                    nearest = NR
                    nearest_distance = distance
                }
            }
        }
        END { print (rank != "" && seen == copies) ? at[rank] : nearest }' "$copy/$file" 2> /dev/null)
    if [[ -z $found ]]; then
        echo "mutant $id: GONE, $file no longer holds: $old"
        echo "$id gone -" > "$result"
        rm -rf "$copy"
        return
    fi

    # Replace the line, keeping its indentation and the original for a proof
    cp "$copy/$file" "$copy/gold.sv"
    indent=$(sed -n "${found}p" "$copy/$file" | sed -E 's/^([[:space:]]*).*/\1/')
    NEW_LINE="$indent$new" LINE="$found" perl -i -pe \
        'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"
    {
        echo "mutant $id: $file:$found (drawn at line $line)"
        echo "old: $old"
        echo "new: $new"
    } >> "$log"

    # Run the folder's tests, or its mutants.list, one at a time
    list=$copy/dv/units/$folder/tests.list
    cp "$list" "$copy/tests.all"
    if [[ -f $copy/dv/units/$folder/mutants.list ]]; then
        awk 'NR == FNR { if ($1 !~ /^#/ && NF) keep[$1] = 1; next } ($1 in keep)' \
            "$copy/dv/units/$folder/mutants.list" "$copy/tests.all" > "$copy/tests.run"
    else
        grep -v -E '^[[:space:]]*(#|$)' "$copy/tests.all" > "$copy/tests.run"
    fi
    verdict=survived
    test=-
    while read -r test_line; do
        test=${test_line%% *}
        echo "$test_line" > "$list"
        (cd "$copy" && TEST_TIMEOUT=$test_timeout make --no-print-directory test \
            UNIT="$folder" BUILD=build NPROC=1) < /dev/null >> "$log" 2>&1
        outcome=$(grep -E "^(PASS|FAIL|KNOWN) +$folder/$test " "$log" | tail -n 1)
        case $outcome in
            PASS* | KNOWN*) ;;
            *"compile failed"*) verdict=no-build; break ;;
            *"timed out"*) verdict=timed-out; break ;;
            FAIL*) verdict=killed; break ;;
            *) verdict=error; break ;;
        esac
    done < "$copy/tests.run"
    [[ $verdict == survived || $verdict == timed-out ]] && test=-

    # Take a survivor listed as equivalent as proved when its eqy proof was
    # run on the same inputs. The proofs take far longer than the tests, so
    # they run only on request.
    if [[ $verdict == survived ]] && grep -q -E "^$id[[:space:]]" "$equivalents" 2> /dev/null; then
        key=$(proof_key "$copy" "$file" "$folder" "$new" "$id")
        if [[ -n ${MUTANT_PROVE:-} ]]; then
            echo "mutant $id: survived its tests, proving it equivalent with eqy"
            proof=$(prove_equal "$id" "$copy" "$file" "$folder")
            [[ $proof == PROVED ]] && proof="PROVED, eqy proof $key"
        elif awk -v id="$id" -v key="$key" '$1 == id && $2 == key { found = 1 } END { exit !found }' \
            "$equivalents"; then
            proof="PROVED, eqy proof $key"
        else
            proof="no eqy proof of inputs $key, run again with MUTANT_PROVE=1"
        fi
        if [[ $proof == PROVED* ]] &&
            grep -q -E "^$id[[:space:]]+$key[[:space:]]" "$equivalents"; then
            verdict=proved
        fi
        echo "proof: $proof" >> "$log"
        echo "mutant $id: $proof"
    fi

    if [[ $verdict == killed ]]; then
        tail -n 40 "$copy"/build/test/*/"$folder/$test.log" >> "$log" 2> /dev/null
        echo "mutant $id: killed by $test ($file:$found, $folder)"
    else
        echo "mutant $id: $verdict ($file:$found, $folder)"
    fi
    echo "$id $verdict $test" > "$result"
    rm -rf "$copy"
}
export -f run_one copy_tree proof_sources proof_blackboxes proof_nomatch proof_key proof_steps \
    prove_equal
export table out tree test_timeout proof_timeout proof_jobs equivalents proof_map proof_merge

for id in "${ids[@]}"; do
    rm -f "$out/m$id.result"
done
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# Sum up the verdicts
declare -A total
for verdict in killed proved survived waived known gone no-build timed-out error; do
    total[$verdict]=0
done
for id in "${ids[@]}"; do
    read -r _ verdict _ < "$out/m$id.result" 2> /dev/null || verdict=error
    if [[ $verdict == survived ]] && grep -q -E "^$id[[:space:]]" "$waivers" 2> /dev/null; then
        verdict=waived
    elif [[ $verdict == survived ]] && grep -q -E "^mutants/$id[[:space:]]" "$known" 2> /dev/null; then
        verdict=known
    fi
    total[$verdict]=$((total[$verdict] + 1))
    case $verdict in
        killed | proved | waived) ;;
        known) echo "mutants: row $id survived and is listed as a known issue" ;;
        *) echo "mutants: row $id is $verdict" ;;
    esac
done
echo "mutants: ${total[killed]} killed, ${total[proved]} proved equivalent," \
    "${total[survived]} survived, ${total[waived]} waived, ${total[known]} listed as known issues," \
    "${total[gone]} gone, ${total[no-build]} without a build, ${total[timed-out]} timed out," \
    "${total[error]} errors, in $(($(date +%s) - start)) s"
[[ $((total[survived] + total[gone] + total[no-build] + total[timed-out] + total[error])) -eq 0 ]]
