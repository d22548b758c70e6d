#!/usr/bin/env bash
set -euo pipefail

root=${CPT_ROOT:?CPT_ROOT must name the repository root}
flow=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}
unit=${CPT_UNIT:?CPT_UNIT must name the unit to lay out}

# a reduced size is a list of top parameters, for example "DEPTH 16 WIDTH 1429"
params=${CPT_PARAMS:-}
run=${CPT_RUN:-$unit}
build=${PNR_BUILD:-${BUILD:-$root/build}/pnr/$run}
export NUM_CORES=${NUM_CORES:-2}
export TMPDIR=/tmp

orfs=(make -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" CPT_UNIT="$unit")
if [ -n "$params" ]; then
  orfs+=(VERILOG_TOP_PARAMS="$params")
fi
# layout settings
# hold is repaired to 20 ps above zero at clock tree synthesis and global routing,
# because the routed wires take a few ps from paths that were repaired to exactly
# zero (an input port to a macro write data pin with its 50 ps hold, in cpt_ret)
orfs+=(HOLD_SLACK_MARGIN=20)

# the reset synchroniser is two flops, so a core sized by utilization leaves no
# room for them between the tap cells, and it gets a fixed floorplan instead
if [ "$unit" = cpt_rst_sync ]; then
  orfs+=(CORE_UTILIZATION= "DIE_AREA=0 0 20 20" "CORE_AREA=2 2 18 18")
fi

# the macro wrappers tie the open mask pins of their macros high, and the flow gives every
# pin its own tie cell beside it. where many macros stand close together, the legalizer
# cannot find a site within its default reach for some of those cells and for some buffers
# of repair, so it may look further
case "$unit" in
  cpt_desc)
    orfs+=("DETAIL_PLACEMENT_ARGS=-max_displacement {2000 400}")
    ;;
esac

# the macro placer spaces the macros of a data bank by twice the halo, and the rows stop
# 2 um from every macro, so at a 2 um halo the channels between them hold no rows. a row
# of macros along the die edge is then 32 um deep, and a buffer that repair puts beside a
# pin near the edge lies beyond the 27 um reach of the legalizer that runs after global
# routing. a 4 um horizontal halo leaves 4 um of rows in every channel, beside the pins.
# the halo blockages are soft, so the legalizer may use those rows
if [ "$unit" = cpt_data_bank ]; then
  orfs+=("MACRO_PLACE_HALO=4 2")
fi

# macro halo of one run, for example CPT_MACRO_HALO="4 2", kept apart from the flow
# settings below because its value holds a space
if [ -n "${CPT_MACRO_HALO:-}" ]; then
  orfs+=("MACRO_PLACE_HALO=$CPT_MACRO_HALO")
fi

# flow settings of one run, for example CORE_UTILIZATION=30
read -r -a flow_args <<<"${CPT_FLOW_ARGS:-}"
orfs+=("${flow_args[@]}")

# PNR_STA_ONLY=1 times a run that is already laid out and lays out nothing
sta_only=${PNR_STA_ONLY:-0}
if [ "$sta_only" != 0 ] && [ "$sta_only" != 1 ]; then
  echo "pnr $run: PNR_STA_ONLY must be 0 or 1, not '$sta_only'" >&2
  exit 1
fi
if [ "$sta_only" = 1 ] && [ ! -d "$build" ]; then
  echo "pnr $run: PNR_STA_ONLY is set but $build does not exist" >&2
  exit 1
fi

mkdir -p "$build"
cd "$build"
flow_status=0
if [ "$sta_only" = 0 ]; then
  "${orfs[@]}" finish >"$build/flow.log" 2>&1 || flow_status=$?
fi

results=$("${orfs[@]}" --no-print-directory print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
reports=$("${orfs[@]}" --no-print-directory print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
logs=$("${orfs[@]}" --no-print-directory print-LOG_DIR | sed -n 's/^LOG_DIR: //p')
if [ "$sta_only" = 1 ] && [ ! -f "$results/6_final.odb" ]; then
  echo "pnr $run: PNR_STA_ONLY is set but $results/6_final.odb does not exist" >&2
  exit 1
fi

# setup, hold, recovery and removal at each corner on the routed design, with its
# extracted parasitics. the flow's run target drops the exit code, so the report reader
# checks the end marker
rm -f "$reports/pnr_sta.txt"
if [ -f "$results/6_final.odb" ]; then
  CPT_PNR_REPORT="$reports/pnr_sta.txt" "${orfs[@]}" RUN_SCRIPT="$root/syn/pnr_sta.tcl" \
    RUN_LOG_NAME_STEM=pnr_sta run >/dev/null 2>&1 || true
fi

report_status=0
python3 "$root/syn/report_pnr.py" "$run" "$reports" "$logs" || report_status=$?
if [ "$flow_status" -ne 0 ] || [ "$report_status" -ne 0 ]; then
  echo "pnr $run: failed (flow $flow_status, report $report_status)" >&2
  exit 1
fi
