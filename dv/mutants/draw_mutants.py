#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.tsv (rows are only ever added)."""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
UNITS = ["parse", "tbase", "stamp", "bufm", "seq", "hold", "egate", "csr"]
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Tests expected to catch a fault in each unit
UNIT_TESTS = {
    "parse": "parse_eth_random,parse_radio_random,parse_eth_directed,parse_radio_directed",
    "tbase": "tbase_model",
    "stamp": "stamp_traffic",
    "bufm": "bufm_random,bufm_jumbo,bufm_nobuf",
    "seq": "seq_random_1,seq_directed,seq_review",
    "hold": "hold_random,hold_forward_step,hold_backward_step,hold_record_case",
    "egate": "egate_gates,egate_guard,egate_sync,egate_priority,egate_release",
    "csr": "csr_random,csr_errors,csr_counters,csr_irq,csr_staged",
}

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=[\w\)\]] )>=(?= )", ">"),
    (r"(?<=[\w\)\]] )>(?= )", ">="),
    (r"(?<=[\w\)\]] )<(?= )", "<="),
    (r"(?<=\S) \+ (?=\S)", " - "),
    (r"(?<=\S) - (?=\S)", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w(])", ""),
    (r"(?<=\S) & (?=\S)", " | "),
    (r"(?<=\S) \| (?=\S)", " & "),
]
CONTROL = re.compile(r"\bif\b|\?|valid|ready|state|last|commit|grant|full|empty|done|drop")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|typedef"
                  r"|\.[A-Z])")


def unit_of(path):
    match = re.match(r"abt_([a-z]+)", path.name)
    return match.group(1) if match and match.group(1) in UNITS else None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("abt_*.sv")):
        unit = unit_of(path)
        if unit is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if SKIP.match(text) or "rst_n" in code or not code.strip():
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind, text,
                                 re.sub(pattern, replacement, code, count=1)
                                 + (text[len(code):] if len(text) > len(code) else "")))
                    break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1000000"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutants" / "random_source"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="albaldah")
    args = parser.parse_args()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing}
    pool = [r for r in candidates() if (r[1], str(r[2])) not in taken]
    keys = {f"{r[1]}:{r[2]}": r for r in pool}
    half = args.count // 2
    picked = []
    for kind, count in (("control", half), ("data", args.count - half)):
        lines = [k for k, r in keys.items() if r[3] == kind]
        if len(lines) < count:
            sys.exit(f"only {len(lines)} {kind} lines to draw from")
        picked += [keys[k] for k in shuf(lines, count, args.seed + kind)]

    next_id = max((int(r.split("\t")[0][1:]) for r in existing), default=0) + 1
    with TABLE.open("a" if existing else "w") as handle:
        if not existing:
            handle.write(HEADER)
        for unit, path, number, kind, old, new in picked:
            test = UNIT_TESTS[unit]
            handle.write(f"m{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1
    print(f"added {len(picked)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
