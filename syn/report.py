#!/usr/bin/env python3
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ["u_req", "u_desc", "u_aniso", "u_probe", "u_addr", "u_tag",
         "u_data", "u_fmt", "u_filt", "u_ret", "u_axi"]
TOP = "cpt_top"
MACRO_RE = re.compile(r"^(fakeram|fakeregfile)\w*$")
WRAPPERS = ("cpt_ram_1r1w$",)
FLOP_RE = re.compile(r"^(DFF|SDF|ASYNC_DFF|DHL|DLL)\w*_ASAP7")
PATH_LIMIT = 8


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def sections(text, path):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    if "end" not in found:
        raise ReportError(f"{path} stops before its end marker")
    return found


def need(found, name, path):
    if name not in found:
        raise ReportError(f"{path} has no section '{name}'")
    return found[name]


def unit_module(unit):
    return f"cpt_{unit[2:]}$cpt_top.{unit}"


# cell and macro counts

def parse_stat(path):
    text = read(path)
    modules = {}
    name = None
    mode = None
    for line in text.splitlines():
        head = re.match(r"^=== (.+) ===$", line)
        if head:
            name = head.group(1)
            if name == "design hierarchy":
                break
            modules[name] = {"cells": defaultdict(int), "subs": defaultdict(int)}
            mode = None
            continue
        if name is None:
            continue
        row = re.match(r"^\s+(\d+)\s+(\S+)\s+(-\s+)?(\S.*)$", line)
        if not row:
            continue
        count, item = int(row.group(1)), row.group(4).strip()
        if item in ("cells", "submodules"):
            mode = item
            continue
        if item.startswith("- "):
            mode = None
            continue
        if mode == "cells":
            modules[name]["cells"][item] += count
        elif mode == "submodules":
            modules[name]["subs"][item] += count
    if TOP not in modules:
        raise ReportError(f"{path} has no statistics for {TOP}")
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    if name not in modules:
        raise ReportError(f"stat report has no module {name}")
    cells = 0
    macros = 0
    for cell, count in modules[name]["cells"].items():
        cells += count
        if MACRO_RE.match(cell):
            macros += count
    for sub, count in modules[name]["subs"].items():
        sub_cells, sub_macros = totals(modules, sub, memo)
        cells += count * sub_cells
        macros += count * sub_macros
    memo[name] = (cells, macros)
    return memo[name]


# memory inference

def check_memories(log_path, table_path, mem_json, rtlil_path, netlist_path):
    lines = []
    failures = []
    log = read(log_path)
    refused = "exceeds SYNTH_MEMORY_MAX_BITS" in log

    # the flow's memory table, from the log when it refused a memory, else rerun on mem.json
    if "Memories found in the design:" in log:
        text, source = log, log_path
    else:
        text, source = read(table_path), table_path
    if "Memories found in the design:" not in text:
        raise ReportError(f"{source} has no memory report")
    table = text.split("Memories found in the design:", 1)[1]
    table, _, summary = table.partition("Summary:")
    limit = re.search(r"- SYNTH_MEMORY_MAX_BITS: (\d+)", summary)
    status = re.search(r"- Status: (OK|FAIL)", summary)
    if not limit or not status:
        raise ReportError(f"{source} memory summary has no limit or status line")
    limit = int(limit.group(1))
    rows = 0
    over = []
    for line in table.splitlines()[3:]:
        if not line.strip():
            continue
        cols = [c.strip() for c in line.split("|")]
        if len(cols) != 5 or not cols[0].isdigit() or not cols[1].isdigit():
            raise ReportError(f"{source}: cannot parse memory row '{line}'")
        rows += 1
        if int(cols[0]) * int(cols[1]) > limit:
            over.append(cols)
    lines.append(f"memories inferred and mapped to cells: {rows}, none over {limit} bits"
                 if not over else f"memories inferred: {rows}, limit {limit} bits")
    if over or refused or status.group(1) != "OK":
        detail = []
        if mem_json.is_file():
            data = json.loads(mem_json.read_text())
            for module, info in data["modules"].items():
                for cell in info["cells"].values():
                    if not cell["type"].startswith("$mem"):
                        continue
                    size = int(cell["parameters"]["SIZE"], 2)
                    width = int(cell["parameters"]["WIDTH"], 2)
                    if size * width > limit:
                        memid = cell["parameters"].get("MEMID", "?")
                        src = cell["attributes"].get("src", "?")
                        detail.append(f"{module} {memid} {size}x{width} ({src})")
        for cols in over:
            failures.append(f"array over {limit} bits outside a ram wrapper: {cols[0]}x{cols[1]} in {cols[3]}")
        failures.extend(f"  {d}" for d in detail)
        if refused:
            failures.append("flow refused synthesis on SYNTH_MEMORY_MAX_BITS")
        if status.group(1) != "OK" and not over:
            failures.append(f"memory status {status.group(1)} without a row over the limit")
        return lines, failures

    # every macro sits directly in a project ram wrapper
    rtlil = read(rtlil_path)
    module = None
    placed = 0
    for line in rtlil.splitlines():
        mod = re.match(r"^module \\?(\S+)", line)
        if mod:
            module = mod.group(1)
            continue
        cell = re.match(r"^\s+cell \\?(\S+) \\?(\S+)", line)
        if cell and MACRO_RE.match(cell.group(1)):
            placed += 1
            if not module.startswith(WRAPPERS):
                failures.append(f"macro {cell.group(2)} ({cell.group(1)}) in {module}, not in a ram wrapper")
    lines.append(f"macros in the elaborated design: {placed}, all inside cpt_ram_1r1w"
                 if not failures else f"macros in the elaborated design: {placed}")

    # no register left in flops above the limit, grouped by name per module
    netlist = read(netlist_path)
    groups = defaultdict(int)
    module = None
    for line in netlist.splitlines():
        mod = re.match(r"^module \\?(\S+)\(", line) or re.match(r"^module \\?(\S+)", line)
        if mod:
            module = mod.group(1)
            continue
        inst = re.match(r"^\s+(\S+)\s+(\\\S+|\S+)\s+\($", line)
        if inst and FLOP_RE.match(inst.group(1)):
            name = re.sub(r"\$_\w+_$", "", inst.group(2).lstrip("\\"))
            base = re.sub(r"(\[\d+\])+$", "", name)
            groups[(module, base)] += 1
    if not groups:
        raise ReportError(f"{netlist_path} has no flip-flops to check")
    big = [(m, b, n) for (m, b), n in groups.items() if n > limit]
    for module, base, count in sorted(big):
        failures.append(f"register {base} in {module} keeps {count} bits in flip-flops")
    widest = max(groups.items(), key=lambda item: item[1])
    lines.append(f"widest register in flip-flops: {widest[0][1]} in {widest[0][0]}, {widest[1]} bits")
    return lines, failures


# timing

def parse_slack(lines, path, what):
    for line in lines:
        hit = re.match(rf"^worst slack {what} (\S+)$", line.strip())
        if hit:
            return float(hit.group(1))
    raise ReportError(f"{path} has no 'worst slack {what}' line")


def parse_paths(lines, path):
    paths = []
    started = False
    for line in lines:
        text = line.strip()
        if not text:
            continue
        if text.startswith("Startpoint") or text.startswith("---"):
            started = True
            continue
        if not started:
            continue
        hit = re.match(r"^(\S+) \((.*?)\)\s+(\S+) \((.*?)\)\s+(-?\d+(\.\d+)?)$", text)
        if not hit:
            raise ReportError(f"{path}: cannot parse path line '{text}'")
        paths.append((hit.group(1), hit.group(3), float(hit.group(5))))
    if not paths:
        raise ReportError(f"{path}: no setup paths listed")
    return paths


def owner(start, end):
    for pin in (end, start):
        if "/" in pin:
            head = pin.split("/", 1)[0]
            return head if head in UNITS else "top level"
    return "top level"


def main():
    global TOP, UNITS
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: report.py BUILD_DIR [TOP]")
    build = Path(sys.argv[1])
    # a unit synthesized alone is reported as one row
    if len(sys.argv) == 3 and sys.argv[2] != TOP:
        TOP = sys.argv[2]
        UNITS = []
    tail = Path("asap7") / TOP / "base"
    logs, reports, results = (build / d / tail for d in ("logs", "reports", "results"))
    failures = []

    try:
        mem_lines, mem_failures = check_memories(
            logs / "1_2_yosys.log", reports / "synth_memories.txt", results / "mem.json",
            results / "1_1_yosys_canonicalize.rtlil", results / "1_2_yosys.v")
        failures.extend(mem_failures)
        if not (results / "1_2_yosys.v").is_file():
            print("memory check")
            for line in mem_lines + mem_failures:
                print(f"  {line}")
            raise ReportError("synthesis wrote no netlist")

        modules = parse_stat(reports / "synth_stat.txt")
        memo = {}
        area = {unit: totals(modules, unit_module(unit), memo) for unit in UNITS}
        area[TOP] = totals(modules, TOP, memo)

        wc_path = reports / "sta_wc.txt"
        bc_path = reports / "sta_bc.txt"
        wc = sections(read(wc_path), wc_path)
        bc = sections(read(bc_path), bc_path)
        setup_top = parse_slack(need(wc, "worst setup slack", wc_path), wc_path, "max")
        hold_top = parse_slack(need(bc, "worst hold slack", bc_path), bc_path, "min")
        need(wc, "corner wc", wc_path)
        need(bc, "corner bc", bc_path)
        for found, path in ((wc, wc_path), (bc, bc_path)):
            problems = [line for line in need(found, "check_setup", path) if line.strip()]
            if problems:
                raise ReportError(f"{path} check_setup: " + "; ".join(p.strip() for p in problems[:5]))
        paths = parse_paths(need(wc, "setup paths", wc_path), wc_path)
    except ReportError as error:
        print(f"error: {error}")
        return 1

    by_unit = defaultdict(list)
    for start, end, slack in paths:
        by_unit[owner(start, end)].append((slack, start, end))
    for group in by_unit.values():
        group.sort()
    if abs(min(paths, key=lambda p: p[2])[2] - setup_top) > 0.05:
        print("error: worst path in the path list disagrees with report_worst_slack")
        return 1

    target = "make synth" if UNITS else f"make synth-unit UNIT={TOP}"
    print(f"{target}: cells, macros and worst setup slack (ps) at the WC corner, 2500 ps clock, unplaced")
    print(f"{'unit':<10} {'cells':>8} {'macros':>6} {'slack':>9}  worst path")
    for unit in UNITS + [TOP]:
        cells, macros = area[unit]
        group = by_unit.get(unit, []) if unit != TOP else sorted((p[2], p[0], p[1]) for p in paths)
        if group:
            slack, start, end = group[0]
            print(f"{unit:<10} {cells:>8} {macros:>6} {slack:>9.1f}  {start} -> {end}")
        else:
            print(f"{unit:<10} {cells:>8} {macros:>6} {'none':>9}  no timed endpoint")
    print(f"worst hold slack (ps) at the BC corner for {TOP}: {hold_top:.1f}")

    print("\nfailing setup paths per unit (endpoint unit, or startpoint unit for output ports)")
    failing = False
    for unit in UNITS + ["top level"]:
        bad = [p for p in by_unit.get(unit, []) if p[0] < 0]
        if not bad:
            continue
        failing = True
        print(f"  {unit if UNITS else TOP}: {len(bad)} endpoints below 0")
        for slack, start, end in bad[:PATH_LIMIT]:
            print(f"    {slack:9.1f}  {start} -> {end}")
    if not failing:
        print("  none")

    print("\nmemory check")
    for line in mem_lines:
        print(f"  {line}")
    for line in failures:
        print(f"  error: {line}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
