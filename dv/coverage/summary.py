#!/usr/bin/env python3
# ============================================================================
# summary.py
# Line and branch coverage summary of the RTL
# ============================================================================

"""Summarize a merged Verilator coverage file per RTL source file.

Usage: summary.py MERGED_DAT EXCLUSIONS TARGET_PERCENT MISSING_LIST KNOWN_LIST OUTPUT
"""

import collections
import glob
import re
import sys

# ----------------------------------------------------------------------------
# Input
# ----------------------------------------------------------------------------

POINT = re.compile(r"^C '(?P<keys>.*)' (?P<count>\d+)$")
RTL_MODULE = re.compile(r"^\s*module\s+\w+", re.MULTILINE)
RTL_COVER = re.compile(r"`FLU_COVER\(\s*(\w+)\s*,")
DV_COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COVER_SOURCES = ("rtl/*.sv", "dv/cover/*.sv")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_points(path):
    points = []
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a coverage file")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line: {line[:80]}")
        fields = {}
        for part in match.group("keys").split("\001")[1:]:
            if "\002" not in part:
                fail(f"{path}:{number}: unparsed field: {part[:40]}")
            key, value = part.split("\002", 1)
            fields[key] = value
        for key in ("f", "l", "n", "t"):
            if key not in fields:
                fail(f"{path}:{number}: point without field {key}")
        points.append((fields, int(match.group("count"))))
    return points


def expand_lines(spec, default):
    lines = set()
    if not spec:
        return {default}
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def function_lines(source, name, where):
    # Lines from the header of the named function to its endfunction
    try:
        lines = open(source, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"{where}: cannot read {source}: {error}")
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    for number, line in enumerate(lines, start=1):
        if header.search(line):
            for end, text in enumerate(lines[number:], start=number + 1):
                if re.match(r"^\s*endfunction\b", text):
                    return number, end
            fail(f"{where}: function {name} of {source} has no endfunction")
    fail(f"{where}: no function {name} in {source}")


def read_exclusions(path):
    exclusions = []
    try:
        text = open(path, encoding="utf-8").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    for number, line in enumerate(text, start=1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 3)
        if len(words) == 4 and words[1] == "*" and words[2] == "none":
            exclusions.append({"file": words[0], "first": 0, "last": 0, "kind": "none",
                               "reason": words[3].strip(), "where": f"{path}:{number}",
                               "used": 0})
            continue
        if len(words) == 4 and words[2] == "cover":
            exclusions.append({"file": words[0], "name": words[1], "first": 0, "last": 0,
                               "kind": "cover", "reason": words[3].strip(),
                               "where": f"{path}:{number}", "used": 0})
            continue
        if len(words) < 4 or words[2] not in ("line", "branch", "all"):
            fail(f"{path}:{number}: expected FILE FIRST[-LAST]|function:NAME line|branch|all REASON "
                 "or FILE NAME cover REASON")
        if words[1].startswith("function:"):
            first, last = function_lines(words[0], words[1].split(":", 1)[1], f"{path}:{number}")
            exclusions.append({"file": words[0], "first": first, "last": last, "kind": words[2],
                               "reason": words[3].strip(), "where": f"{path}:{number}",
                               "used": 0})
            continue
        first, _, last = words[1].partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            fail(f"{path}:{number}: bad line range {words[1]}")
        exclusions.append({
            "file": words[0],
            "first": int(first),
            "last": int(last or first),
            "kind": words[2],
            "reason": words[3].strip(),
            "where": f"{path}:{number}",
            "used": 0,
        })
    return exclusions


# ----------------------------------------------------------------------------
# Merge across instances
# ----------------------------------------------------------------------------

def cover_name(fields):
    # The comment holds the label of the cover property, possibly after the
    # hierarchy of its instance
    name = fields.get("o", "")
    return name.rsplit(".", 1)[-1] if name else fields.get("h", "").rsplit(".", 1)[-1]


def declared_covers():
    declared = set()
    for pattern in COVER_SOURCES:
        for path in sorted(glob.glob(pattern)):
            text = open(path, encoding="utf-8").read()
            expression = RTL_COVER if path.startswith("rtl/") else DV_COVER
            for match in expression.finditer(text):
                declared.add((path, match.group(1)))
    return declared


def collect(points, exclusions):
    # A point is identified by file, line, column, type and comment, so that
    # every instance of a module and every testbench count towards one point.
    merged = collections.defaultdict(int)
    spans = {}
    user = collections.defaultdict(int)
    for fields, count in points:
        source = fields["f"]
        if fields["t"] == "user" or fields.get("page", "").startswith("v_user"):
            user[(source, int(fields["l"]), cover_name(fields))] += count
            continue
        if fields["t"] not in ("line", "branch"):
            fail(f"point of unknown type {fields['t']} in {source}")
        if not source.startswith("rtl/"):
            continue
        key = (source, int(fields["l"]), int(fields["n"]), fields["t"], fields.get("o", ""))
        merged[key] += count
        spans[key] = expand_lines(fields.get("S", ""), int(fields["l"]))

    excluded = set()
    for key in merged:
        source, line, _, kind, _ = key
        for exclusion in exclusions:
            if exclusion["file"] == source and exclusion["kind"] in (kind, "all") \
                    and exclusion["first"] <= line <= exclusion["last"]:
                excluded.add(key)
                exclusion["used"] += 1
    return merged, spans, excluded, user


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def figures(merged, spans, excluded):
    # A source line counts as hit only when every line point naming it was hit.
    line_state = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    excluded_count = collections.defaultdict(lambda: [0, 0])
    for key, count in merged.items():
        source, _, _, kind, _ = key
        if key in excluded:
            excluded_count[source][0 if kind == "line" else 1] += 1
            continue
        if kind == "line":
            for line in spans[key]:
                line_state[source][line] = line_state[source].get(line, True) and count > 0
        else:
            branches[source][0] += count > 0
            branches[source][1] += 1
    table = {}
    for source in set(line_state) | set(branches) | set(excluded_count):
        lines = line_state.get(source, {})
        table[source] = {
            "lines_hit": sum(lines.values()),
            "lines": len(lines),
            "branches_hit": branches[source][0],
            "branches": branches[source][1],
            "excluded": excluded_count[source],
        }
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) != 7:
        fail("usage: summary.py MERGED_DAT EXCLUSIONS TARGET_PERCENT MISSING_LIST KNOWN_LIST OUTPUT")
    merged_path, exclusion_path, target_text, missing_path, known_path, output_path = sys.argv[1:]
    target = float(target_text)

    points = read_points(merged_path)
    exclusions = read_exclusions(exclusion_path)
    merged, spans, excluded, user = collect(points, exclusions)
    table = figures(merged, spans, excluded)

    # Every RTL file that holds a module must have points
    module_files = sorted(path for path in glob.glob("rtl/*.sv")
                          if RTL_MODULE.search(open(path, encoding="utf-8").read()))
    # A file declared to hold no points must have none
    pointless = {exclusion["file"]: exclusion for exclusion in exclusions
                 if exclusion["kind"] == "none"}
    for source, exclusion in pointless.items():
        if source in table:
            fail(f"{exclusion['where']}: {source} has coverage points")
        exclusion["used"] = 1
    missing = [path for path in module_files if path not in table and path not in pointless]

    try:
        missing_runs = open(missing_path, encoding="utf-8").read().split()
    except OSError as error:
        fail(f"cannot read {missing_path}: {error}")

    try:
        known_runs = open(known_path, encoding="utf-8").read().split()
    except OSError as error:
        fail(f"cannot read {known_path}: {error}")

    out = []
    if known_runs:
        out.append(f"left out: {len(known_runs)} known failures")
        out.extend(f"  {path}" for path in known_runs)
        out.append("")
    if missing_runs:
        out.append(f"INCOMPLETE: no data from {len(missing_runs)} runs, which failed or did not run")
        out.extend(f"  {path}" for path in missing_runs)
        out.append("")
    out.append(f"{'file':<28} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}  excluded")
    totals = [0, 0, 0, 0]
    below = []
    for source in sorted(table):
        row = table[source]
        line_pct = percent(row["lines_hit"], row["lines"])
        branch_pct = percent(row["branches_hit"], row["branches"])
        flag = ""
        if line_pct < target or branch_pct < target:
            below.append(source)
            flag = "  below target"
        out.append(f"{source:<28} {row['lines_hit']:>6}/{row['lines']:<6} {line_pct:>6.1f}% "
                   f"{row['branches_hit']:>6}/{row['branches']:<6} {branch_pct:>7.1f}%  "
                   f"{row['excluded'][0]}/{row['excluded'][1]}{flag}")
        totals[0] += row["lines_hit"]
        totals[1] += row["lines"]
        totals[2] += row["branches_hit"]
        totals[3] += row["branches"]
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    out.append(f"{'total':<28} {totals[0]:>6}/{totals[1]:<6} {line_total:>6.1f}% "
               f"{totals[2]:>6}/{totals[3]:<6} {branch_total:>7.1f}%")
    out.append("")
    out.append(f"target {target:.0f}% of lines and of branches: "
               f"lines {'met' if line_total >= target else 'not met'}, "
               f"branches {'met' if branch_total >= target else 'not met'}")
    out.append(f"files below target: {len(below)}")

    out.append("")
    out.append("cover properties (hits summed over every run)")
    cover_keys = sorted(key for key in user
                        if key[0].startswith("rtl/") or key[0].startswith("dv/cover/"))
    cover_excluded = {(exclusion["file"], exclusion["name"]): exclusion
                      for exclusion in exclusions if exclusion["kind"] == "cover"}
    never_hit = []
    for key in cover_keys:
        note = ""
        if not user[key]:
            exclusion = cover_excluded.get((key[0], key[2]))
            if exclusion:
                exclusion["used"] += 1
                note = "  never hit, excluded"
            else:
                never_hit.append(f"{key[0]}:{key[1]} {key[2]}")
                note = "  never hit"
        out.append(f"  {key[0]}:{key[1]} {key[2]:<32} {user[key]:>10}{note}")
    if not cover_keys:
        out.append("  none in the data")
    for exclusion in cover_excluded.values():
        if not exclusion["used"] and any(key[0] == exclusion["file"] and key[2] == exclusion["name"]
                                         and user[key] for key in cover_keys):
            exclusion["used"] = -1
    seen_names = {(key[0], key[2]) for key in cover_keys}
    absent = sorted(f"{path} {name}" for path, name in declared_covers() if (path, name) not in seen_names)
    hit = sum(1 for key in cover_keys if user[key])
    out.append(f"cover properties hit: {hit} of {len(cover_keys)}, "
               f"never hit: {len(never_hit)}, excluded: "
               f"{sum(1 for e in cover_excluded.values() if e['used'] > 0)}")
    if absent:
        out.append("cover properties declared but absent from the data:")
        out.extend(f"  {entry}" for entry in absent)

    out.append("")
    out.append("exclusions")
    for exclusion in exclusions:
        if exclusion["kind"] == "none":
            out.append(f"  {exclusion['file']}: no points, {exclusion['reason']}")
        elif exclusion["kind"] == "cover":
            out.append(f"  {exclusion['file']} {exclusion['name']} cover: {exclusion['reason']}")
        else:
            out.append(f"  {exclusion['file']} {exclusion['first']}-{exclusion['last']} "
                       f"{exclusion['kind']}: {exclusion['used']} points, {exclusion['reason']}")
    if not exclusions:
        out.append("  none")

    text = "\n".join(out) + "\n"
    open(output_path, "w", encoding="utf-8").write(text)
    print(text, end="")

    # Missing data, stale exclusions, a missed target and a cover property
    # never hit fail the check; files below the target are reported
    failures = []
    if missing_runs:
        failures.append(f"data missing from {len(missing_runs)} runs")
    if missing:
        failures.append("no coverage points for " + ", ".join(missing))
    for exclusion in exclusions:
        if exclusion["kind"] == "cover" and exclusion["used"] < 0:
            failures.append(f"{exclusion['where']}: excluded cover property {exclusion['name']} was hit")
        elif not exclusion["used"]:
            failures.append(f"{exclusion['where']}: exclusion matches no coverage point")
    if line_total < target or branch_total < target:
        failures.append(f"target of {target:.0f}% not met")
    if never_hit:
        failures.append(f"{len(never_hit)} cover properties never hit: " + ", ".join(never_hit))
    if absent:
        failures.append(f"{len(absent)} cover properties absent from the data: " + ", ".join(absent))
    for failure in failures:
        print(f"coverage: {failure}", file=sys.stderr)
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
