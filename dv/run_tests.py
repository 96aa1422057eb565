#!/usr/bin/env python3
"""Build and run the tests of every dv/**/tests.list with Verilator."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-j", "0",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
]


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


def build(filelist, top):
    key = re.sub(r"[^A-Za-z0-9]+", "_", f"{pathlib.Path(filelist).stem}_{top}")
    outdir = BUILD / key
    outdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--Mdir", str(outdir), "--top-module", top,
           "-o", top, "-f", str(ROOT / filelist)]
    log = outdir / "build.log"
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return outdir / top if result.returncode == 0 else None, log


def run(test, binary, timeout):
    log = BUILD / "logs" / f"{test['name']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    if binary is None:
        return False, "build failed", log
    cmd = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1", *test["plusargs"]]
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", nargs="*",
                        help="test lists (default: every dv/**/tests.list)")
    parser.add_argument("--only", nargs="*", help="run only these test names")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    lists = [pathlib.Path(p) for p in args.list] if args.list else sorted(
        (ROOT / "dv").glob("**/tests.list"))
    if not lists:
        sys.exit("no test list found")
    tests = [t for path in lists for t in parse_list(path)]
    if args.only:
        tests = [t for t in tests if t["name"] in args.only]
        if not tests:
            sys.exit("no test matched")

    binaries = {}
    keys = sorted({(t["filelist"], t["top"]) for t in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=4) as pool:
        for key, (binary, log) in zip(keys, pool.map(lambda k: build(*k), keys)):
            binaries[key] = binary
            if binary is None:
                print(f"BUILD FAILED {key[1]} (see {log.relative_to(ROOT)})")

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        jobs = [(t, pool.submit(run, t, binaries[(t["filelist"], t["top"])], args.timeout))
                for t in tests]
        for test, job in jobs:
            ok, why, log = job.result()
            if ok:
                passed += 1
                print(f"PASS {test['name']}")
            elif test["known"]:
                known += 1
                print(f"KNOWN ISSUE {test['name']}: {why} (see {log.relative_to(ROOT)})")
            else:
                failed += 1
                print(f"FAIL {test['name']}: {why} (see {log.relative_to(ROOT)})")
    if known:
        print(f"{known} failing tests are listed as known issues in README.md")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
