#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from merged Verilator coverage data."""

import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path

TARGET = 90.0
ROOT = Path(__file__).resolve().parents[2]


def read_points(path):
    """Yield one dict of keys per coverage point, with its count."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for line in data:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            fields["count"] = int(match.group(2))
            yield fields


def read_exclusions(path):
    """Rules of the form: file | *, lines A-B, text T or function F | reason."""
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not parts[2]:
            sys.exit(f"{path}:{number}: an exclusion needs a file, a match and a reason")
        rules.append({"file": parts[0], "match": parts[1], "reason": parts[2], "used": 0})
    return rules


def source(sources, file):
    if file not in sources:
        sources[file] = (ROOT / "rtl" / file).read_text().splitlines()
    return sources[file]


def function_span(text, name):
    """First and last line of a function, or (0, -1) if it is not there."""
    start = None
    for number, line in enumerate(text, 1):
        if start is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", line):
            start = number
        elif start is not None and re.match(r"\s*endfunction\b", line):
            return start, number
    return 0, -1


def excluded(rules, file, line, sources):
    for rule in rules:
        if not fnmatch.fnmatch(file, rule["file"]):
            continue
        match = rule["match"]
        if match == "*":
            hit = True
        elif match.startswith("lines "):
            first, _, last = match[6:].partition("-")
            hit = int(first) <= line <= int(last or first)
        elif match.startswith("text "):
            text = source(sources, file)
            hit = 0 < line <= len(text) and match[5:] in text[line - 1]
        elif match.startswith("function "):
            first, last = function_span(source(sources, file), match[9:])
            hit = first <= line <= last
        else:
            sys.exit(f"exclusion match not understood: {match}")
        if hit:
            rule["used"] += 1
            return True
    return False


def read_shortfalls(path):
    """Accepted shortfalls: 'line', 'branch', 'cover NAME' or 'test NAME', then the reason."""
    accepted = {}
    if not Path(path).exists():
        return accepted
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split()
        key = " ".join(words[:2]) if words[0] in ("cover", "test") else words[0]
        reason = " ".join(words[2:] if words[0] in ("cover", "test") else words[1:])
        if not reason:
            sys.exit(f"{path}: shortfall without a reason: {line}")
        accepted[key] = reason
    return accepted


def read_cover_points(path):
    """Names of the cover properties per module of the cover-point file."""
    text = Path(path).read_text()
    modules = [(found.start(), found.group(1)) for found in re.finditer(r"^module\s+(\w+)", text, re.M)]
    points = []
    for found in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
        module = [name for start, name in modules if start < found.start()][-1]
        points.append((module, found.group(1)))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--verdicts", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--shortfalls", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-failures", default=str(ROOT / "dv/known_failures.txt"))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    accepted = read_shortfalls(args.shortfalls)
    sources = {}

    # A point is hit when any instance in any test hits it
    code = {}
    user = collections.Counter()
    for point in read_points(args.data):
        kind = point.get("t")
        path = point.get("f", "")
        if kind == "user":
            # Parameterized copies are named module__suffix
            module = point.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            user[(module, point.get("o", ""))] += point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        if "/rtl/" not in "/" + path or path.endswith("_checker.sv"):
            continue
        file = Path(path).name
        key = (kind, file, int(point.get("l", 0)), point.get("n", ""), point.get("o", ""))
        code[key] = code.get(key, 0) + point["count"]

    totals = {kind: collections.Counter() for kind in ("line", "branch")}
    by_file = collections.defaultdict(lambda: collections.Counter())
    misses = collections.defaultdict(list)
    excluded_count = collections.Counter()
    for (kind, file, line, _, comment), count in sorted(code.items()):
        if excluded(rules, file, line, sources):
            excluded_count[kind] += 1
            excluded_count[kind + "_hit"] += count > 0
            continue
        totals[kind]["total"] += 1
        by_file[file][kind + "_total"] += 1
        if count > 0:
            totals[kind]["hit"] += 1
            by_file[file][kind + "_hit"] += 1
        else:
            misses[file].append(f"{line} {kind} {comment}")

    lines = []
    failures = []

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    # Tests
    verdicts = Path(args.verdicts).read_text().splitlines()
    known_failures = set()
    if Path(args.known_failures).exists():
        known_failures = {
            line.split()[0]
            for line in Path(args.known_failures).read_text().splitlines()
            if line.strip() and not line.startswith("#")
        }
    passed = sum(1 for verdict in verdicts if verdict.startswith("PASS: "))
    failed = [verdict for verdict in verdicts if verdict.startswith("FAIL: ")]
    lines.append(f"tests: {passed} passed, {len(failed)} failed (a failed run adds no coverage)")
    for verdict in failed:
        name = verdict.split()[1]
        if name in known_failures or f"test {name}" in accepted:
            lines.append(f"  known: {verdict}")
        else:
            lines.append(f"  {verdict}")
            failures.append(f"test {name} failed")

    # Files below full coverage, least covered first
    def file_order(item):
        counts = item[1]
        return percent(counts["line_hit"] + counts["branch_hit"],
                       counts["line_total"] + counts["branch_total"])
    lines.append("")
    lines.append(f"{'file':32} {'lines':>15} {'branches':>15}")
    full = 0
    for file, counts in sorted(by_file.items(), key=file_order):
        if counts["line_hit"] == counts["line_total"] and counts["branch_hit"] == counts["branch_total"]:
            full += 1
            continue
        line_part = f"{counts['line_hit']}/{counts['line_total']}"
        branch_part = f"{counts['branch_hit']}/{counts['branch_total']}"
        lines.append(f"{file:32} {line_part:>9} {percent(counts['line_hit'], counts['line_total']):4.0f}%"
                     f" {branch_part:>9} {percent(counts['branch_hit'], counts['branch_total']):4.0f}%")
    lines.append(f"{full} more files fully covered, holes listed in {args.out}.holes")

    # Exclusions
    lines.append("")
    lines.append(f"excluded points: {excluded_count['line']} line ({excluded_count['line_hit']} hit), "
                 f"{excluded_count['branch']} branch ({excluded_count['branch_hit']} hit)")
    for rule in rules:
        if rule["used"] == 0:
            lines.append(f"  unused exclusion: {rule['file']} | {rule['match']}")
            failures.append(f"exclusion {rule['file']} | {rule['match']} matches nothing")

    # Cover points
    lines.append("")
    expected = read_cover_points(args.cover_points)
    hit_points = 0
    for module, name in expected:
        count = user.get((module, name), 0)
        if count > 0:
            hit_points += 1
            lines.append(f"  cover {name:28} {count:10d}  {module}")
        elif f"cover {name}" in accepted:
            lines.append(f"  cover {name:28} {'missed':>10}  {module} (known: {accepted[f'cover {name}']})")
        else:
            lines.append(f"  cover {name:28} {'MISSED':>10}  {module}")
            failures.append(f"cover point {name} missed")

    # Summary
    line_percent = percent(totals["line"]["hit"], totals["line"]["total"])
    branch_percent = percent(totals["branch"]["hit"], totals["branch"]["total"])
    lines.append("")
    lines.append(f"line coverage:   {line_percent:.1f}% ({totals['line']['hit']}/{totals['line']['total']})")
    lines.append(f"branch coverage: {branch_percent:.1f}% ({totals['branch']['hit']}/{totals['branch']['total']})")
    lines.append(f"cover points:    {hit_points}/{len(expected)} hit")
    for kind, value in (("line", line_percent), ("branch", branch_percent)):
        if value < TARGET:
            if kind in accepted:
                lines.append(f"known shortfall: {kind} {value:.1f}% ({accepted[kind]})")
            else:
                failures.append(f"{kind} coverage {value:.1f}% below {TARGET:.0f}%")
    if totals["line"]["total"] == 0 or not expected:
        failures.append("no RTL coverage points found")

    # Holes, for the annotation
    with open(args.out + ".holes", "w") as holes:
        for file in sorted(misses):
            for miss in misses[file]:
                holes.write(f"{file}:{miss}\n")

    for failure in failures:
        lines.append(f"FAIL: coverage {failure}")
    if not failures:
        lines.append("PASS: coverage")
    report = "\n".join(lines) + "\n"
    Path(args.out).write_text(report)
    print(report, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
