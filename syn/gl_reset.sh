#!/usr/bin/env bash
set -euo pipefail

root=${CPT_ROOT:?CPT_ROOT must name the repository root}
flow=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}
# GL_SYN_BUILD takes the linked netlist of another make synth build
syn_build=${GL_SYN_BUILD:-${BUILD:-$root/build}/syn}
netlist=${GL_NETLIST:-$syn_build/cpt_top_linked.v}
work=${BUILD:-$root/build}/gl
cells=$flow/platforms/asap7/verilog/stdcell

if [ ! -f "$netlist" ]; then
  echo "gl reset: no netlist at $netlist, run make synth first" >&2
  exit 1
fi
models=("$cells"/*RVT*.v "$cells/empty.v")
if [ ! -f "${models[0]}" ]; then
  echo "gl reset: no asap7 cell models in $cells" >&2
  exit 1
fi

mkdir -p "$work"
iverilog -g2005 -o "$work/reset.vvp" -s cpt_gl_reset_tb \
  "${models[@]}" "$root"/rtl/sim/*.v "$netlist" "$root/syn/gl_reset_tb.v" >"$work/reset_build.log" 2>&1 || {
  tail -20 "$work/reset_build.log" >&2
  echo "gl reset: the netlist did not build" >&2
  exit 1
}
vvp -n "$work/reset.vvp" | tee "$work/reset.log"
grep -q "^gl reset: pass" "$work/reset.log"
