#!/usr/bin/env python3
"""Draws RTL lines for planted test bugs (mutants) and appends rows to the table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from the rest, across the units listed below. Each drawn line
gets the first fault of the fixed operator list that applies to it. Rows are
only ever appended; a later draw adds rows and never changes earlier ones.
A later draw fills the table back up to --count rows, taking from each kind
what that kind lacks of its half, and never draws a line already in the table.
"""

import argparse
import pathlib
import random
import re
import subprocess
import sys
import tempfile

UNITS = {
    "cell_buffer": ["rtl/common/akm_cell_buffer*.sv", "rtl/common/akm_secded_*.sv"],
    "ingress_port": ["rtl/im/akm_ingress_port.sv"],
    "voq_manager": ["rtl/im/akm_voq_*.sv"],
    "dispatch_matcher": ["rtl/im/akm_dispatch_matcher.sv", "rtl/im/akm_matcher_*.sv"],
    "central_arbiter": ["rtl/cm/akm_central_arbiter.sv"],
    "crossbar": ["rtl/cm/akm_crossbar.sv"],
    "link_receiver": ["rtl/om/akm_link_receiver.sv"],
    "egress_port": ["rtl/om/akm_egress_port.sv"],
    "credit_return": ["rtl/om/akm_credit_return.sv"],
    "control": ["rtl/ctl/akm_csr.sv", "rtl/ctl/akm_fault_manager.sv", "rtl/ctl/akm_event_merge.sv"],
}

# fixed fault list, tried in order: (pattern, replacement, kind)
OPERATORS = [
    (r"==", "!=", "control"),
    (r"!=", "==", "control"),
    (r"&&", "||", "control"),
    (r"\|\|", "&&", "control"),
    (r"(?<![<>=!])>=", ">", "control"),
    (r"(?<![<>=!])<=(?!\s*[^;]*;\s*$)", "<", "control"),
    (r"\bif \(!", "if (", "control"),
    (r"\bif \((?!!)", "if (!", "control"),
    (r"1'b1\b", "1'b0", "data"),
    (r"1'b0\b", "1'b1", "data"),
    (r"\+ 1'b1\b", "- 1'b1", "data"),
    (r"(?<![&])&(?![&])", "|", "data"),
    (r"(?<![|])\|(?![|])", "&", "data"),
    (r"\^", "&", "data"),
    (r"~", "", "data"),
    (r"\+", "-", "data"),
]

SKIP = re.compile(r"^\s*($|//|/\*|\*|`|import\b|module\b|endmodule\b|parameter\b|localparam\b|"
                  r"input\b|output\b|logic\b|typedef\b|begin\b|end\b|else\b|default\b|assert\b|"
                  r"always|for\b|case\b|endcase\b|generate\b|genvar\b|\)|\()")
CONTROL = re.compile(r"\bif\b|==|!=|&&|\|\||<=\s*\w+\s*[<>]|\?|\bstate\b|_valid|_ready|grant|request|enable")


def candidate_lines(units):
    rows = []
    root = pathlib.Path(".")
    for unit, patterns in units.items():
        files = sorted({path for pattern in patterns for path in root.glob(pattern)})
        for path in files:
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or len(text.strip()) < 6:
                    continue
                fault = first_fault(text)
                if fault is None:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((unit, str(path), number, text, fault, kind))
    return rows


def first_fault(text):
    code = text.split("//", 1)[0]
    for pattern, replacement, _ in OPERATORS:
        match = re.search(pattern, code)
        if match:
            mutated = code[:match.start()] + replacement + code[match.end():]
            return code.rstrip(), mutated.rstrip()
    return None


def folded(text):
    return " ".join(text.split())


def shuffled(items, count, seed):
    text = "\n".join(f"{index}" for index in range(len(items)))
    generator = random.Random(seed)
    with tempfile.NamedTemporaryFile() as source:
        source.write(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input=text, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30, help="rows the table should hold")
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    rows_so_far = [line.split("\t") for line in existing if line and not line.startswith("#")][1:]
    taken = {(fields[2], fields[3]) for fields in rows_so_far}
    # line numbers drift as the sources change, so a drawn line is also known by its text
    taken |= {(fields[2], folded(fields[5])) for fields in rows_so_far}
    rows = [row for row in candidate_lines(UNITS)
            if (row[1], str(row[2])) not in taken and (row[1], folded(row[4][0])) not in taken]
    control = [row for row in rows if row[5] == "control"]
    data = [row for row in rows if row[5] == "data"]
    have_control = sum(fields[4] == "control" for fields in rows_so_far)
    have_data = len(rows_so_far) - have_control
    drawn = shuffled(control, max(0, args.count // 2 - have_control), args.seed)
    drawn += shuffled(data, max(0, args.count - args.count // 2 - have_data), args.seed)

    lines = existing or ["id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    next_id = max((int(fields[0][1:]) for fields in rows_so_far), default=0) + 1
    for unit, path, number, _, (old, new), kind in drawn:
        lines.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t-")
        next_id += 1
    table.write_text("\n".join(lines) + "\n")
    print(f"{len(drawn)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
