#!/usr/bin/env python3
# =============================================================================
# prove_waivers.py: equivalence proofs of waived and proved mutants
# =============================================================================
"""Prove the waived mutants and every other row with a proof equivalent.

proofs.list gives every waived row, and any other row held to be equivalent,
its eqy file and the parameter sets to prove. The gold and gate designs are
the package and the row's file without their concurrent assertions, with the
fault put into the gate. A row whose fault is masked only by a parent names
that parent and its file list, and then every file of the list is read. The
eqy file holds the matching and the strategy, and the script writes the two
design sections in front of it. A parameter set passes only when eqy ends
with PASS, so a partition that fails, stays unknown or runs out of time fails
the proof.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "formal"))
from draw_mutants import apply_row, read_table  # noqa: E402
from strip_assertions import rewrite_onehot0, strip  # noqa: E402

TABLES = ["dv/mutants/mutants.tsv", "dv/mutants/scan_repair.tsv"]
WAIVERS = "dv/mutants/waivers.list"
PROOFS = "dv/mutants/proofs.list"
PACKAGE = "rtl/zmb_pkg.sv"

DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
PROVED_LINE = re.compile(r"Successfully proved equivalence of partition")


@dataclass
class Proof:
    row_id: str
    parameters: str
    file: str = ""
    status: str = "ERROR"
    seconds: float = 0.0
    partitions: int = 0
    log: str = ""
    detail: str = ""


def read_names(path):
    names = {}
    if not os.path.exists(path):
        return names
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.strip()
            if line and not line.startswith("#"):
                words = line.split(None, 1)
                names[words[0]] = words[1] if len(words) > 1 else ""
    return names


def read_proofs(path):
    """Row id to a list of (proof file, boundary, parameter sets), one for each
    line of the row. The boundary is None for the row's own module, or
    TOP:FILE_LIST. A set is NAME=VALUE words joined by commas, and '-' stands
    for the defaults."""
    proofs = {}
    if not os.path.exists(path):
        return proofs
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            boundary = None
            if len(words) > 2 and ":" in words[2] and "=" not in words[2]:
                boundary = words.pop(2)
            proofs.setdefault(words[0], []).append((words[1], boundary, words[2:] or ["-"]))
    return proofs


def read_file_list(root, path):
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        return [line.strip() for line in handle
                if line.strip() and not line.strip().startswith(("#", "//", "+", "-"))]


def design_scope(root, row, boundary):
    """(top, sources, problem) of the proof."""
    if boundary is None:
        return os.path.splitext(os.path.basename(row["file"]))[0], [PACKAGE, row["file"]], ""
    top, file_list = boundary.split(":", 1)
    if not os.path.exists(os.path.join(root, file_list)):
        return top, [], f"{file_list} is missing"
    sources = read_file_list(root, file_list)
    if row["file"] not in sources:
        return top, sources, f"{row['file']} is not in {file_list}"
    return top, sources, ""


# -----------------------------------------------------------------------------
# One parameter set
# -----------------------------------------------------------------------------
def prepare(root, row, sources, work):
    """Gold and gate sources below work. Returns an empty string or the problem."""
    for side in ("gold", "gate"):
        for path in sources:
            target = os.path.join(work, side, path)
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy(os.path.join(root, path), target)
    problem = apply_row(os.path.join(work, "gate"), row)
    if problem:
        return problem

    # The proof front end takes no sequences, so the concurrent assertions go.
    # Lines are kept, so the fault stays on its line number.
    for side in ("gold", "gate"):
        for path in sources:
            target = os.path.join(work, side, path)
            with open(target, encoding="utf-8") as handle:
                text = handle.read()
            with open(target, "w", encoding="utf-8") as handle:
                handle.write(rewrite_onehot0(strip(text)))
    return ""


def write_config(root, top, sources, eqy_file, parameters, work):
    overrides = "" if parameters == "-" else " ".join(
        f"-G {setting}" for setting in parameters.split(","))
    text = ""
    for side in ("gold", "gate"):
        files = " ".join(f"{side}/{path}" for path in sources)
        text += (f"[{side}]\n"
                 f"read_slang {files} --top {top} {overrides}\n"
                 f"prep -top {top}\n\n")
    with open(os.path.join(root, eqy_file), encoding="utf-8") as handle:
        text += handle.read()
    config = os.path.join(work, "proof.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(text)
    return config


def kill_tree(pid):
    """Kill a process and every process below it. The proof tools start some
    of their solvers in sessions of their own, which a kill of the process
    group would leave running."""
    parents = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                    fields = handle.read().rsplit(")", 1)[1].split()
                parents.setdefault(int(fields[1]), []).append(int(entry))
            except (OSError, IndexError, ValueError):
                continue
    doomed = [pid]
    index = 0
    while index < len(doomed):
        doomed.extend(parents.get(doomed[index], []))
        index += 1
    try:
        os.killpg(pid, signal.SIGKILL)
    except OSError:
        pass
    for victim in doomed:
        try:
            os.kill(victim, signal.SIGKILL)
        except OSError:
            pass


def run_eqy(config, work, log_path, jobs, timeout):
    """Returns (exit code or None, timed out)."""
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", "run", config],
                                   cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            process.wait()
            return None, True


def prove(root, row, eqy_file, boundary, parameters, log_dir, jobs, timeout):
    name = f"{row['id']}_{parameters.replace('=', '_').replace(',', '_')}".rstrip("_-")
    proof = Proof(row["id"], parameters, eqy_file)
    work = os.path.join(log_dir, name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    proof.log = os.path.join(log_dir, f"{name}.log")

    if not os.path.exists(os.path.join(root, eqy_file)):
        proof.detail = f"{eqy_file} is missing"
        return proof
    top, sources, problem = design_scope(root, row, boundary)
    if problem:
        proof.detail = problem
        return proof
    problem = prepare(root, row, sources, work)
    if problem:
        proof.detail = problem
        return proof
    config = write_config(root, top, sources, eqy_file, parameters, work)

    start = time.monotonic()
    try:
        code, timed_out = run_eqy(config, work, proof.log, jobs, timeout)
    except OSError as error:
        proof.detail = f"eqy cannot start: {error}"
        return proof
    proof.seconds = time.monotonic() - start
    with open(proof.log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    proof.partitions = len(PROVED_LINE.findall(text))
    done = DONE_LINE.search(text)
    if timed_out:
        proof.status = "TIMEOUT"
        proof.detail = f"no answer after {timeout} s"
    elif done and done.group(1) == "PASS" and code == 0 and proof.partitions > 0:
        proof.status = "PASS"
    elif done:
        proof.status = done.group(1)
        proof.detail = f"eqy exit code {code}, see {os.path.relpath(proof.log, root)}"
    else:
        proof.detail = f"eqy exit code {code} without a result, see {os.path.relpath(proof.log, root)}"
    return proof


# -----------------------------------------------------------------------------
# Fault never reached
# -----------------------------------------------------------------------------
# A harness that binds to the unmutated design asserts that, in every state
# reachable from reset, the faulty line is either not evaluated or evaluated
# where its new text gives the value of its old text. The mutant then takes the
# same next state as the design in every cycle, so the two are equivalent. The
# proof is a full proof by k-induction, and the row's line must still read its
# old text.
UNREACHED_DEPTH = 3


def prove_unreached(root, row, harness, boundary, parameters, log_dir, timeout):
    name = f"{row['id']}_{os.path.splitext(os.path.basename(harness))[0]}_" \
           f"{parameters.replace('=', '_').replace(',', '_')}".rstrip("_-")
    proof = Proof(row["id"], parameters, harness)
    work = os.path.join(log_dir, name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    proof.log = os.path.join(log_dir, f"{name}.log")

    if not os.path.exists(os.path.join(root, harness)):
        proof.detail = f"{harness} is missing"
        return proof
    top, sources, problem = design_scope(root, row, boundary)
    if problem:
        proof.detail = problem
        return proof

    # The fault is put into a scratch copy only to see that its line is there
    scratch = os.path.join(work, "gate")
    problem = prepare(root, row, sources, work)
    shutil.rmtree(scratch, ignore_errors=True)
    if problem:
        proof.detail = problem
        return proof
    shutil.copy(os.path.join(root, harness), os.path.join(work, "gold"))
    files = [os.path.basename(path) for path in sources] + [os.path.basename(harness)]
    for path in sources:
        shutil.move(os.path.join(work, "gold", path), os.path.join(work, "gold", os.path.basename(path)))

    harness_top = os.path.splitext(os.path.basename(harness))[0]
    overrides = "" if parameters == "-" else " ".join(
        f"-G {setting}" for setting in parameters.split(","))
    config = os.path.join(work, "proof.sby")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write("[options]\nmode prove\n"
                     f"depth {UNREACHED_DEPTH}\n\n"
                     "[engines]\nsmtbmc yices\n\n"
                     "[script]\n"
                     f"read_slang --no-implicit-memories {' '.join(files)} --top {harness_top} {overrides}\n"
                     f"prep -top {harness_top}\n\n"
                     "[files]\n" + "".join(f"gold/{path}\n" for path in files))

    start = time.monotonic()
    try:
        with open(proof.log, "w", encoding="utf-8") as log:
            process = subprocess.Popen(["sby", "-f", "-d", "run", config], cwd=work, stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
            try:
                code, timed_out = process.wait(timeout=timeout), False
            except subprocess.TimeoutExpired:
                kill_tree(process.pid)
                process.wait()
                code, timed_out = None, True
    except OSError as error:
        proof.detail = f"sby cannot start: {error}"
        return proof
    proof.seconds = time.monotonic() - start
    with open(proof.log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    proof.partitions = 1 if re.search(r"successful proof by k-induction", text) else 0
    if timed_out:
        proof.status = "TIMEOUT"
        proof.detail = f"no answer after {timeout} s"
    elif done and done.group(1) == "PASS" and code == 0 and proof.partitions:
        proof.status = "PASS"
    elif done:
        proof.status = done.group(1)
        proof.detail = f"sby exit code {code}, see {os.path.relpath(proof.log, root)}"
    else:
        proof.detail = f"sby exit code {code} without a result, see {os.path.relpath(proof.log, root)}"
    return proof


# -----------------------------------------------------------------------------
# Every waived row
# -----------------------------------------------------------------------------
def proof_extent(proof_file, proof):
    if proof_file.endswith(".sv"):
        return "k-induction" if proof.partitions else "no k-induction"
    return f"{proof.partitions} partitions"


def prove_waivers(root, row_ids, log_dir, jobs, timeout):
    """Proofs of the given waived rows. Returns (proofs, problems)."""
    log_dir = os.path.abspath(log_dir)
    rows = {row["id"]: row for table in TABLES if os.path.exists(os.path.join(root, table))
            for row in read_table(os.path.join(root, table))}
    entries = read_proofs(os.path.join(root, PROOFS))
    os.makedirs(log_dir, exist_ok=True)
    proofs = []
    problems = []
    for row_id in row_ids:
        if row_id not in rows:
            problems.append(f"{row_id} is waived or proved but in no mutant table")
        elif row_id not in entries:
            problems.append(f"{row_id} is waived without a proof in {PROOFS}")
        else:
            for proof_file, boundary, parameter_sets in entries[row_id]:
                for parameters in parameter_sets:
                    if proof_file.endswith(".sv"):
                        proof = prove_unreached(root, rows[row_id], proof_file, boundary, parameters,
                                                log_dir, timeout)
                    else:
                        proof = prove(root, rows[row_id], proof_file, boundary, parameters, log_dir,
                                      jobs, timeout)
                    print(f"proof {row_id} {os.path.basename(proof_file)} {parameters}: {proof.status}, "
                          f"{proof_extent(proof_file, proof)}, {proof.seconds:.0f} s {proof.detail}", flush=True)
                    proofs.append(proof)
    return proofs, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="limit of one parameter set, seconds")
    parser.add_argument("--log-dir", default="build/mutants/proofs")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rows = set(read_names(os.path.join(root, WAIVERS))) | set(read_proofs(os.path.join(root, PROOFS)))
    if not rows:
        print("no mutant is waived or has a proof, so there is nothing to prove")
        return 0
    proofs, problems = prove_waivers(root, sorted(rows), os.path.join(root, args.log_dir),
                                     args.jobs, args.timeout)
    for problem in problems:
        print(problem)
    failed = [proof for proof in proofs if proof.status != "PASS"]
    print(f"{len(proofs) - len(failed)} of {len(proofs)} proofs passed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
