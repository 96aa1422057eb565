#!/usr/bin/env python3
"""Line, branch and cover-point figures of the CI tests, from build/cov."""
import argparse
import collections
import hashlib
import json
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
COVERAGE = run_tests.BUILD = run_tests.COVERAGE_BUILD
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
PLAN = ROOT / "doc" / "verification.rst"
TARGET = 90.0
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
UNITS = ["parse", "tbase", "stamp", "bufm", "seq", "hold", "egate", "csr"]


class ReportError(Exception):
    pass


def unit_of(path):
    name = pathlib.Path(path).name
    if path.startswith("rtl/common/"):
        return "common"
    for unit in UNITS:
        if name.startswith(f"abt_{unit}.") or name.startswith(f"abt_{unit}_"):
            return unit
    return "top"


# Test data
def stale_reason(test, manifest):
    entry = manifest.get(test["name"])
    if entry is None:
        return "no data"
    if [entry["filelist"], entry["top"], entry["plusargs"]] != \
            [test["filelist"], test["top"], test["plusargs"]]:
        return "test entry changed"
    data, log = ROOT / entry["data"], ROOT / entry["log"]
    if not data.exists() or not log.exists():
        return "data or log file missing"
    if hashlib.sha256(log.read_bytes()).hexdigest() != entry["log_digest"]:
        return "log rewritten by another run"
    binary = run_tests.build_dir(test["filelist"], test["top"]) / test["top"]
    try:
        digest = run_tests.source_digest(binary)
    except OSError:
        return "build or a source file gone"
    if digest != entry["sources"]:
        return "sources changed since the run"
    return None


def gather(lists, jobs, timeout, rerun):
    tests = [t for path in lists for t in run_tests.parse_list(path)]
    manifest_path = COVERAGE / "manifest.json"

    def check():
        manifest = json.loads(manifest_path.read_text()) if manifest_path.exists() else {}
        return manifest, {t["name"]: stale_reason(t, manifest) for t in tests}

    manifest, reasons = check()
    stale = [name for name, why in reasons.items() if why]
    if stale and rerun:
        print(f"running {len(stale)} tests without fresh coverage data")
        cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--coverage",
               "--jobs", str(jobs), "--list", *map(str, lists), "--only", *stale]
        if timeout:
            cmd += ["--timeout", str(timeout)]
        subprocess.run(cmd, cwd=ROOT)
        manifest, reasons = check()
    bad = {name: why for name, why in reasons.items() if why}
    if bad:
        for name, why in sorted(bad.items()):
            print(f"FAIL coverage data of {name}: {why}")
        raise ReportError(f"{len(bad)} tests have no fresh coverage data")
    failed = sorted(t["name"] for t in tests if not manifest[t["name"]]["passed"])
    if failed:
        print(f"note: data of failing tests is included: {' '.join(failed)}")
    return tests, manifest


# Coverage points
def read_points(path):
    points = []
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line[:60]}'")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01") if item)
        if not {"f", "l", "t", "o"} <= fields.keys():
            raise ReportError(f"{path}:{number}: point without file, line, type or comment")
        fields["count"] = int(match[2])
        points.append(fields)
    return points


def statement_lines(point):
    if "S" not in point:
        return {int(point["l"])}
    lines = set()
    for part in point["S"].split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    if not EXCLUSIONS.exists():
        raise ReportError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(f.strip() for f in fields):
            raise ReportError(f"{EXCLUSIONS.name}:{number}: expected 'file<TAB>line text<TAB>reason'")
        path, text, reason = (f.strip() for f in fields)
        source = ROOT / path
        if not source.exists():
            raise ReportError(f"{EXCLUSIONS.name}:{number}: {path} does not exist")
        if text == "*":
            exclusions.append((path, None, reason))
            continue
        # Consecutive lines are written joined by a literal \n
        wanted = [part.strip() for part in text.split("\\n")]
        lines = [l.strip() for l in source.read_text().splitlines()]
        found = [n + 1 for n in range(len(lines)) if lines[n:n + len(wanted)] == wanted]
        if len(found) != 1:
            raise ReportError(f"{EXCLUSIONS.name}:{number}: '{text}' found {len(found)} times "
                              f"in {path}, must be exactly once")
        exclusions.append((path, found[0], reason))
    return exclusions


def merge(manifest, tests):
    merged = COVERAGE / "merged.dat"
    info = COVERAGE / "merged.info"
    data = [str(ROOT / manifest[t["name"]]["data"]) for t in tests]
    for args in (["--write", str(merged), *data], ["--write-info", str(info), str(merged)]):
        result = subprocess.run(["verilator_coverage", *args], cwd=ROOT,
                                capture_output=True, text=True)
        if result.returncode != 0:
            raise ReportError(f"verilator_coverage {args[0]} failed: {result.stderr.strip()}")
    return merged, info


def read_lcov_lines(info):
    lines = {}
    current = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        if line.startswith("SF:"):
            current = line[3:]
        elif line.startswith("DA:"):
            match = re.fullmatch(r"DA:(\d+),(\d+)", line)
            if not match or current is None:
                raise ReportError(f"{info.name}:{number}: cannot parse '{line}'")
            key = (current, int(match[1]))
            lines[key] = max(lines.get(key, 0), int(match[2]))
        elif not re.match(r"(TN:|BRDA:|BRF:|BRH:|LF:|LH:|end_of_record$)", line):
            raise ReportError(f"{info.name}:{number}: cannot parse '{line}'")
    return lines


def code_figures(merged, info, exclusions):
    points = [p for p in read_points(merged) if p["f"].startswith("rtl/")]
    excluded_files = {path for path, line, _ in exclusions if line is None}
    excluded_lines = {(path, line) for path, line, _ in exclusions if line is not None}

    # An excluded line takes its counters with it, and everything nested in
    # the statements that they cover
    grown = True
    while grown:
        grown = False
        for point in points:
            if (point["f"], int(point["l"])) in excluded_lines:
                more = {(point["f"], n) for n in statement_lines(point)} - excluded_lines
                grown = grown or bool(more)
                excluded_lines |= more
    for path, line in sorted({(p, l) for p, l, _ in exclusions if l is not None}):
        if not any(p["f"] == path and int(p["l"]) == line for p in points):
            raise ReportError(f"excluded line {path}:{line} carries no coverage point")

    lines = {k: v for k, v in read_lcov_lines(info).items()
             if k[0].startswith("rtl/") and k[0] not in excluded_files and k not in excluded_lines}
    arms = collections.defaultdict(int)
    for point in points:
        key = (point["f"], int(point["l"]), point.get("n", ""), point["o"])
        if point["o"] in ARMS and point["f"] not in excluded_files and \
                (point["f"], int(point["l"])) not in excluded_lines:
            arms[key] += point["count"]
    if not lines or not arms:
        raise ReportError("no rtl/ line or branch in the coverage data")

    figures = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        for unit in (unit_of(path), "total"):
            figures[unit][0] += count > 0
            figures[unit][1] += 1
    for (path, *_), count in arms.items():
        for unit in (unit_of(path), "total"):
            figures[unit][2] += count > 0
            figures[unit][3] += 1
    missed_lines = sorted(k for k, v in lines.items() if v == 0)
    missed_arms = sorted(k for k, v in arms.items() if v == 0)
    return figures, missed_lines, missed_arms


def user_points(merged):
    counts = collections.defaultdict(int)
    for point in read_points(merged):
        if point["t"] == "user":
            counts[f"{pathlib.Path(point['f']).stem}.{point['o']}"] += point["count"]
    if not counts:
        raise ReportError("no cover property of the checkers in the coverage data")
    return counts


# Test-plan cover points
def plan_points():
    text = PLAN.read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]{3,}\n|\Z)", text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise ReportError(f"{PLAN.relative_to(ROOT)} has no section Cover points")
    names = []
    first_cell = False
    for line in match[1].splitlines():
        if re.match(r"\s+\* - ", line):
            first_cell = True
        elif re.match(r"\s+- ", line):
            first_cell = False
        if first_cell:
            names += re.findall(r"``([\w.]+)``", line)
    if not names:
        raise ReportError("section Cover points lists no point")
    return names


def plan_hits(tests, manifest, top_names):
    hits = collections.Counter()
    for test in tests:
        log = ROOT / manifest[test["name"]]["log"]
        seen = False
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("COVER"):
                continue
            match = re.fullmatch(r"COVER (\S+) = (\d+)", line)
            if not match:
                raise ReportError(f"{log.relative_to(ROOT)}: cannot parse '{line}'")
            hits[match[1]] += int(match[2])
            seen = True
        if test["name"] in top_names and not seen:
            raise ReportError(f"{log.relative_to(ROOT)} has no COVER line")
    return hits


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", nargs="+", required=True, help="the test lists of make test")
    parser.add_argument("--jobs", type=int, default=run_tests.os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, help="wall-clock limit of each test it runs")
    parser.add_argument("--no-run", action="store_true",
                        help="fail on missing or stale data instead of running those tests")
    parser.add_argument("--missed", action="store_true", help="list every missed line and arm")
    args = parser.parse_args()
    lists = [pathlib.Path(p) for p in args.list]
    top_names = {t["name"] for p in lists if p.parts[:2] == ("dv", "top")
                 for t in run_tests.parse_list(p)}

    checks = []
    try:
        tests, manifest = gather(lists, args.jobs, args.timeout, not args.no_run)
        exclusions = read_exclusions()
        merged, info = merge(manifest, tests)
        figures, missed_lines, missed_arms = code_figures(merged, info, exclusions)
        users = user_points(merged)
        plan = plan_points()
        hits = plan_hits(tests, manifest, top_names)
    except ReportError as error:
        print(f"FAIL coverage report: {error}")
        print("0 passed, 1 failed")
        return 1

    print(f"Line and branch coverage of rtl/, {len(tests)} tests, "
          f"{len(exclusions)} exclusions ({EXCLUSIONS.relative_to(ROOT)})")
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in [*UNITS, "common", "top", "total"]:
        if unit not in figures:
            continue
        lh, lt, bh, bt = figures[unit]
        print(f"{unit:8} {lh:6}/{lt:<6}{percent(lh, lt):5.1f}% {bh:6}/{bt:<6}{percent(bh, bt):5.1f}%")
    lh, lt, bh, bt = figures["total"]
    checks.append((percent(lh, lt) >= TARGET, f"line coverage {percent(lh, lt):.1f}% (target {TARGET:.0f}%)"))
    checks.append((percent(bh, bt) >= TARGET, f"branch coverage {percent(bh, bt):.1f}% (target {TARGET:.0f}%)"))
    if args.missed:
        for path, line in missed_lines:
            print(f"missed line {path}:{line}")
        for path, line, column, comment in missed_arms:
            print(f"missed {comment} arm {path}:{line}:{column}")

    print()
    print(f"Cover points of the test plan, summed over {len(tests)} tests")
    for name in plan:
        print(f"{name:36} {hits[name]}")
    unhit = [name for name in plan if hits[name] == 0]
    checks.append((not unhit, f"test-plan cover points hit {len(plan) - len(unhit)} of {len(plan)}"))
    extra = sorted(set(hits) - set(plan))
    if extra:
        print("Counters printed but not in the plan: "
              + ", ".join(f"{name} {hits[name]}" for name in extra))

    print()
    print("Cover properties of the checkers")
    for name, count in sorted(users.items()):
        print(f"{name:36} {count}")
    unhit_users = [name for name, count in users.items() if count == 0]
    checks.append((not unhit_users, f"checker cover properties hit {len(users) - len(unhit_users)} of {len(users)}"))

    print()
    for ok, what in checks:
        print(f"{'PASS' if ok else 'FAIL'} {what}")
    bad = sum(not ok for ok, _ in checks)
    print(f"{len(checks) - bad} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
