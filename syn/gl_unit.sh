# one unit's netlist among the rtl of the other units, sourced by syn/gl_test.sh and syn/gl_reset.sh.
# gl_unit_sources UNIT PARTS_DIR sets netlist and appends the unit's netlist and the other rtl files to sources
gl_unit_sources() {
  local unit=$1
  local parts=$2
  local own line file

  # GL_SYN_BUILD takes the netlist from the unit runs of another make synth build, renamed as the link
  # renames it, and synth_block.py refuses one whose sources, configuration or constraints differ
  netlist=$build/syn/linked/$unit.v
  if [ -n "${GL_SYN_BUILD:-}" ]; then
    netlist=$parts/$unit.v
    python3 "$root/syn/synth_block.py" --build "$GL_SYN_BUILD" --part "$unit" --out "$netlist"
  fi
  if [ ! -f "$netlist" ]; then
    echo "gl: no netlist $netlist, run make synth first" >&2
    return 1
  fi

  own=$(grep -l "^module $unit\b" "$root"/rtl/*.v "$root"/rtl/common/*.v || true)
  if [ -z "$own" ]; then
    echo "gl: no rtl file defines $unit" >&2
    return 1
  fi
  while read -r line; do
    case $line in
      *.v) file=${line//\$\{CPT_ROOT\}/$root}; [ "$file" = "$own" ] || sources+=("$file") ;;
    esac
  done <"$root/rtl/cpt_top.f"
  sources+=("$netlist")
}
