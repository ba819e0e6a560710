#!/usr/bin/env python3
# =============================================================================
# coverage.py: RTL coverage and cover points over every test
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import signal
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402
from run_tests import (DEFAULT_LISTS, KNOWN_ISSUES, expand_template, judge, load_tests,  # noqa: E402
                       read_log, read_names, run_command)

POINTS = "dv/coverage_points.list"
RTL_GLOB = "rtl/*.sv"
COVER_GLOB = "dv/cover/*.sv"
BIND = re.compile(r"^\s*bind\s+(\w+)", re.MULTILINE)

DATA_HEADER = "# SystemC::Coverage-3"
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")
# Hierarchy and page name tell instances apart. Without them the tool merges
# every instance of a source item into one point.
INSTANCE_FIELDS = re.compile("\x01(?:h|page)\x02[^\x01']*")
FIELD = re.compile("\x01([a-zA-Z]+)\x02([^\x01']*)")

SUMMARY_ROW = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", re.MULTILINE)
ANNOTATED_LINE = re.compile(r"^([ ~%])(\d{6}) ")
ANNOTATED_POINT = re.compile(r"^([+-])(\d+)\s+point: type=(\S+) comment=(\S+)")
EXCLUSION = re.compile(r"/\*\s*verilator\s+coverage_(off|on)\s*\*/")


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
def list_sources(root, file_list, problems, seen=None):
    """Source files of a file list and of the lists it names with -f, in
    order. Options such as +incdir+ are skipped."""
    seen = set() if seen is None else seen
    if file_list in seen:
        return []
    seen.add(file_list)
    path = os.path.join(root, file_list)
    if not os.path.isfile(path):
        problems.append(f"file list {file_list} not found")
        return []
    sources = []
    with open(path, encoding="utf-8") as handle:
        words = [word for text in handle for word in text.split("//")[0].split()]
    while words:
        word = words.pop(0)
        if word == "-f" and words:
            sources += list_sources(root, words.pop(0), problems, seen)
        elif not word.startswith(("+", "-")):
            sources.append(os.path.normpath(word))
    return sources


def cover_binds(root, tests, problems):
    """Cover files of dv/cover that no registered file list names, with the
    modules that they bind into. The coverage build adds each such file to
    every testbench that holds one of its modules, so that the cover points
    of a unit count in its own testbench and at the top alike."""
    named = set()
    for file_list in {test.file_list for test in tests}:
        named.update(list_sources(root, file_list, problems))
    binds = {}
    for path in sorted(glob.glob(os.path.join(root, COVER_GLOB))):
        name = os.path.relpath(path, root)
        if name in named:
            continue
        with open(path, encoding="utf-8") as handle:
            modules = set(BIND.findall(handle.read()))
        if not modules:
            problems.append(f"{name}: cover file with no bind statement and in no file list")
        binds[name] = modules
    return binds


def build_list(root, key, binds, directory, problems):
    """File list of one coverage build: the testbench's own, or a copy in the
    build folder that adds the cover files bound into its modules."""
    file_list = key[0]
    sources = list_sources(root, file_list, problems)
    extra = [cover for cover, modules in sorted(binds.items())
             if any(f"rtl/{module}.sv" in sources for module in modules)]
    if not extra:
        return file_list
    generated = directory.rstrip("/") + ".f"
    os.makedirs(os.path.dirname(generated), exist_ok=True)
    with open(generated, "w", encoding="utf-8") as handle:
        handle.write("".join(f"{line}\n" for line in [f"-f {file_list}"] + extra))
    return generated


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------
def fill(template, values):
    words = []
    for word in shlex.split(template):
        for key, value in values.items():
            word = word.replace("{" + key + "}", value)
        words.append(word)
    return words


def build(item, root, args):
    (file_list, top), directory, log_path, build_files = item
    option = args.opt_for.get(top, args.opt)
    words = fill(args.build, {"files": build_files, "top": top, "dir": directory, "jobs": "2",
                              "opt": option})
    header = f"# {top} from {file_list}\n# {shlex.join(words)}\n"
    code, seconds, timed_out = run_command(words, root, log_path, args.timeout, header)
    if timed_out:
        return item, seconds, f"build time-out after {args.timeout} s"
    if code != 0:
        return item, seconds, f"build exit code {code}"
    if not os.path.isfile(os.path.join(directory, "sim")):
        return item, seconds, "build left no executable"
    return item, seconds, ""


def run(item, root, args, out_dir):
    test, directory = item
    data_path = os.path.join(out_dir, "data", f"{test.name}.dat")
    log_path = os.path.join(out_dir, "logs", f"{test.name}.log")
    if os.path.exists(data_path):
        os.remove(data_path)
    template = args.run.replace("{binary}", os.path.join(directory, "sim")).replace("{data}", data_path)
    words = expand_template(template, test, random_init="")
    header = f"# {test.name} ({test.origin})\n# {shlex.join(words)}\n"
    code, seconds, timed_out = run_command(words, root, log_path, args.timeout, header)
    reason = judge(code, timed_out, read_log(log_path), args.timeout)
    if not reason and not os.path.isfile(data_path):
        reason = "no coverage data written"
    return test, seconds, reason, data_path


# -----------------------------------------------------------------------------
# Instance folding
# -----------------------------------------------------------------------------
def fold(merged, folded, problems):
    """Copy the data without instance names. Only RTL files may hold line or
    branch points, which shows that the build exclusions took effect."""
    with open(merged, encoding="utf-8") as source, open(folded, "w", encoding="utf-8") as target:
        for number, line in enumerate(source, start=1):
            if number == 1 and line.startswith(DATA_HEADER):
                target.write(line)
                continue
            match = DATA_LINE.match(line.rstrip("\n"))
            if not match:
                problems.append(f"{merged}:{number}: unparsed line: {line[:80]!r}")
                return
            fields = dict(FIELD.findall(match.group(1)))
            if fields.get("t") in ("line", "branch") and not fields.get("f", "").startswith("rtl/"):
                problems.append(f"{fields.get('f')}: {fields['t']} coverage outside the RTL")
                return
            target.write(INSTANCE_FIELDS.sub("", line))


def select_files(folded, target, names, problems):
    """Copy of the folded data with the points of the named files only, and
    the line and branch points of each file as (hit, total) pairs."""
    counts = {name: {"line": [0, 0], "branch": [0, 0]} for name in names}
    with open(folded, encoding="utf-8") as source, open(target, "w", encoding="utf-8") as handle:
        for number, line in enumerate(source, start=1):
            if number == 1 and line.startswith(DATA_HEADER):
                handle.write(line)
                continue
            match = DATA_LINE.match(line.rstrip("\n"))
            if not match:
                problems.append(f"{folded}:{number}: unparsed line: {line[:80]!r}")
                return counts
            fields = dict(FIELD.findall(match.group(1)))
            if fields.get("f") not in counts:
                continue
            handle.write(line)
            if fields.get("t") in ("line", "branch"):
                pair = counts[fields["f"]][fields["t"]]
                pair[0] += 1 if int(match.group(2)) else 0
                pair[1] += 1
    return counts


# -----------------------------------------------------------------------------
# Annotation
# -----------------------------------------------------------------------------
def read_annotation(path):
    """Lines that the tool marked as not covered, as (line number, mark,
    source), and cover statement counts by label."""
    marked = []
    counts = {}
    number = 0
    with open(path, encoding="utf-8", errors="replace") as handle:
        next(handle, None)
        for text in handle:
            point = ANNOTATED_POINT.match(text)
            if point:
                if point.group(3) == "user":
                    counts[point.group(4)] = counts.get(point.group(4), 0) + int(point.group(2))
                continue
            number += 1
            line = ANNOTATED_LINE.match(text)
            if line and line.group(1) != " ":
                marked.append((number, line.group(1), text[8:].strip()))
    return marked, counts


def exclusions(root, problems):
    """Every coverage_off pragma of the RTL, with the reason on its line, and
    the span that each pair of pragmas encloses as (file, start, end), where
    start and end are (line, column) positions just inside the pragmas."""
    found = []
    spans = []
    for path in sorted(glob.glob(os.path.join(root, RTL_GLOB))):
        name = os.path.relpath(path, root)
        depth = 0
        start = None
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, start=1):
                for match in EXCLUSION.finditer(text):
                    kind = match.group(1)
                    depth += 1 if kind == "off" else -1
                    if kind == "off":
                        reason = text.partition("//")[2].strip()
                        if not reason:
                            problems.append(f"{name}:{number}: coverage_off without a reason on its line")
                        found.append(f"{name}:{number}: {reason}")
                        if depth == 1:
                            start = (number, match.end())
                    elif depth == 0 and start:
                        spans.append((name, start, (number, match.start() + 1)))
                        start = None
        if depth != 0:
            problems.append(f"{name}: coverage_off and coverage_on do not pair up")
    return found, spans


def load_points(root, problems):
    points = []
    if not os.path.isfile(os.path.join(root, POINTS)):
        problems.append(f"no cover point list {POINTS}")
        return points
    with open(os.path.join(root, POINTS), encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 3:
                problems.append(f"{POINTS}:{number}: expected number, file and label")
                continue
            points.append(words)
    return points


# -----------------------------------------------------------------------------
# Stale exclusions
# -----------------------------------------------------------------------------
def unexcluded_copy(root, target, out_dir):
    """Copy of the repository whose RTL pragmas are blanked to spaces, so that
    every line and column stays where it was."""
    def ignore(directory, names):
        return [name for name in names if name in (".git", "build")
                or os.path.realpath(os.path.join(directory, name)) == os.path.realpath(out_dir)]

    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(root, target, symlinks=True, ignore=ignore)
    for path in glob.glob(os.path.join(target, RTL_GLOB)):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        blanked = EXCLUSION.sub(lambda match: " " * len(match.group(0)), text)
        if blanked != text:
            with open(path, "w", encoding="utf-8") as handle:
                handle.write(blanked)


def check_selection(root, tests, spans, units_only, problems):
    """Tests of the exclusion check: every test, or the tests of the unit
    testbench (tb_<unit> in dv/unit/<unit>/tests.list) of each unit whose RTL
    holds an exclusion. A unit without such a testbench, as in the scan and
    repair block whose testbenches take several units or widths, takes the
    tests of dv/unit/ whose file list holds its RTL file, and failing those
    every test whose file list holds it."""
    if not spans:
        return []
    if not units_only:
        return list(tests)
    selected = []
    sources = {}
    for name in sorted({span[0] for span in spans}):
        unit = os.path.basename(name)[len("zmb_"):-len(".sv")]
        own = [test for test in tests if test.top == f"tb_{unit}"
               and test.origin.startswith(f"dv/unit/{unit}/tests.list:")]
        if not own:
            holding = []
            for test in tests:
                if test.file_list not in sources:
                    sources[test.file_list] = list_sources(root, test.file_list, problems)
                if name in sources[test.file_list]:
                    holding.append(test)
            own = [test for test in holding if test.origin.startswith("dv/unit/")] or holding
        if not own:
            problems.append(f"exclusion check: {name} holds an exclusion but no test builds it")
        selected += [test for test in own if test not in selected]
    return selected


def excluded_hits(merged, spans, problems):
    """Line and branch points of the unexcluded build inside each span, with
    their hit counts summed over instances."""
    found = {span: {} for span in spans}
    with open(merged, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            if number == 1 and line.startswith(DATA_HEADER):
                continue
            match = DATA_LINE.match(line.rstrip("\n"))
            if not match:
                problems.append(f"{merged}:{number}: unparsed line: {line[:80]!r}")
                return found
            fields = dict(FIELD.findall(match.group(1)))
            if fields.get("t") not in ("line", "branch"):
                continue
            try:
                place = (int(fields["l"]), int(fields["n"]))
            except (KeyError, ValueError):
                problems.append(f"{merged}:{number}: point without line and column")
                return found
            for span in spans:
                name, start, end = span
                if fields.get("f") == name and start < place < end:
                    key = (place, fields["t"], fields.get("o", ""))
                    found[span][key] = found[span].get(key, 0) + int(match.group(2))
    return found


# -----------------------------------------------------------------------------
# Whole run
# -----------------------------------------------------------------------------
def stop_on_term(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, stop_on_term)
    parser = argparse.ArgumentParser(description="Measure RTL coverage and cover points over every test.")
    parser.add_argument("--out-dir", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900, help="limit of one build or test, seconds")
    parser.add_argument("--limit", type=float, default=90.0, help="line and branch limit, percent")
    parser.add_argument("--filter", default="", help="run only tests whose name matches")
    parser.add_argument("--check-scope", choices=["all", "units"], default="all",
                        help="tests of the exclusion check: every test, or the unit testbench of each "
                             "unit that holds an exclusion")
    parser.add_argument("--opt", default="", help="value of {opt} in the build command")
    parser.add_argument("--opt-for", nargs="*", default=[], metavar="TOP=VALUE")
    parser.add_argument("--block", nargs="*", default=[], metavar="NAME=FILE_LIST",
                        help="also report and judge the RTL files of this file list on their own")
    parser.add_argument("--build", default=os.environ.get("COVERAGE_BUILD", ""))
    parser.add_argument("--run", default=os.environ.get("COVERAGE_RUN", ""))
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()
    args.opt_for = dict(item.split("=", 1) for item in args.opt_for if "=" in item)
    args.block = [tuple(item.split("=", 1)) for item in args.block]

    root = os.getcwd()
    out_dir = os.path.join(root, args.out_dir)
    for folder in ("builds", "logs", "data"):
        os.makedirs(os.path.join(out_dir, folder), exist_ok=True)
    for stale in glob.glob(os.path.join(out_dir, "data", "*.dat")):
        os.remove(stale)

    problems = [f"no {name} command: set COVERAGE_{name.upper()} or pass --{name}"
                for name in ("build", "run") if not getattr(args, name)]
    tests = [test for test in load_tests(root) if re.search(args.filter, test.name)]
    if not tests:
        problems.append("no tests found in " + " ".join(DEFAULT_LISTS))
    if problems:
        print("\n".join(problems))
        print(f"TARGET coverage lines=0.0 branches=0.0 limit={args.limit:g} FAIL")
        return 1

    # One build per file list and top, with the bound cover files of its
    # modules added. The exclusion check builds the same testbenches once
    # more from a copy whose pragmas are blanked, and runs the tests that its
    # filter selects.
    failed = [(test.name, f"{test.origin}: {test.problem}") for test in tests if test.problem]
    tests = [test for test in tests if not test.problem]
    setup_problems = []
    excluded, spans = exclusions(root, setup_problems)
    check_tests = check_selection(root, tests, spans, args.check_scope == "units", setup_problems)
    binds = cover_binds(root, tests, setup_problems)
    check_dir = os.path.join(out_dir, "unexcluded")
    check_root = os.path.join(check_dir, "repo")
    for folder in ("builds", "logs", "data"):
        os.makedirs(os.path.join(check_dir, folder), exist_ok=True)
    for leftover in glob.glob(os.path.join(check_dir, "data", "*.dat")):
        os.remove(leftover)
    unexcluded_copy(root, check_root, out_dir)
    variants = {"measured": (root, out_dir, tests), "unexcluded": (check_root, check_dir, check_tests)}

    # Builds with the most tests first, the check's after the measured ones
    items = []
    for variant, (variant_root, variant_dir, variant_tests) in variants.items():
        keys = sorted({(test.file_list, test.top) for test in variant_tests},
                      key=lambda key: (-sum(1 for test in variant_tests
                                            if (test.file_list, test.top) == key), key))
        names = {key: key[1] if [k[1] for k in keys].count(key[1]) == 1 else f"{key[1]}_{index}"
                 for index, key in enumerate(keys)}
        items += [(variant, (key, os.path.join(variant_dir, "builds", names[key]),
                             os.path.join(variant_dir, "logs", f"build_{names[key]}.log"),
                             build_list(variant_root, key, binds,
                                        os.path.join(variant_dir, "builds", names[key]),
                                        setup_problems)))
                  for key in keys]
    build_count = {variant: sum(1 for item in items if item[0] == variant) for variant in variants}
    print(f"coverage: {build_count['measured']} builds, {len(tests)} tests on {args.jobs} jobs")
    print(f"exclusion check: {build_count['unexcluded']} builds, {len(check_tests)} tests")

    # The tests of a build start as soon as it is built
    started = time.monotonic()
    runs = {variant: [] for variant in variants}
    build_seconds = {variant: 0.0 for variant in variants}
    build_pool = concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2))
    test_pool = concurrent.futures.ThreadPoolExecutor(args.jobs)
    owner = {}
    for variant, item in items:
        owner[build_pool.submit(build, item, variants[variant][0], args)] = variant
    waiting = set(owner)
    try:
        while waiting:
            done, waiting = concurrent.futures.wait(waiting, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                variant = owner.pop(future)
                variant_root, variant_dir, variant_tests = variants[variant]
                label = "" if variant == "measured" else " (unexcluded)"
                result = future.result()
                if len(result) == 3:
                    (key, directory, _, _), seconds, reason = result
                    build_seconds[variant] += seconds
                    print(f"{'BUILD':<10} {key[1] + label:<44} {seconds:7.1f} s  {reason or 'built'}",
                          flush=True)
                    own = [test for test in variant_tests if (test.file_list, test.top) == key]
                    if reason:
                        runs[variant] += [(test, 0.0, f"not built: {reason}", "") for test in own]
                    else:
                        for test in own:
                            submitted = test_pool.submit(run, (test, directory), variant_root, args,
                                                         variant_dir)
                            owner[submitted] = variant
                            waiting.add(submitted)
                    continue
                test, seconds, reason, _ = result
                runs[variant].append(result)
                print(f"{'FAIL' if reason else 'PASS':<10} {test.name + label:<44} {seconds:7.1f} s  {reason}",
                      flush=True)
    except KeyboardInterrupt:
        run_tests.stopping[0] = True
        for pool in (build_pool, test_pool):
            pool.shutdown(wait=False, cancel_futures=True)
        for process in list(run_tests.running):
            run_tests.kill_group(process)
        print("interrupted")
        return 130
    build_pool.shutdown()
    test_pool.shutdown()
    wall_seconds = time.monotonic() - started
    check_runs = runs["unexcluded"]
    runs = runs["measured"]
    failed += [(test.name, reason) for test, _, reason, _ in runs if reason]
    inputs = sorted(data for _, _, reason, data in runs if not reason)

    # A failing test on the known-issues list is reported, as in make test,
    # and does not fail the target
    known = read_names(os.path.join(root, KNOWN_ISSUES))
    known_failed = [(name, reason) for name, reason in failed if name in known]
    failed = [(name, reason) for name, reason in failed if name not in known]
    known_passed = sorted(test.name for test, _, reason, _ in runs if not reason and test.name in known)

    # Merge, fold instances, report and annotate
    merged = os.path.join(out_dir, "merged.dat")
    unfolded = os.path.join(out_dir, "unfolded.dat")
    folded = os.path.join(out_dir, "folded.dat")
    annotated = os.path.join(out_dir, "annotated")
    for path in ([merged, unfolded, folded] + glob.glob(os.path.join(annotated, "*"))
                 + glob.glob(os.path.join(out_dir, "block_*.dat"))):
        if os.path.exists(path):
            os.remove(path)

    def step(name, words):
        log_path = os.path.join(out_dir, "logs", f"{name}.log")
        code, _, timed_out = run_command(words, root, log_path, args.timeout)
        if code != 0 or timed_out:
            problems.append(f"{name} failed (exit code {code}), see logs/{name}.log")
            return None
        return read_log(log_path)

    summary = ""
    block_summaries = {}
    block_counts = {}
    if not inputs:
        problems.append("no test wrote coverage data")
    elif step("merge", [args.tool, "--write", merged] + inputs) is not None:
        fold(merged, unfolded, problems)
        if not problems and step("fold", [args.tool, "--write", folded, unfolded]) is not None:
            summary = step("report", [args.tool, "--report", "summary", folded]) or ""
            for name, file_list in args.block:
                names = [path for path in list_sources(root, file_list, problems)
                         if path.startswith("rtl/")]
                if not names:
                    problems.append(f"block {name}: no RTL file in {file_list}")
                    continue
                selected = os.path.join(out_dir, f"block_{name}.dat")
                block_counts[name] = select_files(folded, selected, names, problems)
                block_summaries[name] = step(f"report_{name}", [args.tool, "--report", "summary",
                                                               selected]) or ""
            step("annotate", [args.tool, "--annotate", annotated, "--annotate-all", "--annotate-points",
                              "--annotate-min", "1", folded])
    # The percentages are taken from the counts, because the tool rounds them
    figures = {kind: (100.0 * int(hit) / int(total) if int(total) else 0.0, int(hit), int(total))
               for kind, _, hit, total in SUMMARY_ROW.findall(summary)}
    if summary and set(figures) != {"line", "branch"}:
        problems.append("report summary without its line and branch rows, see logs/report.log")
    block_figures = {}
    for name, text in block_summaries.items():
        block_figures[name] = {kind: (100.0 * int(hit) / int(total) if int(total) else 0.0, int(hit),
                                      int(total))
                               for kind, _, hit, total in SUMMARY_ROW.findall(text)}
        if text and set(block_figures[name]) != {"line", "branch"}:
            problems.append(f"block {name}: report summary without its line and branch rows, "
                            f"see logs/report_{name}.log")

    # Uncovered RTL lines and cover statement counts from the annotation
    uncovered = []
    counts = {}
    rtl_files = {os.path.basename(path): os.path.relpath(path, root)
                 for path in glob.glob(os.path.join(root, RTL_GLOB))}
    for path in sorted(glob.glob(os.path.join(annotated, "*"))):
        name = os.path.basename(path)
        marked, labels = read_annotation(path)
        counts.update({(name, label): count for label, count in labels.items()})
        if name in rtl_files:
            uncovered += [f"uncovered: {rtl_files[name]}:{number} {mark} {source[:80]}"
                          for number, mark, source in marked]

    # A cover point is hit when every cover statement of its number counted
    points = load_points(root, problems)
    missed = []
    seen = {}
    for number, path, label in points:
        count = counts.get((os.path.basename(path), label))
        if count is None:
            problems.append(f"cover point {number}: no cover statement {label} in {path}")
        elif count == 0:
            missed.append(f"cover point {number}: {label} in {path} never counted")
        seen.setdefault(number, []).append(bool(count))
    points_hit = sum(1 for counted in seen.values() if all(counted))
    statements_hit = sum(1 for counted in seen.values() for one in counted if one)

    problems += setup_problems

    # Exclusion check. Every line and branch point that a pragma pair hides
    # must exist in the unexcluded build and have no hit over its tests.
    check_failed = [(test.name, reason) for test, _, reason, _ in check_runs if reason]
    check_known = [(name, reason) for name, reason in check_failed if name in known]
    check_failed = [(name, reason) for name, reason in check_failed if name not in known]
    check_inputs = sorted(data for _, _, reason, data in check_runs if not reason)
    check_seconds = build_seconds["unexcluded"] + sum(seconds for _, seconds, _, _ in check_runs)
    check_merged = os.path.join(check_dir, "merged.dat")
    if os.path.exists(check_merged):
        os.remove(check_merged)
    checked = []
    stale = []
    if spans and not check_inputs:
        problems.append("exclusion check: no test of the unexcluded build wrote coverage data")
    elif spans and step("merge_unexcluded", [args.tool, "--write", check_merged] + check_inputs) is not None:
        found = excluded_hits(check_merged, spans, problems)
        for span, hits in found.items():
            name, (line, _), _ = span
            if not hits:
                problems.append(f"exclusion check: {name}:{line}: no line or branch point behind the "
                                f"pragma in the unexcluded build")
                continue
            hit = {key: count for key, count in hits.items() if count}
            checked.append(f"exclusion check: {name}:{line}: {len(hits)} hidden "
                           f"point{'' if len(hits) == 1 else 's'}, {len(hit) or 'none'} hit")
            stale += [f"stale exclusion: {name}:{place[0]} {kind} point ({origin}) hit {count} times"
                      for (place, kind, origin), count in sorted(hit.items())]

    # Verdict
    line_percent = figures.get("line", (0.0, 0, 0))[0]
    branch_percent = figures.get("branch", (0.0, 0, 0))[0]
    block_targets = []
    for name, _ in args.block:
        block_line = block_figures.get(name, {}).get("line", (0.0, 0, 0))[0]
        block_branch = block_figures.get(name, {}).get("branch", (0.0, 0, 0))[0]
        block_targets.append((name, block_line, block_branch,
                              block_line >= args.limit and block_branch >= args.limit))
    passed = (line_percent >= args.limit and branch_percent >= args.limit and not failed
              and not problems and not missed and bool(points) and not stale and not check_failed
              and all(target[3] for target in block_targets))

    report = [f"tests: {len(inputs)} passed, {len(failed)} failed, {len(known_failed)} known failures, "
              f"{build_count['measured']} builds"]
    report += [f"failed test: {name}: {reason}" for name, reason in sorted(failed)]
    report += [f"known failure: {name}: {reason}" for name, reason in sorted(known_failed)]
    report += [f"known issue passes now: {name}, take it off {KNOWN_ISSUES}" for name in known_passed]
    for kind, title in (("line", "lines:"), ("branch", "branches:")):
        if kind in figures:
            percent, hit, total = figures[kind]
            report.append(f"{title:<10} {percent:5.1f}% ({hit} of {total} points)")
    for name, _ in args.block:
        for kind, title in (("line", "lines:"), ("branch", "branches:")):
            if kind in block_figures.get(name, {}):
                percent, hit, total = block_figures[name][kind]
                report.append(f"{name} {title:<10} {percent:5.1f}% ({hit} of {total} points)")
        for path, pairs in sorted(block_counts.get(name, {}).items()):
            if pairs["line"][1] or pairs["branch"][1]:
                report.append(f"{name} unit: {path:<36} lines {pairs['line'][0]:>4} of "
                              f"{pairs['line'][1]:<4} branches {pairs['branch'][0]:>4} of "
                              f"{pairs['branch'][1]}")
    report += [f"excluded: {text}" for text in excluded]
    report.append(f"exclusion check: {len(check_inputs)} tests passed, {len(check_failed)} failed, "
                  f"{len(check_known)} known failures, {check_seconds:.0f} s of build and test time")
    report += [f"exclusion check failed test: {name}: {reason}" for name, reason in sorted(check_failed)]
    report += [f"exclusion check known failure: {name}: {reason}" for name, reason in sorted(check_known)]
    report += checked
    report += stale
    report += uncovered
    report.append(f"cover points: {points_hit} of {len(seen)} hit "
                  f"({statements_hit} of {len(points)} cover statements counted)")
    report += missed
    report += [f"error: {problem}" for problem in problems]
    report.append(f"wall time: {wall_seconds:.0f} s of builds and tests")
    for name, block_line, block_branch, block_passed in block_targets:
        report.append(f"TARGET coverage_{name} lines={block_line:.1f} branches={block_branch:.1f} "
                      f"limit={args.limit:g} {'PASS' if block_passed else 'FAIL'}")
    report.append(f"TARGET coverage lines={line_percent:.1f} branches={branch_percent:.1f} "
                  f"limit={args.limit:g} {'PASS' if passed else 'FAIL'}")
    text = "\n".join(report) + "\n"
    with open(os.path.join(out_dir, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    print("")
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
