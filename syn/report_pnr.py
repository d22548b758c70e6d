#!/usr/bin/env python3
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    found, name = {}, None
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    if "end" not in found:
        raise ReportError(f"{path} stops before its end marker")
    return found


def value(found, section, key, path, kind=float):
    if section not in found:
        raise ReportError(f"{path} has no section '{section}'")
    for line in found[section]:
        hit = re.match(rf"^{key} (\S+)$", line.strip())
        if hit:
            try:
                return kind(hit.group(1))
            except ValueError:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
    raise ReportError(f"{path}: section '{section}' has no '{key}' line")


def drc_count(logs):
    log = logs / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"missing detailed route log {log}")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text(errors="replace"))
    if not counts:
        raise ReportError(f"{log} reports no violation count")
    return int(counts[-1])


def flow_cost(logs):
    """Wall time summed over the flow's steps, and the largest peak memory of any step."""
    seconds, peak = 0.0, 0
    for log in sorted(logs.glob("[0-9]_*.log")):
        text = log.read_text(errors="replace")
        for stamp, memory in re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", text):
            value = 0.0
            for part in stamp.split(":"):
                value = value * 60 + float(part)
            seconds += value
            peak = max(peak, int(memory))
    if not peak:
        raise ReportError(f"no step time in the logs of {logs}")
    return seconds, peak / 1048576


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: report_pnr.py RUN REPORTS_DIR LOG_DIR")
    run, reports, logs = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    path = reports / "pnr_sta.txt"
    try:
        found = read_sections(path)
        cells = value(found, "design", "cells", path, int)
        macros = value(found, "design", "macros", path, int)
        area = value(found, "design", "core area", path)
        unrouted = value(found, "design", "unrouted nets", path, int)
        slack = {}
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                slack[corner, check] = value(found, f"corner {corner}", check, path)
        drc = drc_count(logs)
        seconds, peak = flow_cost(logs)
    except ReportError as error:
        print(f"pnr {run}: error: {error}")
        return 1

    print(f"make pnr, {run}: cells {cells}, macros {macros}, core area {area:.1f} um2")
    print(f"  setup slack WC {slack['WC', 'setup']:.1f} ps, BC {slack['BC', 'setup']:.1f} ps")
    print(f"  hold slack WC {slack['WC', 'hold']:.1f} ps, BC {slack['BC', 'hold']:.1f} ps")
    print(f"  router DRC violations {drc}, unrouted nets {unrouted}")
    print(f"  flow steps {seconds / 60:.1f} min, peak memory of a step {peak:.1f} GB")
    missed = [f"{check} slack {corner} {s:.1f} ps" for (corner, check), s in slack.items() if s < 0]
    if drc:
        missed.append(f"{drc} DRC violations")
    if unrouted:
        missed.append(f"{unrouted} unrouted nets")
    if missed:
        print("  missed: " + ", ".join(missed))
        return 1
    print("  every net routed, no DRC violation, no negative slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
