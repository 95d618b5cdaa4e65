#!/usr/bin/env python3
"""Proves every surviving mutant of the dispatch matcher equivalent to the design.

Each row of survivors.tsv is a deliberate test bug that no matcher unit test
catches. It is applied to a copy of rtl/ under the work folder, never to the
product, its module is renamed, and a miter from equivalence/ sets the copy
against the unchanged module. SymbiYosys then proves that every output agrees
in every cycle after a common reset, at each size below that builds the
mutated logic. A value read from outside an array is left free, so the proof
holds whatever such a read returns. An out-of-range bit that only steers an if
statement is taken as false by the front end, as the simulator takes it. Rows
marked grant_voq also assume what the VOQ manager guarantees and the bound
checker asserts: every VOQ reported with grant_ok is below K*N.

Run it from the top of the repository.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

# Modules, Ports, Links, Scheme
SIZES = [(3, 3, 3, 0), (3, 3, 3, 1), (4, 2, 5, 0), (2, 8, 6, 1)]

SOURCES = [
    "rtl/pkg/akm_pkg.sv",
    "rtl/if/akm_reg_if.sv",
    "rtl/if/akm_match_if.sv",
    "rtl/if/akm_ctrl_if.sv",
    "rtl/common/akm_slot_timer.sv",
    "rtl/common/akm_rr_arbiter.sv",
    "rtl/im/akm_matcher_pointers.sv",
    "rtl/im/akm_matcher_crrd_grant.sv",
    "rtl/im/akm_matcher_cmsd_grant.sv",
    "rtl/im/akm_dispatch_matcher.sv",
]

MITERS = {
    "pointers": "eq_matcher_pointers",
    "matcher": "eq_dispatch_matcher",
    "grant": "eq_matcher_grant",
}

HERE = pathlib.Path(__file__).resolve().parent


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def make_copy(row, work):
    root = work / row["id"]
    if root.exists():
        shutil.rmtree(root)
    shutil.copytree("rtl", root / "rtl")
    path = root / row["file"]
    text = path.read_text().splitlines()
    hits = [index for index, line in enumerate(text) if line.strip() == row["old"]]
    if not hits:
        return root, "line gone"
    index = min(hits, key=lambda hit: abs(hit - (int(row["line"]) - 1)))
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"]
    module = re.search(r"^module\s+(\w+)", "\n".join(text), re.MULTILINE).group(1)
    mutant = root / "mutant.sv"
    mutant.write_text(re.sub(r"^module\s+" + module, "module " + module + "_mutant",
                             "\n".join(text) + "\n", count=1, flags=re.MULTILINE))
    return root, None


def prove(row, root, size, timeout):
    modules, ports, links, scheme = size
    miter = MITERS[row["miter"]]
    name = f"m{modules}p{ports}l{links}s{scheme}"
    defines = "-D GRANT_CONTRACT" if row["assumption"] == "grant_voq" else ""
    files = [pathlib.Path(source).resolve() for source in SOURCES]
    files += [root / "mutant.sv", HERE / "equivalence" / f"{miter}.sv"]
    script = f"""[options]
mode prove

[engines]
abc pdr

[script]
read_slang {defines} -G Modules={modules} -G Ports={ports} -G Links={links} -G Scheme={scheme} --top {miter} {" ".join(f.name for f in files)}
prep -top {miter}
setundef -anyseq
flatten

[files]
{chr(10).join(str(f) for f in files)}
"""
    (root / f"{name}.sby").write_text(script)
    try:
        result = subprocess.run(["sby", "-f", f"{name}.sby"], cwd=root, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return name, "time-out"
    status = re.search(r"DONE \((\w+)", result.stdout)
    return name, status.group(1) if status else "no result"


def check(row, work, timeout):
    root, problem = make_copy(row, work)
    if problem:
        return row, [("copy", problem)]
    schemes = [int(scheme) for scheme in row["schemes"].split(",")]
    return row, [prove(row, root, size, timeout) for size in SIZES if size[3] in schemes]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(HERE / "survivors.tsv"))
    parser.add_argument("--work", default="build/survivors")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--id", action="append", default=[])
    args = parser.parse_args()

    rows = [row for row in read_table(pathlib.Path(args.table)) if not args.id or row["id"] in args.id]
    if not rows:
        sys.exit("no mutant selected")
    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    proved = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, results in pool.map(lambda row: check(row, work, args.timeout), rows):
            good = bool(results) and all(status == "PASS" for _, status in results)
            proved += good
            failed += not good
            detail = ", ".join(f"{name} {status}" for name, status in results)
            print(f"{'equivalent' if good else 'NOT PROVED':12} {row['id']:5} {row['file']}:{row['line']}  {detail}",
                  flush=True)
    print(f"{proved} proved equivalent, {failed} not proved")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
