#!/usr/bin/env python3
"""Read dv/known_issues.txt and judge whether a listed test failed exactly as its entry expects."""

import argparse
import os
import re
import sys

KNOWN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_issues.txt")


def read_known(path=KNOWN):
    # name, then any number of expected error texts in double quotes, then the reason
    known = {}
    if not os.path.exists(path):
        sys.exit(f"{path}: no known-issues list")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, rest = line.partition(" ")
            rest = rest.strip()
            expected = []
            while rest.startswith('"'):
                end = rest.find('"', 1)
                if end < 0:
                    sys.exit(f"{path}:{number}: unclosed expected error text")
                if end == 1:
                    sys.exit(f"{path}:{number}: empty expected error text")
                expected.append(rest[1:end])
                rest = rest[end + 1:].strip()
            if not rest:
                sys.exit(f"{path}:{number}: {name} has no reason")
            if name in known:
                sys.exit(f"{path}:{number}: {name} is listed twice")
            known[name] = {"expected": expected, "reason": rest}
    return known


def describe_exit(code):
    if code == 124:
        return "timed out"
    if code is not None and code < 0:
        return f"ended by signal {-code}"
    return f"exit code {code}"


# what keeps a failed run from being its listed failure, empty when it is exactly that
def judge(text, code, expected, error, summary):
    if not expected:
        return ["listed without an expected error text"]
    problems = []
    if code != 1:
        problems.append(describe_exit(code))
    counts = [int(found.group(1)) for found in map(summary.fullmatch, text.splitlines()) if found]
    seen = []
    for line in text.splitlines():
        found = error.fullmatch(line)
        if found:
            seen.append(found.group(1))
            if found.group(1) not in expected:
                problems.append(f"unexpected: {line}")
        elif "%Error" in line or "%Fatal" in line:
            problems.append(f"unexpected: {line}")
    for message in expected:
        if message not in seen:
            problems.append(f"missing: {message}")
    if len(counts) != 1:
        problems.append("no closing FAIL line with a failure count" if not counts else "more than one closing FAIL line")
    elif counts[0] != len(seen):
        problems.append(f"{counts[0]} failed checks counted, {len(seen)} reported")
    return problems


def judge_top(text, code, name, expected):
    # dv/tb prints ERROR and the message for every failed check, then FAIL, the name and errors=N
    error = re.compile(r"ERROR (.*)")
    summary = re.compile(rf"FAIL {re.escape(name)} errors=([0-9]+)")
    return judge(text, code, expected, error, summary)


def judge_sched(text, code, name, expected):
    # dv/sched prints FAIL, the test and the message for every failed check, then FAIL, the test and failures=N
    error = re.compile(rf"FAIL {re.escape(name)}: (.*)")
    summary = re.compile(rf"FAIL {re.escape(name)} \(.*\) failures=([0-9]+)")
    return judge(text, code, expected, error, summary)


def main():
    # the verdict on one scheduler run of a listed test, for dv/sched.mk
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default=KNOWN)
    parser.add_argument("--label", default="")
    parser.add_argument("name")
    parser.add_argument("code", type=int)
    parser.add_argument("log")
    arguments = parser.parse_args()

    entry = read_known(arguments.known).get(arguments.name)
    if entry is None:
        print(f"{arguments.label}FAIL {arguments.name}: not listed in {arguments.known}")
        return 1
    try:
        with open(arguments.log) as handle:
            text = handle.read()
    except OSError as problem:
        print(f"{arguments.label}FAIL {arguments.name}: {problem}")
        return 1
    if arguments.code == 0 and re.search(rf"^PASS {re.escape(arguments.name)} ", text, re.MULTILINE):
        print(f"{arguments.label}PASS {arguments.name} (listed in known issues, now passes)")
        return 0
    problems = judge_sched(text, arguments.code, arguments.name, entry["expected"])
    if not problems:
        print(f"{arguments.label}KNOWN {arguments.name}: {entry['reason']}")
        return 0
    print(f"{arguments.label}FAIL {arguments.name}: listed in known issues, but not its listed failure")
    for problem in problems[:6]:
        print(f"  {problem}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
