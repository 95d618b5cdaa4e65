#!/usr/bin/env python3
"""Applies each planted test bug (mutant) of the table to a copy of the tree and
runs the test that should catch it.

These are deliberate test bugs: each lives only in a copy under the build
folder, never in the product. A mutant is killed when its test fails, and a
testbench cycle watchdog counts as a failure. A copy that does not build is
reported as such and is no kill. With --find, every test of the mutant's group
is tried in turn, cheapest first or in the order of --try, and the first that
kills it is printed for the table. Every named test also runs once on an
unmutated copy, in the same pool as the mutants, and a mutant whose test fails
there is reported as such and is no kill.
A row whose test is "equivalent" is proved equal to the product by eqy with
the proof file dv/mutants/ID.eqy, and at most two rows may be "waived" (the
reasons are in the verification manual).
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from run_tests import FAIL_LINE, PASS_LINE, parse_table  # noqa: E402

DID_NOT_BUILD = 3
EQUIVALENT = "equivalent"
WAIVED = "waived"
MAX_WAIVED = 2

GROUPS = {
    "cell_buffer": {"buffer"},
    "dispatch_matcher": {"matcher"},
}
FABRIC_GROUPS = {"top", "faults", "voq", "link", "events"}

# --find tries unit testbenches and small builds first and leaves the long target runs out
SIZE = re.compile(r"^N=(\d+)$")


def cost(row):
    sizes = [int(match.group(1)) for option in row["options"]
             if (match := SIZE.match(option))]
    return (max(sizes, default=4) > 4, not row["filelist"].startswith("dv/unit/"),
            row["name"].startswith("ex_"))


def read_mutants(path):
    lines = [line for line in pathlib.Path(path).read_text().splitlines()
             if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def folded(text):
    return " ".join(text.split())


def apply(mutant, root):
    path = root / mutant["file"]
    text = path.read_text().splitlines()
    old, new = mutant["old"], mutant["new"]
    # the formatter may have realigned the drawn line, so runs of blanks count as one
    hits = [index for index, line in enumerate(text) if folded(line) == folded(old)]
    rest = {index: "" for index in hits}
    # a drawn first line of a statement may since have been joined with the rest
    if not hits:
        hits = [index for index, line in enumerate(text) if line.strip().startswith(old)]
        rest = {index: text[index].strip()[len(old):] for index in hits}
    if not hits:
        return "line gone"
    line = int(mutant["line"]) - 1
    index = min(hits, key=lambda hit: abs(hit - line))
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + new + rest[index]
    path.write_text("\n".join(text) + "\n")
    return None


def prepare(mutant, work):
    root = work / mutant["id"]
    if mutant["id"] == "baseline":
        root = work / "baseline"
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools", "sw"):
        shutil.copytree(folder, root / folder)
    if mutant["id"] == "baseline":
        return root, None
    return root, apply(mutant, root)


# a time-out ends the whole process group, so that no simulator is left running
def call(command, root, timeout, output=None):
    process = subprocess.Popen(command, cwd=root, stdout=output, stderr=output and subprocess.STDOUT,
                               start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        process.wait()
        raise


# a run ends soon after its log first holds a failure line, since its verdict can no longer
# change. a build that reports an error exits by itself within the grace time and keeps its status.
FAILURE_GRACE = 5


def call_until_failure(command, root, timeout, log):
    process = subprocess.Popen(command, cwd=root, start_new_session=True)
    start = time.monotonic()
    failed_at = None
    offset = 0
    rest = b""
    while process.poll() is None:
        now = time.monotonic()
        if now - start > timeout or (failed_at is not None and now - failed_at > FAILURE_GRACE):
            os.killpg(process.pid, 9)
            process.wait()
            if failed_at is None:
                raise subprocess.TimeoutExpired(command, timeout)
            return None
        if failed_at is None and log.exists():
            with open(log, "rb") as stream:
                stream.seek(offset)
                chunk = rest + stream.read()
                offset = stream.tell()
            complete, _, rest = chunk.rpartition(b"\n")
            if FAIL_LINE.search(complete.decode(errors="replace")):
                failed_at = now
        time.sleep(0.5)
    return process.returncode


def run_test(row, root, timeout):
    logs = root / "logs"
    logs.mkdir(exist_ok=True)
    log = logs / f"{row['name']}.log"
    command = ["tools/simulate", "--filelist", row["filelist"], "--top", row["top"],
               "--log", str(log)] + row["options"]
    try:
        status = call_until_failure(command, root, timeout, log)
    except subprocess.TimeoutExpired:
        return "wall-clock time-out"
    text = log.read_text(errors="replace") if log.exists() else ""
    if not text:
        return "no log"
    if status is None:
        return "failed"
    if status == DID_NOT_BUILD:
        return "does not build"
    passed = status == 0 and PASS_LINE.search(text) and not FAIL_LINE.search(text)
    return "passed" if passed else "failed"


# the proof reads the product's sources from gold/ and the mutant's from the copy
def prove_equivalent(mutant, root, timeout):
    config = pathlib.Path("dv/mutants") / f"{mutant['id']}.eqy"
    if not config.exists():
        return "no proof file"
    shutil.copytree("rtl", root / "gold" / "rtl")
    log = root / "logs" / "eqy.log"
    log.parent.mkdir(exist_ok=True)
    command = ["eqy", "-f", "-d", "eqy", str(config.resolve())]
    try:
        with open(log, "w") as output:
            status = call(command, root, timeout, output)
    except subprocess.TimeoutExpired:
        return "proof time-out"
    except FileNotFoundError:
        return "eqy missing"
    text = log.read_text(errors="replace")
    return EQUIVALENT if status == 0 and "DONE (PASS" in text else "not proved"


def run_mutant(mutant, rows, work, timeout, find):
    root, problem = prepare(mutant, work)
    if problem:
        return mutant, problem, None
    if not find and mutant["test"] == EQUIVALENT:
        return mutant, prove_equivalent(mutant, root, timeout), "eqy"
    candidates = rows if find else [row for row in rows if row["name"] == mutant["test"]]
    if not candidates:
        return mutant, "no such test", mutant["test"]
    for row in candidates:
        outcome = run_test(row, root, timeout)
        if outcome == "failed":
            return mutant, "killed", row["name"]
        if outcome != "passed":
            return mutant, outcome, row["name"]
    return mutant, "survived", None


def timed(function, *arguments):
    start = time.monotonic()
    outcome = function(*arguments)
    return time.monotonic() - start, outcome


# rough run time of a row, so that the longest jobs start first; a proof outweighs any test
PROOF_WEIGHT = 10000


def weight(row):
    sizes = [int(match.group(1)) for option in row["options"]
             if (match := SIZE.match(option))]
    return max(sizes, default=3) ** 2 * (1 if row["filelist"].startswith("dv/unit/") else 10)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--only", action="append", default=[], help="mutant id")
    parser.add_argument("--find", action="store_true")
    parser.add_argument("--try", dest="tries", action="append", default=[],
                        help="with --find, try only this test, in the order given")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    mutants = [m for m in read_mutants(args.table)
               if (not args.unit or m["unit"] in args.unit)
               and (not args.only or m["id"] in args.only)]
    if not mutants:
        sys.exit("no mutant selected")
    work = pathlib.Path(args.work).resolve()
    every_row = {row["name"]: row for row in parse_table(args.tests, set())}
    results = []

    # the baseline runs share the pool with the mutants, and the longest jobs go in first
    jobs = []
    baseline = {}
    if not args.find:
        named = sorted({m["test"] for m in mutants if m["test"] in every_row})
        rows = [every_row[name] for name in named if every_row[name]["expect"] == "pass"]
        root, _ = prepare({"id": "baseline"}, work)
        jobs += [(weight(row), "baseline", row) for row in rows]
    for mutant in mutants:
        if args.find:
            groups = GROUPS.get(mutant["unit"], FABRIC_GROUPS)
            rows = [row for row in parse_table(args.tests, groups)
                    if row["expect"] == "pass"
                    and (row["name"] in args.tries if args.tries else "throughput" not in row["name"])]
            rows.sort(key=lambda row: args.tries.index(row["name"]) if args.tries else cost(row))
        elif mutant["test"] == "-":
            results.append((mutant, "no test", None))
            continue
        elif mutant["test"] == WAIVED:
            results.append((mutant, WAIVED, None))
            continue
        elif mutant["test"] == EQUIVALENT:
            rows = []
        elif mutant["test"] not in every_row:
            results.append((mutant, "no such test", mutant["test"]))
            continue
        elif every_row[mutant["test"]]["expect"] != "pass":
            results.append((mutant, "known failure", mutant["test"]))
            continue
        else:
            rows = [every_row[mutant["test"]]]
        if args.find:
            order = 0
        elif mutant["test"] == EQUIVALENT:
            order = PROOF_WEIGHT
        else:
            order = weight(rows[0])
        jobs.append((order, "mutant", (mutant, rows)))
    jobs.sort(key=lambda job: -job[0])

    for mutant, verdict, test in results:
        print(f"{mutant['id']}  {mutant['unit']:17} {verdict:21} {test or ''}", flush=True)
    finished = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for _, kind, item in jobs:
            if kind == "baseline":
                futures[pool.submit(timed, run_test, item, root, args.timeout)] = (kind, item)
            else:
                mutant, rows = item
                futures[pool.submit(timed, run_mutant, mutant, rows, work, args.timeout,
                                    args.find)] = (kind, item)
        for future in concurrent.futures.as_completed(futures):
            kind, item = futures[future]
            seconds, outcome = future.result()
            if kind == "baseline":
                baseline[item["name"]] = outcome
                print(f"baseline {item['name']}: {outcome} ({seconds:.0f} s)", flush=True)
            else:
                finished.append((outcome, seconds))

    # a test that fails without the mutant kills nothing
    for (mutant, verdict, test), seconds in finished:
        if not args.find and test in baseline and baseline[test] != "passed":
            verdict = "test fails unmutated"
        print(f"{mutant['id']}  {mutant['unit']:17} {verdict:21} {test or ''} ({seconds:.0f} s)",
              flush=True)
        results.append((mutant, verdict, test))

    counts = collections.Counter(verdict for _, verdict, _ in results)
    killed, equivalent, waived = counts["killed"], counts[EQUIVALENT], counts[WAIVED]
    survived = counts["survived"]
    other = len(results) - killed - equivalent - waived - survived
    print(f"{killed} killed, {equivalent} proved equivalent, {waived} waived, "
          f"{survived} survived, {other} not run or not proved (see above)")
    if waived > MAX_WAIVED:
        print(f"{waived} mutants waived, at most {MAX_WAIVED} may be")
    passed = killed + equivalent + waived
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) and waived <= MAX_WAIVED else 1


if __name__ == "__main__":
    sys.exit(main())
