#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""
import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
BUILD = os.environ.get("MUTANT_BUILD", os.path.join(ROOT, "build", "mutants"))
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]
ACTIVE_ROWS = 30
MAX_WAIVED = 2

UNITS = ["req", "desc", "cube", "aniso", "probe", "addr", "tag", "data", "fmt", "filt", "ret", "axi"]

# the test each unit's mutants run against: its own unit testbench where it has one,
# otherwise the top-level test that leans hardest on it
UNIT_TESTS = {
    "req": "top:test_textures.test_checkerboard_random",
    "desc": "top:test_cache.test_descriptor_miss_back_to_back",
    "cube": "unit:cube",
    "aniso": "top:test_textures.test_lod_controls",
    "probe": "top:test_textures.test_checkerboard_random",
    "addr": "top:test_textures.test_wrap_seams_non_tile_multiple",
    "tag": "unit:tag",
    "data": "top:test_cache.test_cold_footprints_across_tile_corners",
    "fmt": "top:test_constant.test_constant_colour_every_mode",
    "filt": "top:test_textures.test_brick_random",
    "ret": "top:test_perf.test_hit_throughput",
    "axi": "top:test_errors.test_fill_errors",
}
EXTRA_FILES = {"req": ["cpt_fp32_sub.v"], "axi": ["cpt_apb_regs.v"]}
CONTROL_WORDS = re.compile(
    r"valid|ready|credit|count|ptr|pend|state|free|full|empty|busy|stall|wait|first|last|"
    r"alloc|victim|hit|err|inv|rst_n|head|tail|issue|release|accept|\bif\b|case")

# fixed operator list, tried in this order from a start chosen by the line's hash
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bitand_to_bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("drop_not", r"!(?=[a-z_(])", ""),
    ("drop_invert", r"~(?=[a-z_(])", ""),
]

# cheapest build that still runs the row's test with assertions on: modules kept apart so that
# ccache serves every module the mutant does not touch, one compile job per mutant
TOP_BUILD_OPTIONS = ["ASSERT=1", "VERILATOR_OPTS=-fno-inline"]


def unit_files(unit):
    names = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl"))
                   if f.startswith("cpt_%s" % unit) and f.endswith(".v") and "table" not in f)
    if unit == "axi":
        names = [f for f in names if f == "cpt_axi.v"]
    return names + EXTRA_FILES.get(unit, [])


def candidates(units=None):
    rows = []
    for unit in units or UNITS:
        for name in unit_files(unit):
            path = os.path.join("rtl", name)
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().split("\n")
            for number, text in enumerate(lines, 1):
                code = text.split("//")[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "localparam", "parameter",
                                                        "wire [", "reg ", "`", "module", "genvar")):
                    continue
                if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((unit, kind, path, number, text))
    return rows


def mutate(text, key):
    code = text.split("//")[0]
    start = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(OPERATORS)
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return name, text[:match.start()] + replacement + text[match.end():]
    return None, None


def random_source(seed_name, path):
    # shuf reads its randomness from this file, so the draw is repeatable
    with open(path, "wb") as handle:
        block = seed_name.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def shuf(lines, count, source):
    if not lines or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=%s" % source],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def is_removed(row):
    return row["status"].startswith("removed")


def is_waived(row):
    return row["status"].startswith("waived")


def operator_of(row):
    match = re.search(r"\((\w+_to_\w+|drop_\w+)\)", row["status"]) or re.search(r"with (\w+)", row["status"])
    return match.group(1) if match else "operator unknown"


def pick(existing, units, kind, count, seed_name):
    """Draw count new lines of one kind from the given units, never a line already in the table."""
    taken = {(row["file"], row["line"]) for row in existing if not is_removed(row)}
    taken |= {(row["file"], row["old"]) for row in existing}
    pool = [c for c in candidates(units) if c[1] == kind and (c[2], str(c[3])) not in taken
            and (c[2], c[4].strip()) not in taken]
    index = {"%s:%d" % (c[2], c[3]): c for c in pool}
    os.makedirs(BUILD, exist_ok=True)
    source = os.path.join(BUILD, "random_source")
    random_source(seed_name, source)
    rows = []
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    for key in shuf(sorted(index), count, source):
        unit, kind, path, number, text = index[key]
        operator, new = mutate(text, key)
        rows.append({"id": "m%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "old": text.strip(), "new": new.strip(),
                     "test": UNIT_TESTS[unit], "status": "not run yet (%s)" % operator})
        next_id += 1
    return rows


def draw(args):
    existing = read_table()
    units = args.units.split(",") if args.units else None
    added = []
    for kind in ("control", "data"):
        added += pick(existing + added, units, kind, args.count // 2, "%s %s" % (args.seed, kind))
    write_table(existing + added)
    print("drew %d mutants into %s" % (len(added), os.path.relpath(TABLE, ROOT)))
    return 0


def locate(row, root=ROOT):
    """Line number of the row's old text: its own line, else its only occurrence in the file, else None."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = [line.strip() for line in handle.read().split("\n")]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    hits = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return hits[0] if len(hits) == 1 else None


def refresh(args):
    """Follow moved lines, remove rows whose line is gone, and draw one replacement of the same unit and kind for
    every removed row that has none yet."""
    rows = read_table()
    for row in rows:
        if is_removed(row):
            continue
        number = locate(row)
        if number is None:
            row["status"] = "removed: line gone (%s)" % row["status"]
            print("%s: line gone, row removed" % row["id"])
        elif str(number) != row["line"]:
            print("%s: line moved from %s to %d" % (row["id"], row["line"], number))
            row["line"] = str(number)
    added = []
    for row in rows:
        if not is_removed(row) or "replaced by" in row["status"]:
            continue
        new = pick(rows + added, [row["unit"]], row["kind"], 1, "capraia mutants replacement for %s" % row["id"])
        if not new:
            print("%s: no %s line left in %s to draw from" % (row["id"], row["kind"], row["unit"]))
            continue
        row["status"] += ", replaced by %s" % new[0]["id"]
        print("%s: drawn for %s, %s:%s" % (new[0]["id"], row["id"], new[0]["file"], new[0]["line"]))
        added += new
    write_table(rows + added)
    return 0


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def objcache():
    return ["OBJCACHE=ccache"] if shutil.which("ccache") else []


def make_tree(name, row=None):
    tree = os.path.join(BUILD, name)
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(tree, "dv"))
    if row is not None and not apply(row, tree):
        return None
    return tree


def command(test, tree, jobs):
    """Make command, results file and simulator binary for one test, or for several top-level tests joined by |."""
    kind, target = test.split(":")
    if kind == "unit":
        # a unit testbench has a small model, so its own build options are kept
        return ["make", "-C", os.path.join(ROOT, "dv", "units"), "UNITS=%s" % target,
                "UNITS_BUILD=%s" % os.path.join(tree, "units")] + objcache(), \
            os.path.join(tree, "units", "results", "%s.xml" % target), \
            os.path.join(tree, "units", target, "sim_build", "Vtop")
    pairs = [part.split(".") for part in target.split("|")]
    module = " ".join(sorted({pair[0] for pair in pairs}))
    name = "|".join(pair[1] for pair in pairs)
    build = os.path.join(tree, "dv_build")
    # checkers are never mutated and are read from the worktree, so their compiled code is shared
    return ["make", "-C", os.path.join(ROOT, "dv", "tests"), "TESTCASE=%s" % name, "MODULES=%s" % module,
            "DV_BUILD=%s" % build, "CHECKER_DIR=%s" % os.path.join(ROOT, "rtl", "checkers")] \
        + TOP_BUILD_OPTIONS + ["BUILD_JOBS=%d" % jobs] + objcache(), \
        os.path.join(build, "results", "single.xml"), os.path.join(build, "sim_build", "Vtop")


def execute(cmd, tree, log, timeout):
    env = dict(os.environ, CPT_ROOT=tree)
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, env=env, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    return timed_out, time.time() - start


def outcome(results, binary, log, timed_out):
    """(result, detail): killed, survived, no build, timed out or no result."""
    if timed_out:
        return "timed out", "wall-clock limit"
    if not os.path.exists(binary):
        return "no build", "see %s" % os.path.relpath(log, ROOT)
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except (ElementTree.ParseError, OSError):
        return "no result", "no results file, see %s" % os.path.relpath(log, ROOT)
    if not cases:
        return "no result", "no test ran, see %s" % os.path.relpath(log, ROOT)
    failures = [c.find("failure") if c.find("failure") is not None else c.find("error") for c in cases]
    failures = [f for f in failures if f is not None]
    if not failures:
        return "survived", ""
    with open(log) as handle:
        text = handle.read()
    assertion = re.search(r"Assertion failed in (\S+?):", text)
    message = failures[0].get("message", "") or ""
    if assertion:
        return "killed", "assertion %s" % assertion.group(1).replace("cpt_top.", "")
    if "watchdog" in message:
        return "killed", "cycle watchdog"
    return "killed", re.sub(r"\s+", " ", message)[:80] or "test failed"


def synthesis_read(tree, log, timeout):
    """Error of the synthesis front end on the copy, or None when it elaborates."""
    macros = ",".join(os.path.join(tree, "rtl", "sim", name) for name in sorted(os.listdir(os.path.join(tree, "rtl", "sim"))))
    script = "read_slang -f %s --top cpt_top --libfile %s; hierarchy -check -top cpt_top" % (
        os.path.join(tree, "rtl", "cpt_top.f"), macros)
    timed_out, _ = execute(["yosys", "-q", "-l", log, "-p", script], tree, log + ".out", timeout)
    if timed_out:
        return "synthesis read timed out"
    with open(log) as handle:
        text = handle.read()
    if "ERROR" not in text:
        return None
    detail = re.search(r"error: (.*)", text) or re.search(r"ERROR: (.*)", text)
    return detail.group(1).strip()[:100]


def is_equivalent(row):
    return row["status"].startswith("equivalent")


def prove_one(row, timeout):
    """Prove the mutated module equivalent to the original with eqy, both read from the same file list."""
    tree = make_tree(row["id"], row)
    if tree is None:
        return row, "line gone", "old text not at line %s, run make mutants-refresh" % row["line"], 0.0
    top = os.path.splitext(os.path.basename(row["file"]))[0]

    def read(root):
        files = sorted(os.path.join(root, "rtl", name) for name in os.listdir(os.path.join(root, "rtl"))
                       if name.endswith(".v"))
        files += sorted(os.path.join(root, "rtl", "common", name) for name in os.listdir(os.path.join(root, "rtl", "common")))
        return "read_verilog -I %s %s\nprep -top %s\n" % (os.path.join(root, "rtl", "include"), " ".join(files), top)

    config = os.path.join(tree, "equiv.eqy")
    with open(config, "w") as handle:
        handle.write("[gold]\n%s\n[gate]\n%s\n[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 5\n" % (
            read(ROOT), read(tree)))
    log = os.path.join(tree, "eqy.log")
    timed_out, elapsed = execute(["eqy", "--force", "-j", "1", "-d", os.path.join(tree, "eqy"), config], tree, log, timeout)
    with open(log) as handle:
        text = handle.read()
    if timed_out:
        return row, "timed out", "eqy wall-clock limit", elapsed
    if "Successfully proved designs equivalent" in text and "DONE (PASS" in text:
        return row, "equivalent", "proved by eqy on %s" % top, elapsed
    return row, "not proved", "eqy on %s, see %s" % (top, os.path.relpath(log, ROOT)), elapsed


def run_one(row, jobs, timeout):
    if is_equivalent(row):
        return prove_one(row, timeout)
    tree = make_tree(row["id"], row)
    if tree is None:
        return row, "line gone", "old text not at line %s, run make mutants-refresh" % row["line"], 0.0
    # a mutant that the synthesis front end refuses does not build, whatever the simulator makes of it
    start = time.time()
    error = synthesis_read(tree, os.path.join(tree, "yosys.log"), timeout)
    if error:
        return row, "no build", "synthesis read: %s" % error, time.time() - start
    cmd, results, binary = command(row["test"], tree, jobs)
    log = os.path.join(tree, "run.log")
    timed_out, _ = execute(cmd, tree, log, timeout)
    result, detail = outcome(results, binary, log, timed_out)
    return row, result, detail, time.time() - start


def baseline(rows, jobs, timeout):
    """Build the unmutated copy once, which also fills the compiler cache, and check that every row's test passes on it."""
    tree = make_tree("base")
    tests = sorted({row["test"] for row in rows})
    top = "|".join(test.split(":")[1] for test in tests if test.startswith("top:"))
    units = [test for test in tests if test.startswith("unit:")]
    runs = ([("top:" + top)] if top else []) + units
    ok = True
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(runs) or 1) as pool:
        futures = {}
        for test in runs:
            cmd, results, binary = command(test, tree, jobs)
            log = os.path.join(tree, "run_%s.log" % test.split(":")[0])
            futures[pool.submit(execute, cmd, tree, log, timeout)] = (test, results, binary, log)
        for future in concurrent.futures.as_completed(futures):
            test, results, binary, log = futures[future]
            timed_out, elapsed = future.result()
            result, detail = outcome(results, binary, log, timed_out)
            count = len(test.split("|")) if test.startswith("top:") else 1
            print("base: %d %s test%s %s in %.0f s %s" % (count, test.split(":")[0], "s" if count > 1 else "",
                  "pass" if result == "survived" else result, elapsed, "" if result == "survived" else detail),
                  flush=True)
            if test.startswith("top:") and result == "survived":
                ran = {case.get("name") for case in ElementTree.parse(results).getroot().iter("testcase")}
                missing = [name for name in (t.split(".")[1] for t in top.split("|")) if name not in ran]
                if missing:
                    print("base: tests not found: %s" % " ".join(missing))
                    result = "no result"
            ok = ok and result == "survived"
    return ok


def status_text(row, result, detail):
    operator = operator_of(row)
    if result in ("killed", "equivalent"):
        return "%s (%s): %s" % (result, operator, detail)
    return "%s (%s)%s" % (result, operator, ": " + detail if detail else "")


def run(args):
    rows = read_table()
    if not rows:
        print("no mutant table")
        return 1
    active = [row for row in rows if not is_removed(row)]
    waived = [row for row in active if is_waived(row)]
    problems = []
    if len(active) < ACTIVE_ROWS:
        problems.append("table has %d rows in force, %d needed" % (len(active), ACTIVE_ROWS))
    if len(waived) > MAX_WAIVED:
        problems.append("%d rows waived, at most %d allowed" % (len(waived), MAX_WAIVED))
    units = set(args.units.split(",")) if args.units else set(UNITS)
    chosen = [row for row in active if row["unit"] in units and (not args.ids or row["id"] in args.ids.split(","))]
    cores = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 1
    workers = max(1, min(args.jobs or cores, cores))
    deadline = time.time() + args.budget if args.budget else None
    print("mutants: %d rows, %d workers on %d cores%s" % (
        len(chosen), workers, cores, ", budget %d s" % args.budget if args.budget else ""), flush=True)

    if not objcache():
        print("ccache not found, every mutant build compiles the whole model")
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))

    start = time.time()
    if not baseline(chosen, workers, args.timeout):
        problems.append("a row's test fails without any mutant")
    base_time = time.time() - start

    # unit rows are slow, so they start first
    chosen.sort(key=lambda row: (not row["test"].startswith("unit"), row["id"]))
    results = {}
    pending = list(chosen)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        running = set()
        while pending or running:
            while pending and len(running) < workers:
                if deadline and time.time() > deadline:
                    break
                row = pending.pop(0)
                limit = args.timeout if not deadline else max(60, min(args.timeout, deadline - time.time() + 60))
                running.add(pool.submit(run_one, row, 1, limit))
            if not running:
                break
            done, running = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                row, result, detail, elapsed = future.result()
                results[row["id"]] = (result, detail, elapsed)
                print("%s %-5s %-8s %-9s %4.0f s %s" % (row["id"], row["unit"], row["kind"], result, elapsed, detail),
                      flush=True)
    for row in pending:
        results[row["id"]] = ("not run", "budget of %d s spent on %d cores" % (args.budget, cores), 0.0)
        print("%s not run: budget spent" % row["id"])

    counts = {}
    known = []
    for row in chosen:
        result, detail, _ = results[row["id"]]
        counts[result] = counts.get(result, 0) + 1
        if result == "killed":
            new_status = status_text(row, result, detail)
            if is_waived(row):
                print("%s: waived but killed, the waiver can go" % row["id"])
        elif is_waived(row) and result == "survived":
            new_status = row["status"]
        elif result == "equivalent":
            new_status = status_text(row, result, detail)
        elif result == "no build":
            # the row leaves the table, and make mutants-refresh draws its replacement
            new_status = "removed: does not build (%s): %s" % (operator_of(row), detail)
            problems.append("%s does not build" % row["id"])
        elif result == "survived" and row["status"].startswith("survived"):
            # a known survivor, listed with the known issues, fails only when its result changes
            new_status = row["status"]
            known.append(row["id"])
        else:
            new_status = status_text(row, result, detail)
            problems.append("%s %s" % (row["id"], result))
        if args.update:
            row["status"] = new_status
        elif new_status.split(" ")[0] != row["status"].split(" ")[0]:
            problems.append("%s status in the table is '%s', the run gives '%s'" % (
                row["id"], row["status"].split(":")[0], new_status.split(":")[0]))
    if args.update:
        write_table(rows)
    total = time.time() - start
    print("mutants: %s; baseline %.0f s, total %.0f s with %d workers" % (
        ", ".join("%d %s" % (n, k) for k, n in sorted(counts.items())), base_time, total, workers))
    if known:
        print("known survivors, listed as known issues: %s" % " ".join(known))
    for problem in problems:
        print("FAIL: %s" % problem)
    return 1 if problems else 0


def prove(args):
    rows = read_table()
    failed = False
    for row in rows:
        if row["id"] not in args.ids.split(","):
            continue
        _, result, detail, elapsed = prove_one(row, args.timeout)
        print("%s %s in %.0f s: %s" % (row["id"], result, elapsed, detail))
        if result == "equivalent":
            row["status"] = status_text(row, result, detail)
        else:
            failed = True
    write_table(rows)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="capraia mutants first draw")
    draw_parser.add_argument("--units", default="")
    sub.add_parser("refresh")
    prove_parser = sub.add_parser("prove", help="try eqy on surviving rows and mark those proved as equivalent")
    prove_parser.add_argument("--ids", required=True)
    prove_parser.add_argument("--timeout", type=int, default=1200)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=0)
    run_parser.add_argument("--budget", type=int, default=0, help="seconds; rows not started by then fail")
    run_parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per build and test")
    run_parser.add_argument("--update", action="store_true", help="write the results into the status column")
    args = parser.parse_args()
    return {"draw": draw, "refresh": refresh, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
