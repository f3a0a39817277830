#!/usr/bin/env python3
"""Copy a Liberty file with every table of its timing groups scaled by one factor."""
import re
import sys


def group_end(text, start):
    depth = 0
    for position in range(text.index("{", start), len(text)):
        if text[position] == "{":
            depth += 1
        elif text[position] == "}":
            depth -= 1
            if depth == 0:
                return position
    raise ValueError("unbalanced braces in a timing group")


def scale_numbers(match, factor):
    return re.sub(r"-?\d+(\.\d*)?(e-?\d+)?", lambda number: f"{float(number.group()) * factor:.4f}",
                  match.group())


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: scale_macro_lib.py FACTOR INPUT_LIB OUTPUT_LIB")
    factor = float(sys.argv[1])
    with open(sys.argv[2]) as source:
        text = source.read()

    # Timing groups only, so that power, capacitance and the table indices keep their values
    pieces = []
    position = 0
    groups = 0
    for match in re.finditer(r"\btiming\s*\(\s*\)\s*\{", text):
        end = group_end(text, match.start())
        body = re.sub(r"values\s*\([^)]*\)", lambda values: scale_numbers(values, factor),
                      text[match.start():end])
        pieces += [text[position:match.start()], body]
        position = end
        groups += 1
    if groups == 0:
        sys.exit(f"scale_macro_lib: no timing groups in {sys.argv[2]}")
    pieces.append(text[position:])

    with open(sys.argv[3], "w") as target:
        target.write(f"/* {sys.argv[2]} with its timing scaled by {factor}, "
                     "written by syn/scale_macro_lib.py */\n")
        target.write("".join(pieces))


if __name__ == "__main__":
    main()
