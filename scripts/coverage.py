#!/usr/bin/env python3
import argparse
import csv
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.tsv")
MISSES = os.path.join(ROOT, "dv", "coverage_misses.tsv")
COVER_CHECKER = os.path.join(ROOT, "rtl", "checkers", "cpt_cover.sv")
TARGET = 90.0

# units by file name, in pipeline order; the shared wrappers and the top level are reported apart
UNITS = ["req", "cube", "desc", "aniso", "probe", "addr", "tag", "data", "fmt", "filt", "ret", "axi"]
UNIT_OF_FILE = {"cpt_fp32_sub.v": "req", "cpt_apb_regs.v": "axi", "cpt_top.v": "top"}


def unit_of(path):
    name = os.path.basename(path)
    if os.path.dirname(path) == "rtl/common":
        return "common"
    if name in UNIT_OF_FILE:
        return UNIT_OF_FILE[name]
    for unit in UNITS:
        if name == "cpt_%s.v" % unit or name.startswith("cpt_%s_" % unit):
            return unit
    return None


def shipped(path):
    return re.fullmatch(r"rtl/(common/)?cpt_\w+\.v", path) is not None


def read_tsv(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def parse_info(path):
    """{file: ({line: count}, {(line, block, branch): count})} from an lcov info file."""
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                name = os.path.relpath(os.path.realpath(line[3:]), ROOT)
                current = files.setdefault(name, ({}, {}))
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                current[0][int(number)] = current[0].get(int(number), 0) + int(count)
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, count = line[5:].split(",")
                key = (int(number), block, branch)
                current[1][key] = current[1].get(key, 0) + (0 if count == "-" else int(count))
    return files


def parse_user_points(path):
    """{name: count} of the cover properties in the cover checker, from a merged coverage file."""
    points = {}
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rsplit("'", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
            if fields.get("t") != "user" or os.path.realpath(fields.get("f", "")) != os.path.realpath(COVER_CHECKER):
                continue
            points[fields["o"]] = points.get(fields["o"], 0) + int(count)
    return points


def declared_points():
    with open(COVER_CHECKER) as handle:
        return re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    args = parser.parse_args()
    out = os.path.join(args.build, "coverage")
    os.makedirs(out, exist_ok=True)
    problems = []

    # every run of the tests writes one coverage file beside its results file
    results = sorted(glob.glob(os.path.join(args.build, "dv", "results*", "*.xml")) +
                     glob.glob(os.path.join(args.build, "units", "results", "*.xml")))
    if not results:
        print("coverage: no test results under %s, run make test first" % os.path.relpath(args.build, ROOT))
        return 1
    sources = [os.path.join(ROOT, path) for path in glob.glob("rtl/**/*", root_dir=ROOT, recursive=True)]
    newest_source = max(os.path.getmtime(path) for path in sources if os.path.isfile(path))
    data = []
    for result in results:
        dat = os.path.splitext(result)[0] + ".dat"
        if not os.path.exists(dat):
            problems.append("no coverage written for %s" % os.path.relpath(result, ROOT))
        elif os.path.getmtime(dat) < newest_source:
            problems.append("%s is older than the RTL" % os.path.relpath(dat, ROOT))
        else:
            data.append(dat)
    if not data:
        print("coverage: no coverage files")
        return 1

    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    for cmd in (["verilator_coverage", "--write", merged] + data,
                ["verilator_coverage", "--write-info", info, merged],
                ["verilator_coverage", "--annotate", os.path.join(out, "annotated"), "--annotate-min", "1", merged]):
        result = subprocess.run(cmd, capture_output=True, text=True)
        if result.returncode != 0:
            print("coverage: %s failed: %s" % (cmd[1], result.stderr.strip()[:400]))
            return 1
    files = {path: counts for path, counts in parse_info(info).items() if shipped(path)}

    # exclusions: a whole file, or the lines whose text matches exactly
    exclusions = read_tsv(EXCLUSIONS)
    for row in exclusions:
        path, match, reason = row["file"], row["lines"], row["reason"]
        if not reason.strip():
            problems.append("exclusion of %s %s has no reason" % (path, match))
        if not os.path.exists(os.path.join(ROOT, path)):
            problems.append("exclusion of %s names no file" % path)
            continue
        if match == "*":
            # the test builds give these files no coverage points at all
            files.pop(path, None)
            continue
        if path not in files:
            problems.append("exclusion of %s matches no covered file" % path)
            continue
        with open(os.path.join(ROOT, path)) as handle:
            numbers = {index + 1 for index, text in enumerate(handle.read().split("\n")) if text.strip() == match}
        lines, branches = files[path]
        hits = numbers & (set(lines) | {key[0] for key in branches})
        if not hits:
            problems.append("exclusion of %s '%s' matches no coverage point" % (path, match))
        for number in hits:
            lines.pop(number, None)
            for key in [key for key in branches if key[0] == number]:
                del branches[key]
    missing = [os.path.relpath(path, ROOT) for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*.v")) +
               glob.glob(os.path.join(ROOT, "rtl", "common", "*.v")))]
    missing = [path for path in missing if path not in files and
               not any(row["file"] == path and row["lines"] == "*" for row in exclusions)]
    if missing:
        # continuous assignments and instances carry no line points
        print("files without line or branch points: %s" % " ".join(os.path.basename(path) for path in missing))

    # sums per unit and for the block
    sums = {}
    uncovered = []
    for path, (lines, branches) in sorted(files.items()):
        unit = unit_of(path)
        if unit is None:
            problems.append("%s belongs to no unit" % path)
            continue
        total = sums.setdefault(unit, [0, 0, 0, 0])
        total[0] += sum(1 for count in lines.values() if count)
        total[1] += len(lines)
        total[2] += sum(1 for count in branches.values() if count)
        total[3] += len(branches)
        uncovered += ["%s:%d" % (path, number) for number, count in sorted(lines.items()) if not count]
    block = [sum(total[i] for total in sums.values()) for i in range(4)]
    with open(os.path.join(out, "uncovered_lines.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")

    listed = {(row["item"], row["kind"]): row for row in read_tsv(MISSES)}
    order = [unit for unit in UNITS + ["common", "top"] if unit in sums]
    print("%-8s %22s %22s" % ("unit", "lines", "branches"))
    misses = []
    for name, total in [(unit, sums[unit]) for unit in order] + [("block", block)]:
        line_pct, branch_pct = percent(total[0], total[1]), percent(total[2], total[3])
        print("%-8s %6d / %6d %6.1f%% %6d / %6d %6.1f%%" % (name, total[0], total[1], line_pct, total[2], total[3],
                                                           branch_pct))
        if line_pct < TARGET:
            misses.append((name, "lines", "%.1f%%" % line_pct))
        if branch_pct < TARGET:
            misses.append((name, "branches", "%.1f%%" % branch_pct))

    points = parse_user_points(merged)
    declared = declared_points()
    if not declared:
        problems.append("no cover points declared in %s" % os.path.relpath(COVER_CHECKER, ROOT))
    print("cover points")
    for name in declared:
        if name not in points:
            problems.append("cover point %s is not in the coverage data" % name)
            continue
        print("  %-40s %10d" % (name, points[name]))
        if points[name] == 0:
            misses.append((name, "cover", "0"))

    for item, kind, figure in misses:
        if (item, kind) in listed:
            print("known miss: %s %s %s (listed: %s)" % (item, kind, figure, listed[(item, kind)]["reason"]))
        else:
            problems.append("%s %s %s, under the target and not in the list of known misses" % (item, kind, figure))
    met = sorted(set(listed) - {(item, kind) for item, kind, _ in misses})
    for item, kind in met:
        print("listed miss now met, its line can go: %s %s" % (item, kind))

    print("annotated sources in %s" % os.path.relpath(os.path.join(out, "annotated"), ROOT))
    for problem in problems:
        print("FAIL: %s" % problem)
    print("coverage: %s" % ("fail" if problems else "pass"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
