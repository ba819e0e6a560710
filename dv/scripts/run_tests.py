#!/usr/bin/env python3
# =============================================================================
# run_tests.py: parallel runner for the registered tests
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field

DEFAULT_LISTS = ["dv/**/tests.list"]
DEFAULT_KNOWN = "dv/known_issues.list"
DEFAULT_TIMEOUT = 600

NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
PASS_LINE = re.compile(r"^\s*TEST PASSED\b", re.MULTILINE)
# A failure may also come inside the message of $fatal
FAIL_LINE = re.compile(r"TEST FAILED\b.*$", re.MULTILINE)
TARGET_LINE = re.compile(r"^TARGET .*$", re.MULTILINE)
# Taken off the plusargs and turned into the options of SIM_RANDOM_INIT
RANDOM_INIT_ARG = "+RANDOM_INIT="


# -----------------------------------------------------------------------------
# Registration
# -----------------------------------------------------------------------------
@dataclass
class Test:
    name: str
    file_list: str
    top: str
    seed: str
    plusargs: list
    origin: str
    problem: str = ""
    random_init: str = ""


@dataclass
class Outcome:
    test: Test
    passed: bool
    seconds: float
    reason: str = ""
    timed_out: bool = False
    verdict: str = ""
    log_path: str = ""
    targets: list = field(default_factory=list)


def find_lists(root, patterns):
    found = []
    for pattern in patterns:
        found.extend(sorted(glob.glob(os.path.join(root, pattern), recursive=True)))
    return found


def parse_list(root, path):
    tests = []
    origin_file = os.path.relpath(path, root)
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            origin = f"{origin_file}:{number}"
            if len(words) < 4:
                tests.append(Test(words[0], "", "", "", [], origin,
                                  "fewer than four fields (name, file list, top, seed)"))
                continue
            test = Test(words[0], words[1], words[2], words[3], words[4:], origin)
            for word in [word for word in test.plusargs if word.startswith(RANDOM_INIT_ARG)]:
                test.plusargs.remove(word)
                test.random_init = word[len(RANDOM_INIT_ARG):]
            if not NAME_PATTERN.match(test.name):
                test.problem = "test name may hold only letters, digits, '_', '.' and '-'"
            elif not re.fullmatch(r"\d+", test.seed):
                test.problem = f"seed '{test.seed}' is not a non-negative integer"
            elif any(not word.startswith("+") for word in test.plusargs):
                test.problem = "words after the seed must be plusargs (+name or +name=value)"
            elif RANDOM_INIT_ARG in line and not NAME_PATTERN.match(test.random_init):
                test.problem = f"{RANDOM_INIT_ARG} must name the module that starts from random state"
            tests.append(test)
    return tests


def load_tests(root, patterns):
    tests = []
    for path in find_lists(root, patterns):
        tests.extend(parse_list(root, path))

    first_seen = {}
    for test in tests:
        if test.name in first_seen and not test.problem:
            test.problem = f"name already registered at {first_seen[test.name]}"
        first_seen.setdefault(test.name, test.origin)
    return tests


def load_known(root, path):
    known = {}
    full = os.path.join(root, path)
    if not os.path.exists(full):
        return known
    with open(full, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            known[words[0]] = words[1] if len(words) > 1 else ""
    return known


# -----------------------------------------------------------------------------
# Command lines
# -----------------------------------------------------------------------------
def expand_template(template, test, random_init=None):
    """Fill a template. A random-start test gets random_init (default
    $SIM_RANDOM_INIT) filled in ahead of its plusargs."""
    if random_init is None:
        random_init = os.environ.get("SIM_RANDOM_INIT", "")
    start_words = []
    if test.random_init:
        start_words = [word.replace("{seed}", test.seed).replace("{dut}", test.random_init)
                       for word in shlex.split(random_init)]

    words = []
    for word in shlex.split(template):
        if word == "{plusargs}":
            words.extend(start_words)
            start_words = []
            words.extend(test.plusargs)
        else:
            words.append(word.replace("{files}", test.file_list)
                             .replace("{top}", test.top)
                             .replace("{seed}", test.seed))
    return words + start_words


# -----------------------------------------------------------------------------
# Process control
# -----------------------------------------------------------------------------
running = set()
running_lock = threading.Lock()
stopping = threading.Event()


def kill_group(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        return
    try:
        process.wait(timeout=5)
    except subprocess.TimeoutExpired:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        process.wait()


def kill_all():
    stopping.set()
    with running_lock:
        processes = list(running)
    for process in processes:
        kill_group(process)


def run_parallel(jobs, work, items, on_done=None):
    """Run work(item) on a pool of threads. Results come in order of completion."""
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs))
    results = []
    try:
        futures = [pool.submit(work, item) for item in items]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            if on_done:
                on_done(result)
    except KeyboardInterrupt:
        # Leaving the pool would wait for every running test, so the
        # simulators are stopped first.
        pool.shutdown(wait=False, cancel_futures=True)
        kill_all()
        raise
    pool.shutdown()
    return results


def run_command(words, cwd, log_path, timeout, header=""):
    """Run one command into its log. Returns (exit code, seconds, timed out)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        if header:
            log.write(header)
            log.flush()
        if stopping.is_set():
            log.write("not started: the run was stopped\n")
            return None, 0.0, False
        try:
            process = subprocess.Popen(words, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return None, time.monotonic() - start, False
        with running_lock:
            running.add(process)
        timed_out = False
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The whole process group goes, because the simulator may have
            # started children of its own.
            timed_out = True
            kill_group(process)
            code = process.returncode
        finally:
            with running_lock:
                running.discard(process)
    return code, time.monotonic() - start, timed_out


def read_log(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# -----------------------------------------------------------------------------
# One test
# -----------------------------------------------------------------------------
def run_test(test, root, template, log_dir, timeout):
    log_path = os.path.join(log_dir, f"{test.name}.log")
    outcome = Outcome(test, False, 0.0, log_path=log_path)

    if test.problem:
        # No log, so that a second test of the same name cannot overwrite one
        outcome.reason = f"{test.origin}: {test.problem}"
        outcome.log_path = ""
        return outcome

    if not os.path.isfile(os.path.join(root, test.file_list)):
        outcome.reason = f"file list {test.file_list} is missing ({test.origin})"
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(outcome.reason + "\n")
        return outcome

    if test.random_init and not os.environ.get("SIM_RANDOM_INIT"):
        outcome.reason = f"random start state asked for, but SIM_RANDOM_INIT is not set ({test.origin})"
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(outcome.reason + "\n")
        return outcome

    words = expand_template(template, test)
    header = f"# {test.name} ({test.origin})\n# {shlex.join(words)}\n"
    code, outcome.seconds, outcome.timed_out = run_command(words, root, log_path, timeout, header)
    text = read_log(log_path)
    outcome.targets = TARGET_LINE.findall(text)
    failed_line = FAIL_LINE.search(text)
    if failed_line:
        outcome.verdict = failed_line.group(0).strip()

    if outcome.timed_out:
        outcome.reason = f"wall-clock time-out after {timeout} s"
    elif code is None:
        outcome.reason = "simulator could not be started"
    elif code < 0:
        outcome.reason = f"crashed (signal {-code})"
    elif failed_line:
        outcome.reason = outcome.verdict
    elif code != 0:
        outcome.reason = f"exit code {code}"
    elif not PASS_LINE.search(text):
        outcome.reason = "no TEST PASSED line"
    else:
        outcome.passed = True
    return outcome


# -----------------------------------------------------------------------------
# Whole run
# -----------------------------------------------------------------------------
def stop_on_term(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, stop_on_term)
    parser = argparse.ArgumentParser(description="Run the registered tests.")
    parser.add_argument("--root", default=".", help="repository root (default: .)")
    parser.add_argument("--lists", nargs="+", default=DEFAULT_LISTS,
                        help="test list patterns relative to the root")
    parser.add_argument("--known", default=DEFAULT_KNOWN, help="known-issues list")
    parser.add_argument("--log-dir", default="build/test", help="log folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT,
                        help="wall-clock limit of one test, seconds")
    parser.add_argument("--filter", default="", help="run only tests whose name matches")
    parser.add_argument("--sim", default=os.environ.get("SIM_RUN", ""),
                        help="simulator command template (default: $SIM_RUN)")
    parser.add_argument("--list-only", action="store_true", help="print the tests and stop")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    log_dir = os.path.join(root, args.log_dir)
    os.makedirs(log_dir, exist_ok=True)

    tests = load_tests(root, args.lists)
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    known = load_known(root, args.known)

    if args.list_only:
        for test in tests:
            print(f"{test.name:<40} {test.origin}")
        return 0

    if not tests:
        matching = f" matching '{args.filter}'" if args.filter else ""
        print(f"no tests{matching} found in " + " ".join(args.lists))
        print("0 passed, 0 failed")
        return 1

    if not args.sim:
        print("no simulator command: set SIM_RUN or pass --sim")
        print(f"0 passed, {len(tests)} failed")
        return 1
    for placeholder in ("{files}", "{top}", "{seed}"):
        if placeholder not in args.sim:
            print(f"simulator command template lacks {placeholder}")
            print(f"0 passed, {len(tests)} failed")
            return 1

    # Stale logs of removed tests would otherwise feed the target summary
    for stale in glob.glob(os.path.join(log_dir, "*.log")):
        os.remove(stale)

    print(f"running {len(tests)} tests on {args.jobs} jobs, time-out {args.timeout} s")

    def report(outcome):
        name = outcome.test.name
        if outcome.passed:
            status = "PASS"
        elif name in known:
            status = "KNOWN-FAIL"
        else:
            status = "FAIL"
        detail = "" if outcome.passed else f"  {outcome.reason}"
        print(f"{status:<10} {name:<44} {outcome.seconds:7.1f} s{detail}", flush=True)

    try:
        outcomes = run_parallel(args.jobs, lambda test: run_test(test, root, args.sim, log_dir, args.timeout),
                                tests, report)
    except KeyboardInterrupt:
        print("interrupted")
        return 130

    # Target lines
    outcomes.sort(key=lambda outcome: outcome.test.name)
    target_lines = [f"{line}  [{outcome.test.name}]"
                    for outcome in outcomes for line in outcome.targets]
    with open(os.path.join(log_dir, "targets.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(line + "\n" for line in target_lines)
    if target_lines:
        print("")
        print("Measured targets:")
        for line in target_lines:
            print("  " + line)

    # Counts
    passed = [outcome for outcome in outcomes if outcome.passed]
    known_failed = [outcome for outcome in outcomes
                    if not outcome.passed and outcome.test.name in known]
    failed = [outcome for outcome in outcomes
              if not outcome.passed and outcome.test.name not in known]
    fixed = [outcome for outcome in passed if outcome.test.name in known]

    print("")
    for outcome in failed:
        log_note = f" (log {os.path.relpath(outcome.log_path, root)})" if outcome.log_path else ""
        print(f"failed: {outcome.test.name}: {outcome.reason}{log_note}")
    for outcome in known_failed:
        print(f"known:  {outcome.test.name}: {known[outcome.test.name]}")
    for outcome in fixed:
        print(f"!!! {outcome.test.name} is on the known-issues list but PASSES now: "
              f"take it off {args.known}")
    print(f"{len(known_failed)} known failures, {len(fixed)} known issues now passing")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
