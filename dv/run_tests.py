#!/usr/bin/env python3
"""Run the top-level test cases and judge the listed ones against dv/known_issues.txt."""

import argparse
import concurrent.futures
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

from known import describe_exit, judge_top, read_known


def read_cases(path):
    cases = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: expected name, build, scenario and seed")
            name, build, scenario, seed = fields[:4]
            tags = [field[1:] for field in fields[4:] if field.startswith("@")]
            options = [field for field in fields[4:] if not field.startswith("@")]
            cases.append({"name": name, "build": build, "scenario": scenario, "seed": seed, "options": options,
                          "tags": tags})
    return cases


def run_case(case, build_dir, log_dir, timeout, coverage_dir):
    binary = os.path.join(build_dir, case["build"], "Vmv_switch")
    command = [binary, "--name", case["name"], "--scenario", case["scenario"], "--seed", case["seed"],
               f"+verilator+seed+{case['seed']}", "+verilator+rand+reset+2"] + case["options"]
    if coverage_dir:
        coverage_file = os.path.join(coverage_dir, "top-" + case["name"] + ".dat")
        command.append("+verilator+coverage+file+" + coverage_file)
    log_path = os.path.join(log_dir, case["name"] + ".log")
    start = time.time()
    cpu = 0.0
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
        except FileNotFoundError:
            log.write(f"ERROR binary {binary} not found\n")
            code = 127
        else:
            # wait4 gives the CPU time of this case alone, which the runner reports beside the wall time
            timer = threading.Timer(timeout, process.kill)
            timer.start()
            _, status, usage = os.wait4(process.pid, 0)
            timer.cancel()
            process.returncode = code = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
            if code == -signal.SIGKILL and time.time() - start >= timeout:
                log.write(f"ERROR timed out after {timeout} s\n")
                code = 124
    if coverage_dir and code == 0 and not os.path.exists(coverage_file):
        with open(log_path, "a") as log:
            log.write(f"ERROR no coverage data written to {coverage_file}\n")
        code = 1
    with open(log_path) as log:
        text = log.read()
    return case, code, text, time.time() - start, cpu, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/topdv")
    parser.add_argument("--cases", default=os.path.join(os.path.dirname(__file__), "tests", "cases", "top_tests.txt"))
    parser.add_argument("--known", default=os.path.join(os.path.dirname(__file__), "known_issues.txt"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*", help="run only these test names")
    parser.add_argument("--tag", help="run only the cases tagged @TAG")
    parser.add_argument("--skip-tag", help="leave out the cases tagged @TAG")
    parser.add_argument("--builds", nargs="*", default=["small", "large"])
    parser.add_argument("--coverage-dir", help="write each case's coverage data here")
    arguments = parser.parse_args()

    cases = read_cases(arguments.cases)
    skipped = [case for case in cases if case["build"] not in arguments.builds]
    cases = [case for case in cases if case["build"] in arguments.builds]
    if arguments.only:
        cases = [case for case in cases if case["name"] in arguments.only]
    if arguments.tag:
        cases = [case for case in cases if arguments.tag in case["tags"]]
    if arguments.skip_tag:
        left_out = [case for case in cases if arguments.skip_tag in case["tags"]]
        cases = [case for case in cases if arguments.skip_tag not in case["tags"]]
        for case in left_out:
            print(f"NOT RUN {case['name']}  (tagged @{arguments.skip_tag}, make test-top-{arguments.skip_tag})")
    if not cases:
        print("ERROR no test case selected")
        return 1
    known = read_known(arguments.known)
    log_dir = os.path.join(arguments.build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)

    # longest cases first keeps every worker busy to the end; a warmup runs slots too
    def weight(case):
        slots = sum(int(option.split("=", 1)[1]) for option in case["options"]
                    if option.startswith(("slots=", "warmup=")))
        return (case["build"] != "large", -slots)

    order = sorted(cases, key=weight)
    passed = failed = known_failures = 0
    total_cpu = 0.0
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_case, case, arguments.build_dir, log_dir, arguments.timeout,
                               arguments.coverage_dir) for case in order]
        for future in concurrent.futures.as_completed(futures):
            case, code, text, seconds, cpu, log_path = future.result()
            total_cpu += cpu
            name = case["name"]
            lines = text.splitlines()
            results = [line for line in lines if line.startswith("RESULT ")]
            entry = known.get(name)
            problems = []
            if code == 0 and f"PASS {name}" in lines:
                verdict = "PASS"
            elif entry:
                problems = judge_top(text, code, name, entry["expected"])
                verdict = "FAIL" if problems else "KNOWN"
            else:
                problems = [line for line in lines if line.startswith("ERROR ") or "%Error" in line][:3]
                if code != 1 or not problems:
                    problems.append(f"{describe_exit(code)}, no PASS line")
                verdict = "FAIL"

            if verdict == "PASS":
                passed += 1
                note = "  (listed in known issues, now passes)" if entry else ""
                print(f"PASS  {name}  {seconds:.1f} s, {cpu:.1f} s CPU{note}")
            elif verdict == "KNOWN":
                known_failures += 1
                print(f"KNOWN {name}  {seconds:.1f} s, {cpu:.1f} s CPU  {entry['reason']}")
            else:
                failed += 1
                print(f"FAIL  {name}  {seconds:.1f} s, {cpu:.1f} s CPU  log {log_path}")
                if entry:
                    print("      listed in known issues, but not with this failure")
                for line in problems[:6]:
                    print(f"      {line}")
            for line in results:
                print(f"      {line}")
            sys.stdout.flush()

    for case in skipped:
        target = {"small": "test-top", "pnr": "pnr-gate-rtl"}.get(case["build"], "test-top-" + case["build"])
        print(f"NOT RUN {case['name']}  ({case['build']} build, make {target})")
    names = {case["name"] for case in read_cases(arguments.cases)}
    for name in sorted(set(known) - names):
        print(f"NOTE  {name} is listed in known issues and is not a case of {os.path.basename(arguments.cases)}")
    print(f"{len(order)} cases in {time.time() - started:.1f} s, {total_cpu:.1f} s CPU")
    print(f"{known_failures} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
