#!/usr/bin/env python3
# =============================================================================
# run_campaign.py: parallel fault campaign of the ROM March
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

KINDS = ["GPD", "GED", "DPD", "DED", "RD", "OE", "SA"]
FAULT_LINE = re.compile(r"^FAULT (\d+) (\w+) (detected|missed)\b.*?: (.*)$", re.MULTILINE)
BUILDS = {
    "dedicated": ("dv/campaign/dedicated.f", "tb_dedicated_campaign"),
    "shared": ("dv/campaign/files.f", "tb_campaign"),
}


def run_shard(sim, root, log_dir, build, seed, first, count):
    file_list, top = BUILDS[build]
    plusargs = f"+TEST=campaign +CAMPAIGN_SEED={seed} +FIRST={first} +COUNT={count}"
    words = shlex.split(sim.format(files=file_list, top=top, seed=1, plusargs=plusargs))
    log_path = os.path.join(log_dir, f"campaign_{build}_{first}.log")
    with open(log_path, "w", encoding="utf-8") as log:
        code = subprocess.call(words, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL)
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    return first, count, code, FAULT_LINE.findall(text), log_path


def main():
    parser = argparse.ArgumentParser(description="Run the ROM March fault campaign.")
    parser.add_argument("--build", choices=sorted(BUILDS), default="dedicated")
    parser.add_argument("--faults", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1, help="campaign seed")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--log-dir", default="build/campaign")
    parser.add_argument("--sim", default=os.environ.get("SIM_RUN", ""),
                        help="simulator command template (default: $SIM_RUN)")
    args = parser.parse_args()

    if not args.sim:
        print("no simulator command: set SIM or pass --sim")
        return 1
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
    log_dir = os.path.join(root, args.log_dir)
    os.makedirs(log_dir, exist_ok=True)

    # Shards hold a multiple of four faults, one per macro of a dedicated run
    shard = max(4, -(-args.faults // max(1, args.jobs)))
    shard += (-shard) % 4
    shards = [(first, min(shard, args.faults - first)) for first in range(0, args.faults, shard)]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_shard, args.sim, root, log_dir, args.build, args.seed, first,
                               count) for first, count in shards]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    # Tally
    drawn = {kind: 0 for kind in KINDS}
    detected = {kind: 0 for kind in KINDS}
    misses = []
    broken = []
    for first, count, code, faults, log_path in sorted(results):
        if code != 0 or len(faults) != count:
            broken.append(f"faults {first} to {first + count - 1}: exit {code}, "
                          f"{len(faults)} results (log {os.path.relpath(log_path, root)})")
        for index, kind, verdict, text in faults:
            drawn[kind] += 1
            if verdict == "detected":
                detected[kind] += 1
            else:
                misses.append((kind, int(index), text))

    total = sum(drawn.values())
    found = sum(detected.values())
    percent = 100.0 * found / total if total else 0.0
    print(f"campaign seed {args.seed}, {total} faults, {args.build} build, {len(shards)} shards")
    for kind in KINDS:
        share = 100.0 * detected[kind] / drawn[kind] if drawn[kind] else 0.0
        print(f"CLASS {kind} detected {detected[kind]} of {drawn[kind]} percent={share:.2f}")
    for kind, index, text in sorted(misses):
        print(f"MISS {kind} fault {index}: {text}")
    for line in broken:
        print(f"broken shard: {line}")
    passed = percent >= 98.0 and total == args.faults and not broken
    print(f"TARGET fault_detection percent={percent:.2f} limit=98 {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
