#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(os.environ.get("CPT_ROOT", Path(__file__).resolve().parent.parent))
FLOW = Path(os.environ["FLOW_HOME"]) if os.environ.get("FLOW_HOME") else None
CONFIG = ROOT / "syn" / "config.mk"
SDC = ROOT / "syn" / "constraints.sdc"
FILE_LIST = ROOT / "rtl" / "cpt_top.f"
TOP = "cpt_top"

# largest units first, so that the long runs overlap the short ones
SIZE_ORDER = ["cpt_tag", "cpt_data", "cpt_filt", "cpt_cube", "cpt_aniso", "cpt_fmt",
              "cpt_addr", "cpt_probe", "cpt_req", "cpt_desc", "cpt_ret", "cpt_axi",
              "cpt_rst_sync"]


def orfs(work, unit):
    return ["make", "--no-print-directory", "-f", str(FLOW / "Makefile"),
            f"DESIGN_CONFIG={CONFIG}", f"WORK_HOME={work}", f"CPT_UNIT={unit}"]


def flow_var(work, unit, name):
    out = subprocess.run(orfs(work, unit) + [f"print-{name}"], cwd=work, check=True,
                         capture_output=True, text=True).stdout
    hit = re.search(rf"^{name}: (.*)$", out, re.M)
    if not hit:
        raise SystemExit(f"synth: the flow does not print {name}")
    return hit.group(1).strip()


# sources of each unit, for the reuse key

def source_files():
    files, incdirs = [], []
    for line in FILE_LIST.read_text().splitlines():
        line = line.strip().replace("${CPT_ROOT}", str(ROOT))
        if line.startswith("+incdir+"):
            incdirs.append(Path(line[len("+incdir+"):]))
        elif line.endswith(".v"):
            files.append(Path(line))
    return files, incdirs


def module_graph(files):
    defined, text = {}, {}
    for path in files:
        body = path.read_text()
        text[path] = body
        for name in re.findall(r"^\s*module\s+(\w+)", body, re.M):
            defined[name] = path
    uses = {}
    for path, body in text.items():
        found = set(re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", body, re.M))
        uses[path] = {defined[name] for name in found if name in defined and defined[name] != path}
    return defined, uses


def unit_key(unit, defined, uses, incdirs):
    if unit not in defined:
        raise SystemExit(f"synth: no file in {FILE_LIST.name} defines {unit}")
    todo, seen = [defined[unit]], set()
    while todo:
        path = todo.pop()
        if path not in seen:
            seen.add(path)
            todo.extend(uses[path])
    digest = hashlib.sha256(unit.encode())
    headers = sorted(p for d in incdirs for p in d.glob("*.vh"))
    for path in sorted(seen) + headers + [CONFIG, SDC]:
        digest.update(str(path.relative_to(ROOT)).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


# one flow run, a unit or the top with the units as black boxes

def run_flow(name, work, unit, log):
    work.mkdir(parents=True, exist_ok=True)
    results = Path(flow_var(work, unit, "RESULTS_DIR"))
    reports = Path(flow_var(work, unit, "REPORTS_DIR"))
    netlist = results / "1_2_yosys.v"
    with open(log, "w") as handle:
        subprocess.run(orfs(work, unit) + ["clean_synth"], cwd=work, stdout=handle,
                       stderr=subprocess.STDOUT)
        reports.mkdir(parents=True, exist_ok=True)
        status = subprocess.run(orfs(work, unit) + [str(netlist)], cwd=work, stdout=handle,
                                stderr=subprocess.STDOUT).returncode
        mem_json = results / "mem.json"
        if mem_json.is_file():
            limit = flow_var(work, unit, "SYNTH_MEMORY_MAX_BITS")
            with open(reports / "synth_memories.txt", "w") as table:
                subprocess.run([sys.executable, str(FLOW / "scripts" / "mem_dump.py"),
                                "--max-bits", limit, str(mem_json)], stdout=table,
                               stderr=subprocess.STDOUT)
    return status


def peak_memory(log_dir):
    peaks = []
    for log in log_dir.glob("1_*.log"):
        peaks += [int(m) for m in re.findall(r"Peak memory: (\d+)KB", log.read_text(errors="replace"))]
    return max(peaks) // 1024 if peaks else None


def pid_alive(pid):
    try:
        os.kill(pid, 0)
    except ProcessLookupError:
        return False
    return True


def running_pid(work):
    path = work / "running.pid"
    if not path.is_file():
        return None
    pid = int(path.read_text().split()[0])
    return pid if pid_alive(pid) else None


def mem_available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1048576
    return 0.0


def synth_units(build, units, jobs, min_free, force, reuse_from=None):
    files, incdirs = source_files()
    defined, uses = module_graph(files)
    status = {}
    pending = []
    borrowed = {}
    for unit in units:
        work = build / "units" / unit
        key = unit_key(unit, defined, uses, incdirs)
        key_file = work / "source.sha256"
        netlist = work / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
        other = reuse_from / "units" / unit if reuse_from else None
        if not force and key_file.is_file() and key_file.read_text().strip() == key and netlist.is_file():
            status[unit] = "reused"
            print(f"synth: {unit} reused (sources, config and constraints unchanged)", flush=True)
        elif not force and other and (other / "expected.sha256").is_file() \
                and (other / "expected.sha256").read_text().strip() == key:
            borrowed[unit] = (other, work, key)
        else:
            key_file.unlink(missing_ok=True)
            pending.append((unit, work, key, key_file))
    pending.sort(key=lambda item: SIZE_ORDER.index(item[0]) if item[0] in SIZE_ORDER else 0)

    # a run left by another make synth on the same build is waited for, not restarted
    running = {}
    for item in list(pending):
        unit, work, key, key_file = item
        owner = running_pid(work)
        if owner:
            pending.remove(item)
            running[unit] = (owner, work, key, key_file, time.time())
            print(f"synth: {unit} already running as process {owner}, waiting for it", flush=True)

    while pending or running or borrowed:
        # a unit of the same key in another build is copied once that build's run of it is done
        for unit, (other, work, key) in list(borrowed.items()):
            unfinished = not (other / "source.sha256").is_file() and not (other / "run.status").is_file()
            if running_pid(other) or unfinished:
                continue
            del borrowed[unit]
            done = other / "source.sha256"
            if done.is_file() and done.read_text().strip() == key:
                if work.exists():
                    shutil.rmtree(work)
                shutil.copytree(other, work, symlinks=True)
                status[unit] = "reused"
                print(f"synth: {unit} reused from {other.parent.parent} (same sources, config and constraints)", flush=True)
            else:
                pending.append((unit, work, key, work / "source.sha256"))

        # start the next unit only when a slot and the memory are free
        while pending and len(running) < jobs and (not running or mem_available_gb() >= min_free):
            unit, work, key, key_file = pending.pop(0)
            work.mkdir(parents=True, exist_ok=True)
            (work / "run.status").unlink(missing_ok=True)
            command = [sys.executable, __file__, "--one", unit, "--build", str(build)]
            process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                       start_new_session=True)
            (work / "running.pid").write_text(f"{process.pid}\n")
            (work / "expected.sha256").write_text(key + "\n")
            running[unit] = (process, work, key, key_file, time.time())
            print(f"synth: {unit} started ({mem_available_gb():.1f} GB available)", flush=True)
        time.sleep(10)
        for unit in list(running):
            process, work, key, key_file, start = running[unit]
            if isinstance(process, int):
                if pid_alive(process):
                    continue
            elif process.poll() is None:
                continue
            del running[unit]
            minutes = (time.time() - start) / 60
            peak = peak_memory(work / "logs" / "asap7" / unit / "base")
            result = work / "run.status"
            code = result.read_text().strip() if result.is_file() else "no status"
            (work / "running.pid").unlink(missing_ok=True)
            if code == "0":
                key_file.write_text(key + "\n")
                status[unit] = "synthesized"
                print(f"synth: {unit} done in {minutes:.1f} min, peak {peak} MB", flush=True)
            else:
                status[unit] = "failed"
                print(f"synth: {unit} failed ({code}) after {minutes:.1f} min (log {work / 'run.log'})", flush=True)
    return status


# linked netlist: the top with every unit's own netlist in place of its black box

def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " "


def unit_part(build, unit):
    """The unit's netlist with its submodules renamed after it, so that no two units define one module."""
    body = (build / "units" / unit / "results" / "asap7" / unit / "base" / "1_2_yosys.v").read_text()
    names = [m.group(1) or m.group(2) for m in re.finditer(r"^module (?:\\(\S+) |(\w+))", body, re.M)]
    if unit not in names:
        raise SystemExit(f"synth: netlist of {unit} does not define {unit}")
    rename = {n: f"{unit}__{n}" for n in names if n != unit}
    out_lines = []
    for line in body.splitlines():
        hit = re.match(r"^(module |\s+)(?:\\(\S+) |(\w+))(.*)$", line)
        if hit and (hit.group(2) or hit.group(3)) in rename:
            line = hit.group(1) + escape(rename[hit.group(2) or hit.group(3)]) + hit.group(4)
        out_lines.append(line)
    return "\n".join(out_lines) + "\n"


def write_part(build, unit, out):
    """One unit's netlist from a finished run of make synth, as the link takes it, for syn/gl_test.sh."""
    work = build / "units" / unit
    done = work / "source.sha256"
    if not done.is_file():
        raise SystemExit(f"synth: {unit} has no finished run in {build}")
    files, incdirs = source_files()
    defined, uses = module_graph(files)
    if done.read_text().strip() != unit_key(unit, defined, uses, incdirs):
        raise SystemExit(f"synth: the netlist of {unit} in {build} is not of this tree's sources, "
                         "configuration and constraints")
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(unit_part(build, unit))


def link(build, units, out):
    top_netlist = build / "top" / "results" / "asap7" / TOP / "base" / "1_2_yosys.v"
    text = top_netlist.read_text()
    rtl_top = (ROOT / "rtl" / "cpt_top.v").read_text()
    instances = dict((inst, mod) for mod, inst in re.findall(r"^\s*(cpt_\w+)\s+(u_\w+)\s*\(", rtl_top, re.M))
    missing = sorted(set(units) - set(instances.values()))
    extra = sorted(set(instances.values()) - set(units))
    if missing or extra:
        raise SystemExit(f"synth: units and cpt_top instances differ (not instanced {missing}, not synthesized {extra})")
    # the black boxes keep their parameters in the netlist, which the units' own netlists do not take
    placed = set()
    lines = []
    in_params = False
    for line in text.splitlines():
        if re.match(r"^\s+(\\\S+ |\w+) #\($", line):
            in_params = True
            continue
        hit = re.match(r"^(\s+)(?:\)|\\\S+|\w+) (u_\w+) \($", line)
        if hit and hit.group(2) in instances:
            in_params = False
            placed.add(hit.group(2))
            line = f"{hit.group(1)}{instances[hit.group(2)]} {hit.group(2)} ("
        elif in_params:
            continue
        lines.append(line)
    if placed != set(instances):
        raise SystemExit(f"synth: top netlist lacks unit instances {sorted(set(instances) - placed)}")
    parts = {TOP: "\n".join(lines) + "\n"}

    for unit in units:
        parts[unit] = unit_part(build, unit)

    # each part alone too, for a gate-level run of one unit among the others' rtl
    (out.parent / "linked").mkdir(exist_ok=True)
    for name, part in parts.items():
        (out.parent / "linked" / f"{name}.v").write_text(part)
    out.write_text("".join(parts.values()))


def start_sta(build, corner, netlist):
    reports = build / "reports"
    reports.mkdir(parents=True, exist_ok=True)
    libs = flow_var(build / "top", "", f"{corner.upper()}_LIB_FILES")
    env = dict(os.environ, CPT_STA_CORNER=corner, CPT_STA_TOP=TOP, CPT_STA_LIBS=libs,
               CPT_STA_NETLIST=str(netlist), CPT_STA_SDC=str(SDC),
               CPT_STA_REPORT=str(reports / f"sta_{corner}.txt"))
    (reports / f"sta_{corner}.txt").unlink(missing_ok=True)
    with open(reports / f"sta_{corner}.log", "w") as handle:
        return subprocess.Popen(["sta", "-no_init", "-no_splash", "-exit", str(ROOT / "syn" / "sta.tcl")],
                                env=env, stdout=handle, stderr=subprocess.STDOUT)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("SYN_BUILD", str(ROOT / "build" / "syn")))
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("SYN_JOBS", "3")))
    parser.add_argument("--min-free", type=float, default=float(os.environ.get("SYN_MIN_FREE_GB", "6")))
    parser.add_argument("--units", default=os.environ.get("SYN_UNITS", ""))
    parser.add_argument("--force", action="store_true")
    parser.add_argument("--reuse-from", default=os.environ.get("SYN_REUSE_FROM", ""),
                        help="another build whose unit netlists of the same key are copied")
    parser.add_argument("--relink", action="store_true", help="link, time and report the netlists of the last run")
    parser.add_argument("--one", help=argparse.SUPPRESS)
    parser.add_argument("--part", metavar="UNIT", help="write one unit's netlist of the build to --out, as linked")
    parser.add_argument("--out", help="output file of --part")
    args = parser.parse_args()
    if FLOW is None:
        sys.exit("synth: FLOW_HOME must name the OpenROAD flow directory")
    build = Path(args.build).resolve()
    os.environ["CPT_ROOT"] = str(ROOT)
    os.environ["TMPDIR"] = "/tmp"
    os.environ.setdefault("NUM_CORES", "2")

    if args.part:
        if not args.out:
            sys.exit("synth: --part needs --out")
        write_part(build, args.part, Path(args.out))
        return 0

    if args.one is not None:
        unit = args.one
        work = build / ("units/" + unit if unit else "top")
        code = run_flow(unit or TOP, work, unit, work / "run.log")
        (work / "run.status").write_text(f"{code}\n")
        return code

    build.mkdir(parents=True, exist_ok=True)
    all_units = flow_var(build, "", "CPT_UNIT_MODULES").split()
    units = args.units.split() or all_units
    start = time.time()
    if args.relink:
        status = dict(line.split() for line in (build / "status.txt").read_text().splitlines())
    else:
        reuse = Path(args.reuse_from).resolve() if args.reuse_from else None
        status = synth_units(build, units, args.jobs, args.min_free, args.force, reuse)

        # the top's own logic, with every unit a black box
        print("synth: cpt_top with the units as black boxes", flush=True)
        top_status = run_flow(TOP, build / "top", "", build / "top" / "run.log")
        status[TOP] = "synthesized" if top_status == 0 else "failed"
        (build / "status.txt").write_text("".join(f"{u} {s}\n" for u, s in status.items()))
    if "failed" in status.values():
        print("synth: failed runs: " + " ".join(u for u, s in status.items() if s == "failed"), file=sys.stderr)
        return 1
    if set(units) != set(all_units):
        print(f"synth: only {' '.join(units)} synthesized, the block is not linked", file=sys.stderr)
        return 1

    linked = build / "cpt_top_linked.v"
    link(build, all_units, linked)
    # one corner after the other, because each takes about 7 GB at full size
    sta_status = 0
    for corner in ("wc", "bc"):
        print(f"synth: OpenSTA on the linked netlist at the {corner.upper()} corner", flush=True)
        sta_status |= start_sta(build, corner, linked).wait()
    report_status = subprocess.run([sys.executable, str(ROOT / "syn" / "report_block.py"), str(build)]).returncode
    print(f"synth: {(time.time() - start) / 60:.1f} min in all", flush=True)
    if sta_status or report_status:
        print(f"synth: failed (sta {sta_status}, report {report_status})", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
