#!/usr/bin/env bash
set -euo pipefail

root=${CPT_ROOT:?CPT_ROOT must name the repository root}
flow=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}
unit=${CPT_UNIT:?CPT_UNIT must name the unit, make synth runs the whole block}
top=$unit
# top parameters of a reduced size, as in make pnr
params=${CPT_PARAMS:-}
run=${CPT_RUN:-$unit}
build=${SYN_BUILD:-${BUILD:-$root/build}/syn-$run}
export NUM_CORES=${NUM_CORES:-2}
export TMPDIR=/tmp

# --checks-only reruns timing and the report on an existing synthesis
checks_only=0
if [ "${1:-}" = "--checks-only" ]; then
  checks_only=1
fi

orfs=(make -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" CPT_UNIT="$unit")
if [ -n "$params" ]; then
  orfs+=(VERILOG_TOP_PARAMS="$params")
fi
flow_var() {
  "${orfs[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"
}

mkdir -p "$build"
cd "$build"
results=$(flow_var RESULTS_DIR)
reports=$(flow_var REPORTS_DIR)
mkdir -p "$reports"
rm -f "$reports"/sta_* "$reports/synth_memories.txt"

# synthesis, always from scratch
synth_status=0
if [ "$checks_only" -eq 0 ]; then
  "${orfs[@]}" clean_synth >/dev/null
  "${orfs[@]}" synth || synth_status=$?
elif [ ! -f "$results/1_synth.odb" ]; then
  synth_status=1
fi

# the flow prints its memory table only when it refuses a memory, so it is
# rerun on the flow's own dump for the report
if [ -f "$results/mem.json" ]; then
  python3 "$flow/scripts/mem_dump.py" --max-bits "$(flow_var SYNTH_MEMORY_MAX_BITS)" \
    "$results/mem.json" >"$reports/synth_memories.txt" || true
fi

# setup at the slow corner, hold at the fast corner
run_sta() {
  CPT_STA_CORNER=$1 \
    CPT_STA_TOP=$top \
    CPT_STA_LIBS=$(flow_var "${1^^}_LIB_FILES") \
    CPT_STA_NETLIST="$results/1_2_yosys.v" \
    CPT_STA_SDC="$root/syn/constraints.sdc" \
    CPT_STA_REPORT="$reports/sta_$1.txt" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$reports/sta_$1.log" 2>&1
}
sta_status=0
if [ "$synth_status" -eq 0 ]; then
  run_sta wc || sta_status=$?
  run_sta bc || sta_status=$?
fi

# the report also explains a failed synthesis, so it runs in every case
report_status=0
python3 "$root/syn/report.py" "$build" "$top" || report_status=$?

if [ "$synth_status" -ne 0 ] || [ "$sta_status" -ne 0 ] || [ "$report_status" -ne 0 ]; then
  echo "synth: failed (flow $synth_status, sta $sta_status, report $report_status)" >&2
  exit 1
fi
