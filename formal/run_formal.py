#!/usr/bin/env python3
# =============================================================================
# run_formal.py: run the proof jobs and summarize them
# =============================================================================
"""Run every SymbiYosys job of formal/ and print one line per job.

A job passes only when the prover reports PASS. A failed, errored, undecided
or timed-out job fails the run.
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
    print()
    print(f"{'Job':<26} {'Property set':<54} {'Engine':<16} {'Proof':<32} {'Result':<8} Time")
    failed = 0
    for job in jobs:
        print(
            f"{job['name']:<26} {job['title']:<54} {job['engine']:<16} {job['kind']:<32} "
            f"{job['result']:<8} {job['seconds']:.0f} s"
        )
        if job["result"] != "PASS":
            failed += 1
            print(f"  see {job['log']}")
    print()
    if failed:
        print(f"formal: {failed} of {len(jobs)} jobs did not pass", file=sys.stderr)
        return 1
    print(f"formal: all {len(jobs)} jobs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
