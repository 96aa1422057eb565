#!/usr/bin/env python3
"""Run use case 1 at full size as shards of fixed seeds and sum their release counts."""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

from run_tests import ROOT, VERILATOR_FLAGS

BUILD = ROOT / "build" / "sim" / "hop_fast"
FILELIST = "dv/top/abt_tb_hop.f"
TOP = "abt_tb_hop"
COUNT = re.compile(r"^RELEASE COUNT B\.r2e held (\d+) idle (\d+) within_2 (\d+) "
                   r"max_idle_delay (-?\d+) max_delay (-?\d+) limit (\d+)$", re.MULTILINE)
MISS = re.compile(r"^MISS .*$", re.MULTILINE)


def build():
    BUILD.mkdir(parents=True, exist_ok=True)
    # Same checks as the CI build, only compiled for speed
    cmd = ["verilator", *VERILATOR_FLAGS, "-O3", "-CFLAGS", "-O3", "-MAKEFLAGS", "OPT_FAST=-O3 OPT_SLOW=-O2",
           "--Mdir", str(BUILD), "--top-module", TOP, "-o", TOP, "-f", str(ROOT / FILELIST)]
    log = BUILD / "build.log"
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        sys.exit(f"BUILD FAILED (see {log.relative_to(ROOT)})")
    return BUILD / TOP


def run_shard(binary, seed, plusargs, timeout):
    log = BUILD / "logs" / f"shard_{seed}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    cmd = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", "+test=hop_constant_delay",
           f"+seed={seed}", *plusargs]
    start = time.time()
    with log.open("w") as handle:
        handle.write(" ".join(cmd) + "\n")
        handle.flush()
        try:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock time-out\n")
            return dict(seed=seed, error="time-out", log=log)
    output = log.read_text()
    shard = dict(seed=seed, log=log, seconds=time.time() - start, misses=MISS.findall(output))
    counts = COUNT.findall(output)
    if result.returncode != 0:
        shard["error"] = f"exit code {result.returncode}"
    elif re.search(r"^(%Error|%Fatal|ERROR|FAIL)", output, re.MULTILINE):
        shard["error"] = "error reported"
    elif not re.search(r"^TEST PASSED", output, re.MULTILINE):
        shard["error"] = "no TEST PASSED line"
    elif len(counts) != 1:
        shard["error"] = f"{len(counts)} release count lines for B, expected 1"
    else:
        held, idle, within, max_idle, max_delay, limit = (int(v) for v in counts[0])
        shard.update(held=held, idle=idle, within=within, max_idle=max_idle, max_delay=max_delay, limit=limit)
    return shard


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--shards", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=4, help="shards run at once (1 runs them one after another)")
    parser.add_argument("--first-seed", type=int, default=101)
    parser.add_argument("--frames", type=int, default=110_000, help="scheduled frames over all shards")
    parser.add_argument("--min-idle", type=int, default=100_000, help="frames that must be measured on an idle port")
    parser.add_argument("--timeout", type=int, default=14_400, help="wall-clock limit of one shard in seconds")
    parser.add_argument("--no-build", action="store_true", help="reuse the last build")
    parser.add_argument("plusargs", nargs="*", help="further plusargs for every shard")
    args = parser.parse_args()

    binary = BUILD / TOP if args.no_build else build()
    if not binary.exists():
        sys.exit(f"no simulator at {binary.relative_to(ROOT)}")
    per_shard = -(-args.frames // args.shards)
    plusargs = [f"+frames={per_shard}", *args.plusargs]
    seeds = range(args.first_seed, args.first_seed + args.shards)
    print(f"{args.shards} shards of {per_shard} frames, {args.jobs} at a time, plusargs {' '.join(plusargs)}",
          flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_shard, binary, seed, plusargs, args.timeout) for seed in seeds]
        shards = []
        for job in concurrent.futures.as_completed(jobs):
            shard = job.result()
            shards.append(shard)
            where = shard["log"].relative_to(ROOT)
            if "error" in shard:
                print(f"FAIL shard {shard['seed']}: {shard['error']} (see {where})", flush=True)
            else:
                print(f"PASS shard {shard['seed']}: {shard['idle']} idle, {shard['within']} within 2 cycles, "
                      f"{shard['seconds']:.0f} s (see {where})", flush=True)

    failed = [s for s in shards if "error" in s]
    good = [s for s in shards if "error" not in s]
    for shard in sorted(shards, key=lambda s: s["seed"]):
        for line in shard.get("misses", []):
            print(f"shard {shard['seed']}: {line}")
    if not good:
        print("no shard gave a count")
        return 1

    held = sum(s["held"] for s in good)
    idle = sum(s["idle"] for s in good)
    within = sum(s["within"] for s in good)
    max_idle = max(s["max_idle"] for s in good)
    max_delay = max(s["max_delay"] for s in good)
    limit = good[0]["limit"]
    share = within / idle if idle else 0.0
    print(f"held frames released      {held}")
    print(f"measured on an idle port  {idle}")
    print(f"within 2 cycles           {within} ({100.0 * share:.4f}%)")
    print(f"misses                    {idle - within}")
    print(f"largest idle-port delay   {max_idle} cycles")
    print(f"largest delay             {max_delay} cycles (limit {limit})")

    problems = []
    if failed or len(shards) != args.shards:
        problems.append(f"{len(failed)} of {args.shards} shards failed")
    if idle < args.min_idle:
        problems.append(f"{idle} frames measured on an idle port, at least {args.min_idle} needed")
    if within * 1000 < idle * 999:
        problems.append("fewer than 99.9% within 2 cycles")
    if max_delay > limit:
        problems.append(f"a delay of {max_delay} cycles is over the limit of {limit}")
    if problems:
        print("FAIL " + "; ".join(problems))
        return 1
    print("PASS use case 1 release measurement")
    return 0


if __name__ == "__main__":
    sys.exit(main())
