#!/usr/bin/env python3
# =============================================================================
# run_repair_campaign.py: parallel fault campaign of the fuse repair
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

CLASSES = ["pre_blown", "unblowable", "weak", "margin_weak", "flaky", "sram_cells", "chain_link"]
FAULT_LINE = re.compile(r"^FAULT (\d+) (\w+) (repaired|error|miss): (.*)$", re.MULTILINE)
FILE_LIST = "dv/tb_scan_repair/repair/files.f"
TOP = "tb_scan_repair_f1024"
CYCLES_PER_FAULT = 40000


def run_shard(sim, root, log_dir, first, count):
    plusargs = (f"+TEST=sr_rep_campaign +FIRST={first} +COUNT={count} "
                f"+CYCLES={CYCLES_PER_FAULT * count + 100000}")
    words = shlex.split(sim.format(files=FILE_LIST, top=TOP, seed=1, plusargs=plusargs))
    log_path = os.path.join(log_dir, f"repair_campaign_{first}.log")
    with open(log_path, "w", encoding="utf-8") as log:
        code = subprocess.call(words, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL)
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    passed = re.search(r"^TEST PASSED \([1-9][0-9]* checks\)", text, re.MULTILINE) is not None
    return first, count, code, passed, FAULT_LINE.findall(text), log_path


def main():
    parser = argparse.ArgumentParser(description="Run the fuse repair fault campaign.")
    parser.add_argument("--faults", type=int, default=1169)
    parser.add_argument("--first", type=int, default=0, help="index of the first fault")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--log-dir", default="build/repair_campaign")
    parser.add_argument("--sim", default=os.environ.get("SIM_RUN", ""),
                        help="simulator command template (default: $SIM_RUN)")
    args = parser.parse_args()

    if not args.sim:
        print("no simulator command: set SIM_RUN or pass --sim")
        return 1
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
    log_dir = os.path.join(root, args.log_dir)
    os.makedirs(log_dir, exist_ok=True)

    # Shards keep whole rounds of the classes
    rounds = len(CLASSES)
    shard = max(rounds, -(-args.faults // max(1, args.jobs)))
    shard += (-shard) % rounds
    last = args.first + args.faults
    shards = [(first, min(shard, last - first)) for first in range(args.first, last, shard)]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_shard, args.sim, root, log_dir, first, count)
                   for first, count in shards]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    # Tally by class
    tally = {name: {"runs": 0, "repaired": 0, "error": 0, "miss": 0} for name in CLASSES}
    misses = []
    broken = []
    for first, count, code, passed, faults, log_path in sorted(results):
        relative = os.path.relpath(log_path, root)
        if code != 0 or not passed or len(faults) != count:
            broken.append(f"faults {first} to {first + count - 1}: exit {code}, "
                          f"{len(faults)} results, {'passed' if passed else 'not passed'} "
                          f"(log {relative})")
        for index, name, verdict, text in faults:
            tally[name]["runs"] += 1
            tally[name][verdict] += 1
            if verdict == "miss":
                misses.append((name, int(index), text))

    total = sum(entry["runs"] for entry in tally.values())
    print(f"repair campaign: {total} faults from {args.first}, {len(shards)} shards")
    for name in CLASSES:
        entry = tally[name]
        print(f"CLASS {name:12s} runs {entry['runs']:4d} repaired {entry['repaired']:4d} "
              f"error {entry['error']:4d} missed {entry['miss']:4d}")
    for name, index, text in sorted(misses):
        print(f"MISS {name} fault {index}: {text}")
    for line in broken:
        print(f"broken shard: {line}")
    missed = sum(entry["miss"] for entry in tally.values())
    passed = missed == 0 and total == args.faults and not broken
    print(f"TARGET repair_campaign_misses value={missed} limit=0 {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
