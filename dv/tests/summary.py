import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_results(path):
    """(name, status, message) per testcase of one cocotb results file."""
    rows = []
    try:
        root = ElementTree.parse(path).getroot()
    except (ElementTree.ParseError, OSError) as error:
        return [(path.stem, "failed", f"unreadable results: {error}")]
    for case in root.iter("testcase"):
        name = f"{case.get('classname', '')}.{case.get('name', '')}"
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            rows.append((name, "failed", failure.get("message", "") or ""))
        elif case.find("skipped") is not None:
            rows.append((name, "skipped", ""))
        else:
            rows.append((name, "passed", ""))
    return rows


def option(flag):
    if flag in sys.argv:
        return sys.argv[sys.argv.index(flag) + 1].split()
    return []


def main():
    results = Path(sys.argv[1])
    xfail = option("--xfail")
    modules = option("--modules")
    normal, expected = [], []
    for path in sorted(results.glob("*.xml")):
        rows = read_results(path)
        if not rows:
            rows = [(path.stem, "failed", "no test ran")]
        (expected if path.name.startswith("xfail_") else normal).extend(rows)
    for module in modules:
        if not (results / f"{module}.xml").exists():
            normal.append((module, "failed", "no results written (build or simulator failure)"))
    targets = results / "targets.txt"
    if targets.exists():
        for line in targets.read_text().splitlines():
            print(line)
    for name, status, message in normal + expected:
        tag = "xfail " if (name, status, message) in expected else ""
        print(f"{tag}{status:7s} {name} {message}".rstrip())
    if xfail and not expected:
        print(f"expected failures not run: {' '.join(xfail)} (RUN_XFAIL=1 runs them)")
    if expected:
        as_expected = sum(1 for row in expected if row[1] == "failed")
        print(f"expected failures: {as_expected} failed as expected, {len(expected) - as_expected} passed")
    passed = sum(1 for row in normal if row[1] == "passed")
    failed = sum(1 for row in normal if row[1] == "failed")
    skipped = sum(1 for row in normal if row[1] == "skipped")
    if not normal:
        print("no test results found")
        failed = max(failed, 1)
    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    print(line)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
