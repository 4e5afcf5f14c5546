#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and append them to the mutant table
# =============================================================================
"""Draw one-line RTL faults across the units.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from the rest, and each gets the first operator of the fixed
list that applies to it. Rows are only ever appended to the table.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

UNITS = {
    "axi_port": "rtl/lx_axi_port*.sv",
    "sched": "rtl/lx_sched*.sv",
    "bank": "rtl/lx_bank*.sv",
    "phyif": "rtl/lx_phyif*.sv",
    "refresh": "rtl/lx_refresh*.sv",
    "optab": "rtl/lx_optab*.sv",
    "fsc": "rtl/lx_fsc*.sv",
    "trn_mux": "rtl/lx_trn_mux.sv",
    "trn_eval": "rtl/lx_trn_eval.sv",
    "trn_seq": "rtl/lx_trn_seq*.sv",
    "trn_regs": "rtl/lx_trn_regs.sv",
    "trn_op": "rtl/lx_trn_op.sv",
}

# Test that runs against each unit's mutants
TESTS = {unit: f"unit-{unit}" for unit in UNITS}
TESTS["optab"] = "unit-regs"

# Fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r">=", ">"),
    (r"\+ 1(?!['\w])", "+ 2"),
    (r"- 1(?!['\w])", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|~])&(?![&])", "|"),
    (r"(?<![|&~])\|(?![|])", "&"),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|ack|done|busy|stop|grant|full|empty|en)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|typedef|`)|^\s*$")


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            start, end = match.span()
            return code[:start] + replacement + code[end:] + text[len(code):]
    return None


def candidates(unit, glob):
    rows = []
    for path in sorted(Path(".").glob(glob)):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            if "assert" in text or "$" in text or "rst_n" in text or re.search(r"\bfor\s*\(", text):
                continue
            if mutate(text) is not None:
                kind = "control" if CONTROL.search(text) else "data"
                rows.append(f"{unit}\t{path}\t{number}\t{kind}")
    return rows


def shuffle(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    Path("build").mkdir(exist_ok=True)
    Path("build/mutant_seed").write_bytes(source)
    result = subprocess.run(["shuf", "--random-source=build/mutant_seed"], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="largs")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default=",".join(list(UNITS)[:7]),
                        help="comma-separated units to draw from")
    args = parser.parse_args()
    units = args.units.split(",")

    pool = []
    for unit in units:
        pool += candidates(unit, UNITS[unit])
    control = shuffle([row for row in pool if row.endswith("control")], args.seed)
    data = shuffle([row for row in pool if row.endswith("data")], args.seed)

    # Spread the draw over the units in turn, half control and half data
    picked = []
    for group in (control, data):
        queues = {unit: [row for row in group if row.split("\t")[0] == unit] for unit in units}
        taken = 0
        while taken < args.count // 2 and any(queues.values()):
            for unit in units:
                if queues[unit] and taken < args.count // 2:
                    picked.append(queues[unit].pop(0))
                    taken += 1

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else ["id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    next_id = len([line for line in existing if not line.startswith("#")])
    for row in picked:
        unit, path, number, kind = row.split("\t")
        old = Path(path).read_text().splitlines()[int(number) - 1]
        new = mutate(old)
        existing.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t{TESTS[unit]}")
        next_id += 1
    table.write_text("\n".join(existing) + "\n")
    print(f"{len(picked)} rows added to {table}")


if __name__ == "__main__":
    sys.exit(main())
