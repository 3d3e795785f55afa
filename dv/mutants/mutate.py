#!/usr/bin/env python3
# ============================================================================
# mutate.py
# Mutant candidates, fault operators and application
# ============================================================================
"""usage:
  mutate.py candidates control|data FILE...   lines that an operator changes
  mutate.py row UNIT TEST FILE LINE KIND     one table row
  mutate.py apply ID TREE                    apply row ID to a copy
  mutate.py unused                           candidates of stdin not in the table
"""
import re
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")

# Fixed operator list, tried in this order from a start given by the line
# number, so that one line always gets the same fault.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("lt-to-le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("bitand-to-or", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|flush|state|stall|hit|full|empty|wrap|kill|redirect|grant)\w*")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|logic\s*\[?.*;\s*$)")


def code_part(text):
    return text.split("//", 1)[0]


def mutation(text, line_number):
    code = code_part(text)
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(line_number + step) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, text.replace(code, new, 1)
    return None


def assertion_lines(lines):
    """Indexes of lines that belong to an assertion macro or statement."""
    inside = set()
    depth = 0
    active = False
    for index, text in enumerate(lines):
        code = code_part(text)
        if not active and re.search(r"`FLU_(ASSERT|ASSUME|COVER)|\bassert\b|\bcover\b", code):
            active = True
            depth = 0
        if active:
            inside.add(index)
            depth += code.count("(") - code.count(")")
            if depth <= 0 and (")" in code or ";" in code):
                active = False
    return inside


def candidates(kind, files):
    for file in files:
        lines = Path(file).read_text().splitlines()
        checks = assertion_lines(lines)
        for index, text in enumerate(lines):
            if SKIP.match(text) or index in checks:
                continue
            if mutation(text, index + 1) is None:
                continue
            is_control = bool(CONTROL.search(code_part(text)))
            if (kind == "control") == is_control:
                print(f"{file}\t{index + 1}\t{kind}")


def row(unit, test, file, line, kind):
    rows = TABLE.read_text().splitlines() if TABLE.exists() else []
    numbers = [int(r.split("\t")[0][1:]) for r in rows if r.startswith("M")]
    number = max(numbers, default=0) + 1
    text = Path(file).read_text().splitlines()[int(line) - 1]
    name, new = mutation(text, int(line))
    print("\t".join([f"M{number:02d}", unit, file, line, kind, name,
                     text.strip(), new.strip(), test]))


def unused():
    drawn = set()
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if text.startswith("M"):
            drawn.add((fields[2], fields[6]))
    for candidate in sys.stdin:
        file, line, _ = candidate.rstrip("\n").split("\t")
        text = Path(file).read_text().splitlines()[int(line) - 1].strip()
        if (file, text) not in drawn:
            sys.stdout.write(candidate)


def apply(identifier, tree):
    for text in TABLE.read_text().splitlines():
        fields = text.split("\t")
        if text.startswith("#") or fields[0] != identifier:
            continue
        _, _, file, line, _, _, old, new, _ = fields
        path = Path(tree) / file
        lines = path.read_text().splitlines(keepends=True)
        # Edits elsewhere in the file move lines; the drawn text is found
        # again at the nearest line that holds it
        places = [index for index, current in enumerate(lines) if current.strip() == old]
        if not places:
            sys.exit(f"{identifier}: {file} no longer holds the drawn line")
        index = min(places, key=lambda place: abs(place - (int(line) - 1)))
        lines[index] = lines[index].replace(old, new, 1)
        path.write_text("".join(lines))
        return
    sys.exit(f"{identifier}: no such row")


if __name__ == "__main__":
    command = sys.argv[1]
    if command == "candidates":
        candidates(sys.argv[2], sys.argv[3:])
    elif command == "row":
        row(*sys.argv[2:7])
    elif command == "apply":
        apply(sys.argv[2], sys.argv[3])
    elif command == "unused":
        unused()
    else:
        sys.exit(__doc__)
