#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py: draw one-line RTL faults into the mutant table
# =============================================================================

import argparse
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import run_tests  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "operator"]

# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
# Each operator is a pattern and its replacement, applied to one occurrence
# inside an expression of the line (a condition or the right-hand side). One
# more, hold_register, turns "x_nxt = ..." into "x_nxt = x_r".
OPERATORS = [
    ("eq_to_ne",      r"(?<![=!<>])==(?!=)",                      "!="),
    ("ne_to_eq",      r"!=(?!=)",                                 "=="),
    ("and_to_or",     r"&&",                                      "||"),
    ("or_to_and",     r"\|\|",                                    "&&"),
    ("lt_to_le",      r"(?<![<=!>-])<(?![<=])",                   "<="),
    ("le_to_lt",      r"(?<![<=!>])<=",                           "<"),
    ("gt_to_ge",      r"(?<![>=!<-])>(?![>=])",                   ">="),
    ("ge_to_gt",      r"(?<![>=!<])>=",                           ">"),
    ("one_to_zero",   r"1'b1",                                    "1'b0"),
    ("zero_to_one",   r"1'b0",                                    "1'b1"),
    ("drop_not",      r"!(?!=)",                                  ""),
    ("drop_invert",   r"~(?![&|^])",                              ""),
    ("plus_to_minus", r"\+(?=\s*(?:1\b|1'b1\b|\d*'d1\b))",        "-"),
    ("minus_to_plus", r"(?<=[\w)\]\s])-(?=\s*(?:1\b|1'b1\b|\d*'d1\b))", "+"),
    ("band_to_bor",   r"(?<=[\w)\]'}])\s*&(?![&=])(?=\s*[\w(~{'])", " |"),
    ("bor_to_band",   r"(?<=[\w)\]'}])\s*\|(?![|=])(?=\s*[\w(~{'])", " &"),
]

CONTROL_NAMES = re.compile(
    r"state|_en\b|_en_|enable|valid|ready|busy|start|done|lock|halt|abort|pending|active|"
    r"req|ack|stall|flush|push|pop|full|empty|last|first|error|fail|refused|finish|"
    r"yield|preempt|suspend|wait|hit|match|sel|grant|go\b|_ok\b",
    re.IGNORECASE)
CONDITION_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(|^\s*(unique\s+|priority\s+)?case[zx]?\s*\(")
SKIP_LINE = re.compile(
    r"^\s*(localparam|parameter|input|output|inout|typedef|import|module|endmodule|package|"
    r"function|endfunction|task|endtask|genvar|for\b|always|initial|final|default\s*:|"
    r"logic|wire|reg|bit|int|integer|begin|end\b|`)")
ASSERTION_START = re.compile(r"\b(assert|assume|cover|restrict)\s+(property|final)?\b|\bproperty\b|\bsequence\b")
ASSERTION_END = re.compile(r"\bendproperty\b|\bendsequence\b")


# -----------------------------------------------------------------------------
# Line analysis
# -----------------------------------------------------------------------------
def strip_comments(lines):
    """Yield (number, code) with comments removed."""
    in_block = False
    for number, raw in enumerate(lines, start=1):
        code = []
        index = 0
        text = raw.rstrip("\n")
        while index < len(text):
            if in_block:
                end = text.find("*/", index)
                if end < 0:
                    index = len(text)
                else:
                    in_block = False
                    index = end + 2
                continue
            if text.startswith("/*", index):
                in_block = True
                index += 2
                continue
            if text.startswith("//", index):
                break
            code.append(text[index])
            index += 1
        yield number, "".join(code)


def masked_depths(code):
    """Paren depth per character, and a mask of characters inside [] or {}."""
    depth = []
    inside_select = []
    paren = 0
    bracket = 0
    for char in code:
        if char == "(":
            paren += 1
        if char in "[{":
            bracket += 1
        depth.append(paren)
        inside_select.append(bracket > 0)
        if char == ")":
            paren = max(0, paren - 1)
        if char in "]}":
            bracket = max(0, bracket - 1)
    return depth, inside_select


def assignment_at(code, start, depth, level):
    """Index just past the first assignment operator at the given paren level."""
    index = start
    while index < len(code):
        if depth[index] == level:
            if code.startswith("<=", index) and (index == 0 or code[index - 1] not in "<"):
                before = code[:index].rstrip()
                if before and (before[-1].isalnum() or before[-1] in "_]"):
                    return index + 2
            if code[index] == "=" and code[index - 1:index] not in ("=", "!", "<", ">") \
                    and code[index + 1:index + 2] != "=":
                return index + 1
        index += 1
    return -1


def expression_regions(code):
    """Spans of the line that hold conditions or right-hand sides."""
    depth, _ = masked_depths(code)
    regions = []
    match = CONDITION_LINE.search(code)
    start = 0
    if match:
        open_index = match.end() - 1
        close_index = open_index + 1
        while close_index < len(code) and not (code[close_index] == ")" and depth[close_index] == depth[open_index]):
            close_index += 1
        regions.append((open_index + 1, close_index))
        start = close_index + 1
    assign = -1
    if start < len(code):
        assign = assignment_at(code, start, depth, depth[start])
    if assign >= 0:
        end = code.find(";", assign)
        regions.append((assign, end if end >= 0 else len(code)))
    return regions, bool(match)


HOLD_TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_]\w*)_nxt\s*<?=$")


def line_mutations(code, regions, kinds):
    _, inside_select = masked_depths(code)
    mutations = []

    # A next-state value that keeps the register stands for a lost update. The
    # whole statement must be on this line, and the register must exist.
    if regions:
        begin, end = regions[-1]
        target = HOLD_TARGET.match(code[:begin])
        if target and code[end:end + 1] == ";" and f"{target.group(1)}_r" in kinds \
                and code[begin:end].strip() != f"{target.group(1)}_r":
            mutations.append(("hold_register", begin, end, f" {target.group(1)}_r"))

    for name, pattern, replacement in OPERATORS:
        for begin, end in regions:
            for found in re.finditer(pattern, code[begin:end]):
                at = begin + found.start()
                if inside_select[at]:
                    continue
                new = code[:at] + replacement + code[begin + found.end():]
                if new != code:
                    mutations.append((name, at, begin + found.end(), replacement))
    return mutations


IDENTIFIER = re.compile(r"(?<!')\b[A-Za-z_]\w*\b")
CONSTANT = re.compile(r"^\s*('[01xz]|\d*'[bdh][0-9a-fA-F_xz]+|\d+|[A-Z][A-Z0-9_]*)\s*$")


def elaboration_only(code, regions):
    """A condition on parameters alone is settled before simulation starts."""
    names = [name for begin, end in regions for name in IDENTIFIER.findall(code[begin:end])]
    return bool(names) and all(name.isupper() or name.startswith("$") for name in names)


def reset_value(code, regions):
    """A register loaded with a constant by a non-blocking assignment is a reset value."""
    begin, end = regions[-1]
    return code[:begin].rstrip().endswith("<=") and bool(CONSTANT.match(code[begin:end]))


DECLARATION = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(logic|bit|wire|reg|[A-Za-z_]\w*_[et])\b"
    r"\s*(?:signed\s+|unsigned\s+)?((?:\[[^\]]*\]\s*)*)([A-Za-z_][\w\s,]*?)\s*[;,)=]?\s*$")


def declared_kinds(code_lines):
    """Names declared in the file: one_bit, state or word."""
    kinds = {}
    for code in code_lines:
        match = DECLARATION.match(code)
        if not match:
            continue
        base, packed, names = match.groups()
        if base in ("logic", "bit", "wire", "reg"):
            kind = "one_bit" if not packed.strip() else ("vector" if packed.count("[") == 1 else "word")
        else:
            kind = "state" if "state" in base else "word"
        for name in re.split(r"[\s,]+", names.strip()):
            if name:
                kinds[name] = kind
    return kinds


def is_control(code, regions, is_condition, kinds):
    """Conditions, and values of flags and states, are control. Words are datapath."""
    if is_condition:
        return True
    left = code[:regions[-1][0]]
    target = re.match(r"^\s*(?:assign\s+)?([A-Za-z_]\w*)(\s*\[[^\]:]*\])?", left)
    kind = kinds.get(target.group(1)) if target else None
    if kind is None or "." in left:
        return "?" in code or bool(CONTROL_NAMES.search(left))
    index = target.group(2)
    if kind in ("one_bit", "state"):
        return True
    return kind == "vector" and bool(index) and "+:" not in index and "-:" not in index


def candidates(root, path):
    """Mutable lines of one RTL file: (line, kind, mutations, text)."""
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        raw_lines = handle.readlines()

    found = []
    in_assertion = False
    kinds = declared_kinds(code for _, code in strip_comments(raw_lines))
    for number, code in strip_comments(raw_lines):
        if not code.strip():
            continue
        if in_assertion:
            if ASSERTION_END.search(code) or code.rstrip().endswith(";"):
                in_assertion = False
            continue
        if ASSERTION_START.search(code):
            in_assertion = not (code.rstrip().endswith(";") or ASSERTION_END.search(code))
            continue
        # Offsets found in the code must hold in the original line
        if not raw_lines[number - 1].startswith(code):
            continue
        if "$" in code or '"' in code or "\t" in raw_lines[number - 1] or "rst_n" in code:
            continue
        if SKIP_LINE.match(code) and not CONDITION_LINE.match(code):
            continue
        regions, is_condition = expression_regions(code)
        if not regions:
            continue
        if elaboration_only(code, regions) or reset_value(code, regions):
            continue
        mutations = line_mutations(code, regions, kinds)
        if not mutations:
            continue
        control = is_control(code, regions, is_condition, kinds)
        found.append((number, "control" if control else "datapath", mutations, code))
    return found


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            if not raw.strip() or raw.startswith("#"):
                continue
            fields = raw.rstrip("\n").split("\t")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def apply_row(copy, row):
    """Put the fault of a row into a copy of the repository. Returns an empty
    string or why it cannot go in."""
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return f"{row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return f"line {number} no longer reads '{row['old']}'"
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return ""


DRAW_LINE = re.compile(r"^# draw: seed \d+(?: by shuf)?, \d+ (?:\w+ )?rows? over (.*)$")


def drawn_units(path):
    """Units of every earlier draw, also those that got no row."""
    units = set()
    if not os.path.exists(path):
        return units
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            match = DRAW_LINE.match(raw.rstrip("\n"))
            if match:
                units.update(match.group(1).split())
            elif raw.strip() and not raw.startswith("#"):
                units.add(raw.split("\t")[1] if "\t" in raw else "")
    units.discard("")
    return units


# -----------------------------------------------------------------------------
# Later draws by shuf
# -----------------------------------------------------------------------------
def seeded_stream(seed, purpose, path, size=1 << 16):
    """Write a byte stream made from the seed alone, for shuf --random-source."""
    with open(path, "wb") as handle:
        for block in range(size // 32):
            handle.write(hashlib.sha256(f"zmb mutants {seed} {purpose} {block}".encode()).digest())


def shuf_pick(items, count, seed, purpose, work):
    """The first count items of a shuf permutation seeded from seed and purpose."""
    if not shutil.which("shuf"):
        sys.exit("shuf is not on this machine, and a later draw needs it")
    stream = os.path.join(work, re.sub(r"\W+", "_", purpose) + ".bin")
    seeded_stream(seed, purpose, stream)
    keys = [str(index) for index in range(len(items))]
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={stream}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"shuf failed: {result.stderr.strip()}")
    picked = [int(word) for word in result.stdout.split()]
    if len(picked) != min(count, len(items)):
        sys.exit(f"shuf gave {len(picked)} lines for {min(count, len(items))}")
    return [items[index] for index in picked]


def already_in_table(rows, path, number, code):
    """A line that a row names, by number or by its text."""
    return any(row["file"] == path and (row["line"] == str(number) or row["old"] == code.strip())
               for row in rows)


def unit_test(root, unit, overrides, tests_by_name):
    if unit in overrides:
        name = overrides[unit]
        if name not in tests_by_name:
            sys.exit(f"test {name} for unit {unit} is not registered")
        return name
    list_path = os.path.join(root, "dv", "unit", unit, "tests.list")
    if os.path.exists(list_path):
        for test in run_tests.parse_list(root, list_path):
            if not test.problem:
                return test.name
    sys.exit(f"unit {unit} has no tests.list of its own: name its test with --test {unit}=NAME")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults for the named units.")
    parser.add_argument("units", nargs="+", help="units, each the file rtl/zmb_<unit>.sv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True, help="rows to draw over these units")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test that must catch the faults of a unit")
    parser.add_argument("--later", action="store_true",
                        help="add rows over units already drawn, lines and faults picked by shuf")
    parser.add_argument("--shuf", action="store_true",
                        help="first draw of a table with lines and faults picked by shuf")
    parser.add_argument("--prefix", default="M", help="letter that starts the row ids of the table")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="later draw over lines of this kind only")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table_path = os.path.join(root, args.table)
    rows = read_table(table_path)
    if len(set(args.units)) != len(args.units):
        sys.exit("a unit is named twice")
    if args.later:
        new = sorted(set(args.units) - drawn_units(table_path))
        if new:
            sys.exit(f"never drawn, so not for a later draw: {' '.join(new)}")
    else:
        again = sorted(set(args.units) & drawn_units(table_path))
        if again:
            sys.exit(f"already drawn, the table keeps its rows: {' '.join(again)}")
        if args.kind:
            sys.exit("--kind is for a later draw only")

    overrides = dict(item.split("=", 1) for item in args.test)
    tests_by_name = {test.name: test for test in run_tests.load_tests(root, run_tests.DEFAULT_LISTS)}

    # Candidate lines per kind
    pools = {"control": [], "datapath": []}
    unit_tests = {}
    for unit in args.units:
        path = f"rtl/zmb_{unit}.sv"
        if not os.path.exists(os.path.join(root, path)):
            sys.exit(f"no RTL file {path} for unit {unit}")
        unit_tests[unit] = unit_test(root, unit, overrides, tests_by_name)
        for number, kind, mutations, code in candidates(root, path):
            # A later draw leaves out the lines that rows already name
            if args.later and already_in_table(rows, path, number, code):
                continue
            pools[kind].append((unit, path, number, mutations, code))

    if args.later or args.shuf:
        picked = later_draw(pools, args)
        return write_rows(root, table_path, args, rows, unit_tests, picked)

    # Draw
    generator = random.Random(args.seed)
    wanted = {"control": args.count - args.count // 2, "datapath": args.count // 2}
    picked = []
    leftover = []
    for kind in ("control", "datapath"):
        pool = sorted(pools[kind], key=lambda item: (item[1], item[2]))
        generator.shuffle(pool)
        picked.extend((kind, item) for item in pool[:wanted[kind]])
        leftover.extend((kind, item) for item in pool[wanted[kind]:])
        if len(pool) < wanted[kind]:
            print(f"only {len(pool)} {kind} lines for {wanted[kind]} rows")

    # A short pool is made up from the other kind
    picked.extend(leftover[:max(0, args.count - len(picked))])

    if not picked:
        sys.exit("no line to mutate in these units")

    picked = [(kind, item, generator.choice(item[3])) for kind, item in picked]
    return write_rows(root, table_path, args, rows, unit_tests, picked)


def later_draw(pools, args):
    """Lines by shuf over each pool, then one fault of each line by shuf."""
    if args.kind:
        wanted = {args.kind: args.count}
    else:
        wanted = {"control": args.count - args.count // 2, "datapath": args.count // 2}
    picked = []
    with tempfile.TemporaryDirectory(prefix="mutant_draw_") as work:
        for kind, count in wanted.items():
            if count == 0:
                continue
            pool = sorted(pools[kind], key=lambda item: (item[1], item[2]))
            if len(pool) < count:
                sys.exit(f"only {len(pool)} {kind} lines left for {count} rows")
            for item in shuf_pick(pool, count, args.seed, f"{kind} lines", work):
                unit, path, number, mutations, code = item
                fault = shuf_pick(mutations, 1, args.seed, f"fault {path} {number}", work)[0]
                picked.append((kind, item, fault))
    return picked


def write_rows(root, table_path, args, rows, unit_tests, picked):
    """Append the drawn rows under a line that records the draw."""
    next_number = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for kind, (unit, path, number, mutations, code), fault in picked:
        name, begin, end, replacement = fault
        with open(os.path.join(root, path), encoding="utf-8") as handle:
            original = handle.readlines()[number - 1]
        old = original.strip()
        mutated = original[:begin] + replacement + original[end:]
        new = mutated.strip()
        new_rows.append({"id": f"{args.prefix}{next_number:02d}", "unit": unit, "file": path, "line": str(number),
                         "old": old, "new": new, "test": unit_tests[unit], "kind": kind,
                         "operator": name})
        next_number += 1

    new_file = not os.path.exists(table_path)
    open_row = False
    if not new_file:
        with open(table_path, "rb") as handle:
            handle.seek(0, os.SEEK_END)
            if handle.tell():
                handle.seek(-1, os.SEEK_END)
                open_row = handle.read(1) != b"\n"
    with open(table_path, "a", encoding="utf-8") as handle:
        # The last row may lack its line end
        if open_row:
            handle.write("\n")
        if new_file:
            handle.write(f"# {os.path.basename(table_path)}: one-line RTL faults and the test that must catch each\n")
            handle.write("# " + "\t".join(COLUMNS) + "\n")
        if args.later or args.shuf:
            label = f"{args.kind} " if args.kind else ""
            plural = "" if len(new_rows) == 1 else "s"
            handle.write(f"# draw: seed {args.seed} by shuf, {len(new_rows)} {label}row{plural} over "
                         f"{' '.join(args.units)}\n")
        else:
            handle.write(f"# draw: seed {args.seed}, {len(new_rows)} rows over {' '.join(args.units)}\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")

    for row in new_rows:
        print(f"{row['id']}  {row['kind']:<8} {row['file']}:{row['line']}  {row['operator']}")
    print(f"{len(new_rows)} rows appended to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
