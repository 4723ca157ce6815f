#!/usr/bin/env python3
"""Apply each deliberate bug of dv/planted.csv to a copy, build the chip there and run the row's test.

A row is caught only when its test fails and the log holds the check the row names.
"""
import argparse
import csv
import os
import queue
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/planted.csv"

# script, build folder, binary and extra plusargs of each build; a test named stream_* runs on the stream build
BUILDS = {
    "ring": ("dv/run_top.sh", "build/top", "tb_top", ["+OUTDIR=build"]),
    "stream": ("dv/run_stream.sh", "build/stream", "tb_stream_top", []),
}


def load():
    with open(TABLE) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def run_row(row, work, build, build_jobs, timeout):
    log = os.path.abspath(os.path.join(build, row["id"] + ".log"))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, row["file"])
    text = open(path).read()
    if text.count(row["old"]) != 1:
        shutil.rmtree(work, ignore_errors=True)
        return row, "missed", "old text is not in the file exactly once"
    open(path, "w").write(text.replace(row["old"], row["new"]))

    script, folder, binary, extra = BUILDS["stream" if row["test"].startswith("stream_") else "ring"]
    env = dict(os.environ, PNF_BUILD_JOBS=str(build_jobs))
    proc = subprocess.run(["bash", script, "--build-only", folder], cwd=work, env=env,
                          capture_output=True, text=True)
    if proc.returncode != 0:
        shutil.copy(os.path.join(work, folder, "build.log"), log)
        shutil.rmtree(work, ignore_errors=True)
        return row, "missed", "build failed"
    command = [os.path.join(folder, "obj", binary), "+TEST=" + row["test"], "+WATCHDOG=" + row["watchdog"],
               "+verilator+seed+" + row["seed"], "+verilator+rand+reset+2", "+verilator+error+limit+1000"] + extra
    with open(log, "w") as handle:
        try:
            subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write("wall-clock time-out\n")
    shutil.rmtree(work, ignore_errors=True)

    output = open(log).read()
    passed = re.search(r"^TEST %s PASS" % re.escape(row["test"]), output, re.M) and "%Error" not in output
    found = re.search(row["caught"], output, re.M)
    if passed:
        return row, "missed", "the test passed"
    if not found:
        return row, "missed", "the test failed, but not on the named check"
    line = output[output.rfind("\n", 0, found.start()) + 1:output.find("\n", found.end())]
    return row, "caught", line.strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/planted")
    parser.add_argument("--jobs", type=int, default=1, help="rows built at once, two compile jobs in all")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds of one test run")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = [row for row in load() if not args.ids or row["id"] in args.ids]
    if not rows:
        print("no row selected")
        print("0 caught, 1 missed")
        return 1
    os.makedirs(args.build, exist_ok=True)
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(args.build, "ccache")))
    build_jobs = max(1, 2 // args.jobs)

    # Verilator writes file names into its C++, so the compiler cache serves a row only the files of
    # an earlier row built at the same path: each worker builds its rows one after another in one folder
    waiting = queue.Queue()
    for row in rows:
        waiting.put(row)

    def worker(index):
        work = os.path.abspath(os.path.join(args.build, "slot%d" % index))
        done = []
        while True:
            try:
                row = waiting.get_nowait()
            except queue.Empty:
                return done
            done.append(run_row(row, work, args.build, build_jobs, args.timeout))
            print("ended %s: %s" % (row["id"], done[-1][1]), flush=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        finished = [result for part in pool.map(worker, range(args.jobs)) for result in part]
    order = {row["id"]: index for index, row in enumerate(rows)}
    results = sorted(finished, key=lambda result: order[result[0]["id"]])
    for row, verdict, detail in results:
        print("%s %s (%s seed %s): %s" % (verdict.upper(), row["id"], row["test"], row["seed"], detail))
    missed = sum(1 for _, verdict, _ in results if verdict != "caught")
    print("%d caught, %d missed" % (len(results) - missed, missed))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
