#!/usr/bin/env python3
"""Apply each deliberate test bug of dv/planted_bugs.tsv to its own copy of the RTL and run its test."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "planted_bugs.tsv")
BUILD = os.environ.get("PLANTED_BUILD", os.path.join(ROOT, "build", "planted"))


def read_table():
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def statement_end(text, start):
    """Index just past the semicolon that ends the statement starting at ``start``, outside parentheses and strings."""
    depth = 0
    position = start
    while position < len(text):
        char = text[position]
        if char == '"':
            position = text.index('"', position + 1)
        elif char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif char == ";" and depth == 0:
            return position + 1
        position += 1
    raise ValueError("statement does not end")


def leave_out(tree, labels):
    """Remove each labelled concurrent assertion from the copy's checkers; None when a label is not found once."""
    checkers = os.path.join(tree, "rtl", "checkers")
    for label in labels:
        pattern = re.compile(r"^[ \t]*%s\s*:\s*assert\s+property\b" % re.escape(label), re.MULTILINE)
        found = []
        for name in sorted(os.listdir(checkers)):
            path = os.path.join(checkers, name)
            with open(path) as handle:
                text = handle.read()
            found += [(path, text, match) for match in pattern.finditer(text)]
        if len(found) != 1:
            return None
        path, text, match = found[0]
        with open(path, "w") as handle:
            handle.write(text[:match.start()] + text[statement_end(text, match.start()):])
    return tree


def make_tree(row):
    tree = os.path.join(BUILD, row["id"])
    shutil.rmtree(os.path.join(tree, "rtl"), ignore_errors=True)
    os.makedirs(tree, exist_ok=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    link = os.path.join(tree, "dv")
    if not os.path.islink(link):
        os.symlink(os.path.join(ROOT, "dv"), link)
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        text = handle.read()
    if text.count(row["old"]) != 1:
        return None
    with open(path, "w") as handle:
        handle.write(text.replace(row["old"], row["new"]))
    labels = [label for label in (row.get("left_out") or "").split(",") if label and label != "-"]
    return leave_out(tree, labels)


def run_test(row, tree, jobs, timeout, make_args):
    """(result, detail): caught, missed, no build or no result."""
    module, name = row["test"].split(".")
    build = os.path.join(tree, "dv_build")
    results = os.path.join(build, "results", "single.xml")
    if os.path.exists(results):
        os.remove(results)
    log = os.path.join(tree, "run.log")
    cmd = ["make", "-C", os.path.join(ROOT, "dv", "tests"), "TESTCASE=%s" % name, "MODULES=%s" % module,
           "DV_BUILD=%s" % build, "CHECKER_DIR=%s" % os.path.join(tree, "rtl", "checkers"), "ASSERT=1",
           "VERILATOR_OPTS=-fno-inline", "BUILD_JOBS=%d" % jobs] + make_args.split()
    # modules are kept apart so that ccache compiles only the changed module again
    if shutil.which("ccache"):
        cmd.append("OBJCACHE=ccache")
    with open(log, "w") as handle:
        try:
            subprocess.run(cmd, env=dict(os.environ, CPT_ROOT=tree), stdout=handle, stderr=subprocess.STDOUT,
                           timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "no result", "wall-clock limit, see %s" % os.path.relpath(log, ROOT)
    if not os.path.exists(os.path.join(build, "sim_build", "Vtop")):
        return "no build", "see %s" % os.path.relpath(log, ROOT)
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except (ElementTree.ParseError, OSError):
        return "no result", "no results file, see %s" % os.path.relpath(log, ROOT)
    if not cases:
        return "no result", "no test ran, see %s" % os.path.relpath(log, ROOT)
    failures = [case.find("failure") if case.find("failure") is not None else case.find("error") for case in cases]
    failures = [failure for failure in failures if failure is not None]
    if not failures:
        return "missed", "the test passed on the copy"
    with open(log) as handle:
        text = handle.read()
    assertion = re.search(r"Assertion failed in (\S+?):", text)
    if assertion:
        return "caught", "assertion %s" % assertion.group(1).replace("cpt_top.", "")
    message = failures[0].get("message", "") or ""
    return "caught", re.sub(r"\s+", " ", message)[:100] or "test failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", default="", help="comma-separated row ids, all rows by default")
    parser.add_argument("--jobs", type=int, default=2, help="Verilator build jobs")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per row")
    parser.add_argument("--make-args", default="", help="further make variables for the build and run, e.g. RTL_COVERAGE=0")
    args = parser.parse_args()

    rows = read_table()
    wanted = [name for name in args.ids.split(",") if name]
    rows = [row for row in rows if not wanted or row["id"] in wanted]
    if not rows:
        print("planted bugs: no rows to run")
        return 1
    status = 0
    for row in rows:
        tree = make_tree(row)
        if tree is None:
            result, detail = "not applied", "old text does not occur exactly once in %s, or a left-out check not once in rtl/checkers" % row["file"]
        else:
            result, detail = run_test(row, tree, args.jobs, args.timeout, args.make_args)
        agrees = result == row["expected"]
        if not agrees:
            status = 1
        print("%-4s %-44s %-8s %s%s" % (row["id"], row["test"], result, detail,
                                         "" if agrees else "  (table expects %s)" % row["expected"]))
    return status


if __name__ == "__main__":
    sys.exit(main())
