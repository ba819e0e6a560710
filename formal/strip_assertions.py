#!/usr/bin/env python3
# =============================================================================
# strip_assertions.py: copy RTL without its concurrent assertions
# =============================================================================
"""Copy RTL files to a folder with every concurrent assertion removed.

The proof front end refuses implications and sequences, which the RTL uses in
its own checks for the simulator. Each removed statement is replaced by its
newlines, so line numbers in proof logs still match the source. The front end
also lacks $onehot0, which is rewritten as the equivalent bit test.
"""

import argparse
import pathlib
import re
import sys

STATEMENT = re.compile(r"\b(assert|assume|cover)\s+property\b")
LABEL = re.compile(r"([A-Za-z_][A-Za-z0-9_$]*)\s*:\s*$")


def skip_string(text, index):
    index += 1
    while text[index] != '"':
        index += 2 if text[index] == "\\" else 1
    return index + 1


def skip_parens(text, index):
    depth = 0
    while True:
        char = text[index]
        if char == '"':
            index = skip_string(text, index)
            continue
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                return index + 1
        index += 1


def skip_statement(text, index):
    depth = 0
    while True:
        char = text[index]
        if char == '"':
            index = skip_string(text, index)
            continue
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ";" and depth == 0:
            return index + 1
        index += 1


def skip_call(text, index):
    return skip_parens(text, text.index("(", index))


def rewrite_onehot0(text):
    pieces = []
    position = 0
    for match in re.finditer(r"\$onehot0\b", text):
        if match.start() < position:
            continue
        open_paren = text.index("(", match.end())
        end = skip_call(text, match.end())
        argument = text[open_paren + 1 : end - 1]
        pieces.append(text[position : match.start()])
        pieces.append(f"((({argument}) & (({argument}) - 1'b1)) == '0)")
        position = end
    pieces.append(text[position:])
    return "".join(pieces)


def strip(text):
    pieces = []
    position = 0
    for match in STATEMENT.finditer(text):
        if match.start() < position:
            continue
        start = match.start()
        label = LABEL.search(text, 0, start)
        if label and not text[label.start() - 1 : label.start()] == ":":
            start = label.start()
        end = skip_parens(text, text.index("(", match.end()))
        rest = re.match(r"\s*else\b", text[end:])
        end = skip_statement(text, end + rest.end()) if rest else skip_statement(text, end)
        pieces.append(text[position:start])
        pieces.append("\n" * text.count("\n", start, end))
        position = end
    pieces.append(text[position:])
    return "".join(pieces)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("files", nargs="+", type=pathlib.Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for source in args.files:
        text = source.read_text()
        (args.out / source.name).write_text(rewrite_onehot0(strip(text)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
