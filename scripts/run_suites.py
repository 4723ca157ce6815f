#!/usr/bin/env python3
"""Run the test suites listed in dv/suites.txt (or --list) and sum their results.

Each suite command gets its own build folder, in place of {build} or else as
its last argument, and must end its output with a line 'N passed, N failed'. A suite that exits non-zero with no
failing test, prints no such line or runs past its time limit counts as one
failure. Tests named in dv/known_issues.txt may fail without failing the run;
they are still run and reported. With --coverage every suite builds with
Verilator's line and user coverage and each run leaves a .dat file in the
suite's build folder, after the files of any earlier run have been removed.
"""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

RESULT = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
FAILED_TEST = re.compile(r"^FAIL[: ]\s*(\S+)")
COVERAGE_FLAGS = "--coverage-line --coverage-user"


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                entries.append(line)
    return entries


def run_suite(name, command, build, timeout, coverage):
    folder = os.path.join(build, name)
    os.makedirs(folder, exist_ok=True)
    env = dict(os.environ)
    env.pop("PNF_COVERAGE", None)
    if coverage:
        env["PNF_COVERAGE"] = COVERAGE_FLAGS
        for parent, _, files in os.walk(folder):
            for file in files:
                if file.endswith(".dat") and not file.endswith("__verFiles.dat"):
                    os.remove(os.path.join(parent, file))
    log_path = os.path.join(build, name + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            words = command.split()
            if "{build}" in words:
                words = [folder if word == "{build}" else word for word in words]
            else:
                words.append(folder)
            proc = subprocess.run(words, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout, env=env)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    elapsed = time.time() - start
    passed, failed, failing = 0, 0, []
    found = False
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT.match(line)
            if match:
                passed, failed = int(match.group(1)), int(match.group(2))
                found = True
            test = FAILED_TEST.match(line)
            if test:
                failing.append(test.group(1))
    problem = None
    if code == "timeout":
        problem = "time limit of %d s reached" % timeout
    elif not found:
        problem = "no result line (exit %s)" % code
    elif code != 0 and failed == 0:
        problem = "exit %s with no failing test" % code
    if problem:
        failed += 1
        failing.append(name)
    return name, passed, failed, failing, problem, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() // 2))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--list", default="dv/suites.txt")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--skip", nargs="*", default=[])
    parser.add_argument("--passed", help="file that receives the name of each suite that ends with no failure, "
                        "as it ends")
    parser.add_argument("--coverage", action="store_true", help="build and run with coverage")
    args = parser.parse_args()

    suites = []
    for entry in read_list(args.list):
        name, command = entry.split(None, 1)
        if (args.only is None or name in args.only) and name not in args.skip:
            suites.append((name, command))
    if not suites:
        print("no suite selected from %s" % args.list)
        print("0 passed, 1 failed")
        return 1
    known = {}
    for entry in read_list("dv/known_issues.txt"):
        key, reason = [part.strip() for part in entry.split("|", 1)]
        known[key] = reason

    os.makedirs(args.build, exist_ok=True)
    if args.passed:
        open(args.passed, "w").close()
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_suite, name, command, args.build, args.timeout,
                            args.coverage)
                for name, command in suites]
        for job in concurrent.futures.as_completed(jobs):
            results.append(job.result())
            name, passed, failed = results[-1][:3]
            if args.passed and failed == 0 and passed > 0:
                with open(args.passed, "a") as handle:
                    handle.write(name + "\n")

    total_passed, unexpected, known_failed = 0, 0, 0
    for name, passed, failed, failing, problem, elapsed, log_path in sorted(results):
        waived = [test for test in failing
                  if test in known or name + ":" + test in known or name in known]
        other = failed - len(waived) if failed >= len(waived) else 0
        if failed and not failing:
            other = failed
        total_passed += passed
        unexpected += other
        known_failed += len(waived)
        state = "ok" if failed == 0 else ("known issue" if other == 0 else "FAILED")
        print("%-14s %4d passed %4d failed  %6.1f s  %s%s" % (
            name, passed, failed, elapsed, state, " (" + problem + ")" if problem else ""))
        for test in failing:
            tag = "known" if test in waived else "new"
            print("    failing (%s): %s   log: %s" % (tag, test, log_path))
    print("known issues failing as listed in dv/known_issues.txt: %d" % known_failed)
    print("%d passed, %d failed" % (total_passed, unexpected))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
