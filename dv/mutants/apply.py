#!/usr/bin/env python3
# =============================================================================
# apply.py : applies one row of the mutant table to a copy
# =============================================================================

import sys

FIELDS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "status"]


def read_row(table, mutant):
    with open(table) as handle:
        for text in handle.read().split("\n"):
            if not text or text.startswith("#"):
                continue
            values = text.split("\t")
            if values[0] == mutant and len(values) == len(FIELDS):
                return dict(zip(FIELDS, values))
    return None


def squeeze(text):
    return " ".join(text.split())


# The row is found by its old text, with runs of blank space squeezed because
# Verible realigns columns. Where the text occurs more than once, the
# occurrence nearest to the recorded line is taken.
def apply(path, hint, old, new):
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = [index for index, text in enumerate(lines) if squeeze(text) == squeeze(old)]
    if not found:
        return None
    index = min(found, key=lambda number: abs(number + 1 - hint))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new if new else ""
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: apply.py TABLE MUTANT_ID TREE")
    table, mutant, tree = sys.argv[1:]
    row = read_row(table, mutant)
    if row is None:
        sys.exit(f"error: no row {mutant} in {table}")
    line = apply(f"{tree}/{row['file']}", int(row["line"]), row["old"], row["new"])
    print("gone" if line is None else f"applied {line}")


if __name__ == "__main__":
    main()
