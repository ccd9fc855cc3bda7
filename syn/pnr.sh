#!/usr/bin/env bash
# ASAP7 layout of one unit through the stock flow: pnr.sh RUN MODULE [NAME=VALUE ...]
set -euo pipefail

run=${1:?usage: pnr.sh RUN MODULE [NAME=VALUE ...]}
unit=${2:?usage: pnr.sh RUN MODULE [NAME=VALUE ...]}
shift 2
root=$(pwd)
work=$root/${BUILD:-build}/pnr/$run
cell_limit=40000

# The old reports go first, because pnr_report.py would pass them after any
# check below fails
rm -rf "$work"

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
    echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts" >&2
    exit 1
fi
if [ ! -f "rtl/$unit.v" ]; then
    echo "pnr: rtl/$unit.v not found" >&2
    exit 1
fi

# Parameters
top_params=()
for word in "$@"; do
    name=${word%%=*}
    value=${word#*=}
    if [ "$name" = "$word" ] || [ -z "$name" ] || [ -z "$value" ]; then
        echo "pnr: cannot parse parameter '$word'" >&2
        exit 1
    fi
    # slang ignores an override of a parameter that does not exist
    if ! grep -Eq "\bparameter[[:space:]]+$name\b" "rtl/$unit.v"; then
        echo "pnr: $unit has no parameter $name" >&2
        exit 1
    fi
    top_params+=("$name" "$value")
done

mkdir -p "$work"

export SEC_ROOT=$root
export SEC_UNIT=$unit
export SEC_TOP_PARAMS="${top_params[*]:-}"
export WORK_HOME=$work
export SEC_CORE_UTILIZATION=${PNR_UTIL:-}
# Four cores, because the machine is shared while a layout runs
export NUM_CORES=${PNR_CORES:-4}
# abc hangs on a long TMPDIR
export TMPDIR=/tmp
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")
log=$work/flow.log
stat=$work/reports/asap7/$unit/base/synth_stat.txt

start=$(date +%s)
echo "pnr: $run ($unit${SEC_TOP_PARAMS:+, $SEC_TOP_PARAMS}${PNR_UTIL:+, ${PNR_UTIL}% utilization}) in $work"
if ! "${orfs[@]}" synth >"$log" 2>&1; then
    tail -n 20 "$log" >&2
    echo "pnr: synthesis of $run failed (log: $log)" >&2
    exit 1
fi

# A unit past the limit would not finish in the time a layout has here
cells=$(awk '$NF == "cells" { print $1 }' "$stat" 2>/dev/null | tail -n 1 || true)
if ! [[ $cells =~ ^[0-9]+$ ]]; then
    echo "pnr: no cell count in $stat" >&2
    exit 1
fi
echo "pnr: $run synthesized to $cells cells"
if [ "$cells" -ge $cell_limit ]; then
    echo "pnr: $run has $cells cells, the limit is $cell_limit" >&2
    exit 1
fi

if ! "${orfs[@]}" finish >>"$log" 2>&1; then
    tail -n 20 "$log" >&2
    echo "pnr: layout of $run failed (log: $log)" >&2
    exit 1
fi
if ! "${orfs[@]}" run RUN_SCRIPT="$root/syn/pnr_signoff.tcl" RUN_LOG_NAME_STEM=sec_signoff \
    >>"$log" 2>&1; then
    tail -n 20 "$log" >&2
    echo "pnr: signoff timing of $run failed (log: $log)" >&2
    exit 1
fi
echo "pnr: $run done in $(($(date +%s) - start)) s"
