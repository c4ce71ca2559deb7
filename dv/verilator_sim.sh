#!/usr/bin/env bash
# Verilator hook for the test runner
#
# dv/verilator_sim.sh compile WORKDIR TOP FILES_F
# dv/verilator_sim.sh run WORKDIR TOP SEED LOG [PLUSARGS...]
#
# VERILATOR_SIM_FLAGS holds the Verilator options and VERILATOR_JOBS the
# compile jobs (both set by the Makefile). When VERILATOR_COVERAGE_DIR is set,
# each run writes its coverage data there as UNIT.TEST.dat, named after the
# work folder and the log.
set -u

mode=$1
workdir=$2
top=$3
shift 3
obj_dir=$workdir/verilator_$top

# Print the words of a file list, following nested lists
expand_list() {
    local word
    local next_is_list=0
    # shellcheck disable=SC2013
    for word in $(sed -e 's|//.*$||' -e 's|^[[:space:]]*#.*$||' "$1"); do
        if [[ $next_is_list -eq 1 ]]; then
            expand_list "$word"
            next_is_list=0
        elif [[ $word == -f || $word == -F ]]; then
            next_is_list=1
        else
            echo "$word"
        fi
    done
}

case $mode in
    compile)
        files_f=$1
        mkdir -p "$obj_dir"
        vltstd=$(verilator --getenv VERILATOR_ROOT)/include/vltstd

        # Compile the DPI C sources as C, because Verilator would build them
        # as C++ and mangle their names
        : > "$obj_dir/sources.f"
        for word in $(expand_list "$files_f"); do
            if [[ $word == *.c ]]; then
                object=$obj_dir/dpi_$(basename "${word%.c}").o
                echo "cc $word"
                cc -O2 -fPIC -I"$vltstd" -I"$(dirname "$word")" -c "$word" -o "$object" || exit 1
                echo "$object" >> "$obj_dir/sources.f"
            else
                echo "$word" >> "$obj_dir/sources.f"
            fi
        done

        # Generate the model and its main program
        start=$(date +%s)
        # shellcheck disable=SC2086
        verilator --cc --exe --main --timing ${VERILATOR_SIM_FLAGS:---assert} \
            -f "$obj_dir/sources.f" --top-module "$top" \
            -Mdir "$obj_dir" -o "V$top" -LDFLAGS -lz || exit 1
        echo "verilator_sim.sh: model generated in $(( $(date +%s) - start )) s"

        # Compile the generated C++ at -O1 and its run-once code at -O0. A
        # file over 4 MB is compiled at -O0 as well. Such a file holds one
        # large test process, into which Verilator has inlined every task it
        # calls, and the compiler would optimize it for far longer than the
        # test runs.
        start=$(date +%s)
        : > "$obj_dir/large_files.mk"
        find "$obj_dir" -maxdepth 1 -name '*.cpp' -size +4M | while read -r file; do
            object=$(basename "${file%.cpp}").o
            echo "$object: override OPT_FAST = -O0"
            echo "$object: override VK_PCH_I_FAST = -include V${top}__pch.h"
        done >> "$obj_dir/large_files.mk"
        make -C "$obj_dir" -f "V$top.mk" -f large_files.mk -s -j "${VERILATOR_JOBS:-2}" \
            OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 || exit 1
        echo "verilator_sim.sh: model compiled in $(( $(date +%s) - start )) s"
        ;;
    run)
        seed=$1
        log=$2
        shift 2
        # Name the coverage file of this run
        coverage_args=()
        if [[ -n ${VERILATOR_COVERAGE_DIR:-} ]]; then
            test_name=$(basename "$log" .log)
            coverage_file=$VERILATOR_COVERAGE_DIR/$(basename "$workdir").$test_name.dat
            rm -f "$coverage_file"
            coverage_args=(+verilator+coverage+file+"$coverage_file")
        fi

        # Pass on the plusargs only. A shared test list can carry options of
        # the other simulator, which the model would not know.
        plusargs=()
        for arg in "$@"; do
            [[ $arg == +* ]] && plusargs+=("$arg")
        done

        # Start every register from a random value drawn from the seed
        "$obj_dir/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
            "${coverage_args[@]}" "${plusargs[@]}" > "$log" 2>&1
        status=$?
        if grep -q -E '(^|\] )%(Error|Fatal)' "$log"; then
            echo "verilator_sim.sh: error message in $log" >> "$log"
            [[ $status -eq 0 ]] && status=1
        fi
        exit $status
        ;;
    *)
        echo "verilator_sim.sh: unknown mode $mode" >&2
        exit 3
        ;;
esac
