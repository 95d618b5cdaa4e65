#!/usr/bin/env python3
"""Runs the ci rows of the test table in Verilator with line and branch
coverage, merges the results and reports the RTL's coverage per file."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from run_tests import FAIL_LINE, PASS_LINE, parse_table  # noqa: E402

TARGET = 90.0
BUILD_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
               "--x-assign", "unique", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style"]
# the runs are short, so the C++ is compiled without optimization to save build time
MAKE_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]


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
    return tuple(params), plusargs, seed, random_init


def build(key, directory, build_jobs):
    filelist, top, params = key
    directory.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *BUILD_FLAGS, *MAKE_FLAGS, "-f", filelist, "--top-module", top,
               "-Mdir", str(directory), "-o", "sim", "-j", str(build_jobs)]
    command += [f"-G{param}" for param in params]
    start = time.monotonic()
    with open(directory / "build.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    return status == 0, time.monotonic() - start


def run(row, binary, data_dir, timeout):
    params, plusargs, seed, random_init = split_options(row["options"])
    data = data_dir / f"{row['name']}.dat"
    log = data_dir / f"{row['name']}.log"
    command = [str(binary), *[f"+{word}" for word in plusargs], f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{data}"]
    if random_init:
        command.append("+verilator+rand+reset+2")
    try:
        with open(log, "w") as handle:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        status = "timeout"
    text = log.read_text(errors="replace")
    passed = status == 0 and PASS_LINE.search(text) and not FAIL_LINE.search(text)
    return bool(passed), status, log


def read_exclusions(path):
    excluded = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        place, _, reason = (field.strip() for field in line.partition("|"))
        name, _, lines = place.partition(":")
        if not reason or not lines:
            sys.exit(f"{path}:{number}: expected FILE:FIRST[-LAST] | REASON")
        first, _, last = lines.partition("-")
        excluded.setdefault(name, set()).update(range(int(first), int(last or first) + 1))
    return excluded


def read_info(path, excluded):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    for entry in pathlib.Path(path).read_text().splitlines():
        tag, _, value = entry.partition(":")
        if tag == "SF":
            current = os.path.relpath(value)
        elif tag in ("DA", "BRDA"):
            fields = value.split(",")
            if int(fields[0]) in excluded.get(current, ()):
                continue
            hits = int(fields[-1]) if fields[-1] != "-" else 0
            table = lines if tag == "DA" else branches
            table[current][tuple(fields[:-1])] = hits
    return lines, branches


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--group", default="ci")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    args = parser.parse_args()

    rows = parse_table(args.table, {args.group})
    if not rows:
        sys.exit("no test selected")
    work = pathlib.Path(args.work).resolve()
    data_dir = work / "data"
    data_dir.mkdir(parents=True, exist_ok=True)
    for old in data_dir.glob("*.dat"):
        old.unlink()

    # one build per file list, top and parameter set
    builds = {}
    for row in rows:
        key = (row["filelist"], row["top"], split_options(row["options"])[0])
        builds.setdefault(key, work / f"build{len(builds)}")
    build_jobs = max(1, args.jobs // len(builds))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        built = dict(zip(builds, pool.map(lambda key: build(key, builds[key], build_jobs),
                                          builds)))
    for key, (ok, seconds) in built.items():
        print(f"{'built' if ok else 'BUILD FAILED':16} {seconds:7.1f} s  "
              f"{key[1]} {' '.join(key[2])}  ({builds[key] / 'build.log'})", flush=True)

    # runs
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in rows:
            key = (row["filelist"], row["top"], split_options(row["options"])[0])
            if built[key][0]:
                futures[pool.submit(run, row, builds[key] / "sim", data_dir,
                                    args.timeout)] = row
            else:
                print(f"{'NOT BUILT':16} {row['name']}")
                failed += 1
        for future in concurrent.futures.as_completed(futures):
            passed, status, log = future.result()
            failed += not passed
            verdict = "ok" if passed else f"FAIL ({status})"
            print(f"{verdict:16} {futures[future]['name']}  ({log})", flush=True)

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

    excluded = read_exclusions(args.exclusions) if pathlib.Path(args.exclusions).exists() else {}
    lines, branches = read_info(info, excluded)
    rtl_files = sorted(str(path) for path in pathlib.Path("rtl").rglob("*.sv"))
    line_percent, branch_percent = report(lines, branches, rtl_files)
    unmeasured = [name for name in rtl_files if name not in lines and name not in branches]
    met = line_percent >= TARGET and branch_percent >= TARGET

    print(f"{len(rows) - failed} of {len(rows)} runs passed, {len(unmeasured)} RTL files "
          f"without coverage data, target {TARGET:.0f}% {'met' if met else 'not met'}")
    print(f"annotated sources in {work / 'annotated'}")
    return 0 if failed == 0 and met else 1


if __name__ == "__main__":
    sys.exit(main())
