#!/usr/bin/env python3
"""Runs the regression listed in a test table and prints one summary line."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import threading
import time

PASS_LINE = re.compile(r"^\s*(TEST PASSED|PASS)\b", re.MULTILINE)
FAIL_LINE = re.compile(r"^\s*(TEST FAILED|FAIL)\b|^\s*%?ERROR\b|^\s*%Error|assertion failed", re.MULTILINE | re.IGNORECASE)


def parse_table(path, selected):
    rows = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 6:
            sys.exit(f"{path}:{number}: expected 6 fields, found {len(fields)}")
        name, filelist, top, options, groups, expect = fields
        if expect not in ("pass", "known-failure"):
            sys.exit(f"{path}:{number}: expectation must be pass or known-failure")
        if selected and not (set(groups.split(",")) & selected):
            continue
        rows.append(dict(name=name, filelist=filelist, top=top,
                         options=shlex.split(options), expect=expect))
    return rows


# A 64-port row holds about 3 GB, so at most six run at once to stay inside
# the memory of the 8-core machine, where eight at once were seen to run out.
LARGE_ROWS = threading.BoundedSemaphore(6)


def large(row):
    return "N=8" in row["options"]


def run_row(row, simulate, log_dir, timeout):
    log = log_dir / f"{row['name']}.log"
    command = [simulate, "--filelist", row["filelist"], "--top", row["top"], "--log", str(log)]
    command += row["options"]
    if large(row):
        LARGE_ROWS.acquire()
    start = time.monotonic()
    try:
        status = subprocess.run(command, timeout=timeout).returncode
        timed_out = False
    except subprocess.TimeoutExpired:
        status, timed_out = -1, True
    finally:
        if large(row):
            LARGE_ROWS.release()
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace") if log.exists() else ""
    passed = (status == 0 and not timed_out and PASS_LINE.search(text) is not None
              and FAIL_LINE.search(text) is None)
    return row, passed, timed_out, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--simulate", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--logs", default="build/tests")
    parser.add_argument("--group", action="append", default=[])
    args = parser.parse_args()

    rows = parse_table(args.table, set(args.group))
    if not rows:
        sys.exit("no test selected")
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)

    passed = failed = known = unexpected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args.simulate, log_dir, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, ok, timed_out, seconds, log = future.result()
            if row["expect"] == "pass":
                verdict = "ok" if ok else ("TIMEOUT" if timed_out else "FAIL")
                passed += ok
                failed += not ok
            else:
                verdict = "UNEXPECTED PASS" if ok else "known failure"
                known += not ok
                unexpected += ok
            print(f"{verdict:16} {seconds:7.1f} s  {row['name']}  ({log})", flush=True)

    if known:
        print(f"{known} known failures listed in the known issues")
    if unexpected:
        print(f"{unexpected} tests listed as known failures passed: update the known issues")
    print(f"{passed} passed, {failed + unexpected} failed")
    return 0 if failed == 0 and unexpected == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
