#!/usr/bin/env bash
# Line and branch coverage under Verilator
#
# dv/coverage/run.sh [OUT_DIR] [JOBS]
set -u

out_dir=${1:-build/coverage}
jobs=${2:-$(nproc)}
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd)

# Work from the top of the repository, where the file lists are relative
cd "$(dirname "$0")/../.." || exit 1
here=dv/coverage
exclusions=$here/exclusions.txt

# Check the tools
for tool in verilator verilator_coverage python3; do
    if ! command -v "$tool" > /dev/null; then
        echo "coverage: ERROR: $tool is not installed"
        exit 1
    fi
done

# Start from empty data
data_dir=$out_dir/data
rm -rf "$data_dir" "$out_dir/annotate"
rm -f "$out_dir"/merged.dat "$out_dir"/summary.txt "$out_dir"/uncovered.txt
mkdir -p "$data_dir"

# Build the reduced top level and every unit folder with coverage, and run
# their tests. The top level comes first because its build and tests take the
# longest. COVERAGE_TOP=0 leaves it out, and with it the test plan's cover
# points, for a quicker look at the units.
folders=(dv/units/*/)
plan_args=(--no-plan-covers)
if [[ ${COVERAGE_TOP:-1} != 0 ]]; then
    folders=(dv/tb_reduced/ "${folders[@]}")
    plan_args=()
fi
export VERILATOR_SIM_FLAGS="${VERILATOR_SIM_FLAGS:---assert} --coverage-line --coverage-user $here/coverage.vlt"
export VERILATOR_COVERAGE_DIR=$data_dir
echo "coverage: building and running ${#folders[@]} test folders, $jobs at a time"
echo "coverage: Verilator flags $VERILATOR_SIM_FLAGS"
dv/run_tests.sh --wrapper dv/verilator_sim.sh --out "$out_dir/test" --jobs "$jobs" \
    "${folders[@]}" 2>&1 | tee "$out_dir/tests.log"
test_status=${PIPESTATUS[0]}

# Take data from the tests that passed
inputs=()
left_out=()
missing=0
for result in "$out_dir"/test/*/*.result; do
    [[ -f $result ]] || continue
    read -r verdict label _ < "$result"
    data=$data_dir/${label/\//.}.dat
    if [[ $verdict != PASS ]]; then
        left_out+=("$label ($verdict)")
    elif [[ -s $data ]]; then
        inputs+=("$data")
    else
        echo "coverage: ERROR: $label passed but wrote no coverage data"
        missing=$((missing + 1))
    fi
done
for label in "${left_out[@]}"; do
    echo "coverage: left out $label"
done
if [[ ${#inputs[@]} -eq 0 ]]; then
    echo "coverage: ERROR: no coverage data found in $data_dir"
    exit 1
fi

# Summarize the unit tests alone, for comparison
unit_inputs=()
for data in "${inputs[@]}"; do
    [[ $(basename "$data") == tb_reduced.* ]] || unit_inputs+=("$data")
done
mkdir -p "$out_dir/units"
echo "coverage: merging the ${#unit_inputs[@]} data files of the unit tests"
verilator_coverage --write "$out_dir/units/merged.dat" "${unit_inputs[@]}" || exit 1
python3 "$here/summarize.py" --exclusions "$exclusions" --out "$out_dir/units" \
    --no-plan-covers "$out_dir/units/merged.dat" > "$out_dir/units/summary.log" || true
unit_figures=$(grep -E '^(line|branch) coverage' "$out_dir/units/summary.txt")

# Merge all the data and summarize the RTL
echo "coverage: merging ${#inputs[@]} data files"
verilator_coverage --write "$out_dir/merged.dat" "${inputs[@]}" || exit 1
echo "coverage: summary of rtl/ with the exclusions in $exclusions"
python3 "$here/summarize.py" --exclusions "$exclusions" --out "$out_dir" \
    "${plan_args[@]}" "$out_dir/merged.dat"
summary_status=$?
echo "coverage: unit tests alone"
sed 's/^/  /' <<< "$unit_figures"
echo "coverage: writing annotated sources to $out_dir/annotate"
verilator_coverage --annotate "$out_dir/annotate" --annotate-min 1 \
    "$out_dir/merged.dat" > "$out_dir/annotate.log" 2>&1 || exit 1

# Report the outcome
echo "coverage: ${#inputs[@]} tests in the figures, ${#left_out[@]} left out"
if [[ $test_status -ne 0 || $missing -ne 0 ]]; then
    echo "coverage: FAILED, a test failed to build or run or wrote no data"
    exit 1
fi
if [[ $summary_status -ne 0 ]]; then
    echo "coverage: FAILED, a target is missed or a cover point is missed without a reason"
    exit 1
fi
echo "coverage: done, reports in $out_dir"
