#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL, unit by unit
#
# tools/eqcheck.sh WORKDIR SYNTH_DIR ROUTED FILELIST TOP BUILD THREADS MACROS...
#
# SYNTH_DIR holds the flat netlist that went to layout (TOP.v), the same
# netlist with the units kept as modules (TOP.units.v) and the synthesis
# stages. The proof is split in three kinds of partition:
#   unit     the RTL of each unit instance against its kept module
#   top      the RTL of the top level against the netlist's top module, with
#            the units as black boxes on both sides
#   layout   the flat synthesized netlist against the routed netlist
# Each partition is one eqcheck job. Only exit 0 of every job passes.
# EQUIV_ONLY, an extended regular expression, runs only the partitions whose
# names match, to repeat one; such a run never passes.
set -u

workdir=$1
synth_dir=$2
routed=$3
file_list=$4
top=$5
build=$6
threads=$7
shift 7
macros=("$@")
budget_s=${EQUIV_WALL_S:-1800}
only=${EQUIV_ONLY:-}

if [[ -z ${FLOW_HOME:-} ]]; then
    echo "eqcheck.sh: FLOW_HOME is not set" >&2
    exit 5
fi
flat=$synth_dir/$top.v
units_netlist=$synth_dir/$top.units.v
for input in "$flat" "$units_netlist" "$routed" "$file_list"; do
    if [[ ! -f $input ]]; then
        echo "eqcheck.sh: $input is missing" >&2
        exit 5
    fi
done
tools_dir=$(dirname "$(realpath "$0")")

# Collect the slow-corner cells and the macros that synthesis read
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
    libs+=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
done
for macro in "${macros[@]}"; do
    libs+=("$lib_dir/$macro.lib")
done
lib_flags=()
for lib in "${libs[@]}"; do
    lib_flags+=(--lib "$lib")
done
lib_list=$(printf "'%s', " "${libs[@]}")
lib_list="[${lib_list%, }]"
defines=()
if [[ $build == reduced ]]; then
    defines+=(-D EVB_BUILD_REDUCED)
fi

# Place every input one folder below the working folder, as plain files
rm -rf "$workdir"
mkdir -p "$workdir/in"
workdir=$(realpath "$workdir")
cp -L "$flat" "$workdir/in/synth.v"
cp -L "$routed" "$workdir/in/routed.v"
if [[ -d $synth_dir/stages ]]; then
    cp -rL "$synth_dir/stages" "$workdir/in/stages"
fi

# Write the reference of the top level with the units as black boxes
mapfile -t units < <(python3 "$tools_dir/equiv_split.py" units "$units_netlist" "$top")
if [[ ${#units[@]} -eq 0 ]]; then
    echo "eqcheck.sh: $units_netlist keeps no unit" >&2
    exit 5
fi
echo "eqcheck.sh: units ${units[*]}"
box_flags=()
for unit in "${units[@]}"; do
    box_flags+=(--blackbox "$unit")
done
gatesyn ref --top "$top" --modules-apart "${lib_flags[@]}" "${defines[@]}" "${box_flags[@]}" \
    -f "$file_list" -o "$workdir/in/ref_top.v" --findings "$workdir/in/ref_top.findings" \
    > "$workdir/ref_top.log" 2>&1 || { cat "$workdir/ref_top.log"; exit 5; }

# Split the netlist into its top and its units
python3 "$tools_dir/equiv_split.py" split "$units_netlist" "$workdir/in/ref_top.v" "$top" \
    "$workdir/in" > "$workdir/plan.txt" || exit 5

# Write one job; the reference holds x where the RTL leaves a value free, such
# as a read past the last entry of a six-entry FIFO, and x there may take any
# value
write_job() {
    local name=$1 golden=$2 candidate=$3 golden_top=$4 candidate_top=$5
    {
        echo "input_paths:"
        echo "  - $golden"
        echo "  - $candidate"
        echo "verilog_design1_top: '$golden_top'"
        echo "verilog_design2_top: '$candidate_top'"
        echo "liberty_files: $lib_list"
        echo "clock: ['clk_i']"
        echo "reset: {rst_ni: 0}"
        echo "reset_cycles: 4"
        echo "threads: $threads"
        echo "budget_wall_s: $budget_s"
        echo "report_json: '$name.json'"
        echo "log_file: '$name.log'"
    } > "$workdir/$name.yaml"
}

# Run one job in the real folder and take exit 0 alone as a pass
failed=()
summary=$workdir/summary.txt
: > "$summary"
skipped=()
run_job() {
    local name=$1 start status verdict
    if [[ -n $only && ! $name =~ $only ]]; then
        skipped+=("$name")
        return
    fi
    start=$(date +%s)
    (cd "$workdir" && eqcheck --config "$name.yaml" > "$name.out" 2>&1)
    status=$?
    case $status in
        0) verdict=pass ;;
        1) verdict=fail ;;
        2) verdict=undecided ;;
        *) verdict="refused (exit $status)" ;;
    esac
    printf "%-28s %-10s %5d s\n" "$name" "$verdict" $(($(date +%s) - start)) | tee -a "$summary"
    if [[ $status -ne 0 ]]; then
        grep -m1 "Verdict" "$workdir/$name.out" | sed 's/^.*Verdict/  verdict/' | cut -c1-300
        failed+=("$name")
    fi
}

# Check the top level
echo "eqcheck.sh: top level of $top, $build build"
write_job top "['in/ref_top.v', 'in/ref_top.v.boxes']" "['in/net_top.v', 'in/ref_top.v.boxes']" \
    "$top" "$top"
{
    echo "mode: replace"
    echo "golden_x: dont_care"
    echo "coarse_cells: true"
    [[ -d $workdir/in/stages ]] && echo "hints: ['in/stages']"
} >> "$workdir/top.yaml"
run_job top

# Check each unit instance against the RTL of its module and parameters
while read -r instance module unit parameters; do
    name=unit_$(echo "$instance" | tr -c 'A-Za-z0-9_\n' '_')
    parameter_flags=()
    for parameter in $parameters; do
        parameter_flags+=(-G "$parameter")
    done
    echo "eqcheck.sh: $instance, module $module against $unit $parameters"
    gatesyn ref --top "$unit" "${lib_flags[@]}" "${defines[@]}" "${parameter_flags[@]}" \
        -f "$file_list" -o "$workdir/in/ref_$name.v" --findings "$workdir/in/ref_$name.findings" \
        > "$workdir/ref_$name.log" 2>&1 || { cat "$workdir/ref_$name.log"; exit 5; }
    write_job "$name" "['in/ref_$name.v', 'in/ref_$name.v.boxes']" \
        "['in/net_${module//\$/_}.v', 'in/ref_$name.v.boxes']" "$unit" "$module"
    {
        echo "mode: replace"
        echo "golden_x: dont_care"
        echo "coarse_cells: true"
    } >> "$workdir/$name.yaml"
    run_job "$name"
done < "$workdir/plan.txt"

# Check the routed netlist against the netlist that went to layout, register
# by register
echo "eqcheck.sh: $(basename "$routed") against $(basename "$flat")"
write_job layout "['in/synth.v']" "['in/routed.v']" "$top" "$top"
{
    echo "mode: strict"
    echo "registers: paired"
} >> "$workdir/layout.yaml"
run_job layout

echo "eqcheck.sh: $(wc -l < "$summary") partitions checked, ${#failed[@]} not proved," \
    "${#skipped[@]} left out"
if [[ ${#failed[@]} -gt 0 ]]; then
    echo "eqcheck.sh: FAILED: ${failed[*]}"
    exit 1
fi
if [[ ${#skipped[@]} -gt 0 ]]; then
    echo "eqcheck.sh: FAILED: partitions left out by EQUIV_ONLY: ${skipped[*]}"
    exit 1
fi
echo "eqcheck.sh: every partition is equivalent"
