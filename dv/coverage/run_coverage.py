#!/usr/bin/env python3
"""Runs the ci rows of the test table in Verilator with line, branch and
covergroup coverage, merges the results and reports them against the targets."""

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
    # a cover construct that Verilator skips would leave its bins out of the count unseen
    skipped = "%Warning-COVERIGN" in (directory / "build.log").read_text(errors="replace")
    return status == 0 and not skipped, time.monotonic() - start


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
    return bool(passed), status, log, data.exists()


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
            table = lines if tag == "DA" else branches
            table[current][tuple(fields[:-1])] = hits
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--group", action="append", default=[])
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    args = parser.parse_args()
    start = time.monotonic()

    rows = parse_table(args.table, set(args.group or ["ci"]))
    if not rows:
        sys.exit("no test selected")
    ranges, excluded_bins = read_exclusions(args.exclusions)
    work = pathlib.Path(args.work).resolve()
    data_dir = work / "data"
    data_dir.mkdir(parents=True, exist_ok=True)
    for old in data_dir.glob("*.dat"):
        old.unlink()

    # one build per file list, top and parameter set, whose rows start as soon as it is built
    builds = collections.defaultdict(list)
    for row in rows:
        builds[(row["filelist"], row["top"], split_options(row["options"])[0])].append(row)
    directories = {key: work / f"build{index}" for index, key in enumerate(builds)}
    build_jobs = max(1, args.jobs // len(builds))
    failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {pool.submit(build, key, directories[key], build_jobs): key for key in builds}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                task = pending.pop(future)
                if isinstance(task, tuple):
                    ok, seconds = future.result()
                    print(f"{'built' if ok else 'BUILD FAILED':16} {seconds:7.1f} s  {task[1]} "
                          f"{' '.join(task[2])}  ({directories[task] / 'build.log'})", flush=True)
                    for row in builds[task]:
                        if ok:
                            pending[pool.submit(run, row, directories[task] / "sim", data_dir,
                                                args.timeout)] = row
                        else:
                            print(f"{'NOT BUILT':16} {row['name']}")
                            failed += 1
                    continue
                row = task
                passed, status, log, wrote = future.result()
                if row["expect"] == "known-failure":
                    verdict = "UNEXPECTED PASS" if passed else "known failure"
                    failed += passed
                    known += not passed
                else:
                    verdict = "ok" if passed else f"FAIL ({status})"
                    failed += not passed
                # a run that writes no data would lower the figures unseen
                if not wrote:
                    verdict += ", no data"
                    failed += row["expect"] == "pass" and passed
                print(f"{verdict:16} {row['name']}  ({log})", flush=True)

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

    met = (line_percent >= TARGET and branch_percent >= TARGET and bins_total > 0
           and not unhit and not stale)
    print(f"{len(rows) - failed - known} of {len(rows)} runs passed ({known} known failures), "
          f"{len(unmeasured)} RTL files without coverage data, lines {line_percent:.1f}%, "
          f"branches {branch_percent:.1f}%, {len(unhit)} of {bins_total} cover bins unhit, "
          f"target {'met' if met else 'not met'}")
    print(f"annotated sources in {work / 'annotated'}")
    print(f"coverage took {time.monotonic() - start:.0f} s")
    return 0 if failed == 0 and met else 1


if __name__ == "__main__":
    sys.exit(main())
