#!/usr/bin/env bash
# ASAP7 synthesis and WC and BC timing of one module: synth.sh UNIT [PARAMS]
# SEC_RUN names the run folder when one module is synthesized in several ways.
set -euo pipefail

unit=${1:?usage: synth.sh UNIT [PARAMS]}
params=${2:-}
root=$(pwd)
build=${BUILD:-build}
work=$root/$build/synth/${SEC_RUN:-$unit}

# A failed run removes its results, so that no later target takes its netlist
# for one that passed timing
trap 'status=$?; [ $status -eq 0 ] || rm -rf "$work/results"; exit $status' EXIT
trap 'exit 1' INT TERM

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
    echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts" >&2
    exit 1
fi
if [ ! -f "rtl/$unit.v" ]; then
    echo "synth: rtl/$unit.v not found" >&2
    exit 1
fi

# Parameters
# PARAMS takes yosys chparam style "-set NAME VALUE" or "-set NAME=VALUE".
top_params=()
read -r -a words <<<"$params"
i=0
while [ $i -lt ${#words[@]} ]; do
    if [ "${words[$i]}" != "-set" ]; then
        echo "synth: cannot parse PARAMS near '${words[$i]}'" >&2
        exit 1
    fi
    name=${words[$((i + 1))]:-}
    if [[ $name == *=* ]]; then
        top_params+=("${name%%=*}" "${name#*=}")
        i=$((i + 2))
    else
        top_params+=("$name" "${words[$((i + 2))]:-}")
        i=$((i + 3))
    fi
    if [ -z "${top_params[-1]}" ] || [ -z "${top_params[-2]}" ]; then
        echo "synth: incomplete -set in PARAMS" >&2
        exit 1
    fi
    # slang ignores an override of a parameter that does not exist
    if ! grep -Eq "\bparameter[[:space:]]+${top_params[-2]}\b" "rtl/$unit.v"; then
        echo "synth: $unit has no parameter ${top_params[-2]}" >&2
        exit 1
    fi
done

# A fresh tree each time, because the flow only checks file dates and a
# parameter change alone would not rerun synthesis.
rm -rf "$work"
mkdir -p "$work"

export SEC_ROOT=$root
export SEC_UNIT=$unit
export SEC_TOP_PARAMS="${top_params[*]:-}"
export SEC_REPORT_DIR=$work
export WORK_HOME=$work
export NUM_CORES=${NUM_CORES:-$(nproc)}
orfs=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")

start=$(date +%s)
if ! "${orfs[@]}" synth >"$work/synth.log" 2>&1; then
    tail -n 30 "$work/synth.log" >&2
    echo "synth: synthesis of $unit failed (log: $work/synth.log)" >&2
    exit 1
fi
if ! "${orfs[@]}" run RUN_SCRIPT="$root/syn/report.tcl" RUN_LOG_NAME_STEM=sec_timing \
    >"$work/timing.log" 2>&1; then
    tail -n 30 "$work/timing.log" >&2
    echo "synth: timing report of $unit failed (log: $work/timing.log)" >&2
    exit 1
fi
elapsed=$(($(date +%s) - start))

# Summary
summary=$work/summary.txt
slack=$(awk '$1 == "worst_setup_slack_ps" { print $2 }' "$summary" 2>/dev/null || true)
cells=$(awk '$1 == "cell_count" { print $2 }' "$summary" 2>/dev/null || true)
area=$(awk '$1 == "cell_area_um2" { print $2 }' "$summary" 2>/dev/null || true)
number='^-?[0-9]+(\.[0-9]+)?$'
if ! [[ $slack =~ $number && $cells =~ ^[0-9]+$ && $area =~ $number ]]; then
    echo "synth: no usable timing summary in $summary" >&2
    exit 1
fi
echo "$unit ${SEC_TOP_PARAMS:+($SEC_TOP_PARAMS) }at 2500 ps, worst of WC and BC:" \
    "worst setup slack $slack ps, $cells cells, $area um2, ${elapsed} s" | tee "$work/result.txt"
echo "timing paths: $work/timing.rpt"

# Failing paths are fixed in the RTL, so a negative slack fails the run, down
# to one that rounds to -0.0.
if [[ $slack == -* ]]; then
    echo "synth: $unit has a negative setup slack ($slack ps)" >&2
    exit 1
fi
