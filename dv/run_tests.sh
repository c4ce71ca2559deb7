#!/usr/bin/env bash
# Test runner
#
# dv/run_tests.sh --wrapper HOOK --out DIR [--jobs N] [--timeout S]
#                  [--known LIST] FOLDER...
#
# Each FOLDER holds files.f and tests.list. A tests.list line is
#   NAME TOP SEED [PLUSARGS...]
# or "-f LIST", which takes the lines of another list. A test passes only if
# the simulator exits with 0 and the log holds the testbench's "TEST PASSED"
# line and no "TEST FAILED" line.
#
# A failing test named in dv/known_issues.list is reported as KNOWN, and does
# not fail the run, only when every error of its log is the miss of a figure
# that the figure= field of its line names. Any other error, a time-out, a
# compile failure or a line without that field fails the test.
set -u

wrapper=
out_dir=build/test
jobs=$(nproc)
# The longest tests run 200,000 cycles at the full build and take up to about
# 500 s on a loaded machine, so the wall-clock limit sits well above that. A
# hang inside a test ends earlier, at the testbench's own cycle watchdog.
test_timeout=${TEST_TIMEOUT:-1500}
known_list=dv/known_issues.list

# Run one test, print its result and record it
run_one() {
    local line=$1
    local folder name top seed
    read -r folder name top seed plusargs <<< "$line"
    local unit
    unit=$(basename "$folder")
    local work=$out_dir/$unit
    local log=$work/$name.log
    local result=$work/$name.result
    local start end status verdict reason

    start=$(date +%s)
    if [[ -f $work/$top.compile_failed ]]; then
        status=1
        echo "compile failed, see $work/$top.compile.log" > "$log"
    else
        # shellcheck disable=SC2086
        timeout --kill-after=10 "$test_timeout" \
            "$wrapper" run "$work" "$top" "$seed" "$log" $plusargs
        status=$?
    fi
    end=$(date +%s)

    # Decide the outcome
    if [[ -f $work/$top.compile_failed ]]; then
        verdict=FAIL; reason="compile failed"
    elif [[ $status -eq 124 || $status -eq 137 ]]; then
        verdict=FAIL; reason="timed out after ${test_timeout} s"
    elif [[ $status -ne 0 ]]; then
        verdict=FAIL; reason="simulator exit $status"
    elif grep -q "TEST FAILED" "$log"; then
        verdict=FAIL; reason="TEST FAILED in log"
    elif ! grep -q "TEST PASSED" "$log"; then
        verdict=FAIL; reason="no TEST PASSED line"
    else
        verdict=PASS; reason=""
    fi

    # Excuse a listed test only for the figures its line names
    local listed figures excuse=
    if listed=$(known_figures "$unit" "$name"); then
        figures=${listed#listed}
        figures=${figures# }
        if [[ $verdict == PASS ]]; then
            reason="passes but is listed as a known issue"
        elif [[ -z $figures ]]; then
            reason="$reason, listed but its line names no figure"
        elif [[ $reason == "simulator exit 1" || $reason == "TEST FAILED in log" ]] &&
            excuse=$(check_figures "$log" "$figures" "$status"); then
            verdict=KNOWN
            reason="misses $excuse as listed"
        else
            reason="$reason, not excused${excuse:+: $excuse}"
        fi
    fi

    echo "$verdict $unit/$name $reason" > "$result"
    printf '%-5s %-40s seed %-6s %4d s  %s\n' "$verdict" "$unit/$name" "$seed" \
        $((end - start)) "${reason:+$reason ($log)}"
}

# Print the lines of a test list, following "-f LIST" lines into other lists
expand_tests() {
    local line
    while read -r line || [[ -n $line ]]; do
        if [[ $line == "-f "* ]]; then
            expand_tests "${line#-f }"
        else
            echo "$line"
        fi
    done < "$1"
}

# Print "listed" and the figure names of a test's known-issues line, or fail
# when the test is not listed
known_figures() {
    [[ -f $known_list ]] || return 1
    awk -v a="$1/$2" -v b="$2" '
        $1 == a || $1 == b {
            found = 1
            if ($2 ~ /^figure=./) figures = substr($2, 8)
        }
        END {
            if (found) print "listed", figures
            exit !found
        }' "$known_list"
}

# Check that a failed log holds no error but the misses of the named figures
# (a comma-separated list). Print the missed figures, or the reason for
# refusing and fail.
#
# The testbench counts every error in SUMMARY and every figure miss in MISSES,
# prints a FIGURE line ending in FAIL and an ERROR line for each miss, and
# raises one simulator error of its own at the end. Any other simulator error
# message is an assertion or a runtime fault. Verilator stops at its first
# error and follows it with a "$stop" line, which is allowed after that one.
check_figures() {
    awk -v allowed="$2" -v status="$3" '
        function refuse(why) {
            if (reason == "") reason = why
        }
        BEGIN {
            count = split(allowed, list, ",")
            for (i = 1; i <= count; i++) named[list[i]] = 1
        }

        # Collect the summary lines
        /^TEST PASSED$/ { passed++ }
        /^TEST FAILED$/ { failed++ }
        /^SUMMARY / {
            summaries++
            summary_test = $2
            sub(/^test=/, "", summary_test)
            summary_errors = $NF
            if (summary_errors !~ /^errors=[0-9]+$/) refuse("the test ended early: " $0)
            sub(/^errors=/, "", summary_errors)
        }
        /^MISSES / {
            misses_lines++
            missed_count = $2
            sub(/^figures=/, "", missed_count)
            missed_names = $3
            sub(/^names=/, "", missed_names)
        }

        # Collect the figure misses and every other error of the testbench
        /^FIGURE / && $NF == "FAIL" {
            figure_fails++
            if (!($2 in named)) refuse("figure " $2 " is missed but not listed")
        }
        /^\[[^ ]*\] [^ ]+: ERROR / {
            text = $0
            sub(/^\[[^ ]*\] [^ ]+: ERROR /, "", text)
            split(text, words, " ")
            if (index(text, words[1] " misses its target (") == 1 && (words[1] in named))
                figure_errors++
            else
                refuse("ERROR " text)
        }

        # Collect the simulator errors
        tolower($0) ~ /^(\[[^ ]*\] )?%?(error|fatal)([: ]|$)/ {
            simulator_errors++
            error_text[simulator_errors] = $0
            error_line[simulator_errors] = NR
        }

        END {
            # Allow the closing error of the testbench alone
            closing = 0
            for (i = 1; i <= simulator_errors; i++) {
                if (!closing && summaries == 1 &&
                    index(error_text[i], summary_test " failed with " summary_errors " errors")) {
                    closing = i
                } else if (closing && i == closing + 1 && error_line[i] == error_line[closing] + 1 &&
                           index(error_text[i], "$stop")) {
                    continue
                } else {
                    refuse("simulator error: " error_text[i])
                }
            }

            if (passed || failed != 1) refuse("no single TEST FAILED line")
            else if (summaries != 1) refuse("no single SUMMARY line")
            else if (misses_lines != 1) refuse("no single MISSES line")
            else if (summary_errors + 0 == 0) refuse("no error counted")
            else if (missed_count + 0 != summary_errors + 0)
                refuse(summary_errors " errors against " missed_count " figure misses")
            else if (figure_fails + 0 != summary_errors + 0 || figure_errors + 0 != summary_errors + 0)
                refuse(figure_fails " failed figures and " figure_errors " miss errors against " \
                       summary_errors " errors")
            else if (status != 0 && !closing) refuse("simulator exit " status " without the closing error")
            count = split(missed_names, list, ",")
            if (count != missed_count + 0) refuse("MISSES names " count " figures against " missed_count)
            for (i = 1; i <= count; i++) {
                if (!(list[i] in named)) refuse("figure " list[i] " is missed but not listed")
            }
            if (reason != "") {
                print reason
                exit 1
            }
            print missed_names
        }' "$1"
}

# Compile one folder for one top
compile_one() {
    local folder=$1
    local top=$2
    local unit
    unit=$(basename "$folder")
    local work=$out_dir/$unit
    mkdir -p "$work"
    rm -f "$work/$top.compile_failed"
    if "$wrapper" compile "$work" "$top" "$folder/files.f" > "$work/$top.compile.log" 2>&1; then
        echo "compiled $unit ($top)"
    else
        touch "$work/$top.compile_failed"
        echo "COMPILE FAILED $unit ($top), see $work/$top.compile.log"
        tail -n 20 "$work/$top.compile.log" | sed 's/^/    /'
    fi
}

# Single-job entry points for xargs
if [[ ${1:-} == --one || ${1:-} == --compile ]]; then
    mode=$1
    wrapper=$2
    out_dir=$3
    test_timeout=$4
    known_list=$5
    shift 5
    if [[ $mode == --one ]]; then
        run_one "$1"
    else
        read -r folder top <<< "$1"
        compile_one "$folder" "$top"
    fi
    exit 0
fi

# Parse the options
folders=()
while [[ $# -gt 0 ]]; do
    case $1 in
        --wrapper) wrapper=$2; shift 2 ;;
        --out) out_dir=$2; shift 2 ;;
        --jobs) jobs=$2; shift 2 ;;
        --timeout) test_timeout=$2; shift 2 ;;
        --known) known_list=$2; shift 2 ;;
        -*) echo "run_tests.sh: unknown option $1" >&2; exit 2 ;;
        *) folders+=("${1%/}"); shift ;;
    esac
done
if [[ -z $wrapper || ! -x $wrapper ]]; then
    echo "run_tests.sh: no usable simulator hook '$wrapper'" >&2
    exit 2
fi
wrapper=$(readlink -f "$wrapper")
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)
self=$(readlink -f "$0")

# Collect the tests of every folder
test_lines=()
compile_lines=()
failures=()
setup_errors=0
for folder in "${folders[@]}"; do
    if [[ ! -d $folder ]]; then
        echo "ERROR: test folder $folder does not exist"
        setup_errors=$((setup_errors + 1))
        failures+=("$folder (no such folder)")
        continue
    fi
    if [[ ! -f $folder/tests.list ]]; then
        echo "note: $folder has no tests.list yet, skipped"
        continue
    fi
    if [[ ! -f $folder/files.f ]]; then
        echo "ERROR: $folder has tests.list but no files.f"
        setup_errors=$((setup_errors + 1))
        failures+=("$folder (no files.f)")
        continue
    fi
    tops=()
    while read -r name top seed plusargs; do
        [[ -z ${name:-} || $name == \#* ]] && continue
        if [[ -z ${top:-} || -z ${seed:-} ]]; then
            echo "ERROR: $folder/tests.list: line for $name lacks a top or a seed"
            setup_errors=$((setup_errors + 1))
            failures+=("$folder/$name (bad tests.list line)")
            continue
        fi
        test_lines+=("$folder $name $top $seed ${plusargs:-}")
        if [[ " ${tops[*]} " != *" $top "* ]]; then
            tops+=("$top")
            compile_lines+=("$folder $top")
        fi
    done < <(expand_tests "$folder/tests.list")
done
rm -f "$out_dir"/*/*.result

echo "== compiling ${#compile_lines[@]} testbench builds in ${#folders[@]} folders"
printf '%s\n' "${compile_lines[@]}" | grep . | \
    xargs -d '\n' -P "$jobs" -I{} "$self" --compile "$wrapper" "$out_dir" "$test_timeout" "$known_list" {}

echo "== running ${#test_lines[@]} tests, $jobs at a time"
printf '%s\n' "${test_lines[@]}" | grep . | \
    xargs -d '\n' -P "$jobs" -I{} "$self" --one "$wrapper" "$out_dir" "$test_timeout" "$known_list" {}

# Sum up the results
passed=0
failed=0
known=0
missing=0
for line in "${test_lines[@]}"; do
    read -r folder name _ <<< "$line"
    result=$out_dir/$(basename "$folder")/$name.result
    if [[ ! -f $result ]]; then
        missing=$((missing + 1))
        failures+=("$(basename "$folder")/$name (no result)")
        continue
    fi
    read -r verdict label _ < "$result"
    case $verdict in
        PASS) passed=$((passed + 1)) ;;
        KNOWN) known=$((known + 1)) ;;
        *) failed=$((failed + 1)); failures+=("$label") ;;
    esac
done
failed=$((failed + missing + setup_errors))

echo "== summary"
for label in "${failures[@]}"; do
    echo "failed: $label"
done
if [[ $((passed + failed + known)) -eq 0 ]]; then
    echo "ERROR: no test was run"
    failed=1
fi
echo "$known known issues failed as listed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
