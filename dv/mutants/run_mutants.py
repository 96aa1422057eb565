#!/usr/bin/env python3
"""Run the mutants of the landed units, each on a copy of the tree, against its tests.

Rows listed in equivalent.tsv are checked by their eqy proof instead."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
MUTANTS = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"
TABLES = ["table.tsv", "reported.tsv"]
EQUIVALENT = set()
TEST_JOBS = []

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import parse_list  # noqa: E402


def read_tsv(path):
    lines = [l for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, l.split("\t"))) for l in lines[1:]]


def test_lists(unit):
    return [f"dv/unit/{unit}/tests.list", "dv/top/tests.list"]


def missing_tests(row):
    listed = {t["name"] for path in test_lists(row["unit"]) for t in parse_list(ROOT / path)}
    return [name for name in row["test"].split(",") if name not in listed]


def verdict(row, result):
    # Only a FAIL line of one of the row's own tests is a kill. A run that stops early
    # (no test matched, a name used twice) also exits non-zero, and must not count.
    if "BUILD FAILED" in result.stdout:
        return "does not build"
    own = set(row["test"].split(","))
    failed = set(re.findall(r"^FAIL (\S+): ", result.stdout, re.MULTILINE))
    if failed & own:
        return "killed"
    if result.returncode != 0:
        lines = [line for line in (result.stdout + result.stderr).splitlines() if line.strip()]
        return f"run failed ({lines[-1] if lines else f'exit code {result.returncode}'})"
    ran = (set(re.findall(r"^PASS (\S+)$", result.stdout, re.MULTILINE))
           | set(re.findall(r"^KNOWN ISSUE (\S+): ", result.stdout, re.MULTILINE)))
    if own - ran:
        return f"run failed (no result for {' '.join(sorted(own - ran))})"
    return "survived"


def prove(row):
    result = subprocess.run(["bash", "dv/mutants/eqy/run_eqy.sh", row["id"]], cwd=ROOT,
                            capture_output=True, text=True)
    (WORK / f"{row['id']}.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and f"PASS {row['id']} equivalent" in result.stdout
    return row, "equivalent" if proved else "equivalence not proved"


def run(row):
    if row["id"] in EQUIVALENT:
        return prove(row)
    missing = missing_tests(row)
    if missing:
        return row, f"test missing ({' '.join(missing)})"
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        if (ROOT / name).is_file():
            shutil.copy2(ROOT / name, target)

    source = copy / row["file"]
    if not source.exists():
        return row, "line gone"
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved; take it only if its text is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))

    result = subprocess.run(
        [sys.executable, "dv/run_tests.py", "--list", *test_lists(row["unit"]), "--only",
         *row["test"].split(","), *TEST_JOBS],
        cwd=copy, capture_output=True, text=True)
    (WORK / f"{row['id']}.log").write_text(result.stdout + result.stderr)
    return row, verdict(row, result)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="run every row, landed or not")
    parser.add_argument("--jobs", type=int, default=4, help="mutants at once")
    parser.add_argument("--test-jobs", type=int,
                        help="builds and simulations at once for each mutant (dv/run_tests.py --jobs)")
    parser.add_argument("--only", nargs="*", help="run only these rows")
    args = parser.parse_args()

    if args.test_jobs:
        TEST_JOBS.extend(["--jobs", str(args.test_jobs)])
    rows = [row for name in TABLES for row in read_tsv(MUTANTS / name)]
    ids = [row["id"] for row in rows]
    doubled = sorted({i for i in ids if ids.count(i) > 1})
    if doubled:
        sys.exit(f"mutant ids used twice: {' '.join(doubled)}")
    EQUIVALENT.update(r["id"] for r in read_tsv(MUTANTS / "equivalent.tsv"))
    landed = {word for line in (MUTANTS / "landed.txt").read_text().splitlines()
              if not line.startswith("#") for word in line.split()}
    waived = {r["id"]: r["reason"] for r in read_tsv(MUTANTS / "waivers.tsv")}
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    rows = [r for r in rows if args.all or r["unit"] in landed]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        sys.exit("no mutant to run")

    WORK.mkdir(parents=True, exist_ok=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(run, rows):
            note = ""
            if outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            elif outcome not in ("killed", "equivalent"):
                bad += 1
            print(f"{row['id']} {row['unit']:6} {outcome}{note}  {row['file']}:{row['line']}  "
                  f"'{row['old']}' -> '{row['new']}'")
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
