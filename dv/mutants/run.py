#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"


def load(units):
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        row = dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test"], fields))
        if not units or row["unit"] in units:
            rows.append(row)
    return rows


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, timeout):
    with tempfile.TemporaryDirectory(prefix="mv-mut-") as folder:
        copy = pathlib.Path(folder) / "repo"
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        if not apply(copy, row):
            print(f"{row['id']} line gone: {row['file']}:{row['line']}", flush=True)
            return "gone"

        # a mutant that does not build is no kill
        for build in ("small", "formal"):
            lint = subprocess.run(["verilator", "--lint-only", "-Wno-lint", "-Wno-style", "-F", f"rtl/{build}.f", "--top-module", "mv_switch"],
                                  cwd=copy, capture_output=True)
            if lint.returncode != 0:
                print(f"{row['id']} does not build", flush=True)
                return "unbuilt"
        try:
            result = subprocess.run(["make", "-C", str(copy), row["test"]], capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            print(f"{row['id']} timed out in {row['test']}", flush=True)
            return "timeout"
        if result.returncode == 0:
            print(f"{row['id']} survived {row['test']}", flush=True)
            return "survived"
        print(f"{row['id']} killed by {row['test']}", flush=True)
        return "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    arguments = parser.parse_args()

    rows = load(arguments.units)
    if not rows:
        print("no mutants selected")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, arguments.timeout), rows))
    survivors = sum(1 for outcome in outcomes if outcome == "survived")
    failures = sum(1 for outcome in outcomes if outcome not in ("killed", "survived"))
    print(f"{len(rows) - survivors - failures} killed, {survivors} survived, {failures} not built, timed out or gone")
    return 1 if survivors or failures else 0


if __name__ == "__main__":
    sys.exit(main())
