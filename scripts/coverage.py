#!/usr/bin/env python3
"""Merge the coverage data of make test or make regress and report it per unit against the targets."""

import argparse
import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.path.abspath(os.environ.get("LMB_BUILD", ROOT / "build")))
TARGET = 90.0
KINDS = ("line", "branch")
# Cover properties of the RTL (LMB_COVER) come as user points
COVER = "user"
# Points that stand for the untaken side of a condition, which a cover point never names
UNTAKEN = ("else", "cond_else")


def merge(files, merged):
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        sys.exit(f"coverage: verilator_coverage failed: {result.stderr.strip()[:2000]}")


def read_points(merged):
    """Line and branch points of the shipped RTL, one per source place whatever the model,
    each with the largest count any model gave it, and the count of each cover property."""
    points, covers = {}, {}
    for number, text in enumerate(merged.read_text(errors="replace").splitlines(), start=1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            sys.exit(f"coverage: {merged}:{number}: unreadable point")
        fields = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if "\x02" in field)
        path = fields.get("f", "")
        if fields.get("t") not in KINDS + (COVER,) or "/rtl/" not in f"/{path}":
            continue
        relative = "rtl/" + f"/{path}".rsplit("/rtl/", 1)[1]
        if relative.startswith("rtl/sim/"):
            continue
        if fields["t"] == COVER:
            name = f"{relative.split('/')[-1][:-3]}.{fields.get('o', '')}"
            covers[name] = max(covers.get(name, 0), int(match.group(2)))
            continue
        key = (relative, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        count = int(match.group(2))
        source = ROOT / relative
        if key not in points or points[key][0] < count:
            points[key] = (count, source)
    return points, covers


def source_line(source, number, cache={}):
    if source not in cache:
        cache[source] = source.read_text(errors="replace").splitlines() if source.exists() else []
    lines = cache[source]
    return lines[number - 1].strip() if 0 < number <= len(lines) else None


def read_rows(path, usage):
    """Rows of a |-separated table file with three columns, each non-empty, skipping blank
    lines and comments."""
    rows = []
    if not path.exists():
        return rows
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 3 or not all(parts):
            sys.exit(f"coverage: {path}:{number}: expected '{usage}'")
        rows.append((number, parts))
    return rows


def read_exclusions(path):
    """Rows of file, text of the line and reason, separated by |."""
    return [parts for _, parts in read_rows(path, "file | line text | reason")]


def read_shortfalls(path):
    """Rows of unit, kind and reason of a figure under the target that the known-issues list
    carries, separated by |."""
    usage = f"unit | {' or '.join(KINDS)} | reason"
    rows = {}
    for number, (unit, kind, reason) in read_rows(path, usage):
        if kind not in KINDS:
            sys.exit(f"coverage: {path}:{number}: expected '{usage}'")
        rows[(unit, kind)] = reason
    return rows


def unit_of(relative):
    parts = relative.split("/")
    return parts[1] if len(parts) > 2 else "top"


def figures(points, exclusions):
    """Hit and total points per unit and kind, and the points that no test hit."""
    table, missed, used = {}, [], set()
    for key, (count, source) in sorted(points.items()):
        relative, line, _, kind, comment = key
        text = source_line(source, line) or ""
        excluded = [index for index, (file, pattern, _) in enumerate(exclusions)
                    if file == relative and pattern in text]
        if excluded:
            used.update(excluded)
            continue
        hit, total = table.setdefault((unit_of(relative), kind), [0, 0])
        table[(unit_of(relative), kind)] = [hit + (count > 0), total + 1]
        if count == 0:
            missed.append(f"{relative}:{line} {kind} {comment}: {text}")
    unused = [exclusions[index] for index in range(len(exclusions)) if index not in used]
    return table, missed, unused


def testplan_cover_points(testplan):
    """First column of the Cover points table of the test plan."""
    lines = testplan.read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError:
        sys.exit(f"coverage: no Cover points section in {testplan}")
    names, in_table, in_first = [], False, False
    for text in lines[start + 2:]:
        if text.startswith(".. list-table"):
            in_table = True
            continue
        if in_table and text and not text.startswith(" "):
            break
        if text.startswith("   * - "):
            names.append(text[len("   * - "):].strip())
            in_first = True
        elif text.startswith("     - "):
            in_first = False
        elif in_first and text.strip():
            names[-1] += " " + text.strip()
    if len(names) < 2:
        sys.exit(f"coverage: the Cover points table of {testplan} has no rows")
    return names[1:]


def read_cover_map(path):
    """Cover point names, each followed by indented evidence lines: point <file> <text>,
    cover <module>.<property>, or test <node id prefix>."""
    entries, current = {}, None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        if not text.startswith(" "):
            current = text.strip()
            entries[current] = []
            continue
        words = text.split(None, 2)
        if current is None or len(words) < 2 or words[0] not in ("point", "cover", "test") or \
                (words[0] == "point" and len(words) < 3) or (words[0] == "cover" and len(words) > 2):
            sys.exit(f"coverage: {path}:{number}: expected 'point <file> <text>', "
                     "'cover <module>.<property>' or 'test <node>'")
        entries[current].append(words)
    return entries


def passed_nodes(junit):
    """Node ids of the tests that passed, and of all tests, in a pytest JUnit file."""
    passed, seen = set(), set()
    for case in ElementTree.parse(junit).getroot().iter("testcase"):
        classname = case.get("classname", "")
        node = classname.replace(".", "/") + ".py::" + case.get("name", "")
        seen.add(node)
        if not any(child.tag in ("failure", "error", "skipped") for child in case):
            passed.add(node)
    return passed, seen


def result_name(nodeid):
    """Outcome file of one node, as dv/conftest.py names it."""
    return "".join(char if char.isalnum() or char in "._-[]" else "_" for char in nodeid) + ".txt"


def passed_results(folder):
    """The same from the outcome files of make test (build/logs/results), named by node."""
    passed, seen = set(), set()
    for path in folder.glob("*.txt"):
        words = path.read_text().split()
        if not words:
            continue
        seen.add(path.name)
        if words[0] == "passed":
            passed.add(path.name)
    return passed, seen


def failed_results(folder):
    """Outcome files of the tests that failed or passed against an expected failure."""
    return sorted(path.name[:-len(".txt")] for path in folder.glob("*.txt")
                  if path.read_text().split()[:1] in (["failed"], ["xpassed"]))


def check_evidence(words, points, covers, passed, seen):
    """Whether one piece of evidence holds, and why not."""
    if words[0] == "cover":
        if words[1] not in covers:
            return False, f"no cover property {words[1]} in the data"
        return covers[words[1]] > 0, f"cover property {words[1]} never hit"
    if words[0] == "test":
        nodes = [node for node in seen if node.startswith(words[1]) or
                 node.startswith(result_name(words[1])[:-len(".txt")])]
        if not nodes:
            return False, f"no test {words[1]} ran"
        failed = [node for node in nodes if node not in passed]
        return not failed, f"{len(failed)} of {len(nodes)} runs of {words[1]} did not pass"
    file, pattern = words[1], words[2].strip()
    places = [(key, count) for key, (count, source) in points.items()
              if key[0] == file and key[4] not in UNTAKEN and pattern in (source_line(source, key[1]) or "")]
    if not places:
        return False, f"no coverage point of {file} on a line with '{pattern}'"
    return any(count > 0 for _, count in places), f"{file} '{pattern}' never reached"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=BUILD / "coverage" / "data")
    parser.add_argument("--results", type=Path, default=BUILD / "logs" / "results",
                        help="outcome folder of make test or make regress")
    parser.add_argument("--junit", type=Path, help="pytest JUnit file to read instead of --results")
    parser.add_argument("--output", type=Path, default=BUILD / "coverage")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--shortfalls", type=Path, default=ROOT / "dv" / "coverage" / "shortfalls.txt")
    parser.add_argument("--cover-points", type=Path, default=ROOT / "dv" / "coverage" / "cover_points.txt")
    parser.add_argument("--testplan", type=Path, default=ROOT / "doc" / "testplan.rst")
    args = parser.parse_args()

    files = sorted(args.data.glob("*.dat"))
    if not files:
        sys.exit(f"coverage: no coverage data in {args.data}")
    outcomes = args.junit or args.results
    if not outcomes.exists() or (args.junit is None and not any(outcomes.glob("*.txt"))):
        sys.exit(f"coverage: no test results in {outcomes}")
    args.output.mkdir(parents=True, exist_ok=True)
    merged = args.output / "merged.dat"
    merge(files, merged)
    points, covers = read_points(merged)
    if not points:
        sys.exit("coverage: the data holds no line or branch point of rtl/")

    # A shipped file with procedural code must have points, or no test built it
    errors = []
    measured = {key[0] for key in points}
    for line in (ROOT / "rtl" / "lmb_top.f").read_text().splitlines():
        relative = line.split("//")[0].strip().replace("${LMB_ROOT}/", "")
        if relative.endswith(".sv") and relative not in measured and \
                re.search(r"\balways(_ff|_comb)?\b", (ROOT / relative).read_text(errors="replace")):
            errors.append(f"{relative}: no coverage data, so no test built it")
    exclusions = read_exclusions(args.exclusions)
    table, missed, unused = figures(points, exclusions)
    for file, pattern, _ in unused:
        errors.append(f"exclusion of {file} '{pattern}' matches no point")

    # Figures per unit and in all. A figure under the target fails unless the known-issues
    # list carries it, and a listed figure that meets the target is named, so its row can go.
    shortfalls = read_shortfalls(args.shortfalls)
    notes = []
    header = ("Unit", "Lines", "Line %", "Branches", "Branch %")
    rows = [header]
    units = sorted({unit for unit, _ in table})
    totals = {kind: [0, 0] for kind in KINDS}
    for unit in units + ["all"]:
        cells = [unit]
        for kind in KINDS:
            if unit == "all":
                hit, total = totals[kind]
            else:
                hit, total = table.get((unit, kind), [0, 0])
                totals[kind][0] += hit
                totals[kind][1] += total
            share = 100.0 * hit / total if total else 100.0
            cells += [f"{hit}/{total}", f"{share:.1f}"]
            listed = shortfalls.pop((unit, kind), None)
            if share < TARGET and listed:
                notes.append(f"{unit}: {kind} coverage {share:.1f}% is under {TARGET:.0f}%, "
                             f"a listed shortfall ({listed})")
            elif share < TARGET:
                errors.append(f"{unit}: {kind} coverage {share:.1f}% is under {TARGET:.0f}%")
            elif listed:
                notes.append(f"{unit}: {kind} coverage {share:.1f}% meets the target, so its "
                             f"row in {args.shortfalls.name} can go")
        rows.append(tuple(cells))
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    lines = ["  ".join(cell.rjust(width) if column else cell.ljust(width)
                       for column, (cell, width) in enumerate(zip(row, widths))) for row in rows]

    # Cover points of the test plan
    names = testplan_cover_points(args.testplan)
    cover_map = read_cover_map(args.cover_points) if args.cover_points.exists() else {}
    passed, seen = passed_nodes(args.junit) if args.junit else passed_results(args.results)
    failed = failed_results(args.results) if args.junit is None else []
    if failed:
        errors.append(f"{len(failed)} tests did not pass ({', '.join(failed[:5])}), so the figures "
                      "are not those of a passing suite")
    lines += ["", "Cover point  Result"]
    for name in names:
        evidence = cover_map.get(name)
        if not evidence:
            errors.append(f"cover point '{name}' has no evidence in {args.cover_points.name}")
            lines.append(f"{name}  no evidence")
            continue
        failed = [why for holds, why in (check_evidence(words, points, covers, passed, seen)
                                         for words in evidence) if not holds]
        lines.append(f"{name}  {'hit' if not failed else 'not hit: ' + '; '.join(failed)}")
        errors += [f"cover point '{name}': {why}" for why in failed]
    for name in cover_map:
        if name not in names:
            errors.append(f"cover point '{name}' of {args.cover_points.name} is not in the test plan")

    # Every cover property of the RTL is reported, and those that the plan names are checked above
    lines += ["", "RTL cover property  Count"]
    lines += [f"{name}  {count}" for name, count in sorted(covers.items())]

    (args.output / "missed.txt").write_text("\n".join(missed) + "\n")
    (args.output / "summary.txt").write_text("\n".join(lines + [""] + notes + errors) + "\n")
    print("\n".join(lines))
    print(f"coverage: {len(files)} data files, {len(missed)} points not hit "
          f"({args.output / 'missed.txt'}), {len(exclusions)} exclusions")
    for (unit, kind) in shortfalls:
        errors.append(f"shortfall row {unit} {kind} of {args.shortfalls.name} names no measured figure")
    for note in notes:
        print(f"coverage: {note}")
    for error in errors:
        print(f"coverage: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
