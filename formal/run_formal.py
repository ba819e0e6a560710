#!/usr/bin/env python3
# =============================================================================
# run_formal.py: run the proof jobs and summarize them
# =============================================================================
"""Run every SymbiYosys job of formal/ and print one line per job.

A job passes only when the prover reports PASS. A failed, errored, undecided
or timed-out job fails the run, except that a job named in the known-issues
list may end with a counterexample (FAIL) and is then reported as KNOWN-FAIL.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent
sys.path.insert(0, str(HERE))

from strip_assertions import rewrite_onehot0, strip  # noqa: E402


def read_job(path):
    text = path.read_text()
    title = re.search(r"^#\s*\S+\.sby:\s*(.+)$", text, re.M)
    mode = re.search(r"^mode\s+(\w+)", text, re.M).group(1)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    engine = re.search(r"^\[engines\]\s*\n\s*(.+)$", text, re.M).group(1).strip()
    if mode == "bmc":
        kind = f"bounded, depth {depth.group(1) if depth else 20}"
    elif engine.startswith("abc pdr"):
        kind = "full proof, PDR"
    else:
        kind = f"full proof, k-induction depth {depth.group(1) if depth else 20}"
    return {
        "name": path.stem,
        "title": title.group(1).strip() if title else path.stem,
        "engine": engine,
        "kind": kind,
    }


def load_known(path):
    known = {}
    if not path.exists():
        return known
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        known[words[0]] = words[1] if len(words) > 1 else ""
    return known


def failed_assertions(log_path):
    found = []
    for line in log_path.read_text(errors="replace").splitlines():
        match = re.search(r"failed assertion (\S+) at \S+(?: step (\d+))?", line)
        if match:
            name = match.group(1).split(".")[-1].replace("\\", "")
            step = f" at step {match.group(2)}" if match.group(2) else " (induction)"
            found.append(f"{name}{step}")
    return found


def run_job(job, source_dir, build_dir, timeout):
    work_dir = build_dir / job["name"]
    log_path = build_dir / f"{job['name']}.log"
    start = time.monotonic()
    result = "ERROR"
    # Own session, so a timeout also ends the solvers started by the job
    with log_path.open("w") as log:
        process = subprocess.Popen(
            ["sby", "-f", f"{job['name']}.sby", "-d", str(work_dir)],
            cwd=source_dir,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            process.wait(timeout=timeout)
            status = work_dir / "status"
            if status.exists():
                result = status.read_text().split()[0]
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            result = "TIMEOUT"
    job["result"] = result
    job["seconds"] = time.monotonic() - start
    job["log"] = log_path
    return job


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rtl", nargs="+", required=True, type=pathlib.Path)
    parser.add_argument("--build-dir", required=True, type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--job", action="append", default=[], help="job name, all when none")
    parser.add_argument("--known", type=pathlib.Path, default=ROOT / "dv" / "known_issues.list",
                        help="known-issues list")
    args = parser.parse_args()

    # Proof sources: RTL without its simulator checks, then the harnesses
    build_dir = args.build_dir.resolve()
    shutil.rmtree(build_dir, ignore_errors=True)
    source_dir = build_dir / "src"
    source_dir.mkdir(parents=True)
    for path in args.rtl:
        (source_dir / path.name).write_text(rewrite_onehot0(strip(path.read_text())))
    for path in list(HERE.glob("*.sv")) + list(HERE.glob("*.sby")):
        shutil.copy(path, source_dir / path.name)

    sby_files = sorted(HERE.glob("*.sby"))
    if args.job:
        sby_files = [path for path in sby_files if path.stem in args.job]
    jobs = [read_job(path) for path in sby_files]
    if not jobs:
        print("formal: no job selected", file=sys.stderr)
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [
            pool.submit(run_job, job, source_dir, build_dir, args.timeout) for job in jobs
        ]
        for future in concurrent.futures.as_completed(futures):
            job = future.result()
            print(f"formal: {job['name']} finished, {job['result']}", flush=True)

    # Summary
    known = load_known(args.known)
    print()
    print(f"{'Job':<36} {'Property set':<54} {'Engine':<16} {'Proof':<32} {'Result':<10} Time")
    failed = 0
    known_failed = 0
    for job in jobs:
        result = job["result"]
        if result == "FAIL" and job["name"] in known:
            result = "KNOWN-FAIL"
        print(
            f"{job['name']:<36} {job['title']:<54} {job['engine']:<16} {job['kind']:<32} "
            f"{result:<10} {job['seconds']:.0f} s"
        )
        if job["result"] == "FAIL":
            for assertion in failed_assertions(job["log"]):
                print(f"  counterexample: {assertion}")
        if result == "KNOWN-FAIL":
            known_failed += 1
            print(f"  known: {known[job['name']]}")
        elif job["result"] != "PASS":
            failed += 1
            print(f"  see {job['log']}")
        elif job["name"] in known:
            print(f"  !!! on the known-issues list but PASSES now: take it off {args.known}")
    print()
    if failed:
        print(f"formal: {failed} of {len(jobs)} jobs did not pass", file=sys.stderr)
        return 1
    passed = len(jobs) - known_failed
    print(f"formal: {passed} of {len(jobs)} jobs passed, {known_failed} known failures")
    return 0


if __name__ == "__main__":
    sys.exit(main())
