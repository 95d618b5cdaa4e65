#!/usr/bin/env python3
"""Runs the cover rows of the test table in Verilator with line, branch and
covergroup coverage, merges the results and reports them against the targets."""

import argparse
import collections
import heapq
import itertools
import os
import pathlib
import resource
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from run_tests import FAIL_LINE, PASS_LINE, expected_failure, parse_table  # noqa: E402

TARGET = 90.0
VERILATE_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
                  "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                  # one copy of each module's code, not one per instance
                  "-fno-inline",
                  # no function so large that its file holds up the compile
                  "--output-split", "3000", "--output-split-cfuncs", "3000"]
# every C++ file costs about a processor second of headers, so the files are
# grouped, about one group per 12 kB of Verilog.
SOURCE_BYTES_PER_GROUP = 12000
# only models with a random-init row need random values for unknowns
RANDOM_INIT_FLAGS = ["--x-assign", "unique", "--x-initial", "unique"]
# on the 16-port build -O1 added about 370 processor seconds of compile and
# saved about 95 seconds on each row, so it pays from four rows on.
OPTIMIZED_ROWS = 4
WALL_FACTOR = 4


def split_options(options):
    params, plusargs, seed, random_init = [], [], "1", False
    words = iter(options)
    for word in words:
        value = next(words, None)
        if value is None:
            sys.exit(f"option {word} has no value")
        if word == "--param":
            params.append(value)
        elif word == "--plusarg":
            plusargs.append(value)
        elif word == "--seed":
            seed = value
        elif word == "--random-init":
            random_init = True
        else:
            sys.exit(f"unknown option {word}")
    return tuple(sorted(params)), plusargs, seed, random_init


def source_size(filelist, seen=None):
    """Bytes of the sources that a file list names, as a guess of build cost."""
    seen = set() if seen is None else seen
    path = pathlib.Path(filelist)
    if path in seen or not path.is_file():
        return 0
    seen.add(path)
    total = 0
    words = iter(path.read_text().split())
    for word in words:
        if word in ("-f", "-F"):
            name = next(words, "")
            total += source_size(name, seen) or source_size(path.parent / name, seen)
        elif not word.startswith(("-", "+")):
            for candidate in (pathlib.Path(word), path.parent / word):
                if candidate.is_file():
                    total += candidate.stat().st_size
                    break
    return total


def directory_bytes(directory, pattern):
    return sum(path.stat().st_size for path in directory.glob(pattern))


class JobPool:
    """Job tokens in a pipe, handed to every make as its jobserver, so that the
    script's own tasks and the compiles together never run more than the
    given number of jobs."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.read_end, self.write_end = os.pipe()
        os.write(self.write_end, b"+" * jobs)

    def take(self):
        # make may leave the pipe non-blocking, and another client may win the token
        while True:
            select.select([self.read_end], [], [])
            try:
                return os.read(self.read_end, 1)
            except BlockingIOError:
                continue

    def give(self, token):
        os.write(self.write_end, token)

    def make(self, command, log, directory):
        """Runs make as a client of the pool and returns its status with its own
        and its children's processor seconds."""
        environment = dict(os.environ,
                           MAKEFLAGS=f"-j{self.jobs} --jobserver-auth={self.read_end},{self.write_end}")
        process = subprocess.Popen(command, cwd=directory, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, pass_fds=(self.read_end, self.write_end))
        return wait_with_usage(process)


def wait_with_usage(process, timeout=None):
    """Waits for a process and returns its status and processor seconds, or
    'timeout' after killing it."""
    deadline = None if timeout is None else time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG if deadline else 0)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            process.kill()
            _, _, usage = os.wait4(process.pid, 0)
            process.returncode = -9
            return "timeout", usage.ru_utime + usage.ru_stime
        time.sleep(0.5)


class Scheduler:
    """Starts ready tasks in priority order, each holding one job token while it
    runs. A task may queue further tasks when it ends."""

    def __init__(self, pool):
        self.pool = pool
        self.ready = []
        self.order = itertools.count()
        self.outstanding = 0
        self.lock = threading.Condition()
        self.threads = []
        self.errors = []

    def add(self, priority, task):
        with self.lock:
            heapq.heappush(self.ready, (priority, next(self.order), task))
            self.outstanding += 1
            self.lock.notify_all()

    def run(self):
        while True:
            with self.lock:
                while not self.ready and self.outstanding:
                    self.lock.wait()
                if not self.outstanding:
                    break
            token = self.pool.take()
            with self.lock:
                _, _, task = heapq.heappop(self.ready)
            thread = threading.Thread(target=self.start, args=(task, token))
            thread.start()
            self.threads.append(thread)
        for thread in self.threads:
            thread.join()

    def start(self, task, token):
        try:
            task()
        except Exception as error:  # noqa: BLE001
            # a task that breaks must fail the run, not vanish with its thread
            with self.lock:
                self.errors.append(repr(error))
        finally:
            self.pool.give(token)
            with self.lock:
                self.outstanding -= 1
                self.lock.notify_all()


class Build:
    def __init__(self, key, rows, directory):
        self.filelist, self.top, self.params, self.random_init = key
        self.rows = rows
        self.directory = directory
        self.weight = source_size(self.filelist)
        self.times = dict(front_end=0.0, front_end_cpu=0.0, compile=0.0, compile_cpu=0.0,
                          runs=0.0, longest_run=0.0)
        self.cpp_bytes = 0

    def name(self):
        return " ".join([self.top, *self.params])

    def front_end(self):
        self.directory.mkdir(parents=True, exist_ok=True)
        groups = max(2, round(self.weight / SOURCE_BYTES_PER_GROUP))
        command = ["verilator", *VERILATE_FLAGS, "--output-groups", str(groups),
                   *(RANDOM_INIT_FLAGS if self.random_init else []),
                   "-f", self.filelist, "--top-module", self.top,
                   "-Mdir", str(self.directory), "-o", "sim",
                   *[f"-G{param}" for param in self.params]]
        start = time.monotonic()
        with open(self.directory / "build.log", "w") as log:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
            status, cpu = wait_with_usage(process)
        self.times["front_end"] = time.monotonic() - start
        self.times["front_end_cpu"] = cpu
        # a cover construct that Verilator skips would leave its bins out of the count unseen
        text = (self.directory / "build.log").read_text(errors="replace")
        self.cpp_bytes = directory_bytes(self.directory, "*.cpp")
        return status == 0 and "%Warning-COVERIGN" not in text

    def compile(self, pool):
        level = "-O1" if len(self.rows) >= OPTIMIZED_ROWS else "-O0"
        start = time.monotonic()
        with open(self.directory / "build.log", "a") as log:
            status, cpu = pool.make(["make", "-f", f"V{self.top}.mk", f"OPT_FAST={level}",
                                     f"OPT_SLOW={level}", f"OPT_GLOBAL={level}", "sim"],
                                    log, self.directory)
        self.times["compile"] = time.monotonic() - start
        self.times["compile_cpu"] = cpu
        if status == 0:
            # the model is all that the runs need, and a top-level build leaves
            # about 0.5 GB of sources and objects
            for pattern in ("*.cpp", "*.o", "*.h", "*.d", "*.gch", "*.a"):
                for path in self.directory.glob(pattern):
                    path.unlink()
        return status == 0


def run(row, binary, data_dir, timeout):
    _, plusargs, seed, random_init = split_options(row["options"])
    data = data_dir / f"{row['name']}.dat"
    log = data_dir / f"{row['name']}.log"
    command = [str(binary), *[f"+{word}" for word in plusargs], f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    if random_init:
        command.append("+verilator+rand+reset+2")
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        # the limit is on processor time, because make ci runs coverage at low
        # priority and a waiting run must not time out
        resource.prlimit(process.pid, resource.RLIMIT_CPU, (timeout, timeout))
        status, _ = wait_with_usage(process, WALL_FACTOR * timeout)
    if status == -signal.SIGXCPU:
        status = "timeout"
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    passed = status == 0 and PASS_LINE.search(text) and not FAIL_LINE.search(text)
    return bool(passed), status, log, data.exists(), seconds


def read_exclusions(path):
    """Line ranges per file and cover bins by name, each with its reason."""
    ranges, bins = [], {}
    if not pathlib.Path(path).exists():
        return ranges, bins
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        place, _, reason = (field.strip() for field in line.partition("|"))
        if not place or not reason:
            sys.exit(f"{path}:{number}: expected FILE:FIRST[-LAST] | REASON or BIN | REASON")
        name, colon, lines = place.partition(":")
        if not colon:
            bins[place] = number
            continue
        first, _, last = lines.partition("-")
        if not first.isdigit() or not (last or first).isdigit():
            sys.exit(f"{path}:{number}: bad line range {lines}")
        ranges.append((name, int(first), int(last or first), number))
    return ranges, bins


def excluded_line(ranges, name, line, used):
    for file_name, first, last, number in ranges:
        if file_name == name and first <= line <= last:
            used.add(number)
            return True
    return False


def read_info(path, ranges, used):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for entry in pathlib.Path(path).read_text().splitlines():
        tag, _, value = entry.partition(":")
        if tag == "SF":
            current = os.path.relpath(value)
        elif tag in ("DA", "BRDA"):
            fields = value.split(",")
            if excluded_line(ranges, current, int(fields[0]), used):
                continue
            hits = int(fields[-1]) if fields[-1] != "-" else 0
            # one record per parameter set of a module can share a key, and a hit in any counts
            table = lines if tag == "DA" else branches
            key = tuple(fields[:-1])
            table[current][key] = table[current].get(key, 0) + hits
    return lines, branches


def read_cover_bins(path):
    """Hit count of every covergroup bin in a merged Verilator data file, by
    group.point.bin, with ignore and illegal bins left out."""
    counts = collections.Counter()
    for entry in pathlib.Path(path).read_text(errors="replace").splitlines():
        if not entry.startswith("C '"):
            continue
        key, _, hits = entry[3:].rpartition("' ")
        fields = dict(field.partition("\x02")[::2] for field in key.split("\x01") if field)
        if fields.get("t") != "covergroup":
            continue
        if fields.get("bin_type") in ("ignore", "illegal"):
            continue
        counts[fields["h"]] += int(hits)
    return counts


def report_cover(counts, excluded_bins, used_bins):
    groups = collections.defaultdict(list)
    for name, hits in sorted(counts.items()):
        if name in excluded_bins:
            used_bins.add(name)
            continue
        groups[name.split(".", 1)[0]].append((name, hits))
    print(f"{'cover group':48} {'bins hit':>18}")
    unhit = []
    for group, entries in groups.items():
        hit = sum(1 for _, hits in entries if hits)
        print(f"{group:48} {hit:5}/{len(entries):<5} {percent(hit, len(entries)):5.1f}%")
        unhit += [name for name, hits in entries if not hits]
    for name in unhit:
        print(f"  unhit: {name}")
    total = sum(len(entries) for entries in groups.values())
    print(f"{'total':48} {total - len(unhit):5}/{total:<5}")
    return total, unhit


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(lines, branches, rtl_files):
    print(f"{'file':48} {'lines':>18} {'branches':>18}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        if name not in lines and name not in branches:
            print(f"{name:48} {'no data':>18} {'no data':>18}")
            continue
        counts = [sum(1 for hits in lines[name].values() if hits), len(lines[name]),
                  sum(1 for hits in branches[name].values() if hits), len(branches[name])]
        totals = [total + count for total, count in zip(totals, counts)]
        print(f"{name:48} {counts[0]:5}/{counts[1]:<5} {percent(*counts[:2]):5.1f}%"
              f" {counts[2]:5}/{counts[3]:<5} {percent(*counts[2:]):5.1f}%")
    line_percent, branch_percent = percent(*totals[:2]), percent(*totals[2:])
    print(f"{'total':48} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}%"
          f" {totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")
    return line_percent, branch_percent


def report_times(builds, path):
    header = (f"{'build':60} {'C++ MB':>7} {'front s':>8} {'C++ cpu s':>10} {'C++ s':>7}"
              f" {'rows':>5} {'runs s':>8} {'longest s':>10}")
    lines = [header]
    for build in sorted(builds, key=lambda build: -build.times["compile_cpu"]):
        times = build.times
        lines.append(f"{build.name()[:60]:60} {build.cpp_bytes / 1e6:7.1f}"
                     f" {times['front_end']:8.0f} {times['compile_cpu']:10.0f}"
                     f" {times['compile']:7.0f} {len(build.rows):5} {times['runs']:8.0f}"
                     f" {times['longest_run']:10.0f}")
    totals = [sum(build.times[name] for build in builds)
              for name in ("front_end_cpu", "compile_cpu", "runs")]
    lines.append(f"processor time: front end {totals[0]:.0f} s, C++ {totals[1]:.0f} s,"
                 f" runs {totals[2]:.0f} s")
    text = "\n".join(lines)
    pathlib.Path(path).write_text(text + "\n")
    print(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800,
                        help="processor seconds per run, and four times that in real time")
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--group", action="append", default=[])
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    args = parser.parse_args()
    start = time.monotonic()

    rows = parse_table(args.table, set(args.group or ["cover"]))
    if not rows:
        sys.exit("no test selected")
    ranges, excluded_bins = read_exclusions(args.exclusions)
    work = pathlib.Path(args.work).resolve()
    data_dir = work / "data"
    for old in [work / "data", *work.glob("build*")]:
        shutil.rmtree(old, ignore_errors=True)
    data_dir.mkdir(parents=True)

    # one build per file list, top and parameter set
    grouped = collections.defaultdict(list)
    for row in rows:
        params, _, _, random_init = split_options(row["options"])
        grouped[(row["filelist"], row["top"], params)].append((row, random_init))
    builds = []
    for index, ((filelist, top, params), members) in enumerate(grouped.items()):
        key = (filelist, top, params, any(random_init for _, random_init in members))
        builds.append(Build(key, [row for row, _ in members], work / f"build{index}"))

    pool = JobPool(args.jobs)
    scheduler = Scheduler(pool)
    counts = collections.Counter()
    lock = threading.Lock()

    def say(text):
        with lock:
            print(text, flush=True)

    def record_run(build, row):
        passed, status, log, wrote, seconds = run(row, build.directory / "sim", data_dir,
                                                  args.timeout)
        with lock:
            build.times["runs"] += seconds
            build.times["longest_run"] = max(build.times["longest_run"], seconds)
            if row["expect"] == "known-failure":
                timed_out = status == "timeout"
                reason = None if passed else expected_failure(
                    row, -1 if timed_out else status, timed_out, log.read_text(errors="replace"))
                if passed:
                    verdict = "UNEXPECTED PASS"
                else:
                    verdict = "known failure" if reason is None else f"FAIL ({reason})"
                counts["failed"] += passed or reason is not None
                counts["known"] += not passed and reason is None
            else:
                verdict = "ok" if passed else f"FAIL ({status})"
                counts["failed"] += not passed
            # a run that writes no data would lower the figures unseen
            if not wrote:
                verdict += ", no data"
                counts["failed"] += row["expect"] == "pass" and passed
        say(f"{verdict:16} {seconds:7.1f} s  {row['name']}  ({log})")

    def built(build, ok, step):
        if ok:
            return True
        say(f"{'BUILD FAILED':16} {step} of {build.name()}  ({build.directory / 'build.log'})")
        for row in build.rows:
            say(f"{'NOT BUILT':16} {row['name']}")
            with lock:
                counts["failed"] += 1
        return False

    def compile_step(build):
        if not built(build, build.compile(pool), "C++ compile"):
            return
        say(f"{'built':16} {build.times['compile']:7.1f} s  {build.name()}")
        for row in build.rows:
            scheduler.add((-build.weight, 0), lambda build=build, row=row: record_run(build, row))

    def front_end_step(build):
        if not built(build, build.front_end(), "front end"):
            return
        scheduler.add((-build.weight, 1), lambda build=build: compile_step(build))

    # the largest builds first, and each build's compile and runs ahead of
    # smaller front ends, so that the long tasks do not end up last
    for build in builds:
        scheduler.add((-build.weight, 2), lambda build=build: front_end_step(build))
    scheduler.run()
    for error in scheduler.errors:
        print(f"TASK FAILED      {error}")
    counts["failed"] += len(scheduler.errors)
    print()
    report_times(builds, work / "times.txt")
    print()

    # merge and report the RTL only
    data = sorted(data_dir.glob("*.dat"))
    if not data:
        sys.exit("no coverage data written")
    merged = work / "merged.dat"
    info = work / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(work / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True,
                   stdout=subprocess.DEVNULL)

    used_lines, used_bins = set(), set()
    lines, branches = read_info(info, ranges, used_lines)
    rtl_files = sorted(str(path) for path in pathlib.Path("rtl").rglob("*.sv"))
    line_percent, branch_percent = report(lines, branches, rtl_files)
    unmeasured = [name for name in rtl_files if name not in lines and name not in branches]
    print()
    bins_total, unhit = report_cover(read_cover_bins(merged), excluded_bins, used_bins)

    # an exclusion that matches nothing is stale
    stale = [f"{args.exclusions}:{number}" for *_, number in ranges if number not in used_lines]
    stale += [f"{args.exclusions}:{number}" for name, number in excluded_bins.items()
              if name not in used_bins]
    for place in stale:
        print(f"exclusion matches nothing: {place}")

    failed, known = counts["failed"], counts["known"]
    met = (line_percent >= TARGET and branch_percent >= TARGET and bins_total > 0
           and not unhit and not stale)
    print(f"{len(rows) - failed - known} of {len(rows)} runs passed ({known} known failures), "
          f"{len(unmeasured)} RTL files without coverage data, lines {line_percent:.1f}%, "
          f"branches {branch_percent:.1f}%, {len(unhit)} of {bins_total} cover bins unhit, "
          f"target {'met' if met else 'not met'}")
    print(f"annotated sources in {work / 'annotated'}")
    print(f"coverage took {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    return 0 if failed == 0 and met else 1


if __name__ == "__main__":
    sys.exit(main())
