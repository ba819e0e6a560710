#!/usr/bin/env python3
# =============================================================================
# run_mutants.py: run the mutant tables against their tests
# =============================================================================

import argparse
import os
import shutil
import signal
import sys
import tempfile
from dataclasses import dataclass

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import run_tests  # noqa: E402
from draw_mutants import COLUMNS, apply_row, drawn_units, read_table  # noqa: E402
from prove_waivers import PROOFS, proof_extent, prove_waivers, read_proofs  # noqa: E402

# The flash BIST engine's table and the scan and repair block's own table
TABLES = ["dv/mutants/mutants.tsv", "dv/mutants/scan_repair.tsv"]
TABLES_ORDER = {"M": 0, "S": 1}
ENABLED = "dv/mutants/enabled.list"
WAIVERS = "dv/mutants/waivers.list"
CARRIED = "dv/mutants/carried.list"

# Waived rows allowed in each table
WAIVER_LIMIT = 2

KILLED = "KILLED"
SURVIVED = "SURVIVED"
TIMEOUT = "TIMEOUT"
NO_VERDICT = "NO-VERDICT"
NO_BUILD = "NO-BUILD"
LINE_GONE = "LINE-GONE"
NO_TEST = "NO-TEST"

# Exit code with which the simulator reports a failed assertion or $error,
# given by the Makefile from the tool settings
CHECK_EXIT = os.environ.get("SIM_CHECK_EXIT", "")

# Not a kill, so these count as survivors
NOT_KILLED = (SURVIVED, TIMEOUT, NO_VERDICT)


@dataclass
class Result:
    row: dict
    status: str
    seconds: float = 0.0
    detail: str = ""


# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
def copy_repository(root, target):
    shutil.copytree(root, target, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build"))


def run_mutant(row, test, root, sim_run, sim_build, log_dir, timeout):
    result = Result(row, NO_TEST)
    if test is None:
        result.detail = f"test {row['test']} is not registered"
        return result

    work = tempfile.mkdtemp(prefix=f"mutant_{row['id']}_")
    try:
        copy = os.path.join(work, "repo")
        copy_repository(root, copy)
        problem = apply_row(copy, row)
        if problem:
            result.status = LINE_GONE
            result.detail = problem
            return result

        build_log = os.path.join(log_dir, f"{row['id']}.build.log")
        code, seconds, timed_out = run_tests.run_command(
            run_tests.expand_template(sim_build, test), copy, build_log, timeout)
        result.seconds = seconds
        if timed_out or code != 0:
            result.status = NO_BUILD
            result.detail = f"does not build (log {os.path.relpath(build_log, root)})"
            return result

        log_path = os.path.join(log_dir, f"{row['id']}.log")
        header = f"# {row['id']}: {row['file']}:{row['line']}\n# old: {row['old']}\n# new: {row['new']}\n"
        code, seconds, timed_out = run_tests.run_command(
            run_tests.expand_template(sim_run, test), copy, log_path, timeout, header)
        result.seconds += seconds
        text = run_tests.read_log(log_path)
        reason = run_tests.judge(code, timed_out, text, timeout)
        if timed_out:
            result.status = TIMEOUT
            result.detail = reason
        elif not reason:
            result.status = SURVIVED
        elif code == 0 or run_tests.FAIL_LINE.search(text) or (CHECK_EXIT and code == int(CHECK_EXIT)):
            # The test failed by its own verdict, an assertion or $error, or
            # by the runner's rule for a pass line with no checks counted
            result.status = KILLED
            result.detail = reason
        else:
            result.status = NO_VERDICT
            result.detail = f"{reason}, without a TEST FAILED line"
        return result
    finally:
        shutil.rmtree(work, ignore_errors=True)


# -----------------------------------------------------------------------------
# Whole table
# -----------------------------------------------------------------------------
def stop_on_term(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, stop_on_term)
    parser = argparse.ArgumentParser(description="Run the mutant table rows of the enabled units.")
    parser.add_argument("--ids", nargs="*", default=[], help="run only these rows")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run, seconds")
    parser.add_argument("--proof-timeout", type=int, default=900,
                        help="wall-clock limit of one equivalence proof, seconds")
    parser.add_argument("--log-dir", default="build/mutants")
    parser.add_argument("--sim", default=os.environ.get("SIM_RUN", ""),
                        help="simulator command template (default: $SIM_RUN)")
    parser.add_argument("--build", default=os.environ.get("SIM_BUILD", ""),
                        help="compile-only command template (default: $SIM_BUILD)")
    args = parser.parse_args()

    root = os.getcwd()
    enabled = run_tests.read_names(os.path.join(root, ENABLED))
    if not enabled:
        print(f"no unit is enabled in {ENABLED}, so no mutant runs")
        print("0 killed, 0 survived")
        return 0

    if not args.sim or not args.build:
        print("no simulator command: set SIM_RUN and SIM_BUILD or pass --sim and --build")
        return 1

    rows = []
    drawn = set()
    table_of = {}
    for table in TABLES:
        table_path = os.path.join(root, table)
        if not os.path.exists(table_path):
            print(f"units are enabled but the mutant table {table} is missing")
            return 1
        table_rows = read_table(table_path)
        broken = [row for row in table_rows if len(row) != len(COLUMNS)]
        if broken:
            print(f"{len(broken)} rows of {table} do not have {len(COLUMNS)} fields")
            return 1
        rows.extend(table_rows)
        table_of.update({row["id"]: table for row in table_rows})
        drawn |= drawn_units(table_path)
    undrawn = sorted(set(enabled) - drawn)
    if undrawn:
        print(f"enabled but never drawn: {' '.join(undrawn)}")
        return 1
    rows = [row for row in rows if row["unit"] in enabled]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = run_tests.read_names(os.path.join(root, WAIVERS))
    strangers = sorted(set(waived) - set(table_of))
    if strangers:
        print(f"{WAIVERS} names rows of no table: {' '.join(strangers)}")
        return 1
    for table in TABLES:
        table_waived = sorted(name for name in waived if table_of[name] == table)
        if len(table_waived) > WAIVER_LIMIT:
            print(f"{WAIVERS} waives {len(table_waived)} rows of {table} ({' '.join(table_waived)}), "
                  f"and at most {WAIVER_LIMIT} may be waived in a table")
            return 1
    unreasoned = [name for name, reason in waived.items() if not reason]
    if unreasoned:
        print(f"waivers without a reason: {' '.join(unreasoned)}")
        return 1
    proof_entries = read_proofs(os.path.join(root, PROOFS))
    unproved = sorted(set(waived) - set(proof_entries))
    if unproved:
        print(f"waivers without a proof in {PROOFS}: {' '.join(unproved)}")
        return 1

    # A row whose line is gone or that no longer builds names the row that
    # carries its fault on the line doing its job now, or '-' and the reason
    # its logic has left the design
    carried = {}
    for name, note in run_tests.read_names(os.path.join(root, CARRIED)).items():
        words = note.split(None, 1)
        carrier = words[0] if words else ""
        if name not in table_of or not carrier or (carrier != "-" and carrier not in table_of) \
                or len(words) < 2:
            print(f"{CARRIED}: '{name} {note}' needs a row of a table, its carrier row or '-', "
                  f"and a reason")
            return 1
        carried[name] = (carrier, words[1])

    tests = {test.name: test for test in run_tests.load_tests(root) if not test.problem}
    log_dir = os.path.join(root, args.log_dir)
    os.makedirs(log_dir, exist_ok=True)

    # The unmutated design must pass each test, or every kill would be void
    needed = sorted({row["test"] for row in rows if row["test"] in tests})
    print(f"checking {len(needed)} tests on the unmutated design")
    clean_failures = {}
    try:
        checks = run_tests.run_parallel(
            args.jobs, lambda name: run_tests.run_test(tests[name], root, args.sim, log_dir, args.timeout),
            needed)
        for outcome in checks:
            if not outcome.passed:
                clean_failures[outcome.test.name] = outcome.reason
                print(f"FAIL on the unmutated design: {outcome.test.name}: {outcome.reason}")
        if clean_failures:
            print("mutants not run: fix or list the failing tests first")
            return 1

        print(f"running {len(rows)} mutants on {args.jobs} jobs, time-out {args.timeout} s")
        results = run_tests.run_parallel(
            args.jobs, lambda row: run_mutant(row, tests.get(row["test"]), root, args.sim,
                                              args.build, log_dir, args.timeout),
            rows)

        # A waiver holds only while its equivalence proof passes. Every other
        # row with a proof is proved too, so that no claim of equivalence
        # stands unchecked.
        proved_rows = sorted(row["id"] for row in rows if row["id"] in waived or row["id"] in proof_entries)
        print(f"proving {len(proved_rows)} mutants equivalent")
        proofs, proof_problems = prove_waivers(root, proved_rows, os.path.join(log_dir, "proofs"),
                                               args.jobs, args.proof_timeout)
    except KeyboardInterrupt:
        print("interrupted")
        return 130
    results.sort(key=lambda result: (TABLES_ORDER.get(result.row["id"][0], 9), int(result.row["id"][1:])))
    proved = {row_id for row_id in {proof.row_id for proof in proofs}
              if all(proof.status == "PASS" for proof in proofs if proof.row_id == row_id)}
    failed_proofs = [proof for proof in proofs if proof.status != "PASS"]

    # Table
    print("")
    print(f"{'id':<5} {'unit':<16} {'kind':<9} {'line':<34} {'status':<11} {'s':>6}  test")
    for result in results:
        row = result.row
        status = result.status
        if status in NOT_KILLED and row["id"] in proved:
            status += "*"
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<5} {row['unit']:<16} {row['kind']:<9} {place:<34} {status:<11} "
              f"{result.seconds:6.1f}  {row['test']}  {result.detail}")

    killed = [result for result in results if result.status == KILLED]
    survivors = [result for result in results if result.status in NOT_KILLED]
    # A survivor listed as a known issue is reported but does not fail the run
    known = run_tests.read_names(os.path.join(root, run_tests.KNOWN_ISSUES))
    waived_survivors = [result for result in survivors
                        if result.row["id"] in waived and result.row["id"] in proved]
    open_survivors = [result for result in survivors
                      if result not in waived_survivors and result.row["id"] not in known]
    dropped = [result for result in results if result.status in (NO_BUILD, LINE_GONE)]
    uncarried = [result for result in dropped if result.row["id"] not in carried]
    missing = [result for result in results if result.status == NO_TEST]
    status_of = {result.row["id"]: result.status for result in results}
    proved_killed = [result for result in killed if result.row["id"] in proved]

    print("")
    for proof in proofs:
        print(f"proof {proof.row_id} {os.path.basename(proof.file)} {proof.parameters}: {proof.status}, "
              f"{proof_extent(proof.file, proof)}, {proof.seconds:.0f} s {proof.detail}")
    for problem in proof_problems:
        print(f"proof problem: {problem}")
    for result in survivors:
        row_id = result.row["id"]
        if row_id in waived and row_id in proved:
            note = f"waived, proved equivalent: {waived[row_id]}"
        elif row_id in waived:
            note = "waived, but its equivalence proof did not pass"
        elif row_id in known and row_id in proved:
            note = f"proved equivalent, not waived, known issue: {known[row_id]}"
        elif row_id in known:
            note = f"known issue: {known[row_id]}"
        else:
            note = "not waived"
        print(f"survivor {row_id}: {result.row['old']}  ->  {result.row['new']}  ({note})")
    for result in dropped:
        row_id = result.row["id"]
        if row_id in carried:
            carrier, reason = carried[row_id]
            if carrier == "-":
                print(f"leaves the table {row_id}: {result.status}, its logic has left the design: {reason}")
            else:
                print(f"carried {row_id}: {result.status}, its fault runs as {carrier} "
                      f"({status_of.get(carrier, 'not run')}): {reason}")
        else:
            print(f"leaves the table {row_id}: {result.status}, {result.detail}, and {CARRIED} "
                  f"names no carrier row or reason")
    for result in missing:
        print(f"no test {result.row['id']}: {result.detail}")
    for result in killed:
        if result.row["id"] in waived:
            print(f"waived but killed {result.row['id']}: take it off {WAIVERS}")
    for result in proved_killed:
        print(f"proved equivalent but killed {result.row['id']}: the proof or the test is wrong")

    # Counts of each table, then of both
    print("")
    for table in TABLES:
        mine = [result for result in results if table_of[result.row["id"]] == table]
        if not mine:
            continue
        print(f"{os.path.basename(table)}: {len(mine)} rows, "
              f"{sum(result in killed for result in mine)} killed, "
              f"{sum(result in waived_survivors for result in mine)} waived and proved equivalent, "
              f"{sum(result in survivors and result not in waived_survivors for result in mine)} other survivors, "
              f"{sum(result in dropped for result in mine)} not built or line gone")
    print(f"{len(dropped)} not built or line gone ({len(dropped) - len(uncarried)} carried or retired), "
          f"{len(waived_survivors)} waived survivors, {len(proofs) - len(failed_proofs)} of {len(proofs)} proofs passed")
    print(f"{len(killed)} killed, {len(survivors)} survived")
    failed = open_survivors or missing or proof_problems or failed_proofs or uncarried or proved_killed
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
