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
import time
from dataclasses import dataclass, field

DEFAULT_LISTS = ["dv/**/tests.list"]
KNOWN_ISSUES = "dv/known_issues.list"

NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
# A pass needs its count of comparisons, and a count of 0 is no pass
PASS_LINE = re.compile(r"^TEST PASSED \(([1-9][0-9]*) checks\)[ \t]*$", re.MULTILINE)
ANY_PASS_LINE = re.compile(r"^(?!#).*TEST PASSED.*$", re.MULTILINE)
# A failure may also come inside the message of $fatal
FAIL_LINE = re.compile(r"TEST FAILED\b.*$", re.MULTILINE)
TARGET_LINE = re.compile(r"^TARGET .*$", re.MULTILINE)
TARGET_FAIL = re.compile(r"^TARGET .*\bFAIL\b.*$", re.MULTILINE)
SEED_RANGE = re.compile(r"^([0-9]+):([1-9][0-9]*)$")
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
    passed: bool = False
    seconds: float = 0.0
    reason: str = ""
    log_path: str = ""
    targets: list = field(default_factory=list)


def parse_list(root, path):
    tests = []
    origin_file = os.path.relpath(path, root)
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            words = raw.split()
            if not words or words[0].startswith("#"):
                continue
            origin = f"{origin_file}:{number}"
            if len(words) < 4:
                tests.append(Test(words[0], "", "", "", [], origin,
                                  "fewer than four fields (name, file list, top, seed)"))
                continue
            test = Test(*words[:4], words[4:], origin)
            for word in [word for word in test.plusargs if word.startswith(RANDOM_INIT_ARG)]:
                test.plusargs.remove(word)
                test.random_init = word[len(RANDOM_INIT_ARG):]
            if not NAME_PATTERN.match(test.name):
                test.problem = "test name may hold only letters, digits, '_', '.' and '-'"
            elif not test.seed.isdigit():
                test.problem = f"seed '{test.seed}' is not a non-negative integer"
            elif any(not word.startswith("+") for word in test.plusargs):
                test.problem = "words after the seed must be plusargs (+name or +name=value)"
            elif RANDOM_INIT_ARG in raw and not NAME_PATTERN.match(test.random_init):
                test.problem = f"{RANDOM_INIT_ARG} must name the module that starts from random state"
            tests.append(test)
    return tests


def load_tests(root, patterns=DEFAULT_LISTS):
    tests = []
    for pattern in patterns:
        for path in sorted(glob.glob(os.path.join(root, pattern), recursive=True)):
            tests.extend(parse_list(root, path))

    first_seen = {}
    for test in tests:
        if test.name in first_seen and not test.problem:
            test.problem = f"name already registered at {first_seen[test.name]}"
        first_seen.setdefault(test.name, test.origin)
    return tests


def expand_seeds(tests, first, count):
    """One run of every test per seed of first .. first+count-1, in place of the
    seed it is registered with. Tests that differ only in their seed give the
    same runs, so only the first of them is kept."""
    runs = []
    distinct = []
    kept = {}
    merged = {}
    for test in tests:
        key = (test.file_list, test.top, tuple(test.plusargs), test.random_init)
        if test.problem:
            runs.append(test)
        elif key in kept:
            merged.setdefault(kept[key], []).append(test.name)
        else:
            kept[key] = test.name
            distinct.append(test)

    # Seed by seed, so that a run cut short has covered every test
    for seed in range(first, first + count):
        for test in distinct:
            runs.append(Test(f"{test.name}.s{seed}", test.file_list, test.top, str(seed),
                             list(test.plusargs), test.origin, test.problem, test.random_init))
    return runs, merged


def base_name(name):
    """Registered name of a run, without the seed that --seeds appends."""
    return re.sub(r"\.s[0-9]+$", "", name)


def read_names(path):
    """First word of every line, with the rest of the line as its note."""
    names = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for raw in handle:
                words = raw.split(None, 1)
                if words and not words[0].startswith("#"):
                    names[words[0]] = words[1].strip() if len(words) > 1 else ""
    return names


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
            words.extend(start_words + test.plusargs)
            start_words = []
        else:
            words.append(word.replace("{files}", test.file_list)
                             .replace("{top}", test.top)
                             .replace("{seed}", test.seed))
    return words + start_words


# -----------------------------------------------------------------------------
# Processes
# -----------------------------------------------------------------------------
# Each command runs in a process group of its own, so that a time-out or an
# interrupt also stops the compiler and simulator processes it started.
running = set()
stopping = [False]


def kill_group(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    process.wait()


def run_command(words, cwd, log_path, timeout, header=""):
    """Run one command into its log. Returns (exit code, seconds, timed out)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(header)
        log.flush()
        if stopping[0]:
            log.write("not started: the run was stopped\n")
            return None, 0.0, False
        try:
            process = subprocess.Popen(words, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return None, 0.0, False
        running.add(process)
        try:
            code, timed_out = process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            kill_group(process)
            code, timed_out = process.returncode, True
        running.discard(process)
    return code, time.monotonic() - start, timed_out


def run_parallel(jobs, work, items, on_done=None):
    """Run work(item) on a pool of threads. Results come in order of completion."""
    results = []
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs))
    try:
        for future in concurrent.futures.as_completed([pool.submit(work, item) for item in items]):
            results.append(future.result())
            if on_done:
                on_done(results[-1])
    except KeyboardInterrupt:
        stopping[0] = True
        pool.shutdown(wait=False, cancel_futures=True)
        for process in list(running):
            kill_group(process)
        raise
    pool.shutdown()
    return results


def read_log(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
def judge(code, timed_out, text, timeout):
    """Why a finished run is not a pass, or an empty string for a pass."""
    failed_line = FAIL_LINE.search(text)
    if timed_out:
        return f"wall-clock time-out after {timeout} s"
    if code is None:
        return "simulator could not be started"
    if code < 0:
        return f"crashed (signal {-code})"
    if failed_line:
        return failed_line.group(0).strip()
    if code != 0:
        return f"exit code {code}"
    if not PASS_LINE.search(text):
        seen = ANY_PASS_LINE.search(text)
        if seen:
            return f"pass line '{seen.group(0).strip()}' is not 'TEST PASSED (N checks)' with N above 0"
        return "no TEST PASSED line"
    return ""


def run_test(test, root, template, log_dir, timeout):
    log_path = os.path.join(log_dir, f"{test.name}.log")
    outcome = Outcome(test, log_path=log_path)

    if test.problem:
        # No log, so that a second test of the same name cannot overwrite one
        outcome.reason = f"{test.origin}: {test.problem}"
        outcome.log_path = ""
        return outcome
    if not os.path.isfile(os.path.join(root, test.file_list)):
        outcome.reason = f"file list {test.file_list} is missing ({test.origin})"
    elif test.random_init and not os.environ.get("SIM_RANDOM_INIT"):
        outcome.reason = f"random start state asked for, but SIM_RANDOM_INIT is not set ({test.origin})"
    if outcome.reason:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(outcome.reason + "\n")
        return outcome

    words = expand_template(template, test)
    header = f"# {test.name} ({test.origin})\n# {shlex.join(words)}\n"
    code, outcome.seconds, timed_out = run_command(words, root, log_path, timeout, header)
    text = read_log(log_path)
    outcome.targets = TARGET_LINE.findall(text)
    outcome.reason = judge(code, timed_out, text, timeout)
    outcome.passed = not outcome.reason
    return outcome


# -----------------------------------------------------------------------------
# Whole run
# -----------------------------------------------------------------------------
def stop_on_term(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, stop_on_term)
    parser = argparse.ArgumentParser(description="Run the registered tests.")
    parser.add_argument("--log-dir", default="build/test", help="log folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600,
                        help="wall-clock limit of one test, seconds")
    parser.add_argument("--filter", default="", help="run only tests whose name matches")
    parser.add_argument("--lists", nargs="+", default=DEFAULT_LISTS,
                        help="test lists, as paths or glob patterns")
    parser.add_argument("--sim", default=os.environ.get("SIM_RUN", ""),
                        help="simulator command template (default: $SIM_RUN)")
    parser.add_argument("--seeds", default="", metavar="FIRST:COUNT",
                        help="run every test on COUNT seeds from FIRST instead of its own seed")
    args = parser.parse_args()

    root = os.getcwd()
    log_dir = os.path.join(root, args.log_dir)
    os.makedirs(log_dir, exist_ok=True)
    tests = [test for test in load_tests(root, args.lists) if re.search(args.filter, test.name)]
    known = read_names(os.path.join(root, KNOWN_ISSUES))

    if not tests:
        print(f"no tests matching '{args.filter}' found in " + " ".join(args.lists))
        print("0 passed, 0 failed")
        return 1
    merged = {}
    if args.seeds:
        seed_range = SEED_RANGE.match(args.seeds)
        if not seed_range:
            print(f"--seeds '{args.seeds}' is not FIRST:COUNT with COUNT above 0")
            print(f"0 passed, {len(tests)} failed")
            return 1
        tests, merged = expand_seeds(tests, int(seed_range.group(1)), int(seed_range.group(2)))
    problem = ""
    if not args.sim:
        problem = "no simulator command: set SIM_RUN or pass --sim"
    elif not all(key in args.sim for key in ("{files}", "{top}", "{seed}")):
        problem = "simulator command template lacks {files}, {top} or {seed}"
    if problem:
        print(problem)
        print(f"0 passed, {len(tests)} failed")
        return 1

    # Stale logs of removed tests would otherwise feed the target summary
    for stale in glob.glob(os.path.join(log_dir, "*.log")):
        os.remove(stale)

    print(f"running {len(tests)} tests on {args.jobs} jobs, time-out {args.timeout} s")
    if args.seeds:
        return run_seeds(args, root, log_dir, tests, merged, known)

    def report(outcome):
        name = outcome.test.name
        status = "PASS" if outcome.passed else ("KNOWN-FAIL" if name in known else "FAIL")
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
        print("\nMeasured targets:")
        for line in target_lines:
            print("  " + line)

    # Counts
    passed = [outcome for outcome in outcomes if outcome.passed]
    known_failed = [outcome for outcome in outcomes if not outcome.passed and outcome.test.name in known]
    failed = [outcome for outcome in outcomes if not outcome.passed and outcome.test.name not in known]
    fixed = [outcome for outcome in passed if outcome.test.name in known]

    print("")
    for outcome in failed:
        log_note = f" (log {os.path.relpath(outcome.log_path, root)})" if outcome.log_path else ""
        print(f"failed: {outcome.test.name}: {outcome.reason}{log_note}")
    for outcome in known_failed:
        print(f"known:  {outcome.test.name}: {known[outcome.test.name]}")
    for outcome in fixed:
        print(f"!!! {outcome.test.name} is on the known-issues list but PASSES now: "
              f"take it off {KNOWN_ISSUES}")
    print(f"{len(known_failed)} known failures, {len(fixed)} known issues now passing")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


# -----------------------------------------------------------------------------
# Seed ranges
# -----------------------------------------------------------------------------
# Every failing run fails the whole range, known issues included, and a TARGET
# line that reports FAIL fails its run. Only the logs of failing runs are kept.
def run_seeds(args, root, log_dir, runs, merged, known):
    for name, others in merged.items():
        print(f"{', '.join(others)}: same runs as {name}, not repeated")
    start = time.monotonic()

    def judge_targets(outcome):
        if outcome.passed and outcome.log_path:
            missed = TARGET_FAIL.findall(read_log(outcome.log_path))
            if missed:
                outcome.passed = False
                outcome.reason = missed[0].strip()
        return outcome

    def report(outcome):
        if outcome.passed:
            if outcome.log_path and os.path.exists(outcome.log_path):
                os.remove(outcome.log_path)
            return
        note = " (on the known-issues list)" if base_name(outcome.test.name) in known else ""
        log_note = f" (log {os.path.relpath(outcome.log_path, root)})" if outcome.log_path else ""
        print(f"FAIL       {outcome.test.name:<44} {outcome.seconds:7.1f} s  "
              f"{outcome.reason}{note}{log_note}", flush=True)

    # An interrupted range still gets the summary of the runs that ended
    outcomes = []
    interrupted = False

    def record(outcome):
        outcomes.append(outcome)
        report(outcome)

    try:
        run_parallel(
            args.jobs,
            lambda test: judge_targets(run_test(test, root, args.sim, log_dir, args.timeout)),
            runs, record)
    except KeyboardInterrupt:
        interrupted = True

    # Summary per registered test
    outcomes.sort(key=lambda outcome: outcome.test.name)
    target_lines = [f"{line}  [{outcome.test.name}]"
                    for outcome in outcomes for line in outcome.targets]
    with open(os.path.join(log_dir, "targets.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(line + "\n" for line in target_lines)
    groups = {}
    for outcome in outcomes:
        groups.setdefault(base_name(outcome.test.name), []).append(outcome)
    print(f"\n{'test':<36} {'runs':>5} {'failed':>6} {'seconds':>8}  failing seeds")
    for name, group in sorted(groups.items()):
        bad = [outcome.test.seed for outcome in group if not outcome.passed]
        seconds = sum(outcome.seconds for outcome in group)
        print(f"{name:<36} {len(group):>5} {len(bad):>6} {seconds:8.0f}  {' '.join(bad)}")
    failed = [outcome for outcome in outcomes if not outcome.passed]
    print(f"\nseeds {args.seeds}, {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    if interrupted:
        print(f"interrupted after {len(outcomes)} of {len(runs)} runs")
    print(f"{len(outcomes) - len(failed)} passed, {len(failed)} failed")
    return 130 if interrupted else (1 if failed else 0)


if __name__ == "__main__":
    sys.exit(main())
