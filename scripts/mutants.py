#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw: picks lines with shuf from the units' RTL (dv/mutant_units.txt), half of
them in control logic, and appends rows to dv/mutants.csv, keeping the rows
already there. Each line gets the first operator of OPERATORS that applies.

run: applies each row to a copy of the tree and runs the row's test suite
there. A row that names tests in its tests column hands them to the suite
command after the build folder, and only those run. A row is killed when the
suite reports a failing test, which includes the testbench's cycle watchdog. A
copy that does not build, a test name that the suite does not know, or a suite
that runs out of wall-clock time, is not a kill and is reported as such. The
output of each row's suite is kept in the build folder, and the report gives
the cpu seconds of each row's suite with its children.

When ccache is installed, a suite gets one copy of the tree for every three of
its rows, and each copy takes the suite's rows one after another, putting the
line back after each row. Verilator writes file names into its C++, so only a
copy at the same path lets the compiler cache serve the files that a row
leaves unchanged. Without ccache every row gets its own copy.

With --wait, a suite's rows start once its name is a line of that file. With
--until as well, the rows of a suite still missing from it when the --until
file appears are not run, and neither pass nor fail.
"""
import argparse
import concurrent.futures
import csv
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants.csv"
# a suite gets one copy for every three of its rows
ROWS_PER_COPY = 3
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "suite", "waiver", "tests"]
RESULT = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", "<"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![<>=!-])>(?![>=])", "<="),
    (r"\+", "-"),
    (r"(?<![<=!'\w])-(?![>:])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|done|grant|enable|fire|full|empty)\b|_q\b")
SKIP = re.compile(r"^\s*(//|module|endmodule|import|parameter|localparam|typedef|input|output|"
                  r"logic|end|begin|function|endfunction|package|endpackage|assert|assume|"
                  r"cover|property|endproperty|bind|for\b|`|\)|\(|\.)")


def mutate(text):
    code = text.split("//")[0]
    if "<=" in code:
        # keep the assignment operator of a nonblocking assignment
        head, _, tail = code.partition("<=")
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, tail)
            if match:
                start = len(head) + 2 + match.start()
                return text[:start] + replacement + text[start + len(match.group(0)):]
        return None
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        row["tests"] = row.get("tests") or ""
    return rows


def save(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = {"control": [], "data": []}
    for entry in open(args.units):
        if not entry.strip() or entry.startswith("#"):
            continue
        unit, suite, *paths = entry.split()
        if args.only and unit not in args.only:
            continue
        for path in paths:
            for number, text in enumerate(open(path), 1):
                if (path, str(number)) in taken or not text.strip() or SKIP.match(text):
                    continue
                if mutate(text) is None:
                    continue
                kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
                candidates[kind].append("\t".join([unit, suite, path, str(number)]))
    next_id = len(rows) + 1
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        picked = subprocess.run(["shuf", "-n", str(count), "--random-source=" + args.random_source],
                                input="\n".join(candidates[kind]) + "\n", capture_output=True,
                                text=True, check=True).stdout.splitlines()
        for entry in picked:
            unit, suite, path, number = entry.split("\t")
            old = open(path).read().splitlines()[int(number) - 1]
            rows.append({"id": "M%02d" % next_id, "unit": unit, "kind": kind, "file": path,
                         "line": number, "old": old.strip(), "new": mutate(old).strip(),
                         "suite": suite, "waiver": "", "tests": ""})
            next_id += 1
    save(rows)
    print("%d rows in %s" % (len(rows), TABLE))


def locate(lines, row):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def clear_binaries(folder):
    # a failed build keeps the last row's simulator, which a suite script could then run
    for parent, _, files in os.walk(folder):
        for file in files:
            path = os.path.join(parent, file)
            if os.access(path, os.X_OK) and not os.path.islink(path):
                os.remove(path)


def run_row(row, work, build, timeout):
    path = os.path.join(work, row["file"])
    original = open(path).read()
    lines = original.split("\n")
    index = locate(lines, row)
    if index is None:
        return row, "line gone", 0.0
    lines[index] = lines[index].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))
    clear_binaries(os.path.join(work, "build"))
    command = None
    for entry in open("dv/suites.txt"):
        if entry.split() and entry.split()[0] == row["suite"]:
            command = entry.split(None, 1)[1].split()
    log = os.path.join(build, row["id"] + ".log")
    expired = threading.Event()

    def expire(pid):
        expired.set()
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    try:
        with open(log, "w") as handle:
            proc = subprocess.Popen(command + [os.path.join(work, "build")] + row["tests"].split(),
                                    cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    start_new_session=True)
            # wait4 rather than communicate, to keep the cpu time of the suite and its children
            timer = threading.Timer(timeout, expire, (proc.pid,))
            timer.start()
            _, status, usage = os.wait4(proc.pid, 0)
            timer.cancel()
            proc.returncode = os.waitstatus_to_exitcode(status)
    finally:
        open(path, "w").write(original)
    seconds = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return row, "no result (wall-clock time-out)", seconds
    output = open(log).read()
    if re.search(r"^unknown test", output, re.M):
        return row, "no result (unknown test)", seconds
    found = RESULT.findall(output)
    if found:
        return row, "killed" if int(found[-1][1]) > 0 else "survived", seconds
    if re.search(r"^build (of \S+ )?failed", output, re.M):
        return row, "no result (build error)", seconds
    # an assertion or a fatal check stopped the simulation before its summary
    return row, "killed", seconds


def run_copy(name, rows, build, timeout):
    # the copies of one suite share its queue of rows, and each takes the next row when it is free
    if rows.empty():
        return []
    work = os.path.abspath(os.path.join(build, name))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    results = []
    while True:
        try:
            row = rows.get_nowait()
        except queue.Empty:
            break
        results.append(run_row(row, work, build, timeout))
    shutil.rmtree(work, ignore_errors=True)
    return results


def read_names(path):
    if not path or not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.strip() for line in handle if line.strip()}


def run(args):
    rows = [row for row in load() if not args.suites or row["suite"] in args.suites]
    os.makedirs(args.build, exist_ok=True)
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(args.build, "ccache")))
    shared = os.environ.get("OBJCACHE") == "ccache"
    waiting = {}
    for row in rows:
        waiting.setdefault(row["suite"] if shared else row["id"], []).append(row)
    states = {}
    cpu = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = []
        while waiting:
            ended = bool(args.until) and os.path.exists(args.until)
            ready = read_names(args.wait) if args.wait else None
            for name, members in list(waiting.items()):
                if ready is None or members[0]["suite"] in ready:
                    shared_rows = queue.Queue()
                    for row in members:
                        shared_rows.put(row)
                    for index in range(-(-len(members) // ROWS_PER_COPY)):
                        futures.append(pool.submit(run_copy, "%s.%d" % (name, index + 1), shared_rows,
                                                   args.build, args.timeout))
                    del waiting[name]
                elif ended or not args.until:
                    for row in members:
                        states[row["id"]] = "not run, its suite failed"
                    del waiting[name]
            if waiting:
                time.sleep(5)
        for future in futures:
            for row, state, seconds in future.result():
                states[row["id"]] = state
                cpu[row["id"]] = seconds

    counts = {}
    failures = 0
    kills = 0
    for row in rows:
        state = states[row["id"]]
        if state == "survived" and row["waiver"]:
            state = "survived, waived: " + row["waiver"]
        elif state not in ("killed", "not run, its suite failed"):
            failures += 1
        if state == "killed" or state.startswith("survived, waived"):
            kills += 1
        counts[state.split(",")[0]] = counts.get(state.split(",")[0], 0) + 1
        seconds = " (%.0f cpu s)" % cpu[row["id"]] if row["id"] in cpu else ""
        print("%s %-10s %s:%s  %s%s" % (row["id"], row["unit"], row["file"], row["line"], state, seconds))
    print("mutants: " + ", ".join("%d %s" % (n, s) for s, n in sorted(counts.items())))
    print("cpu time of the suites %.0f s" % sum(cpu.values()))
    print("%d passed, %d failed" % (kills, failures))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", default="dv/mutant_units.txt")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--random-source", default="rtl/bch/pnf_bch_dec_tables_pkg.sv")
    draw_parser.add_argument("--only", nargs="+", help="draw from these units alone")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=3000)
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--wait", help="file that names the suites whose rows may start")
    run_parser.add_argument("--until", help="file whose appearance ends the wait")
    run_parser.add_argument("suites", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
