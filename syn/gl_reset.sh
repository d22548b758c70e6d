#!/usr/bin/env bash
set -euo pipefail

root=${CPT_ROOT:?CPT_ROOT must name the repository root}
flow=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}
build=${BUILD:-$root/build}
cells=$flow/platforms/asap7/verilog/stdcell

# GL_UNIT names one unit whose netlist replaces its rtl, cpt_top runs the whole linked netlist
target=${GL_UNIT:-cpt_top}
work=$build/gl/reset_$target
models=("$cells"/*RVT*.v "$cells/empty.v")
if [ ! -f "${models[0]}" ]; then
  echo "gl reset: no asap7 cell models in $cells" >&2
  exit 1
fi

rm -rf "$work"
mkdir -p "$work"
sources=("${models[@]}" "$root"/rtl/sim/*.v)
if [ "$target" = cpt_top ]; then
  # GL_SYN_BUILD takes the linked netlist of another make synth build
  syn_build=${GL_SYN_BUILD:-$build/syn}
  netlist=${GL_NETLIST:-$syn_build/cpt_top_linked.v}
  if [ ! -f "$netlist" ]; then
    echo "gl reset: no netlist at $netlist, run make synth first" >&2
    exit 1
  fi
  # every unit linked in must be of this tree's sources, as for one unit. the top's own
  # logic has no recorded key, and a netlist named by GL_NETLIST is taken as it is
  if [ -z "${GL_NETLIST:-}" ]; then
    python3 - "$root" "$syn_build" <<'PY'
import sys
from pathlib import Path
root, build = Path(sys.argv[1]), Path(sys.argv[2])
sys.path.insert(0, str(root / "syn"))
import synth_block
files, incdirs = synth_block.source_files()
defined, uses = synth_block.module_graph(files)
units = sorted(p.name for p in (build / "units").glob("*") if p.is_dir())
if not units:
    sys.exit(f"gl reset: no unit runs in {build}")
for unit in units:
    done = build / "units" / unit / "source.sha256"
    if not done.is_file() or done.read_text().strip() != synth_block.unit_key(unit, defined, uses, incdirs):
        sys.exit(f"gl reset: the netlist of {unit} in {build} is not of this tree's sources, "
                 "configuration and constraints")
PY
  fi
  sources+=("$netlist")
else
  source "$root/syn/gl_unit.sh"
  gl_unit_sources "$target" "$work"
fi

iverilog -g2012 -I"$root/rtl/include" -o "$work/reset.vvp" -s cpt_gl_reset_tb \
  "${sources[@]}" "$root/syn/gl_reset_tb.v" >"$work/build.log" 2>&1 || {
  tail -20 "$work/build.log" >&2
  echo "gl reset $target: the netlist did not build" >&2
  exit 1
}
status=0
vvp -n "$work/reset.vvp" >"$work/reset.log" 2>&1 || status=$?
cat "$work/reset.log"
if [ "$status" -ne 0 ] || ! grep -q "^gl reset: pass" "$work/reset.log"; then
  echo "gl reset $target: fail" >&2
  exit 1
fi
echo "gl reset $target: pass"
