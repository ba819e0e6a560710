#!/usr/bin/env python3
# =============================================================================
# coverage.py: line and branch coverage of the RTL over every test
# =============================================================================

import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import DEFAULT_KNOWN, PASS_LINE, FAIL_LINE, load_known, load_tests  # noqa: E402

DEFAULT_LISTS = ["dv/**/tests.list"]
DEFAULT_WAIVERS = "dv/coverage_waivers.list"
DEFAULT_POINTS = "dv/coverage_points.list"
RTL_GLOB = "rtl/*.sv"

DATA_HEADER = "# SystemC::Coverage-3"
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")
KEY_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"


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


def run_command(words, cwd, log_path, timeout, header=""):
    """Run one command into its log. Returns (exit code, seconds, timed out)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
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
            timed_out = True
            kill_group(process)
            code = process.returncode
        finally:
            with running_lock:
                running.discard(process)
    return code, time.monotonic() - start, timed_out


def fill(template, values, lists=None):
    """Split a command template and fill its placeholders."""
    words = []
    for word in shlex.split(template):
        if lists and word in lists:
            words.extend(lists[word])
            continue
        for key, value in values.items():
            word = word.replace("{" + key + "}", value)
        words.append(word)
    return words


def read_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


# -----------------------------------------------------------------------------
# Builds, one per (file list, top)
# -----------------------------------------------------------------------------
@dataclass
class Build:
    file_list: str
    top: str
    directory: str
    log_path: str
    ok: bool = False
    reused: bool = False
    seconds: float = 0.0
    reason: str = ""
    tests: list = field(default_factory=list)

    @property
    def binary(self):
        return os.path.join(self.directory, "sim")


def list_sources(root, file_list, seen=None):
    """Every file that a file list names, nested lists and include folders too."""
    seen = set() if seen is None else seen
    sources = [file_list]
    for raw in read_text(os.path.join(root, file_list)).splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        for word in shlex.split(line):
            if word.startswith("+incdir+"):
                for folder in word[len("+incdir+"):].split("+"):
                    if folder:
                        sources.extend(sorted(glob.glob(os.path.join(root, folder, "*.sv*"))))
                continue
            if word in ("-f", "-F") or word.startswith(("-", "+")):
                continue
            sources.append(word)
        nested = re.findall(r"(?:^|\s)-[fF]\s+(\S+)", line)
        for child in nested:
            if child not in seen:
                seen.add(child)
                sources.extend(list_sources(root, child, seen))
    return sources


def build_stamp(root, build, template):
    digest = hashlib.sha256(template.encode())
    for source in list_sources(root, build.file_list):
        path = source if os.path.isabs(source) else os.path.join(root, source)
        digest.update(source.encode())
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def run_build(build, root, template, jobs, timeout, option):
    stamp_path = os.path.join(build.directory, "stamp")
    try:
        stamp = build_stamp(root, build, template + option)
    except OSError as error:
        build.reason = f"cannot read the sources of {build.file_list}: {error}"
        with open(build.log_path, "w", encoding="utf-8") as log:
            log.write(build.reason + "\n")
        return build

    if os.path.isfile(stamp_path) and os.path.isfile(build.binary) and read_text(stamp_path) == stamp:
        build.ok = True
        build.reused = True
        return build

    os.makedirs(build.directory, exist_ok=True)
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    words = fill(template, {"files": build.file_list, "top": build.top,
                            "dir": build.directory, "jobs": str(jobs), "opt": option})
    header = f"# {build.top} from {build.file_list}\n# {shlex.join(words)}\n"
    code, build.seconds, timed_out = run_command(words, root, build.log_path, timeout, header)
    if timed_out:
        build.reason = f"build time-out after {timeout} s"
    elif code != 0:
        build.reason = f"build exit code {code}"
    elif not os.path.isfile(build.binary):
        build.reason = "build left no executable"
    else:
        build.ok = True
        with open(stamp_path, "w", encoding="utf-8") as handle:
            handle.write(stamp)
    return build


def option_for(top, default, overrides):
    return overrides.get(top, default)


def load_timing(path):
    timing = {}
    if os.path.isfile(path):
        for line in read_text(path).splitlines():
            words = line.split()
            if len(words) == 3:
                timing[(words[0], words[1])] = float(words[2])
    return timing


def save_timing(path, timing, builds, runs):
    for build in builds:
        if build.ok and not build.reused:
            timing[("build", os.path.basename(build.directory))] = build.seconds
    for run in runs:
        if run.seconds:
            timing[("test", run.test.name)] = run.seconds
    with open(path, "w", encoding="utf-8") as handle:
        for (kind, name), seconds in sorted(timing.items()):
            handle.write(f"{kind} {name} {seconds:.1f}\n")


# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------
@dataclass
class Run:
    test: object
    build: Build
    data_path: str
    log_path: str
    passed: bool = False
    seconds: float = 0.0
    reason: str = ""


def run_test(run, root, template, timeout):
    test = run.test
    if os.path.exists(run.data_path):
        os.remove(run.data_path)
    if not run.build.ok:
        run.reason = f"not built: {run.build.reason}"
        return run

    words = fill(template, {"binary": run.build.binary, "seed": test.seed, "data": run.data_path},
                 {"{plusargs}": test.plusargs})
    header = f"# {test.name} ({test.origin})\n# {shlex.join(words)}\n"
    code, run.seconds, timed_out = run_command(words, root, run.log_path, timeout, header)
    text = read_text(run.log_path)
    failed_line = FAIL_LINE.search(text)

    if timed_out:
        run.reason = f"wall-clock time-out after {timeout} s"
    elif code is None:
        run.reason = "could not be started"
    elif code < 0:
        run.reason = f"crashed (signal {-code})"
    elif failed_line:
        run.reason = failed_line.group(0).strip()
    elif code != 0:
        run.reason = f"exit code {code}"
    elif not PASS_LINE.search(text):
        run.reason = "no TEST PASSED line"
    elif not os.path.isfile(run.data_path):
        run.reason = "no coverage data written"
    else:
        run.passed = True
    return run


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def parse_lines(text):
    """'3-5,9' to the set {3, 4, 5, 9}."""
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_data(path):
    """Coverage points as (fields, count). Raises ValueError on any line it cannot read."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith(DATA_HEADER):
                continue
            match = DATA_LINE.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line: {line[:80]!r}")
            fields = {}
            for item in match.group(1).split(KEY_SEPARATOR):
                if item:
                    key, _, value = item.partition(VALUE_SEPARATOR)
                    fields[key] = value
            for key in ("f", "l", "t", "o", "page"):
                if key not in fields:
                    raise ValueError(f"{path}:{number}: point without field '{key}'")
            points.append((fields, int(match.group(2))))
    return points


@dataclass
class FileCoverage:
    module: str = ""
    lines: dict = field(default_factory=dict)
    branches: dict = field(default_factory=dict)


def collect(points, rtl_files, covers):
    """Line and branch hit counts of each RTL file, summed over instances.

    A line is covered when any statement block that holds it ran. Branches
    are the arms of if and ?: and the items of case statements. Counts of
    the testbench cover statements go to covers, by file and label.
    """
    files = {path: FileCoverage() for path in rtl_files}
    for fields, count in points:
        path = fields["f"]
        if fields["t"] == "user":
            key = (path, fields["o"])
            covers[key] = covers.get(key, 0) + count
            continue
        if path not in files:
            continue
        entry = files[path]
        kind = fields["t"]
        comment = fields["o"]
        page = fields["page"]
        if "/" in page and not entry.module:
            entry.module = page.split("/", 1)[1].split("__")[0]
        line = int(fields["l"])

        if kind == "line":
            for number in parse_lines(fields.get("S", str(line))):
                entry.lines[number] = entry.lines.get(number, 0) + count
        if kind == "branch" or (kind == "line" and comment == "case"):
            key = (line, int(fields.get("n", "0")), comment)
            entry.branches[key] = entry.branches.get(key, 0) + count
    return files


# -----------------------------------------------------------------------------
# Waivers and cover points
# -----------------------------------------------------------------------------
def find_anchor(root, path, text, origin, problems, occurrence=0):
    """Number of the one line of path that holds text, or None.

    With an occurrence, the text may be on several lines and that one counts.
    """
    full = os.path.join(root, path)
    if not os.path.isfile(full):
        problems.append(f"{origin}: no file {path}")
        return None, []
    source = read_text(full).splitlines()
    matches = [number for number, line in enumerate(source, start=1) if text in line]
    if occurrence and len(matches) >= occurrence:
        return matches[occurrence - 1], source
    if len(matches) != 1 or occurrence > 1:
        problems.append(f"{origin}: '{text}' is on {len(matches)} lines of {path}, expected one")
        return None, source
    return matches[0], source


def read_entries(root, path, problems, minimum):
    entries = []
    full = os.path.join(root, path)
    if not os.path.exists(full):
        return entries
    for number, raw in enumerate(read_text(full).splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        origin = f"{path}:{number}"
        try:
            words = shlex.split(line)
        except ValueError as error:
            problems.append(f"{origin}: {error}")
            continue
        if len(words) < minimum:
            problems.append(f"{origin}: too few fields")
            continue
        entries.append((origin, words))
    return entries


@dataclass
class Waiver:
    origin: str
    path: str
    kind: str
    text: str
    reason: str
    span: str = ""
    used: bool = False


def load_waivers(root, path, problems):
    waivers = []
    for origin, words in read_entries(root, path, problems, 4):
        if words[1] not in ("line", "branch", "both", "function"):
            problems.append(f"{origin}: kind must be line, branch, both or function")
            continue
        waivers.append(Waiver(origin, words[0], words[1], words[2], " ".join(words[3:])))
    return waivers


def apply_waivers(root, files, waivers, problems):
    """Drop waived items. A waiver that matches no uncovered item is an error."""
    for waiver in waivers:
        path, _, occurrence = waiver.path.partition(":")
        entry = files.get(path)
        if entry is None or not (occurrence.isdigit() or not occurrence):
            problems.append(f"{waiver.origin}: {waiver.path} is not an RTL file with coverage")
            continue
        first, source = find_anchor(root, path, waiver.text, waiver.origin, problems,
                                    int(occurrence or 0))
        if first is None:
            continue
        last = first
        if waiver.kind == "function":
            while last < len(source) and "endfunction" not in source[last - 1]:
                last += 1
        waiver.span = str(first) if first == last else f"{first}-{last}"

        line_keys = [key for key, count in entry.lines.items() if first <= key <= last and count == 0]
        branch_keys = [key for key, count in entry.branches.items()
                       if first <= key[0] <= last and count == 0]
        if waiver.kind == "line":
            branch_keys = []
        if waiver.kind == "branch":
            line_keys = []
        for key in line_keys:
            del entry.lines[key]
        for key in branch_keys:
            del entry.branches[key]
        waiver.used = bool(line_keys or branch_keys)
        if not waiver.used:
            problems.append(f"{waiver.origin}: nothing uncovered at {path}:{waiver.span} "
                            f"({waiver.kind}), remove the waiver")


@dataclass
class CoverPoint:
    origin: str
    number: str
    path: str
    text: str
    hit: bool = False
    detail: str = ""


def load_points(root, path, problems):
    return [CoverPoint(origin, words[0], words[1], " ".join(words[2:]))
            for origin, words in read_entries(root, path, problems, 3)]


def check_points(root, files, covers, points, problems):
    """A cover point is hit when the line that holds its text ran.

    On a line that opens an if, a case item or a ?: operator, the taken arm
    counts instead of the line. A point whose file is '-' is not measured
    yet, and its text says why. A file written as path:N takes the N-th line
    that holds the text. A file outside the RTL names a testbench, and its
    text the label of a cover statement there.
    """
    for point in points:
        if point.path == "-":
            point.detail = f"not measured: {point.text}"
            continue
        if not point.path.startswith("rtl/"):
            counts = [count for (path, label), count in covers.items()
                      if path == point.path and label == point.text]
            if not counts:
                problems.append(f"{point.origin}: no cover statement {point.text} in {point.path}")
                continue
            point.hit = sum(counts) > 0
            point.detail = f"{point.path} {point.text} counted {sum(counts)} times"
            continue
        path, _, occurrence = point.path.partition(":")
        entry = files.get(path)
        if entry is None or not (occurrence.isdigit() or not occurrence):
            problems.append(f"{point.origin}: {point.path} is not an RTL file with coverage")
            continue
        number, _ = find_anchor(root, path, point.text, point.origin, problems,
                                int(occurrence or 0))
        if number is None:
            continue
        arms = [count for key, count in entry.branches.items()
                if key[0] == number and key[2] in ("if", "case", "cond_then")]
        if arms:
            count = sum(arms)
        elif number in entry.lines:
            count = entry.lines[number]
        else:
            problems.append(f"{point.origin}: {path}:{number} is not a counted line")
            continue
        point.hit = count > 0
        point.detail = f"{path}:{number} taken {count} times"


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def write_uncovered(root, files, path):
    with open(path, "w", encoding="utf-8") as out:
        for name in sorted(files):
            entry = files[name]
            source = read_text(os.path.join(root, name)).splitlines()
            lines = sorted(number for number, count in entry.lines.items() if count == 0)
            branches = sorted(key for key, count in entry.branches.items() if count == 0)
            if not lines and not branches:
                continue
            out.write(f"{name}\n")
            for number in lines:
                out.write(f"  line   {number:5d}  {source[number - 1].strip()[:90]}\n")
            for number, column, comment in branches:
                out.write(f"  branch {number:5d}  {comment:<9} {source[number - 1].strip()[:80]}\n")


def summarize(files, limit):
    rows = []
    total_lines = total_lines_hit = total_branches = total_branches_hit = 0
    for name in sorted(files):
        entry = files[name]
        lines = len(entry.lines)
        lines_hit = sum(1 for count in entry.lines.values() if count)
        branches = len(entry.branches)
        branches_hit = sum(1 for count in entry.branches.values() if count)
        rows.append(f"{entry.module:<22} {os.path.basename(name):<26} "
                    f"{lines_hit:5d}/{lines:<5d} {percent(lines_hit, lines):6.1f}%  "
                    f"{branches_hit:5d}/{branches:<5d} {percent(branches_hit, branches):6.1f}%")
        total_lines += lines
        total_lines_hit += lines_hit
        total_branches += branches
        total_branches_hit += branches_hit
    line_percent = percent(total_lines_hit, total_lines)
    branch_percent = percent(total_branches_hit, total_branches)
    rows.append(f"{'total':<22} {'':<26} "
                f"{total_lines_hit:5d}/{total_lines:<5d} {line_percent:6.1f}%  "
                f"{total_branches_hit:5d}/{total_branches:<5d} {branch_percent:6.1f}%")
    met = line_percent >= limit and branch_percent >= limit
    return rows, line_percent, branch_percent, met


# -----------------------------------------------------------------------------
# Whole run
# -----------------------------------------------------------------------------
def stop_on_term(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, stop_on_term)
    parser = argparse.ArgumentParser(description="Measure RTL line and branch coverage over every test.")
    parser.add_argument("--root", default=".", help="repository root (default: .)")
    parser.add_argument("--lists", nargs="+", default=DEFAULT_LISTS, help="test list patterns")
    parser.add_argument("--out-dir", default="build/coverage", help="output folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="limit of one build or test, seconds")
    parser.add_argument("--limit", type=float, default=90.0, help="line and branch limit, percent")
    parser.add_argument("--filter", default="", help="run only tests whose name matches")
    parser.add_argument("--waivers", default=DEFAULT_WAIVERS)
    parser.add_argument("--points", default=DEFAULT_POINTS, help="cover point list")
    parser.add_argument("--opt", default="", help="value of {opt} in the build command")
    parser.add_argument("--opt-for", nargs="*", default=[], metavar="TOP=VALUE",
                        help="value of {opt} for the builds of one top")
    parser.add_argument("--build", default=os.environ.get("COVERAGE_BUILD", ""),
                        help="build command template (default: $COVERAGE_BUILD)")
    parser.add_argument("--run", default=os.environ.get("COVERAGE_RUN", ""),
                        help="run command template (default: $COVERAGE_RUN)")
    parser.add_argument("--merge", default=os.environ.get("COVERAGE_MERGE", ""),
                        help="merge command template (default: $COVERAGE_MERGE)")
    parser.add_argument("--info", default=os.environ.get("COVERAGE_INFO", ""),
                        help="lcov export command template (default: $COVERAGE_INFO)")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    opt_for = dict(item.split("=", 1) for item in args.opt_for if "=" in item)
    out_dir = os.path.join(root, args.out_dir)
    for folder in ("builds", "logs", "data"):
        os.makedirs(os.path.join(out_dir, folder), exist_ok=True)
    summary_path = os.path.join(out_dir, "summary.txt")
    if os.path.exists(summary_path):
        os.remove(summary_path)

    problems = []
    for name, template in (("build", args.build), ("run", args.run), ("merge", args.merge)):
        if not template:
            problems.append(f"no {name} command: set COVERAGE_{name.upper()} or pass --{name}")
    tests = load_tests(root, args.lists)
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    if not tests:
        problems.append("no tests found in " + " ".join(args.lists))
    if problems:
        for problem in problems:
            print(problem)
        print("TARGET coverage lines=0.0 branches=0.0 limit=%g FAIL" % args.limit)
        return 1

    # One build per file list and top
    builds = {}
    bad_tests = []
    for test in tests:
        if test.problem:
            bad_tests.append((test.name, f"{test.origin}: {test.problem}"))
            continue
        key = (test.file_list, test.top)
        if key not in builds:
            tag = hashlib.sha1(test.file_list.encode()).hexdigest()[:6]
            name = f"{test.top}_{tag}"
            builds[key] = Build(test.file_list, test.top,
                                os.path.join(out_dir, "builds", name),
                                os.path.join(out_dir, "logs", f"build_{name}.log"))
        builds[key].tests.append(test)
    for test_name, reason in bad_tests:
        print(f"FAIL       {test_name:<44} {reason}")

    # Longest build and test time first, from the last run where known
    timing_path = os.path.join(out_dir, "timing.txt")
    timing = load_timing(timing_path)
    for build in builds.values():
        build.tests.sort(key=lambda test: -timing.get(("test", test.name), 0.0))
    order = sorted(builds.values(), key=lambda build: -(
        timing.get(("build", os.path.basename(build.directory)), 60.0)
        + sum(timing.get(("test", test.name), 1.0) for test in build.tests)))

    print(f"coverage: {len(builds)} builds, {len(tests)} tests on {args.jobs} jobs")
    start = time.monotonic()
    runs = []
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2))
    test_pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    try:
        waiting = {build_pool.submit(run_build, build, root, args.build, 2, args.timeout,
                                     option_for(build.top, args.opt, opt_for))
                   for build in order}
        while waiting:
            done, waiting = concurrent.futures.wait(waiting, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if isinstance(result, Build):
                    state = "reused" if result.reused else ("built" if result.ok else "FAILED")
                    print(f"{'BUILD':<10} {result.top:<44} {result.seconds:7.1f} s  {state} "
                          f"{'' if result.ok else result.reason}", flush=True)
                    for test in result.tests:
                        run = Run(test, result, os.path.join(out_dir, "data", f"{test.name}.dat"),
                                  os.path.join(out_dir, "logs", f"{test.name}.log"))
                        waiting.add(test_pool.submit(run_test, run, root, args.run, args.timeout))
                    continue
                runs.append(result)
                status = "PASS" if result.passed else "FAIL"
                detail = "" if result.passed else f"  {result.reason}"
                print(f"{status:<10} {result.test.name:<44} {result.seconds:7.1f} s{detail}", flush=True)
    except KeyboardInterrupt:
        build_pool.shutdown(wait=False, cancel_futures=True)
        test_pool.shutdown(wait=False, cancel_futures=True)
        kill_all()
        print("interrupted")
        return 130
    build_pool.shutdown()
    test_pool.shutdown()
    elapsed = time.monotonic() - start
    save_timing(timing_path, timing, builds.values(), runs)

    # Merge the data of the passing tests. A failing test on the known-issues
    # list is reported, as in make test, and does not fail the target.
    known = load_known(root, DEFAULT_KNOWN)
    known_failed = [(run.test.name, run.reason) for run in runs
                    if not run.passed and run.test.name in known]
    failed = [(run.test.name, run.reason) for run in runs
              if not run.passed and run.test.name not in known] + bad_tests
    inputs = sorted(run.data_path for run in runs if run.passed)
    merged = os.path.join(out_dir, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    points = []
    if inputs:
        words = fill(args.merge, {"output": merged}, {"{inputs}": inputs})
        code, _, _ = run_command(words, root, os.path.join(out_dir, "logs", "merge.log"), args.timeout)
        if code != 0 or not os.path.isfile(merged):
            problems.append(f"merge failed (exit code {code}), see logs/merge.log")
        else:
            try:
                points = read_data(merged)
            except (ValueError, UnicodeDecodeError) as error:
                problems.append(str(error))
        if args.info and not problems:
            info = os.path.join(out_dir, "coverage.info")
            words = fill(args.info, {"output": info}, {"{inputs}": [merged]})
            code, _, _ = run_command(words, root, os.path.join(out_dir, "logs", "info.log"), args.timeout)
            if code != 0:
                problems.append(f"lcov export failed (exit code {code}), see logs/info.log")
    else:
        problems.append("no test wrote coverage data")

    # Coverage of the RTL files
    rtl_files = sorted(os.path.relpath(path, root) for path in glob.glob(os.path.join(root, RTL_GLOB)))
    covers = {}
    files = collect(points, rtl_files, covers)
    for name in list(files):
        if files[name].lines or files[name].branches:
            continue
        if re.search(r"^\s*module\b", read_text(os.path.join(root, name)), re.MULTILINE):
            if points and not args.filter:
                problems.append(f"{name}: module has no coverage data, no test builds it")
        del files[name]

    # A filtered run leaves modules out, and their waivers and points with them
    waivers = load_waivers(root, args.waivers, problems)
    if args.filter:
        waivers = [waiver for waiver in waivers if waiver.path.partition(":")[0] in files]
    write_uncovered(root, files, os.path.join(out_dir, "uncovered_raw.txt"))
    apply_waivers(root, files, waivers, problems)
    write_uncovered(root, files, os.path.join(out_dir, "uncovered.txt"))
    cover_points = load_points(root, args.points, problems)
    if args.filter:
        measured = {path for path, _ in covers}
        cover_points = [point for point in cover_points
                        if point.path == "-" or point.path.partition(":")[0] in files
                        or point.path in measured]
    check_points(root, files, covers, cover_points, problems)

    rows, line_percent, branch_percent, met = summarize(files, args.limit)
    missed_points = [point for point in cover_points if not point.hit]
    passed = met and not failed and not problems and not missed_points and bool(points)
    verdict = "PASS" if passed else "FAIL"

    report = []
    report.append(f"{'module':<22} {'file':<26} {'lines':>12} {'':>7}  {'branches':>11} {'':>7}")
    report.extend(rows)
    report.append("")
    report.append(f"tests: {sum(1 for run in runs if run.passed)} passed, "
                  f"{len(failed)} failed, {len(builds)} builds, {elapsed:.0f} s")
    for name, reason in sorted(failed):
        report.append(f"failed test: {name}: {reason}")
    for name, reason in sorted(known_failed):
        report.append(f"known failure: {name}: {reason}")
    for waiver in waivers:
        if waiver.used:
            report.append(f"waived: {waiver.path.partition(':')[0]}:{waiver.span} {waiver.kind}: {waiver.reason}")
    for point in cover_points:
        state = "hit" if point.hit else ("open" if point.path == "-" else "MISSED")
        report.append(f"cover point {point.number:<3} {state:<6} {point.detail}")
    for problem in problems:
        report.append(f"error: {problem}")
    report.append(f"TARGET coverage lines={line_percent:.1f} branches={branch_percent:.1f} "
                  f"limit={args.limit:g} {verdict}")
    text = "\n".join(report) + "\n"
    with open(summary_path, "w", encoding="utf-8") as handle:
        handle.write(text)
    print("")
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
