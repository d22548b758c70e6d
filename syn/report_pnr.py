#!/usr/bin/env python3
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from report import ReportError, read, sections  # noqa: E402

CORNERS = ("WC", "BC")


def read_sections(path):
    return sections(read(path), path)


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


def reset_checks(found, path):
    """Recovery and removal slack per corner, None where no reset pin is timed."""
    pins = value(found, "reset pins", "pins", path, int)
    raw = value(found, "reset pins", "raw reset pins", path, int)
    untimed = value(found, "reset pins", "untimed pins", path, int)
    names = [line.split(None, 1)[1] for line in found["reset pins"] if line.startswith("untimed ")
             and not line.startswith("untimed pins")]
    timed = pins - raw - untimed
    if min(pins, raw, untimed, timed) < 0:
        raise ReportError(f"{path}: reset pin counts {pins}, {raw} raw, {untimed} untimed do not add up")
    slack = {}
    for check in ("recovery", "removal"):
        for corner in CORNERS:
            text = value(found, check, corner, path, str)
            if text == "none":
                if timed:
                    raise ReportError(f"{path}: no {check} path at {corner} but {timed} reset pins are timed")
                slack[corner, check] = None
                continue
            try:
                slack[corner, check] = float(text)
            except ValueError:
                raise ReportError(f"{path}: cannot parse '{corner} {text}' in section '{check}'")
        sections = [name for name in found if name.startswith(f"worst {check} path")]
        if not sections:
            raise ReportError(f"{path} has no section 'worst {check} path'")
        has_path = any(re.search(r"slack \((MET|VIOLATED)\)", line) for line in found[sections[0]])
        if has_path != any(slack[corner, check] is not None for corner in CORNERS):
            raise ReportError(f"{path}: section '{sections[0]}' does not match the {check} slacks")
    return pins, raw, untimed, names, slack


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
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack[corner, check] = value(found, f"corner {corner}", check, path)
        pins, raw, untimed, untimed_names, reset_slack = reset_checks(found, path)
        drc = drc_count(logs)
        seconds, peak = flow_cost(logs)
    except ReportError as error:
        print(f"pnr {run}: error: {error}")
        return 1

    print(f"make pnr, {run}: cells {cells}, macros {macros}, core area {area:.1f} um2")
    print(f"  setup slack WC {slack['WC', 'setup']:.1f} ps, BC {slack['BC', 'setup']:.1f} ps")
    print(f"  hold slack WC {slack['WC', 'hold']:.1f} ps, BC {slack['BC', 'hold']:.1f} ps")
    timed = pins - raw - untimed
    if timed:
        for check in ("recovery", "removal"):
            print(f"  {check} slack WC {reset_slack['WC', check]:.1f} ps, BC {reset_slack['BC', check]:.1f} ps")
        print(f"  asynchronous reset pins {pins}, timed {timed}, on the raw reset {raw}, untimed {untimed}")
    elif pins and raw == pins:
        print(f"  recovery and removal not timed: every asynchronous reset pin ({pins}) takes the raw "
              "reset of the synchroniser")
    elif pins:
        print(f"  recovery and removal not timed: asynchronous reset pins {pins}, on the raw reset {raw}, "
              f"untimed {untimed}")
    else:
        print("  recovery and removal not timed: the run has no asynchronous reset pin")
    print(f"  router DRC violations {drc}, unrouted nets {unrouted}")
    print(f"  flow steps {seconds / 60:.1f} min, peak memory of a step {peak:.1f} GB")
    missed = [f"{check} slack {corner} {s:.1f} ps" for (corner, check), s in slack.items() if s < 0]
    missed += [f"{check} slack {corner} {s:.1f} ps" for (corner, check), s in reset_slack.items()
               if s is not None and s < 0]
    if untimed:
        shown = ", ".join(untimed_names)
        missed.append(f"asynchronous reset pins without a recovery and removal check at every corner "
                      f"(a false path, or no such arc in the library) {untimed}, first {shown}")
    if drc:
        missed.append(f"{drc} DRC violations")
    if unrouted:
        missed.append(f"{unrouted} unrouted nets")
    if missed:
        print("  missed: " + ", ".join(missed))
        return 1
    checks = "setup, hold, recovery or removal" if timed else "setup or hold"
    print(f"  every net routed, no DRC violation, no negative {checks} slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
