#!/usr/bin/env bash
set -euo pipefail

root=${CPT_ROOT:?CPT_ROOT must name the repository root}
flow=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}
build=${BUILD:-$root/build}
linked=$build/syn/linked
cells=$flow/platforms/asap7/verilog/stdcell

# GL_UNIT names one unit whose netlist replaces its rtl, cpt_top runs the whole netlist
target=${GL_UNIT:-cpt_top}
work=$build/gl/test_$target
models=("$cells"/*RVT*.v "$cells/empty.v")
if [ ! -f "${models[0]}" ]; then
  echo "gl test: no asap7 cell models in $cells" >&2
  exit 1
fi
sources=("${models[@]}" "$root"/rtl/sim/*.v)
if [ "$target" = cpt_top ]; then
  if [ -n "${GL_SYN_BUILD:-}" ]; then
    echo "gl test: GL_SYN_BUILD takes one unit, the whole netlist is read from $linked" >&2
    exit 1
  fi
  if [ ! -f "$linked/cpt_top.v" ]; then
    echo "gl test: no netlist $linked/cpt_top.v, run make synth first" >&2
    exit 1
  fi
  for part in "$linked"/*.v; do
    sources+=("$part")
  done
else
  source "$root/syn/gl_unit.sh"
  gl_unit_sources "$target" "$build/gl/parts"
fi

rm -rf "$work"
mkdir -p "$work"
status=0
make -f "$root/syn/gl/Makefile" GL_SOURCES="${sources[*]}" GL_BUILD="$work" >"$work/run.log" 2>&1 || status=$?
tail -5 "$work/run.log"
python3 - "$work/results.xml" "$target" <<'PY'
import sys
import xml.etree.ElementTree as tree
from pathlib import Path
path, target = Path(sys.argv[1]), sys.argv[2]
if not path.is_file():
    sys.exit(f"gl test {target}: no results file, the simulation did not run")
cases = list(tree.parse(path).iter("testcase"))
failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
if not cases or failed:
    sys.exit(f"gl test {target}: {len(cases)} tests, failed {failed}")
print(f"gl test {target}: {len(cases)} tests passed")
PY
exit $status
