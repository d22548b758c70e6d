#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""
import argparse
import concurrent.futures
import contextlib
import csv
import fcntl
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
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

# cheapest build that still runs the row's test with assertions on: modules kept apart, and no
# dataflow pass to renumber temporaries across them, so that ccache serves every module the
# mutant does not touch, one compile job per mutant
TOP_BUILD_OPTIONS = ["ASSERT=1", "RTL_COVERAGE=0", "VERILATOR_OPTS=-fno-inline -fno-dfg"]

# hang guard of a row: GUARD_FACTOR times its own test in the test step of the same run (make test), or
# on the unmutated copy when the test step has no result for it, at least GUARD_FLOOR seconds; a proof
# has no unmutated run to time and gets PROOF_GUARD, which the nine tasks of fill_columns_reset need,
# two at a time, on a loaded machine
GUARD_FACTOR = 4
GUARD_FLOOR = 600
PROOF_GUARD = 5400
PROOF_JOBS = int(os.environ.get("MUTANT_PROOF_JOBS", "2"))

# the build of a mutated copy recompiles the mutated unit, which the compiler cache cannot serve, so its
# guard is never below the time of an uncached build on two cores
BUILD_GUARD_FLOOR = 3600

# results of the test step, written by make test-top and make test-units
TEST_STEP_RESULTS = {"top": os.path.join(ROOT, "build", "dv", "results"),
                     "unit": os.path.join(ROOT, "build", "units", "results")}

# files that a change of the table or of a proof leaves the test step's results valid against
NOT_TEST_INPUTS = [os.path.join("dv", "mutants.tsv"), os.path.join("dv", "mutant_proofs")]


class Cores:
    """Cores taken by the steps that run at once. Every build, test and proof holds as many as it runs jobs,
    so that the steps of the run never ask for more cores than the run has."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def hold(self, count):
        count = min(count, self.total)
        with self.condition:
            self.condition.wait_for(lambda: self.free >= count)
            self.free -= count
        try:
            yield
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


# set by run; the prove command runs one proof at a time and takes no account of cores
CORES = None


def cores_held(count):
    return CORES.hold(count) if CORES else contextlib.nullcontext()


def generated(path):
    # constant tables written by a generator are not hand-written logic
    with open(path) as handle:
        return handle.readline().startswith("// generated by")


def unit_files(unit):
    names = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl"))
                   if f.startswith("cpt_%s" % unit) and f.endswith(".v") and "table" not in f
                   and not generated(os.path.join(ROOT, "rtl", f)))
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


def changed_units():
    """(revision, units) where a unit's hand-written files differ between the last commit of the table and the
    worktree, or None when git cannot say."""
    try:
        base = subprocess.run(["git", "log", "-1", "--format=%H", "--", TABLE], cwd=ROOT, capture_output=True,
                              text=True, check=True).stdout.strip()
        names = subprocess.run(["git", "diff", "--name-only", base, "--", "rtl"], cwd=ROOT, capture_output=True,
                               text=True, check=True).stdout.split()
    except (OSError, subprocess.CalledProcessError):
        return None
    if not base:
        return None
    return base, [unit for unit in UNITS if any(os.path.join("rtl", name) in names for name in unit_files(unit))]


def refresh(args):
    """Follow moved lines, remove rows whose line is gone, draw one replacement of the same unit and kind for
    every removed row that has none yet, and draw one control and one data row for every unit whose files changed
    since the table was last committed."""
    changed = changed_units()
    if changed is None:
        print("git cannot tell which units changed since the table was last committed")
        return 1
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
    base, units = changed
    for unit in units:
        # the seed names the first row it draws, so every draw is repeatable and its own
        first = max(int(row["id"][1:]) for row in rows + added) + 1
        for kind in ("control", "data"):
            new = pick(rows + added, [unit], kind, 1, "capraia mutants refresh %s %s m%02d" % (unit, kind, first))
            if not new:
                print("%s: no %s line left to draw from" % (unit, kind))
                continue
            print("%s: drawn for %s, changed since %s, %s:%s" % (new[0]["id"], unit, base[:10], new[0]["file"],
                                                                new[0]["line"]))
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


def command(test, tree, jobs, results_dir=None):
    """Make command, results file and simulator binary for one test, or for several top-level tests joined by |."""
    kind, target = test.split(":")
    if kind == "unit":
        # a unit testbench has a small model, so its own build options are kept; unit:tag.test_a|test_b runs
        # only the named test cases
        unit, _, cases = target.partition(".")
        results = results_dir or os.path.join(tree, "units", "results")
        return ["make", "-C", os.path.join(ROOT, "dv", "units"), "UNITS=%s" % unit, "RTL_COVERAGE=0",
                "UNITS_BUILD=%s" % os.path.join(tree, "units"), "RESULTS=%s" % results, "BUILD_ARGS=-j %d" % jobs] \
            + (["FILTER=\\.(%s)\\b" % cases] if cases else []) + objcache(), \
            os.path.join(results, "%s.xml" % unit), os.path.join(tree, "units", unit, "sim_build", "Vtop")
    pairs = [part.split(".") for part in target.split("|")]
    module = " ".join(sorted({pair[0] for pair in pairs}))
    name = "|".join(pair[1] for pair in pairs)
    build = os.path.join(tree, "dv_build")
    results = results_dir or os.path.join(build, "results")
    # checkers are never mutated and are read from the worktree, so their compiled code is shared
    return ["make", "-C", os.path.join(ROOT, "dv", "tests"), "TESTCASE=%s" % name, "MODULES=%s" % module,
            "DV_BUILD=%s" % build, "RESULTS=%s" % results, "CHECKER_DIR=%s" % os.path.join(ROOT, "rtl", "checkers")] \
        + TOP_BUILD_OPTIONS + ["BUILD_JOBS=%d" % jobs] + objcache(), \
        os.path.join(results, "single.xml"), os.path.join(build, "sim_build", "Vtop")


def top_build(tree, jobs):
    """Make command that only builds the top-level model of a copy."""
    return ["make", "-C", os.path.join(ROOT, "dv", "tests"), "build", "DV_BUILD=%s" % os.path.join(tree, "dv_build"),
            "CHECKER_DIR=%s" % os.path.join(ROOT, "rtl", "checkers")] + TOP_BUILD_OPTIONS \
        + ["BUILD_JOBS=%d" % jobs] + objcache()


def unit_build(test, tree, jobs):
    """Make command that only builds the model of a unit testbench in a copy, with the options of its test run."""
    unit = test.split(":")[1].split(".")[0]
    build = os.path.join(tree, "units", unit)
    return ["make", "-C", os.path.join(ROOT, "dv", "units", unit), "UNIT_BUILD=%s" % build, "RTL_COVERAGE=0",
            "BUILD_ARGS=-j %d" % jobs, os.path.join(build, "sim_build", "Vtop")] + objcache()


def execute(cmd, tree, log, timeout, cwd=None):
    env = dict(os.environ, CPT_ROOT=tree)
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, env=env, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True,
                                   cwd=cwd)
        try:
            process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    return timed_out, time.time() - start


def outcome(results, binary, log, timed_out, guard=None):
    """(result, detail): killed, survived, no build, timed out or no result."""
    if timed_out:
        return "timed out", "hang guard of %.0f s reached" % guard if guard else "hang guard reached"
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
    # a double quote would have the status field quoted in the table
    return "killed", re.sub(r"\s+", " ", message).replace('"', "'")[:80] or "test failed"


def synthesis_read(tree, log, timeout, top="cpt_top"):
    """Error of the synthesis front end on the copy, or None when it elaborates. A unit is instantiated in cpt_top
    without parameters, so a mutated unit is elaborated on its own as the top."""
    macros = ",".join(os.path.join(tree, "rtl", "sim", name) for name in sorted(os.listdir(os.path.join(tree, "rtl", "sim"))))
    script = "read_slang -f %s --top %s --libfile %s; hierarchy -check -top %s" % (
        os.path.join(tree, "rtl", "cpt_top.f"), top, macros, top)
    timed_out, _ = execute(["yosys", "-q", "-l", log, "-p", script], tree, log + ".out", timeout)
    if timed_out:
        return "timed out"
    with open(log) as handle:
        text = handle.read()
    if "ERROR" not in text:
        return None
    detail = re.search(r"error: (.*)", text) or re.search(r"ERROR: (.*)", text)
    return detail.group(1).strip()[:100]


def is_equivalent(row):
    return row["status"].startswith("equivalent")


def is_proof(row):
    return is_equivalent(row) or row["test"].startswith(("eqy:", "sby:"))


PROOF_TOPS = os.path.join(ROOT, "dv", "mutant_proofs")

# a proved row is not proved again while its inputs match the record of the run that proved it: the
# files the proof reads as they stand in its work directory (the mutated copy included), its
# configuration and the tool versions. The nine tasks of fill_columns_reset alone take over an hour
# of solver time, which would take the CI run on two cores past its 120 minutes
RECORDS = os.path.join(PROOF_TOPS, "records.tsv")
RECORD_FIELDS = ["id", "key", "seconds"]
RECORD_TITLE = "# written by scripts/mutants.py: the proofs that passed, keyed on their inputs\n"
TOOLS = [["yosys", "-V"], ["sby", "--version"], ["eqy", "--version"], ["yices-smt2", "--version"],
         ["bitwuzla", "--version"]]
RECORDS_LOCK = threading.Lock()
SOLVERS = {"yices": ["yices-smt2", "--version"], "bitwuzla": ["bitwuzla", "--version"],
           "boolector": ["boolector", "--version"], "z3": ["z3", "--version"]}


def proof_setup(row):
    """(top, wrapper file or None, outputs kept or None, description) of a row's eqy proof.

    eqy:cpt_x proves a unit or a proof top of dv/mutant_proofs whole; eqy:cpt_x/a,b cuts the top at its flip-flops
    and RAM instances and proves only the named outputs as functions of the register and RAM outputs. A row
    marked equivalent whose test is a simulation test is proved on the module of its own file."""
    if not row["test"].startswith("eqy:"):
        top = os.path.splitext(os.path.basename(row["file"]))[0]
        return top, None, None, "eqy on %s" % top
    top, _, outputs = row["test"][len("eqy:"):].partition("/")
    wrapper = os.path.join(PROOF_TOPS, "%s.v" % top)
    wrapper = wrapper if os.path.exists(wrapper) else None
    if outputs:
        return top, wrapper, outputs.split(","), "eqy on %s cut at its flip-flops and RAM instances, outputs %s" % (
            top, " ".join(outputs.split(",")))
    return top, wrapper, None, "eqy on %s" % top


def gate_module(match):
    return "gate_" + match.group(0)


def read_records():
    if not os.path.exists(RECORDS):
        return {}
    with open(RECORDS) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return {record["id"]: record for record in csv.DictReader(lines, delimiter="\t")}


def write_record(row, key, seconds):
    # the lock file keeps two runs of the script from losing each other's records
    with RECORDS_LOCK, open(RECORDS + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        records = read_records()
        if records.get(row["id"], {}).get("key") == key:
            return
        records[row["id"]] = {"id": row["id"], "key": key, "seconds": "%.0f" % seconds}
        # readers take no lock, so the file is replaced whole and never seen half written
        with open(RECORDS + ".new", "w") as handle:
            handle.write(RECORD_TITLE)
            writer = csv.DictWriter(handle, fieldnames=RECORD_FIELDS, delimiter="\t", lineterminator="\n")
            writer.writeheader()
            for name in sorted(records, key=lambda name: int(name[1:])):
                writer.writerow(records[name])
        os.replace(RECORDS + ".new", RECORDS)


def sby_inputs(config):
    """(names of every [files] entry, parsed as sby parses them, version commands of solvers that TOOLS leaves out)
    of a sby configuration. The names are None where the proof could read a file that the key leaves out (a path in
    an entry or a script line, a destination name or a task prefix in [files]), and the commands are None for an
    engine whose solver has no version command here."""
    names = []
    solvers = []
    section = None
    for line in config.split("\n"):
        header = re.match(r"^\s*\[(.*)\]\s*$", line)
        if header:
            section = header.group(1).split()[0] if header.group(1).split() else ""
            continue
        text = re.sub(r"\s*(\s#.*)?$", "", line).strip()
        if not text or text.startswith("#"):
            continue
        if section == "files":
            if names is not None and re.search(r"[\s/:$~]", text):
                names = None
            elif names is not None:
                names.append(text)
        elif section == "script" and "/" in text:
            names = None
        elif section == "engines" and solvers is not None:
            # smtbmc without a solver runs yices
            words = [word for word in text.split(":")[-1].split() if not word.startswith("-")]
            solver = words[1] if words[0] == "smtbmc" and len(words) > 1 else "yices" if words[0] == "smtbmc" else None
            if solver not in SOLVERS:
                solvers = None
            elif SOLVERS[solver] not in TOOLS + solvers:
                solvers.append(SOLVERS[solver])
    return names, solvers


def tool_versions(extra=()):
    """Version lines of the proof tools. A tool that cannot report one fails the key, so no record can match."""
    lines = []
    for cmd in TOOLS + list(extra):
        try:
            text = subprocess.run(cmd, capture_output=True, text=True, timeout=60).stdout.strip()
        except (OSError, subprocess.TimeoutExpired):
            return None
        if not text:
            return None
        lines.append(text.splitlines()[0])
    return "\n".join(lines)


def proof_key(row, config, files, solvers=()):
    """Hash of a proof's inputs: the row, its configuration text, every file it reads and the tool versions."""
    if solvers is None:
        return None
    versions = tool_versions(solvers)
    if versions is None:
        return None
    digest = hashlib.sha256()
    for part in [versions] + [row[field] for field in ("file", "line", "old", "new", "test")] + [config]:
        digest.update(part.encode() + b"\0")
    for name, path in sorted(files):
        with open(path, "rb") as handle:
            digest.update(name.encode() + b"\0" + hashlib.sha256(handle.read()).digest())
    return digest.hexdigest()


def recorded(row, key):
    """Seconds of the recorded run whose inputs match key, or None."""
    record = read_records().get(row["id"])
    if key is None or record is None or record["key"] != key:
        return None
    return float(record["seconds"])


def prove_sby(row, tree, timeout, use_records=True, record=True):
    """Run the row's miter of dv/mutant_proofs with SymbiYosys. The proof directory holds the original sources
    under their own names and the mutated copy's sources with every module renamed gate_cpt_*, so that the miter
    instantiates both side by side."""
    name = row["test"][len("sby:"):]
    work = os.path.join(tree, "proof")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", os.path.join("rtl", "include"), os.path.join("rtl", "common"), os.path.join("rtl", "sim")):
        for entry in sorted(os.listdir(os.path.join(ROOT, folder))):
            if entry.endswith((".v", ".vh")):
                shutil.copy(os.path.join(ROOT, folder, entry), work)
    # the macro models keep their names, so both copies share them
    for folder in ("rtl", os.path.join("rtl", "common")):
        for entry in sorted(os.listdir(os.path.join(tree, folder))):
            if entry.endswith(".v"):
                with open(os.path.join(tree, folder, entry)) as handle:
                    text = re.sub(r"\bcpt_\w+\b(?!\.vh)", gate_module, handle.read())
                with open(os.path.join(work, "gate_" + entry), "w") as handle:
                    handle.write(text)
    # a miter file may hold several proof tops, one per task, and every proof top is copied
    shutil.copy(os.path.join(PROOF_TOPS, name + ".sby"), work)
    for entry in sorted(os.listdir(PROOF_TOPS)):
        if entry.endswith(".sv"):
            shutil.copy(os.path.join(PROOF_TOPS, entry), work)
    with open(os.path.join(work, name + ".sby")) as handle:
        config = handle.read()
    # every task of the file must pass, and the first comment line says what is compared
    tasks = re.search(r"^\[tasks\]\n((?:\w+\n)+)", config, re.M)
    expected = len(tasks.group(1).split()) if tasks else 1
    comment = re.search(r"^# (.*)", config, re.M)
    description = "sby miter %s of dv/mutant_proofs%s" % (name, " (%s)" % comment.group(1) if comment else "")
    # sby copies only the files of its [files] sections, so those are what the proof reads
    names, solvers = sby_inputs(config)
    if names is None:
        return row, "no result", "%s names a path, or a destination or task prefix in [files]" % description, 0.0
    missing = [entry for entry in names if not os.path.isfile(os.path.join(work, entry))]
    included = set()
    for entry in names:
        with open(os.path.join(work, entry)) as handle:
            included.update(re.findall(r'`include\s+"([^"]*)"', handle.read()))
    missing += sorted(included - set(names))
    if not names or missing:
        return row, "no result", "%s lists no file, or a file or include that is not there: %s" % (
            description, " ".join(missing)), 0.0
    key = proof_key(row, config, [(entry, os.path.join(work, entry)) for entry in names], solvers)
    seconds = recorded(row, key) if use_records else None
    if seconds is not None:
        return row, "equivalent", "proved by %s" % description, 0.0, seconds
    log = os.path.join(tree, "sby.log")
    with cores_held(PROOF_JOBS):
        timed_out, elapsed = execute(["sby", "-j", str(PROOF_JOBS), "-f", name + ".sby"], tree, log, timeout, work)
    with open(log) as handle:
        results = re.findall(r"DONE \((\w+)", handle.read())
    if timed_out:
        return row, "timed out", "sby reached the hang guard of %.0f s" % timeout, elapsed
    if len(results) == expected and all(result == "PASS" for result in results):
        # a source changed while the proof ran leaves no record, because the proof may have read either text
        if record and key is not None and key == proof_key(
                row, config, [(entry, os.path.join(work, entry)) for entry in names], solvers):
            write_record(row, key, elapsed)
        return row, "equivalent", "proved by %s" % description, elapsed
    if "FAIL" in results:
        return row, "not proved", "%s fails, see %s" % (description, os.path.relpath(log, ROOT)), elapsed
    return row, "no result", "%s gave %s of %d results, see %s" % (
        description, " ".join(results) or "none", expected, os.path.relpath(log, ROOT)), elapsed


def prove_one(row, timeout, use_records=True, record=True, name=None):
    """Prove a row in its own copy, which no other run may use meanwhile, because make_tree clears it and a log
    read from a cleared copy could be another run's."""
    name = name or row["id"]
    os.makedirs(BUILD, exist_ok=True)
    with open(os.path.join(BUILD, name + ".lock"), "w") as lock:
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            return row, "no result", "another run is proving in %s" % os.path.relpath(os.path.join(BUILD, name), ROOT), 0.0
        return prove_copy(row, name, timeout, use_records, record)


def prove_copy(row, name, timeout, use_records, record):
    """Prove the mutated copy equivalent to the original with eqy, both read from the same file list, or with the
    row's own SymbiYosys miter. A result that comes from the record of an earlier run has the seconds of that run
    as a fifth item. record=False leaves the records as they are, for a trial miter that is not the row's own."""
    tree = make_tree(name, row)
    if tree is None:
        return row, "line gone", "old text not at line %s, run make mutants-refresh" % row["line"], 0.0
    if row["test"].startswith("sby:"):
        return prove_sby(row, tree, timeout, use_records, record)
    top, wrapper, outputs, description = proof_setup(row)

    read_files = []

    def read(root):
        files = sorted(os.path.join(root, "rtl", name) for name in os.listdir(os.path.join(root, "rtl"))
                       if name.endswith(".v"))
        files += sorted(os.path.join(root, "rtl", "common", name) for name in os.listdir(os.path.join(root, "rtl", "common")))
        files += [wrapper] if wrapper else []
        # the macro models stand as black boxes, so a proof never looks inside a RAM
        macros = sorted(os.path.join(root, "rtl", "sim", name) for name in os.listdir(os.path.join(root, "rtl", "sim")))
        include = os.path.join(root, "rtl", "include")
        label = "gold" if root == ROOT else "gate"
        for path in files + macros + sorted(os.path.join(include, name) for name in os.listdir(include)):
            entry = os.path.relpath(path, ROOT if path == wrapper else root)
            read_files.append(("%s:%s" % (label, entry), path))
        script = "read_verilog -lib %s\nread_verilog -I %s %s\nprep -top %s\n" % (
            " ".join(macros), include, " ".join(files), top)
        if outputs:
            # every register becomes an input and an output, and only the named outputs and their cones stay
            script += "flatten\nexpose -evert-dff\nselect -set others o:* %s %%d\ndelete -port @others\nopt_clean\n" % (
                " ".join("o:%s" % name for name in outputs))
        return script

    config = os.path.join(tree, "equiv.eqy")
    # the sat strategy takes no memory, so a partition with a constant table goes to sby
    text = ("[gold]\n%s\n[gate]\n%s\n[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 5\n\n"
            "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n" % (read(ROOT), read(tree)))
    with open(config, "w") as handle:
        handle.write(text)
    # the key reads the configuration with the two trees' paths taken out, so that it holds in any clone
    config_key = text.replace(tree, "<gate>").replace(ROOT, "<gold>")
    key = proof_key(row, config_key, read_files)
    seconds = recorded(row, key) if use_records else None
    if seconds is not None:
        return row, "equivalent", "proved by %s" % description, 0.0, seconds
    log = os.path.join(tree, "eqy.log")
    with cores_held(1):
        timed_out, elapsed = execute(["eqy", "--force", "-j", "1", "-d", os.path.join(tree, "eqy"), config], tree, log,
                                     timeout)
    with open(log) as handle:
        text = handle.read()
    if timed_out:
        return row, "timed out", "eqy reached the hang guard of %.0f s" % timeout, elapsed
    if "Successfully proved designs equivalent" in text and "DONE (PASS" in text:
        if record and key is not None and key == proof_key(row, config_key, read_files):
            write_record(row, key, elapsed)
        return row, "equivalent", "proved by %s" % description, elapsed
    return row, "not proved", "%s, see %s" % (description, os.path.relpath(log, ROOT)), elapsed


def prune_tree(name):
    """Removes a row's copy once its result is in, all but the logs at its top, so that the run holds the models of
    the rows in progress only and not of every row (a top-level model takes about a gigabyte)."""
    tree = os.path.join(BUILD, name)
    if not os.path.isdir(tree):
        return
    for entry in os.listdir(tree):
        path = os.path.join(tree, entry)
        if os.path.islink(path) or (os.path.isfile(path) and entry.endswith(".log")):
            continue
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        else:
            os.remove(path)


def run_one(row, jobs, guards, use_records=True):
    """Result of one row. guards holds the hang guard of each step: read, build and test."""
    if is_proof(row):
        return prove_one(row, PROOF_GUARD, use_records)
    try:
        return run_in_tree(row, jobs, guards)
    finally:
        prune_tree(row["id"])


def run_in_tree(row, jobs, guards):
    """Result of one simulated row, in its own copy of the rtl."""
    tree = make_tree(row["id"], row)
    if tree is None:
        return row, "line gone", "old text not at line %s, run make mutants-refresh" % row["line"], 0.0
    # a mutant that the synthesis front end refuses does not build, whatever the simulator makes of it
    start = time.time()
    with cores_held(1):
        error = synthesis_read(tree, os.path.join(tree, "yosys.log"), guards["read"], "cpt_%s" % row["unit"])
    if error == "timed out":
        return row, "timed out", "synthesis read reached the hang guard of %.0f s" % guards["read"], time.time() - start
    if error:
        return row, "no build", "synthesis read: %s" % error, time.time() - start
    cmd, results, binary = command(row["test"], tree, jobs)

    # the model is built first under its own guard, so that the test's guard times the test alone
    top = row["test"].startswith("top:")
    build_log = os.path.join(tree, "build.log")
    build_guard = guards["build"] if top else BUILD_GUARD_FLOOR
    with cores_held(jobs):
        timed_out, _ = execute(top_build(tree, jobs) if top else unit_build(row["test"], tree, jobs), tree,
                               build_log, build_guard)
    if timed_out:
        return row, "timed out", "build reached the hang guard of %.0f s" % build_guard, time.time() - start
    if not os.path.exists(binary):
        return row, "no build", "see %s" % os.path.relpath(build_log, ROOT), time.time() - start

    log = os.path.join(tree, "run.log")
    with cores_held(1):
        timed_out, _ = execute(cmd, tree, log, guards[row["test"]])
    result, detail = outcome(results, binary, log, timed_out, guards[row["test"]])
    return row, result, detail, time.time() - start


def newest_test_input():
    """Time of the newest file under rtl and dv that the tests read, the table and the proofs left out."""
    newest = 0.0
    for folder in ("rtl", "dv"):
        for path, folders, files in os.walk(os.path.join(ROOT, folder)):
            folders[:] = [name for name in folders if name != "__pycache__" and not name.startswith(".")
                          and os.path.relpath(os.path.join(path, name), ROOT) not in NOT_TEST_INPUTS]
            for name in files:
                if os.path.relpath(os.path.join(path, name), ROOT) not in NOT_TEST_INPUTS:
                    newest = max(newest, os.path.getmtime(os.path.join(path, name)))
    return newest


def test_step_result(test, newest):
    """(state, seconds, detail) of a test in the results of the test step. state is passed when every test case it
    names (every test case of the testbench for a whole unit) passed there, failed when one failed or was skipped,
    and missing when a case or its results file is not there or the file is older than the sources. seconds is the
    sum of the cases' own times."""
    kind, target = test.split(":")
    folder = TEST_STEP_RESULTS[kind]
    if kind == "unit":
        paths = [os.path.join(folder, "%s.xml" % target.split(".")[0])]
    else:
        # a module runs whole or one test a file; the expected failures are never a row's test
        paths = sorted(os.path.join(folder, name) for name in os.listdir(folder)
                       if name.endswith(".xml") and not name.startswith("xfail_")) if os.path.isdir(folder) else []
    found = {}
    for path in paths:
        if not os.path.exists(path):
            return "missing", 0.0, "no %s" % os.path.relpath(path, ROOT)
        if os.path.getmtime(path) < newest:
            return "missing", 0.0, "%s is older than the sources" % os.path.relpath(path, ROOT)
        try:
            cases = list(ElementTree.parse(path).getroot().iter("testcase"))
        except (ElementTree.ParseError, OSError):
            return "missing", 0.0, "%s cannot be read" % os.path.relpath(path, ROOT)
        for case in cases:
            name = case.get("name") if kind == "unit" else "%s.%s" % (case.get("classname"), case.get("name"))
            found.setdefault(name, []).append((case, path))
    wanted = case_names(test) if kind == "unit" else target.split("|")
    if kind == "unit" and not wanted:
        wanted = sorted(found)
    if not wanted:
        return "missing", 0.0, "no test case in %s" % " ".join(os.path.relpath(path, ROOT) for path in paths)
    missing = [name for name in wanted if name not in found]
    if missing:
        return "missing", 0.0, "not in the results: %s" % " ".join(missing)
    seconds = 0.0
    for name in wanted:
        for case, path in found[name]:
            if any(case.find(tag) is not None for tag in ("failure", "error", "skipped")):
                return "failed", 0.0, "%s did not pass, see %s" % (name, os.path.relpath(path, ROOT))
            try:
                seconds += float(case.get("time"))
            except (TypeError, ValueError):
                return "missing", 0.0, "%s has no time in %s" % (name, os.path.relpath(path, ROOT))
    return "passed", seconds, ", ".join(sorted({os.path.relpath(path, ROOT) for name in wanted
                                                 for _, path in found[name]}))


def baseline(rows, workers):
    """Check every step of the rows on the unmutated copy: the synthesis read, the top-level build (which also fills
    the compiler cache) and each row's test. A test that passed in the test step of the same run is taken from its
    results and timed there; any other test runs on the unmutated copy on its own. Returns (ok, seconds per step)."""
    tree = make_tree("base")
    times = {}
    ok = True

    start = time.time()
    with cores_held(1):
        error = synthesis_read(tree, os.path.join(tree, "yosys.log"), None)
    times["read"] = time.time() - start
    print("base: synthesis read %s in %.0f s" % ("pass" if error is None else "failed: %s" % error, times["read"]),
          flush=True)
    ok = ok and error is None

    tests = sorted({row["test"] for row in rows if not is_proof(row)})
    newest = newest_test_input()
    rerun = []
    for test in tests:
        state, seconds, detail = test_step_result(test, newest)
        if state == "passed":
            times[test] = seconds
            print("base: %s passed in the test step in %.0f s (%s)" % (test, seconds, detail), flush=True)
        elif state == "failed":
            print("base: %s failed in the test step: %s" % (test, detail), flush=True)
            ok = False
        else:
            print("base: %s not taken from the test step (%s), run on the unmutated copy" % (test, detail), flush=True)
            rerun.append(test)

    top = [test for test in rerun if test.startswith("top:")]
    units = unit_groups([test for test in rerun if test.startswith("unit:")])
    build_log = os.path.join(tree, "build.log")

    def build_top():
        with cores_held(workers):
            return execute(top_build(tree, workers), tree, build_log, None)

    def run_test(cmd, log):
        with cores_held(1):
            return execute(cmd, tree, log, None)

    # the top-level build holds every core, and a unit testbench run again waits for a free one
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as builder, \
            concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        need_build = any(row["test"].startswith("top:") for row in rows if not is_proof(row))
        build_future = builder.submit(build_top) if need_build else None
        futures = {}
        # one run per unit testbench, with every test case that a row names
        # each unit run keeps its own results folder, because a unit run clears its folder when it starts
        for group, members in units.items():
            unit = group.split(":")[1].split(".")[0]
            cmd, results, binary = command(group, tree, 1, os.path.join(tree, "results", "unit_%s" % unit))
            log = os.path.join(tree, "run_%s.log" % unit)
            futures[pool.submit(run_test, cmd, log)] = (group, results, binary, log)
        if build_future:
            _, times["build"] = build_future.result()
            binary = os.path.join(tree, "dv_build", "sim_build", "Vtop")
            print("base: top-level build %s in %.0f s" % ("pass" if os.path.exists(binary) else "failed, see %s" %
                  os.path.relpath(build_log, ROOT), times["build"]), flush=True)
            ok = ok and os.path.exists(binary)
        # without a top-level model every top-level test would start its own build of it
        for test in top if ok else []:
            name = test.split(".")[-1].replace("|", "_")
            cmd, results, binary = command(test, tree, 1, os.path.join(tree, "results", name))
            log = os.path.join(tree, "run_%s.log" % name)
            futures[pool.submit(run_test, cmd, log)] = (test, results, binary, log)
        for future in concurrent.futures.as_completed(futures):
            test, results, binary, log = futures[future]
            _, elapsed = future.result()
            result, detail = outcome(results, binary, log, False)
            for member in units.get(test, [test]):
                times[member] = elapsed
            print("base: %s %s in %.0f s %s" % (test, "pass" if result == "survived" else result, elapsed,
                  "" if result == "survived" else detail), flush=True)
            if result == "survived":
                ran = {case.get("name") for case in ElementTree.parse(results).getroot().iter("testcase")}
                missing = [name for name in case_names(test) if name not in ran]
                if missing:
                    print("base: tests not found: %s" % " ".join(missing))
                    result = "no result"
            ok = ok and result == "survived"
    return ok, times


def module_code(tree):
    """Bytes of C++ of each module in the top-level build of a copy, parameterized copies of a module together."""
    folder = os.path.join(tree, "dv_build", "sim_build")
    sizes = {}
    for name in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
        match = re.match(r"Vtop_(cpt_[a-z0-9_]+?)(?:__[A-Z]\w*?)?(?:__\d+)?(?:__Slow)?\.cpp$", name)
        if match:
            sizes[match.group(1)] = sizes.get(match.group(1), 0) + os.path.getsize(os.path.join(folder, name))
    return sizes


def case_names(test):
    """Test cases a test names, none for a whole unit testbench."""
    kind, target = test.split(":")
    if kind == "unit":
        cases = target.partition(".")[2]
        return cases.split("|") if cases else []
    return [part.split(".")[1] for part in target.split("|")]


def unit_groups(tests):
    """Unit tests by the run that covers them on the unmutated copy: the whole testbench when a row names it,
    otherwise the named test cases together."""
    groups = {}
    for unit in sorted({test.split(":")[1].split(".")[0] for test in tests}):
        members = [test for test in tests if test.split(":")[1].split(".")[0] == unit]
        cases = sorted({name for test in members for name in case_names(test)})
        whole = any(not case_names(test) for test in members)
        groups["unit:%s" % unit if whole else "unit:%s.%s" % (unit, "|".join(cases))] = members
    return groups


def guards_of(times):
    """Hang guard of each step, from its own time on the unmutated copy. A top-level row builds its model under the
    build guard and then runs its test under the test's own guard."""
    guards = {"read": max(GUARD_FLOOR, GUARD_FACTOR * times.get("read", GUARD_FLOOR)),
              "build": max(BUILD_GUARD_FLOOR, GUARD_FACTOR * times.get("build", 0.0))}
    for test, seconds in times.items():
        if test.startswith("top:") or test.startswith("unit:"):
            guards[test] = max(GUARD_FLOOR, GUARD_FACTOR * seconds)
    return guards


def note_of(row):
    """Note at the end of a row's status, kept through every later run of the row."""
    match = re.search(r"; note: .*$", row["status"])
    return match.group(0) if match else ""


def status_text(row, result, detail):
    operator = operator_of(row)
    if result in ("killed", "equivalent"):
        return "%s (%s): %s%s" % (result, operator, detail, note_of(row))
    return "%s (%s)%s%s" % (result, operator, ": " + detail if detail else "", note_of(row))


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
    print("mutants: %d rows, %d workers on %d cores" % (len(chosen), workers, cores), flush=True)
    global CORES
    CORES = Cores(workers)

    if not objcache():
        print("ccache not found, every mutant build compiles the whole model")
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))

    start = time.time()
    ok, times = baseline(chosen, workers)
    if not ok:
        # a mutant run means nothing when the unmutated copy fails
        print("FAIL: a step fails on the unmutated copy, no row is run")
        return 1
    guards = guards_of(times)
    base_time = time.time() - start

    # every row runs to its result; the longest expected rows start first so that the last to finish are short.
    # A proof may run for an hour. A top-level row takes longer than any unit testbench row, and most of its
    # time goes to recompiling the mutated module, so top-level rows go by the size of that module's C++ in
    # the unmutated build
    code = module_code(os.path.join(BUILD, "base"))

    def rank(row):
        if is_proof(row):
            return 0, 0.0
        if row["test"].startswith("top:"):
            return 1, -code.get(os.path.splitext(os.path.basename(row["file"]))[0], 0)
        return 2, -times.get(row["test"], 0.0)

    chosen.sort(key=lambda row: (rank(row), row["id"]))
    results = {}
    reused = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_one, row, 1, guards, not args.reprove) for row in chosen]
        for future in concurrent.futures.as_completed(futures):
            row, result, detail, elapsed = future.result()[:4]
            results[row["id"]] = (result, detail, elapsed)
            if len(future.result()) > 4:
                reused.append(row["id"])
                detail += "; not run again, because its inputs match the record of its passing run of %.0f s" % (
                    future.result()[4])
            print("%s %-5s %-8s %-9s %4.0f s %s" % (row["id"], row["unit"], row["kind"], result, elapsed, detail),
                  flush=True)

    counts = {}
    known = []
    outcomes = {}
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
            new_status = "removed: does not build (%s): %s%s" % (operator_of(row), detail, note_of(row))
            problems.append("%s does not build" % row["id"])
        elif result == "survived" and row["status"].startswith("survived"):
            # a known survivor, listed with the known issues, fails only when its result changes
            new_status = row["status"]
            known.append(row["id"])
        elif result == "timed out":
            # a hang guard is no kill and no survivor: the row's check could not run
            new_status = row["status"]
            problems.append("%s could not run: %s" % (row["id"], detail))
        else:
            new_status = status_text(row, result, detail)
            problems.append("%s %s" % (row["id"], result))
        outcomes[row["id"]] = new_status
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
    if reused:
        print("proofs taken from their records, not run again (MUTANT_ARGS=--reprove runs them): %s" % " ".join(
            sorted(reused, key=lambda name: int(name[1:]))))

    # the whole table after this run: every row in force must be decided
    decided = {}
    for row in active:
        kind = outcomes.get(row["id"], row["status"]).split(" ")[0].rstrip(":")
        if kind not in ("killed", "equivalent", "waived", "survived"):
            problems.append("%s is not decided, its status is '%s'" % (row["id"], kind))
            kind = "undecided"
        decided[kind] = decided.get(kind, 0) + 1
    print("table: %d rows in force (%s), %d removed, %d rows in all" % (
        len(active), ", ".join("%d %s" % (decided.get(kind, 0), kind) for kind in
                                ("killed", "equivalent", "waived", "survived", "undecided")),
        len(rows) - len(active), len(rows)))
    for problem in problems:
        print("FAIL: %s" % problem)
    return 1 if problems else 0


def prove(args):
    rows = read_table()
    failed = False
    proved = {}
    for row in rows:
        if row["id"] not in args.ids.split(","):
            continue
        if args.miter:
            # a miter that proves only part of a row's chain is run on the row's mutated copy,
            # and the row keeps its status
            trial = dict(row, test="sby:%s" % args.miter)
            _, result, detail, elapsed = prove_one(trial, args.timeout, False, False,
                                                   "%s_%s" % (row["id"], args.miter))[:4]
            print("%s %s in %.0f s: %s" % (row["id"], result, elapsed, detail))
            failed = failed or result != "equivalent"
            continue
        _, result, detail, elapsed = prove_one(row, args.timeout, False)[:4]
        print("%s %s in %.0f s: %s" % (row["id"], result, elapsed, detail))
        if result == "equivalent":
            proved[row["id"]] = status_text(row, result, detail)
        else:
            failed = True
    # the table is read again and only the proved rows are written, so that a run of the script
    # that ended meanwhile keeps its results
    if proved:
        current = read_table()
        for row in current:
            if row["id"] in proved:
                row["status"] = proved[row["id"]]
        write_table(current)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="capraia mutants first draw")
    draw_parser.add_argument("--units", default="")
    sub.add_parser("refresh")
    prove_parser = sub.add_parser("prove", help="run the eqy or sby proof of rows and mark those proved as equivalent")
    prove_parser.add_argument("--ids", required=True)
    prove_parser.add_argument("--timeout", type=int, default=1200)
    prove_parser.add_argument("--miter", default="", help="run this miter of dv/mutant_proofs instead of the "
                              "row's own check and leave the table as it is")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=0)
    run_parser.add_argument("--update", action="store_true", help="write the results into the status column")
    run_parser.add_argument("--reprove", action="store_true", help="run every proof, also those whose inputs match "
                            "the record of a passing run")
    args = parser.parse_args()
    return {"draw": draw, "refresh": refresh, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
