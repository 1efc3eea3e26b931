#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""
import argparse
import concurrent.futures
import os
import pathlib
import resource
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
MAX_WAIVERS = 2

EQY_SCRIPT = """[gold]
read_slang -D MV_BUILD_FORMAL --allow-toplevel-iface-ports -F {gold}/rtl/sources.f --top {top}{boxes}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang -D MV_BUILD_FORMAL --allow-toplevel-iface-ports -F {gate}/rtl/sources.f --top {top}{boxes}
prep -top {top}
memory_map
opt_clean

[strategy sat]
use sat
depth 5
"""


# the whole unit in one yosys process, the mutant read like the design, and
# an undefined bit of the design a don't-care while one of the mutant is free
EQUIV_SIDE = """read_slang -D MV_BUILD_FORMAL --allow-toplevel-iface-ports -F {source}/rtl/sources.f --top {top}{boxes}
prep -flatten -top {top}
memory_map
opt_clean
setundef -undriven {undefined}
rename {top} {side}
"""

# Identical logic of the two sides is merged before the solver runs, so only
# the cones that the mutant changed are left. Registers are never merged,
# because a register of the mutant must be proved equal from its inputs.
EQUIV_PROOF = """design -stash gold
{gate}design -copy-from gold -as gold gold
equiv_make gold gate equiv
hierarchy -top equiv
opt_merge -keepdc t:* t:$*ff* %d
opt_clean
equiv_simple -undef -short -seq {depth}
equiv_status -assert
"""
EQUIV_DEPTH = 2


REPORT_LOCK = threading.Lock()


def report(message):
    # one write per line, so that the lines of the two workers never run together
    with REPORT_LOCK:
        sys.stdout.write(message + "\n")
        sys.stdout.flush()


def load_equivalent():
    # method, then the unit or the SymbiYosys file, then the modules the
    # mutant leaves alone, which both sides keep as the same black boxes, or
    # the tasks of the SymbiYosys file
    rows = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                fields = line.split("\t")
                extra = fields[3].split() if len(fields) > 3 else []
                rows[fields[0]] = (fields[1], fields[2], extra)
    return rows


def prove_by_sby(copy, script, tasks, timeout):
    # the unit's proof on the mutated copy, whose harness asserts the rule as
    # the design writes it wherever the mutated line is read
    work = copy.parent / "sby"
    try:
        result = subprocess.run(["sby", "-f", "-d", str(work), script, *tasks], cwd=copy, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    status = work / "status"
    return result.returncode == 0 and status.exists() and status.read_text().split()[:1] == ["PASS"]


def prove_by_eqy(copy, top, options, work, timeout):
    (work / "check.eqy").write_text(EQY_SCRIPT.format(gold=ROOT, gate=copy, top=top, boxes=options))
    try:
        result = subprocess.run(["eqy", "-f", "check.eqy"], cwd=work, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def prove_by_equiv(copy, top, options, work, timeout):
    # every pair of signals of the same name gets an $equiv cell, and each is
    # proved from the logic back to the other pairs over EQUIV_DEPTH cycles
    gold = EQUIV_SIDE.format(source=ROOT, top=top, boxes=options, side="gold", undefined="-undef")
    gate = EQUIV_SIDE.format(source=copy, top=top, boxes=options, side="gate", undefined="-anyseq")
    (work / "check.ys").write_text(gold + EQUIV_PROOF.format(gate=gate, depth=EQUIV_DEPTH))
    try:
        result = subprocess.run(["yosys", "-q", "-l", "check.log", "check.ys"], cwd=work, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    log = (work / "check.log").read_text() if (work / "check.log").exists() else ""
    return result.returncode == 0 and "Equivalence successfully proven!" in log


def prove_equivalent(copy, row, method, target, extra, timeout):
    if method == "sby":
        return prove_by_sby(copy, target, extra, timeout)
    if method not in ("eqy", "equiv"):
        return False
    # the formal build of the unit alone, original against mutant
    mutated = (copy / row["file"]).read_text()
    if any(f"module {box}" in mutated for box in extra):
        return False
    work = copy.parent / method
    work.mkdir()
    options = "".join(f" --blackboxed-module {box}" for box in extra)
    prove = prove_by_eqy if method == "eqy" else prove_by_equiv
    return prove(copy, target, options, work, timeout)


# Each test is split into stages, one build and one seed or test at a time,
# cheapest first, whose union is the whole test. A mutant stops at its first
# failing stage, and a survivor has passed every stage.
SPLITS = {
    "test-admission": ("admission-models", "ADMISSION_BUILDS", "ADMISSION_SEEDS"),
    "test-egress": ("egress-models", "EGRESS_UNIT_BUILDS", None),
    "test-ingress": ("ingress-models", "INGRESS_BUILDS", "INGRESS_SEEDS"),
    "test-voq": ("voq-models", "VOQ_BUILDS", "VOQ_SEEDS"),
    "test-weight": ("weight-models", "WEIGHT_BUILDS", None),
    "test-sched": ("sched-build", "SCHED_BUILDS", "SCHED_TESTS"),
}
BUILD_ORDER = ["formal", "small", "large"]


def make_value(name):
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(ROOT), f"print-{name}"],
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def stages(test):
    if test not in SPLITS:
        return None
    models, build_variable, item_variable = SPLITS[test]
    builds = sorted(make_value(build_variable), key=lambda build: BUILD_ORDER.index(build))
    items = make_value(item_variable) if item_variable else [None]
    fixed = {}
    if test == "test-sched":
        # the known-issue runs count for nothing, and the target run is a stage of its own
        fixed = {"SCHED_KNOWN": "", "SCHED_TARGET": ""}
    result = []
    for build in builds:
        for item in items:
            variables = dict(fixed, **{build_variable: build})
            if item_variable:
                variables[item_variable] = item
            result.append((models, variables))
    if test == "test-sched":
        result.append((models, dict(fixed, SCHED_BUILDS="", SCHED_TARGET=" ".join(make_value("SCHED_TARGET")))))
    return result


def load_waivers():
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant, reason = line.split("\t", 1)
                waived[mutant] = reason
    return waived


def load(units, ids):
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        row = dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test"], fields))
        if (not units or row["unit"] in units) and (not ids or row["id"] in ids):
            rows.append(row)
    return rows


def apply(copy, row):
    # a line moved by later edits is found again by its text, nearest to where it was drawn
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    drawn = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate - drawn))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def repository_copy(folder):
    copy = pathlib.Path(folder) / "repo"
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    return copy


def mutated_copy(folder, row):
    copy = repository_copy(folder)
    if not apply(copy, row):
        report(f"{row['id']} line gone: {row['file']}:{row['line']}")
        return None
    return copy


def run_timed(command, cwd, timeout):
    # the whole process group is killed at the deadline, and wait4 gives the CPU time of the command and its children
    with tempfile.TemporaryFile() as output:
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        expired = threading.Event()

        def kill():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(max(1.0, timeout), kill)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        text = output.read().decode(errors="replace")
    code = None if expired.is_set() else process.returncode
    return code, text, usage.ru_utime + usage.ru_stime


def describe(stage):
    return " ".join(f"{name}={value}" for name, value in stage[1].items())


def run_stages(copy, test, timeout, plan=None):
    # the status, the last stage run, its output, and the CPU seconds of all stages
    cpu = 0.0
    if plan is None:
        plan = stages(test)
    if plan is None:
        for build in ("small", "formal"):
            code, _text, seconds = run_timed(["verilator", "--lint-only", "-Wno-lint", "-Wno-style", "-F",
                                              f"rtl/{build}.f", "--top-module", "mv_switch"], copy, timeout)
            cpu += seconds
            if code != 0:
                return "unbuilt", (None, {}), "", cpu
        plan = [(None, {})]
    deadline = time.time() + timeout
    for stage in plan:
        models, variables = stage
        settings = [f"{name}={value}" for name, value in variables.items()]
        if models:
            code, text, seconds = run_timed(["make", "-C", str(copy), models, *settings], copy, deadline - time.time())
            cpu += seconds
            if code is None:
                return "timeout", stage, "", cpu
            if code != 0:
                return "unbuilt", stage, text, cpu
        code, text, seconds = run_timed(["make", "-C", str(copy), test, *settings], copy, deadline - time.time())
        cpu += seconds
        if code is None:
            return "timeout", stage, "", cpu
        if code != 0:
            return "fail", stage, text, cpu
    return "pass", None, "", cpu


class Baselines:
    # A kill counts only where the unmutated design passes the stage that
    # failed. Each such stage runs once, in one unmutated copy per test, so
    # the stages that killed nothing are not run twice.

    def __init__(self, folder, timeout):
        self.folder = pathlib.Path(folder)
        self.timeout = timeout
        self.lock = threading.Lock()
        self.test_locks = {}
        self.copies = {}
        self.results = {}

    def passes(self, test, stage):
        key = (test, tuple(sorted(stage[1].items())))
        with self.lock:
            test_lock = self.test_locks.setdefault(test, threading.Lock())
        with test_lock:
            if key not in self.results:
                if test not in self.copies:
                    folder = self.folder / test
                    folder.mkdir()
                    self.copies[test] = repository_copy(folder)
                start = time.time()
                plan = None if stage[0] is None else [stage]
                status, _stage, output, cpu = run_stages(self.copies[test], test, self.timeout, plan)
                label = f"baseline {test}" + (f" ({describe(stage)})" if stage[1] else "")
                if status == "pass":
                    report(f"{label}: pass, {time.time() - start:.0f} s wall, {cpu:.0f} s CPU")
                else:
                    tail = "\n".join(output.splitlines()[-20:])
                    report(f"{label}: FAIL ({status})\n{tail}")
                self.results[key] = status == "pass"
            return self.results[key]


def run_one(row, timeout, baselines):
    with tempfile.TemporaryDirectory(prefix="mv-mut-") as folder:
        copy = mutated_copy(folder, row)
        if copy is None:
            return "gone"

        # A row of the equivalence table is proved first. Once proved, its test
        # is not run, because an equivalent design passes every test that the
        # design passes. A row whose proof fails runs its test like any other.
        method, target, extra = load_equivalent().get(row["id"], (None, None, []))
        if method:
            start = time.time()
            names = {"sby": "SymbiYosys", "eqy": "eqy", "equiv": "yosys equiv_simple"}
            how = f"{target} {' '.join(extra)}" if method == "sby" else f"on {target}"
            if prove_equivalent(copy, row, method, target, extra, timeout):
                report(f"{row['id']} proved equivalent by {names[method]} {how} in {time.time() - start:.0f} s, "
                       f"{row['test']} not run")
                return "equivalent"
            report(f"{row['id']} equivalence by {names[method]} {how} not proved after {time.time() - start:.0f} s")

        # a mutant that does not build is no kill, and a failing stage ends the run
        start = time.time()
        status, stage, _output, cpu = run_stages(copy, row["test"], timeout)
        settings = f" ({describe(stage)})" if stage and stage[1] else ""
        spent = f"{time.time() - start:.0f} s wall, {cpu:.0f} s CPU"
        if status == "unbuilt":
            report(f"{row['id']} does not build{settings}, {spent}")
            return "unbuilt"
        if status == "timeout":
            report(f"{row['id']} timed out in {row['test']}{settings}, {spent}")
            return "timeout"
        if status == "pass":
            report(f"{row['id']} survived {row['test']}, {spent}")
            return "survived"
        if not baselines.passes(row["test"], stage):
            report(f"{row['id']} failed {row['test']}{settings}, which fails on the design too, {spent}")
            return "baseline"
        report(f"{row['id']} killed by {row['test']}{settings}, {spent}")
        return "killed"


def prove_only(row, timeout):
    # the proof of a listed row alone, timed, without its test
    method, target, extra = load_equivalent()[row["id"]]
    with tempfile.TemporaryDirectory(prefix="mv-proof-") as folder:
        copy = mutated_copy(folder, row)
        if copy is None:
            return False
        before = resource.getrusage(resource.RUSAGE_CHILDREN)
        start = time.time()
        proved = prove_equivalent(copy, row, method, target, extra, timeout)
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
        outcome = "proved equivalent" if proved else "not proved"
        report(f"{row['id']} {outcome} by {method} on {target}, {time.time() - start:.0f} s wall, {cpu:.0f} s CPU")
        return proved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--prove-only", action="store_true")
    arguments = parser.parse_args()

    rows = load(arguments.units, arguments.ids)
    missing = set(arguments.ids) - {row["id"] for row in rows}
    if missing:
        print(f"not in the table for the selected units: {' '.join(sorted(missing))}")
        return 1
    if not rows:
        print("no mutants selected")
        return 1
    if arguments.prove_only:
        listed = load_equivalent()
        unlisted = [row["id"] for row in rows if row["id"] not in listed]
        if unlisted:
            print(f"not listed in {EQUIVALENT.name}: {' '.join(unlisted)}")
            return 1
        results = [prove_only(row, arguments.timeout) for row in rows]
        return 0 if all(results) else 1
    # the rows that are expected to survive run their whole test and often a
    # proof, so they start first to keep the end of the run short
    waived = load_waivers()
    slow = set(load_equivalent()) | set(waived)
    order = sorted(rows, key=lambda row: row["id"] not in slow)
    with tempfile.TemporaryDirectory(prefix="mv-base-") as folder:
        baselines = Baselines(folder, arguments.timeout)
        with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
            results = pool.map(lambda row: run_one(row, arguments.timeout, baselines), order)
            finished = dict(zip((row["id"] for row in order), results))
    outcomes = [finished[row["id"]] for row in rows]
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    for row, outcome in zip(rows, outcomes):
        if outcome == "survived" and row["id"] in waived:
            print(f"{row['id']} survivor waived: {waived[row['id']]}")
    survivors = sum(1 for row, outcome in zip(rows, outcomes) if outcome == "survived" and row["id"] not in waived)
    failures = sum(1 for outcome in outcomes if outcome not in ("killed", "survived", "equivalent"))
    equivalent = sum(1 for outcome in outcomes if outcome == "equivalent")
    killed = sum(1 for outcome in outcomes if outcome == "killed")
    print(f"{killed} killed, {equivalent} proved equivalent, {survivors} survived unwaived, "
          f"{failures} not built, timed out, gone or failing on the design")
    return 1 if survivors or failures else 0


if __name__ == "__main__":
    sys.exit(main())
