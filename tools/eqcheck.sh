#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL, unit by unit
#
# tools/eqcheck.sh SCOPE WORKDIR SYNTH_DIR ROUTED FILELIST TOP BUILD THREADS MACROS...
#
# SYNTH_DIR holds the flat netlist that went to layout (TOP.v), the same
# netlist with the units kept as modules (TOP.units.v) and the synthesis
# stages. The proof is split in three kinds of partition:
#   unit     the RTL of each unit instance against its kept module
#   top      the RTL of the top level against the netlist's top module, with
#            the units as black boxes on both sides
#   layout   the flat synthesized netlist against the routed netlist
# SCOPE rtl runs the top and unit partitions, which need no layout (ROUTED is
# then not read), and SCOPE layout the last. Each partition is one eqcheck
# job. Only exit 0 of every job passes.
# EQUIV_ONLY, an extended regular expression, runs only the partitions whose
# names match, to repeat one; such a run never passes.
set -u

scope=$1
workdir=$2
synth_dir=$3
routed=$4
file_list=$5
top=$6
build=$7
threads=$8
shift 8
macros=("$@")
budget_s=${EQUIV_WALL_S:-1800}
only=${EQUIV_ONLY:-}

if [[ -z ${FLOW_HOME:-} ]]; then
    echo "eqcheck.sh: FLOW_HOME is not set" >&2
    exit 5
fi
flat=$synth_dir/$top.v
units_netlist=$synth_dir/$top.units.v
inputs=("$flat" "$units_netlist" "$file_list")
case $scope in
    rtl) ;;
    layout) inputs+=("$routed") ;;
    *)
        echo "eqcheck.sh: scope $scope is neither rtl nor layout" >&2
        exit 5
        ;;
esac
for input in "${inputs[@]}"; do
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

# Write one job of a partition against the RTL; the reference holds x where
# the RTL leaves a value free, such as a read past the last entry of a
# six-entry FIFO, and x there may take any value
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
        echo "threads: $threads"
        echo "budget_wall_s: $budget_s"
        echo "report_json: '$name.json'"
        echo "log_file: '$name.log'"
        if [[ $name == layout ]]; then
            echo "mode: strict"
            echo "registers: paired"
        else
            echo "reset: {rst_ni: 0}"
            echo "reset_cycles: 4"
            echo "mode: replace"
            echo "golden_x: dont_care"
            echo "coarse_cells: true"
        fi
    } > "$workdir/$name.yaml"
}

# Run one job in the real folder and take exit 0 alone as a pass
failed=()
skipped=()
summary=$workdir/summary.txt
: > "$summary"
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
    printf "%-36s %-10s %5d s\n" "$name" "$verdict" $(($(date +%s) - start)) | tee -a "$summary"
    if [[ $status -ne 0 ]]; then
        grep -m1 "Verdict" "$workdir/$name.out" | sed 's/^.*Verdict/  verdict/' | cut -c1-300
        failed+=("$name")
    fi
}

# Write the references, the jobs and the plan of the top and unit partitions
prepare_rtl() {
    local units unit box_flags instance module parameters parameter name parameter_flags

    # Reference of the top level with the units as black boxes
    mapfile -t units < <(python3 "$tools_dir/equiv_split.py" units "$units_netlist" "$top")
    if [[ ${#units[@]} -eq 0 ]]; then
        echo "eqcheck.sh: $units_netlist keeps no unit" >&2
        return 5
    fi
    echo "eqcheck.sh: units ${units[*]}"
    box_flags=()
    for unit in "${units[@]}"; do
        box_flags+=(--blackbox "$unit")
    done
    gatesyn ref --top "$top" --modules-apart "${lib_flags[@]}" "${defines[@]}" "${box_flags[@]}" \
        -f "$file_list" -o "$workdir/in/ref_top.v" --findings "$workdir/in/ref_top.findings" \
        > "$workdir/ref_top.log" 2>&1 || { cat "$workdir/ref_top.log"; return 5; }

    # Split the netlist into its top and its units
    python3 "$tools_dir/equiv_split.py" split "$units_netlist" "$workdir/in/ref_top.v" "$top" \
        "$workdir/in" > "$workdir/plan.txt" || return 5
    write_job top "['in/ref_top.v', 'in/ref_top.v.boxes']" \
        "['in/net_top.v', 'in/ref_top.v.boxes']" "$top" "$top"
    if [[ -d $synth_dir/stages ]]; then
        cp -rL "$synth_dir/stages" "$workdir/in/stages"
        echo "hints: ['in/stages']" >> "$workdir/top.yaml"
    fi

    # Reference of each unit instance, with its parameters
    while read -r instance module unit parameters; do
        name=unit_$(echo "$instance" | tr -c 'A-Za-z0-9_\n' '_')
        parameter_flags=()
        for parameter in $parameters; do
            parameter_flags+=(-G "$parameter")
        done
        echo "eqcheck.sh: $name is $module against $unit $parameters"
        gatesyn ref --top "$unit" "${lib_flags[@]}" "${defines[@]}" "${parameter_flags[@]}" \
            -f "$file_list" -o "$workdir/in/ref_$name.v" \
            --findings "$workdir/in/ref_$name.findings" \
            > "$workdir/ref_$name.log" 2>&1 || { cat "$workdir/ref_$name.log"; return 5; }
        write_job "$name" "['in/ref_$name.v', 'in/ref_$name.v.boxes']" \
            "['in/net_${module//\$/_}.v', 'in/ref_$name.v.boxes']" "$unit" "$module"
        echo "$name" >> "$workdir/jobs.txt"
    done < "$workdir/plan.txt"
}

case $scope in
    rtl)
        # Check the top level, then each unit instance
        echo "eqcheck.sh: RTL of $top, $build build, against $(basename "$units_netlist")"
        prepare_rtl || exit 5
        run_job top
        while read -r name; do
            run_job "$name"
        done < "$workdir/jobs.txt"
        ;;
    layout)
        # Check the routed netlist against the netlist that went to layout,
        # register by register
        echo "eqcheck.sh: $(basename "$routed") against $(basename "$flat")"
        cp -L "$flat" "$workdir/in/synth.v"
        cp -L "$routed" "$workdir/in/routed.v"
        write_job layout "['in/synth.v']" "['in/routed.v']" "$top" "$top"
        run_job layout
        ;;
esac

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
