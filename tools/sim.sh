#!/usr/bin/env bash
# Simulator hook for the test runner
#
# tools/sim.sh compile WORKDIR TOP FILES_F
# tools/sim.sh run WORKDIR TOP SEED LOG [PLUSARGS...]
#
# The compiled image is kept in WORKDIR/cache, so every test of one folder
# and top after the first reuses it.
set -u

mode=$1
workdir=$2
top=$3
shift 3

# Find the zlib shared object for the reference model
zlib=$(cc -print-file-name=libz.so)
if [[ ! -e $zlib ]]; then
    echo "sim.sh: libz.so not found (install zlib1g-dev)" >&2
    exit 3
fi

case $mode in
    compile)
        files_f=$1
        mkdir -p "$workdir/cache"
        echo "-f $files_f -sv_lib $zlib --top $top" > "$workdir/$top.args"
        poppy sim -f "$files_f" -sv_lib "$zlib" --top "$top" --lint-only
        ;;
    run)
        seed=$1
        log=$2
        shift 2
        if [[ ! -f $workdir/$top.args ]]; then
            echo "sim.sh: $workdir/$top.args missing, compile first" | tee "$log" >&2
            exit 3
        fi
        # Run one test and keep its log
        # shellcheck disable=SC2046
        poppy sim $(cat "$workdir/$top.args") --seed "$seed" --threads 1 \
            --cache "$workdir/cache" "$@" > "$log" 2>&1
        status=$?

        # Treat an error message as a failure even if the exit code missed it
        if grep -q -E '^(ERROR|FATAL|Fatal|Error)[: ]' "$log"; then
            echo "sim.sh: error message in $log" >> "$log"
            [[ $status -eq 0 ]] && status=1
        fi
        exit $status
        ;;
    *)
        echo "sim.sh: unknown mode $mode" >&2
        exit 3
        ;;
esac
