#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

RTL_FILE = re.compile(r"(?:^|/)(rtl/[a-z]+/[A-Za-z0-9_]+\.sv)$")
# every point of a decision arm, as Verilator names them in the o field
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_dat(path):
    points = []
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError("no coverage header")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ValueError(f"line {number} unreadable")
        fields = {}
        for pair in match.group(1).split("\x01"):
            if pair:
                key, _, value = pair.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def expand_lines(text, first):
    if not text:
        return {first}
    result = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        result.update(range(int(low), int(high or low) + 1))
    return result


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def locate(lines, hint, first, last):
    # a region is found by the text of its first and last lines, nearest to
    # the line where it was written, so that edits above it do not move it
    starts = [index for index, text in enumerate(lines, 1) if text.strip() == first]
    if not starts:
        return None
    start = min(starts, key=lambda candidate: abs(candidate - hint))
    if last == "-":
        return {start}
    for end in range(start, len(lines) + 1):
        if lines[end - 1].strip() == last:
            return set(range(start, end + 1))
    return None


def read_table(path, columns):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t")]
            if len(fields) < columns or not all(fields[:columns]):
                raise ValueError(f"{path}:{number}: expected {columns} tab-separated fields, all filled")
            rows.append((number, fields))
    return rows


def expected_top_cases(path, build):
    names = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            # make test-top leaves out the cases tagged @long, so they write no data there
            if len(fields) >= 4 and fields[1] == build and "@long" not in fields[4:]:
                names.append("top-" + fields[0])
    return names


def cover_name(fields):
    if fields.get("t") == "covergroup":
        return fields.get("h", "")
    return fields.get("o", "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--expect", nargs="*", default=[])
    parser.add_argument("--cases")
    parser.add_argument("--build", default="small")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--misses")
    parser.add_argument("--root", default=".", help="the repository whose sources the exclusions name")
    arguments = parser.parse_args()
    failures = []

    # every run must have left readable data
    expected = list(arguments.expect)
    if arguments.cases:
        expected += expected_top_cases(arguments.cases, arguments.build)
    hits_by_run = collections.defaultdict(set)
    for name in expected:
        path = os.path.join(arguments.data, name + ".dat")
        if not os.path.exists(path):
            failures.append(f"coverage data missing: {path}")
            continue
        try:
            for fields, count in parse_dat(path):
                if fields.get("t") in ("user", "covergroup") and count:
                    hits_by_run[cover_name(fields)].add(name)
        except (OSError, ValueError) as error:
            failures.append(f"coverage data unreadable: {path}: {error}")
    try:
        merged = parse_dat(arguments.merged)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: merged data unreadable: {arguments.merged}: {error}")
        return 1

    # design points, summed over builds, testbenches and instances
    blocks = collections.defaultdict(lambda: [0, set()])
    covers = collections.Counter()
    for fields, count in merged:
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            covers[cover_name(fields)] += count
            continue
        if kind not in ("line", "branch"):
            continue
        match = RTL_FILE.search(fields.get("f", ""))
        if not match or match.group(1).endswith("_checker.sv"):
            continue
        first = int(fields.get("l", "0"))
        key = (match.group(1), first, fields.get("n", ""), fields.get("o", ""))
        blocks[key][0] += count
        # an implicit else has no lines of its own
        if fields.get("S"):
            blocks[key][1] |= expand_lines(fields["S"], first)

    line_hit = collections.defaultdict(dict)
    branch_hit = collections.defaultdict(dict)
    for (path, first, column, kind), (count, numbers) in blocks.items():
        for number in numbers:
            line_hit[path][number] = line_hit[path].get(number, False) or count > 0
        if kind in BRANCH_KINDS:
            branch_hit[path][(first, column, kind)] = count > 0

    # exclusions, each with its reason and each matching something
    excluded_lines = collections.defaultdict(set)
    excluded_branches = collections.defaultdict(set)
    try:
        exclusions = read_table(arguments.exclusions, 5)
    except (OSError, ValueError) as error:
        exclusions = []
        failures.append(f"exclusions unreadable: {error}")
    for number, (path, hint, first, last, _reason) in exclusions:
        try:
            with open(os.path.join(arguments.root, path)) as handle:
                source = handle.read().splitlines()
            chosen = locate(source, int(hint), first, last)
        except (OSError, ValueError) as error:
            failures.append(f"{arguments.exclusions}:{number}: {error}")
            continue
        if chosen is None:
            failures.append(f"{arguments.exclusions}:{number}: text not found in {path}")
            continue
        lines = {line for line in line_hit.get(path, {}) if line in chosen}
        branches = {key for key in branch_hit.get(path, {}) if key[0] in chosen}
        if not lines and not branches:
            failures.append(f"{arguments.exclusions}:{number}: {path} {ranges(chosen)} matches no line or branch")
        excluded_lines[path] |= lines
        excluded_branches[path] |= branches

    units = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for path in sorted(set(line_hit) | set(branch_hit)):
        unit = units[path.split("/")[1]]
        lines = {line: hit for line, hit in line_hit[path].items() if line not in excluded_lines[path]}
        branches = {key: hit for key, hit in branch_hit[path].items() if key not in excluded_branches[path]}
        unit[0] += sum(lines.values())
        unit[1] += len(lines)
        unit[2] += sum(branches.values())
        unit[3] += len(branches)
        unit[4] += len(excluded_lines[path])
        unit[5] += len(excluded_branches[path])
        lost_lines = [line for line, hit in lines.items() if not hit]
        lost_branches = sorted(key for key, hit in branches.items() if not hit)
        if lost_lines or lost_branches:
            missed.append((path, lost_lines, lost_branches))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<12}{'lines':>18}{'branches':>18}{'excluded':>12}")
    total = [0, 0, 0, 0, 0, 0]
    for name in sorted(units):
        figures = units[name]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{name:<12}{figures[0]:>7}/{figures[1]:<5}{percent(figures[0], figures[1]):5.1f}%"
              f"{figures[2]:>7}/{figures[3]:<5}{percent(figures[2], figures[3]):5.1f}%"
              f"{figures[4]:>6}/{figures[5]:<5}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<12}{total[0]:>7}/{total[1]:<5}{line_percent:5.1f}%"
          f"{total[2]:>7}/{total[3]:<5}{branch_percent:5.1f}%{total[4]:>6}/{total[5]:<5}")
    raw_lines = (sum(sum(hits.values()) for hits in line_hit.values()), sum(len(hits) for hits in line_hit.values()))
    raw_branches = (sum(sum(hits.values()) for hits in branch_hit.values()),
                    sum(len(hits) for hits in branch_hit.values()))
    print(f"{'no excl.':<12}{raw_lines[0]:>7}/{raw_lines[1]:<5}{percent(*raw_lines):5.1f}%"
          f"{raw_branches[0]:>7}/{raw_branches[1]:<5}{percent(*raw_branches):5.1f}%")

    report = []
    for path, lost_lines, lost_branches in missed:
        report.append(f"{path}: lines {ranges(lost_lines) or 'none'}")
        for first, _column, kind in lost_branches:
            report.append(f"{path}:{first}: branch {kind}")
    if arguments.misses:
        with open(arguments.misses, "w") as handle:
            handle.write("\n".join(report) + "\n")
    print("missed lines and branches:")
    for line in report:
        print("  " + line)

    # cover points of the test plan
    try:
        planned = read_table(arguments.cover_points, 3)
    except (OSError, ValueError) as error:
        planned = []
        failures.append(f"cover points unreadable: {error}")
    print("cover points:")
    listed = set()
    for _number, (name, place, _text) in planned:
        listed.add(name)
        count = covers.get(name)
        runs = sorted(hits_by_run.get(name, ()))
        if count is None:
            state = "MISSED (not in the data)"
            failures.append(f"cover point {name} is not in the data")
        elif count == 0:
            state = "MISSED"
            failures.append(f"cover point {name} missed")
        else:
            shown = ", ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
            state = f"hit {count} ({shown})"
        print(f"  {name:<32}{place:<12}{state}")
    for name in sorted(set(covers) - listed):
        print(f"  {name:<32}{'unlisted':<12}{'hit ' + str(covers[name]) if covers[name] else 'not hit'}")

    if line_percent < arguments.minimum:
        failures.append(f"line coverage {line_percent:.1f}% is under {arguments.minimum:g}%")
    if branch_percent < arguments.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is under {arguments.minimum:g}%")
    for failure in failures:
        print("FAIL coverage: " + failure)
    if not failures:
        print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
              f"{len(planned)} cover points hit")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
