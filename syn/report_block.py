#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import report  # noqa: E402

TOP = "cpt_top"
PATH_LIMIT = 8


def unit_area(build, unit):
    reports = build / "units" / unit / "reports" / "asap7" / unit / "base"
    report.TOP = unit
    modules = report.parse_stat(reports / "synth_stat.txt")
    return report.totals(modules, unit, {})


def unit_memory(build, unit):
    base = Path("asap7") / unit / "base"
    work = build / "units" / unit
    return report.check_memories(
        work / "logs" / base / "1_2_yosys.log", work / "reports" / base / "synth_memories.txt",
        work / "results" / base / "mem.json", work / "results" / base / "1_1_yosys_canonicalize.rtlil",
        work / "results" / base / "1_2_yosys.v")


def top_area(build):
    stat = build / "top" / "reports" / "asap7" / TOP / "base" / "synth_stat.txt"
    report.TOP = TOP
    modules = report.parse_stat(stat)
    cells = sum(n for cell, n in modules[TOP]["cells"].items() if not cell.startswith("cpt_"))
    macros = sum(n for cell, n in modules[TOP]["cells"].items() if report.MACRO_RE.match(cell))
    return cells, macros


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: report_block.py BUILD_DIR")
    build = Path(sys.argv[1])
    failures = []
    try:
        status = {}
        status_path = build / "status.txt"
        for line in report.read(status_path).splitlines():
            parts = line.split()
            if len(parts) != 2:
                raise report.ReportError(f"{status_path}: cannot parse '{line}'")
            status[parts[0]] = parts[1]
        units = [u for u in status if u != TOP]
        if not units or TOP not in status:
            raise report.ReportError(f"{status_path} names no units or no {TOP}")

        area = {unit: unit_area(build, unit) for unit in units}
        area[TOP] = top_area(build)
        memory = {}
        for unit in units:
            lines, bad = unit_memory(build, unit)
            memory[unit] = lines
            failures.extend(f"{unit}: {b}" for b in bad)

        wc_path = build / "reports" / "sta_wc.txt"
        bc_path = build / "reports" / "sta_bc.txt"
        wc = report.sections(report.read(wc_path), wc_path)
        bc = report.sections(report.read(bc_path), bc_path)
        report.need(wc, "corner wc", wc_path)
        report.need(bc, "corner bc", bc_path)
        setup = report.parse_slack(report.need(wc, "worst setup slack", wc_path), wc_path, "max")
        hold = report.parse_slack(report.need(bc, "worst hold slack", bc_path), bc_path, "min")
        for found, path in ((wc, wc_path), (bc, bc_path)):
            problems = [line.strip() for line in report.need(found, "check_setup", path) if line.strip()]
            if problems:
                raise report.ReportError(f"{path} check_setup: " + "; ".join(problems[:5]))
        paths = report.parse_paths(report.need(wc, "setup paths", wc_path), wc_path)
    except report.ReportError as error:
        print(f"error: {error}")
        return 1

    instance = {}
    for module, inst in re.findall(r"^\s*(cpt_\w+)\s+(u_\w+)\s*\(",
                                   (Path(__file__).resolve().parent.parent / "rtl" / "cpt_top.v").read_text(), re.M):
        instance[inst] = module
    report.UNITS = list(instance)
    by_unit = defaultdict(list)
    for start, end, slack in paths:
        owner = report.owner(start, end)
        by_unit[instance.get(owner, TOP)].append((slack, start, end))
    for group in by_unit.values():
        group.sort()
    if abs(min(p[2] for p in paths) - setup) > 0.05:
        print("error: worst path in the path list disagrees with report_worst_slack")
        return 1

    cells = sum(a[0] for a in area.values())
    macros = sum(a[1] for a in area.values())
    print("make synth: the linked netlist of the whole block, unplaced, 2500 ps clock")
    print(f"  cells {cells}, macros {macros}")
    print(f"  worst setup slack at the WC corner {setup:.1f} ps")
    print(f"  worst hold slack at the BC corner {hold:.1f} ps")
    print()
    print("per unit: cells and macros of the unit's own synthesis, worst setup slack (ps) of its")
    print("endpoints (its output ports count for it) in the linked netlist at the WC corner")
    print(f"{'unit':<13} {'run':<12} {'cells':>8} {'macros':>6} {'slack':>9}  worst path")
    for unit in units + [TOP]:
        group = by_unit.get(unit, [])
        unit_cells, unit_macros = area[unit]
        run = status[unit] if unit != TOP else "top logic"
        if group:
            slack, start, end = group[0]
            print(f"{unit:<13} {run:<12} {unit_cells:>8} {unit_macros:>6} {slack:>9.1f}  {start} -> {end}")
        else:
            print(f"{unit:<13} {run:<12} {unit_cells:>8} {unit_macros:>6} {'none':>9}  no timed endpoint")
    reused = [u for u in units if status[u] == "reused"]
    print(f"reused netlists: {' '.join(reused) if reused else 'none'}")

    print("\nfailing setup paths per unit")
    failing = False
    for unit in units + [TOP]:
        bad = [p for p in by_unit.get(unit, []) if p[0] < 0]
        if bad:
            failing = True
            print(f"  {unit}: {len(bad)} endpoints below 0")
            for slack, start, end in bad[:PATH_LIMIT]:
                print(f"    {slack:9.1f}  {start} -> {end}")
    if not failing:
        print("  none")

    print("\nmemory check per unit")
    for unit in units:
        for line in memory[unit]:
            print(f"  {unit}: {line}")
    for line in failures:
        print(f"  error: {line}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
