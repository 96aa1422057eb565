#!/usr/bin/env python3
"""Build and run the tests of every dv/**/tests.list with Verilator."""
import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
COVERAGE_BUILD = ROOT / "build" / "cov"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-j", "0",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def parse_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 4:
            sys.exit(f"{path}:{number}: expected 'name status filelist top [plusargs]'")
        name, status, filelist, top = fields[:4]
        if status not in ("run", "known"):
            sys.exit(f"{path}:{number}: status must be 'run' or 'known'")
        tests.append(dict(name=name, known=(status == "known"), filelist=filelist,
                          top=top, plusargs=fields[4:]))
    return tests


def build_dir(filelist, top):
    return BUILD / re.sub(r"[^A-Za-z0-9]+", "_", f"{pathlib.Path(filelist).stem}_{top}")


def build(filelist, top, jobs=0, coverage=False):
    outdir = build_dir(filelist, top)
    outdir.mkdir(parents=True, exist_ok=True)
    flags = [*VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else [])]
    flags[flags.index("-j") + 1] = str(jobs)
    cmd = ["verilator", *flags, "--Mdir", str(outdir), "--top-module", top,
           "-o", top, "-f", str(ROOT / filelist)]
    log = outdir / "build.log"
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return None, log

    # Taken now, so that an edit during the run marks its data stale
    if coverage:
        (outdir / "sources.sha256").write_text(source_digest(outdir / top) + "\n")
    return outdir / top, log


def source_digest(binary):
    """Digest of the build command and every source file Verilator read"""
    digest = hashlib.sha256()
    files = binary.parent / f"V{binary.name}__verFiles.dat"
    for line in files.read_text().splitlines():
        if line.startswith("C "):
            digest.update(line.encode())
        elif line.startswith("S "):
            path = ROOT / line.rsplit('"', 2)[1]
            if path.is_relative_to(ROOT):
                digest.update(path.relative_to(ROOT).as_posix().encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def run(test, binary, timeout, coverage=None):
    log = BUILD / "logs" / f"{test['name']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    if binary is None:
        return False, "build failed", log
    cmd = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1", *test["plusargs"]]
    if coverage:
        coverage.parent.mkdir(parents=True, exist_ok=True)
        coverage.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{coverage}")
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        log.write_text("wall-clock time-out\n")
        return False, "time-out", log
    output = result.stdout + result.stderr
    log.write_text(output)
    if result.returncode != 0:
        return False, f"exit code {result.returncode}", log
    if re.search(r"^(%Error|%Fatal|ERROR|FAIL)", output, re.MULTILINE):
        return False, "error reported", log
    if not re.search(r"^TEST PASSED", output, re.MULTILINE):
        return False, "no TEST PASSED line", log
    return True, "", log


class Manifest:
    """What each coverage run used, so that stale data can be told from fresh"""

    def __init__(self, path):
        self.path = path
        self.entries = json.loads(path.read_text()) if path.exists() else {}

    def record(self, test, binary, ok, log):
        data = BUILD / "data" / f"{test['name']}.dat"
        if binary is None or not data.exists():
            self.entries.pop(test["name"], None)
            return
        self.entries[test["name"]] = dict(
            filelist=test["filelist"], top=test["top"], plusargs=test["plusargs"],
            sources=(binary.parent / "sources.sha256").read_text().strip(), passed=ok,
            data=data.relative_to(ROOT).as_posix(), log=log.relative_to(ROOT).as_posix(),
            log_digest=hashlib.sha256(log.read_bytes()).hexdigest())

    def save(self):
        self.path.write_text(json.dumps(self.entries, indent=1, sort_keys=True) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", nargs="*",
                        help="test lists (default: every dv/**/tests.list)")
    parser.add_argument("--only", nargs="*", help="run only these test names")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="builds and simulations run at once (default: CPU count)")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage into build/cov and keep "
                             "each test's data for dv/coverage_report.py")
    args = parser.parse_args()
    if args.jobs < 1:
        sys.exit("--jobs must be at least 1")
    if args.coverage:
        global BUILD
        BUILD = COVERAGE_BUILD

    lists = [pathlib.Path(p) for p in args.list] if args.list else sorted(
        (ROOT / "dv").glob("**/tests.list"))
    if not lists:
        sys.exit("no test list found")
    tests = [t for path in lists for t in parse_list(path)]
    names = [t["name"] for t in tests]
    doubled = sorted({n for n in names if names.count(n) > 1})
    if doubled:
        # Logs and coverage data are kept by test name
        sys.exit(f"test names used twice: {' '.join(doubled)}")
    if args.only:
        tests = [t for t in tests if t["name"] in args.only]
        if not tests:
            sys.exit("no test matched")

    # Builds share the job budget; each gets its part as Verilator's own -j
    binaries = {}
    keys = sorted({(t["filelist"], t["top"]) for t in tests})
    builders = max(1, min(4, len(keys), args.jobs // 2))
    share = max(1, args.jobs // builders)
    with concurrent.futures.ThreadPoolExecutor(max_workers=builders) as pool:
        built = pool.map(lambda k: build(*k, jobs=share, coverage=args.coverage), keys)
        for key, (binary, log) in zip(keys, built):
            binaries[key] = binary
            if binary is None:
                print(f"BUILD FAILED {key[1]} (see {log.relative_to(ROOT)})")

    manifest = Manifest(BUILD / "manifest.json") if args.coverage else None
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = []
        for test in tests:
            binary = binaries[(test["filelist"], test["top"])]
            data = BUILD / "data" / f"{test['name']}.dat" if args.coverage else None
            jobs.append((test, pool.submit(run, test, binary, args.timeout, data)))
        for test, job in jobs:
            ok, why, log = job.result()
            if manifest:
                manifest.record(test, binaries[(test["filelist"], test["top"])], ok, log)
            if ok:
                passed += 1
                print(f"PASS {test['name']}")
            elif test["known"]:
                known += 1
                print(f"KNOWN ISSUE {test['name']}: {why} (see {log.relative_to(ROOT)})")
            else:
                failed += 1
                print(f"FAIL {test['name']}: {why} (see {log.relative_to(ROOT)})")
    if manifest:
        manifest.save()
    if known:
        print(f"{known} failing tests are listed as known issues in README.md")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
