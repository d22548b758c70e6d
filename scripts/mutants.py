#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs, applied to copies only)."""
import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
BUILD = os.path.join(ROOT, "build", "mutants")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]

UNITS = ["req", "desc", "aniso", "probe", "addr", "tag", "data", "fmt", "filt", "ret", "axi"]

# the test each unit's mutants run against: its own unit testbench where it has one,
# otherwise the top-level test that leans hardest on it
UNIT_TESTS = {
    "req": "top:test_textures.test_checkerboard_random",
    "desc": "top:test_cache.test_descriptor_miss_back_to_back",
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


def unit_files(unit):
    names = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl"))
                   if f.startswith("cpt_%s" % unit) and f.endswith(".v") and "table" not in f)
    if unit == "axi":
        names = [f for f in names if f == "cpt_axi.v"]
    return names + EXTRA_FILES.get(unit, [])


def candidates():
    rows = []
    for unit in UNITS:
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


def draw(args):
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    pool = [c for c in candidates() if (c[2], str(c[3])) not in taken]
    source = os.path.join(BUILD, "random_source")
    os.makedirs(BUILD, exist_ok=True)
    random_source(args.seed, source)
    index = {"%s:%d" % (c[2], c[3]): c for c in pool}
    picked = []
    for kind in ("control", "data"):
        keys = sorted(k for k, c in index.items() if c[1] == kind)
        picked += shuf(keys, args.count // 2, source)
    rows = list(existing)
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    for key in picked:
        unit, kind, path, number, text = index[key]
        operator, new = mutate(text, key)
        rows.append({"id": "m%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "old": text.strip(), "new": new.strip(),
                     "test": UNIT_TESTS[unit], "status": "drawn with %s" % operator})
        next_id += 1
    write_table(rows)
    print("drew %d mutants into %s" % (len(picked), os.path.relpath(TABLE, ROOT)))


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


def run(args):
    rows = read_table()
    if not rows:
        print("no mutant table")
        return 1
    units = set(args.units.split(",")) if args.units else set(UNITS)
    survivors = []
    killed = 0
    ran = 0
    for row in rows:
        if row["unit"] not in units or row["status"].startswith("waived"):
            continue
        tree = os.path.join(BUILD, row["id"])
        shutil.rmtree(tree, ignore_errors=True)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
        os.symlink(os.path.join(ROOT, "dv"), os.path.join(tree, "dv"))
        if not apply(row, tree):
            print("%s: line gone, row to be removed" % row["id"])
            survivors.append(row["id"])
            continue
        env = dict(os.environ, CPT_ROOT=tree)
        kind, target = row["test"].split(":")
        if kind == "unit":
            command = ["make", "-C", os.path.join(ROOT, "dv", "units"), "UNITS=%s" % target,
                       "UNITS_BUILD=%s" % os.path.join(tree, "units")]
        else:
            module, test = target.split(".")
            command = ["make", "-C", os.path.join(ROOT, "dv", "tests"), "TESTCASE=%s" % test,
                       "MODULES=%s" % module, "DV_BUILD=%s" % os.path.join(tree, "dv_build"),
                       "SIM_FILELIST=%s" % os.path.join(tree, "rtl", "cpt_sim.f")]
        log = os.path.join(tree, "run.log")
        with open(log, "w") as handle:
            result = subprocess.run(command, env=env, stdout=handle, stderr=subprocess.STDOUT)
        with open(log) as handle:
            text = handle.read()
        ran += 1
        if "Vtop" not in text and result.returncode != 0:
            print("%s: does not build, see %s" % (row["id"], log))
            survivors.append(row["id"])
        elif re.search(r"^\s*\d+ passed, [1-9]\d* failed", text, re.M):
            killed += 1
            print("%s: killed by %s" % (row["id"], row["test"]))
        else:
            print("%s: survived %s" % (row["id"], row["test"]))
            survivors.append(row["id"])
    print("mutants: %d run, %d killed, %d not killed" % (ran, killed, len(survivors)))
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="capraia mutants first draw")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
