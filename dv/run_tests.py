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
VERDICT_LINE = re.compile(r"^\s*TEST (PASSED|FAILED)\b.*$", re.MULTILINE)
ERROR_COUNT = re.compile(r"\b(\d+) errors?\s*$")
FATAL_LINE = re.compile(r"^\s*%?FATAL\b|^\s*%Fatal", re.MULTILINE | re.IGNORECASE)
# exit status of the simulation hook when the sources did not build
BUILD_FAILED = 3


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
        # a known failure names the tag of the one check that is expected to fail
        expect, _, tag = expect.partition(":")
        if not ((expect == "pass" and not tag)
                or (expect == "known-failure" and re.fullmatch(r"\w+", tag))):
            sys.exit(f"{path}:{number}: expectation must be pass or known-failure:TAG")
        if selected and not (set(groups.split(",")) & selected):
            continue
        rows.append(dict(name=name, filelist=filelist, top=top,
                         options=shlex.split(options), expect=expect, tag=tag))
    return rows


# A 64-port row holds about 3 GB, so at most six run at once to stay inside
# the memory of the 8-core machine, where eight at once were seen to run out.
LARGE_ROWS = threading.BoundedSemaphore(6)


def expected_failure(row, status, timed_out, text):
    """Returns why a known-failure run is not its listed failure, or None when it is."""
    if timed_out:
        return "stopped at the row limit"
    if status == BUILD_FAILED:
        return "the sources did not build"
    if status <= 0:
        return f"exit status {status}"
    verdicts = list(VERDICT_LINE.finditer(text))
    if len(verdicts) != 1:
        return f"{len(verdicts)} verdict lines"
    verdict = verdicts[0].group(0).strip()
    count = ERROR_COUNT.search(verdict)
    if verdicts[0].group(1) != "FAILED" or count is None:
        return f"verdict {verdict!r}"

    # every failure in the log must be the listed one, and the testbench must count no other
    marker = f"[{row['tag']}]"
    listed = 0
    for line in text.splitlines():
        if VERDICT_LINE.match(line):
            continue
        if FAIL_LINE.search(line) or FATAL_LINE.search(line):
            if marker not in line:
                return f"other failure: {line.strip()}"
            listed += 1
    if listed == 0:
        return f"no failure tagged {marker}"
    if listed != int(count.group(1)):
        return f"{count.group(1)} errors counted, {listed} tagged {marker}"
    return None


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
    reason = None
    if row["expect"] == "known-failure" and not passed:
        reason = expected_failure(row, status, timed_out, text)
    return row, passed, timed_out, reason, seconds, log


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
            row, ok, timed_out, reason, seconds, log = future.result()
            note = ""
            if row["expect"] == "pass":
                verdict = "ok" if ok else ("TIMEOUT" if timed_out else "FAIL")
                passed += ok
                failed += not ok
            elif ok:
                verdict = "UNEXPECTED PASS"
                unexpected += 1
            elif reason is None:
                verdict = "known failure"
                known += 1
            else:
                verdict = "TIMEOUT" if timed_out else "FAIL"
                note = f", not the known failure {row['tag']}: {reason}"
                failed += 1
            print(f"{verdict:16} {seconds:7.1f} s  {row['name']}  ({log}){note}", flush=True)

    if known:
        print(f"{known} known failures listed in the known issues")
    if unexpected:
        print(f"{unexpected} tests listed as known failures passed: update the known issues")
    print(f"{passed} passed, {failed + unexpected} failed")
    return 0 if failed == 0 and unexpected == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
