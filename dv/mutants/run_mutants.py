#!/usr/bin/env python3
"""Applies each planted test bug (mutant) of the table to a copy of the tree and
runs the test that should catch it.

These are deliberate test bugs: each lives only in a copy under the build
folder, never in the product. A mutant is killed when its test fails, and a
testbench cycle watchdog counts as a failure. A copy that does not build is
reported as such and is no kill. With --find, every test of the mutant's group
is tried in turn and the first that kills it is printed for the table.
"""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from run_tests import FAIL_LINE, PASS_LINE, parse_table  # noqa: E402

DID_NOT_BUILD = 3

GROUPS = {
    "cell_buffer": "buffer",
    "dispatch_matcher": "matcher",
}


def read_mutants(path):
    lines = [line for line in pathlib.Path(path).read_text().splitlines()
             if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(mutant, root):
    path = root / mutant["file"]
    text = path.read_text().splitlines()
    old, new = mutant["old"], mutant["new"]
    hits = [index for index, line in enumerate(text) if line.strip() == old]
    if not hits:
        return "line gone"
    line = int(mutant["line"]) - 1
    index = min(hits, key=lambda hit: abs(hit - line))
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + new
    path.write_text("\n".join(text) + "\n")
    return None


def prepare(mutant, work):
    root = work / mutant["id"]
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools", "sw"):
        shutil.copytree(folder, root / folder)
    return root, apply(mutant, root)


def run_test(row, root, timeout):
    logs = root / "logs"
    logs.mkdir(exist_ok=True)
    log = logs / f"{row['name']}.log"
    command = ["tools/simulate", "--filelist", row["filelist"], "--top", row["top"],
               "--log", str(log)] + row["options"]
    try:
        status = subprocess.run(command, cwd=root, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "wall-clock time-out"
    text = log.read_text(errors="replace") if log.exists() else ""
    if not text:
        return "no log"
    if status == DID_NOT_BUILD:
        return "does not build"
    passed = status == 0 and PASS_LINE.search(text) and not FAIL_LINE.search(text)
    return "passed" if passed else "failed"


def run_mutant(mutant, rows, work, timeout, find):
    root, problem = prepare(mutant, work)
    if problem:
        return mutant, problem, None
    candidates = rows if find else [row for row in rows if row["name"] == mutant["test"]]
    if not candidates:
        return mutant, "no such test", None
    for row in candidates:
        outcome = run_test(row, root, timeout)
        if outcome == "failed":
            return mutant, "killed", row["name"]
        if outcome != "passed":
            return mutant, outcome, row["name"]
    return mutant, "survived", None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--find", action="store_true")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    mutants = [m for m in read_mutants(args.table) if not args.unit or m["unit"] in args.unit]
    mutants = [m for m in mutants if args.find or m["test"] != "-"]
    if not mutants:
        sys.exit("no mutant selected")
    work = pathlib.Path(args.work).resolve()
    killed = survived = other = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for mutant in mutants:
            group = GROUPS.get(mutant["unit"], "top")
            rows = parse_table(args.tests, {group})
            rows = [row for row in rows if row["expect"] == "pass"]
            futures.append(pool.submit(run_mutant, mutant, rows, work, args.timeout, args.find))
        for future in concurrent.futures.as_completed(futures):
            mutant, verdict, test = future.result()
            print(f"{mutant['id']}  {mutant['unit']:17} {verdict:15} {test or ''}", flush=True)
            killed += verdict == "killed"
            survived += verdict == "survived"
            other += verdict not in ("killed", "survived")
    print(f"{killed} killed, {survived} survived, {other} not run (see above)")
    print(f"{killed} passed, {survived + other} failed")
    return 0 if survived == 0 and other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
