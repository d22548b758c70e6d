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
# GL_SYN_BUILD takes one unit's netlist from the unit runs of another make synth build,
# renamed as the link renames it, when the block has not been linked
netlist=$linked/$target.v
if [ -n "${GL_SYN_BUILD:-}" ]; then
  if [ "$target" = cpt_top ]; then
    echo "gl test: GL_SYN_BUILD takes one unit, the whole netlist is read from $linked" >&2
    exit 1
  fi
  netlist=$build/gl/parts/$target.v
  python3 "$root/syn/synth_block.py" --build "$GL_SYN_BUILD" --part "$target" --out "$netlist"
fi
if [ ! -f "$netlist" ]; then
  echo "gl test: no netlist $netlist, run make synth first" >&2
  exit 1
fi

sources=("${models[@]}" "$root"/rtl/sim/*.v)
if [ "$target" = cpt_top ]; then
  for part in "$linked"/*.v; do
    sources+=("$part")
  done
else
  own=$(grep -l "^module $target\b" "$root"/rtl/*.v "$root"/rtl/common/*.v || true)
  if [ -z "$own" ]; then
    echo "gl test: no rtl file defines $target" >&2
    exit 1
  fi
  while read -r line; do
    case $line in
      *.v) file=${line//\$\{CPT_ROOT\}/$root}; [ "$file" = "$own" ] || sources+=("$file") ;;
    esac
  done <"$root/rtl/cpt_top.f"
  sources+=("$netlist")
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
