#!/usr/bin/env python3
"""Line, branch and cover-point report from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_points(path):
    """Yield one dictionary per coverage point."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            yield fields


def span_lines(span):
    lines = set()
    for item in filter(None, span.split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def function_lines(path, name):
    """Lines of a function or task, found by name so that edits above it do not matter."""
    start = re.compile(r"^\s*(function|task)\b.*\b" + re.escape(name) + r"\b")
    end = re.compile(r"^\s*end(function|task)\b")
    first = None
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            if first is None and start.match(text):
                first = number
            elif first is not None and end.match(text):
                return first, number
    raise SystemExit(f"exclusions: no function {name} in {path}")


class Exclusions:
    """Entries of 'location kind reason': a folder, a file, file:line, file:first-last or
    file@function."""

    def __init__(self, path):
        self.entries = []
        self.used = collections.defaultdict(set)
        with open(path, encoding="utf-8") as table:
            for number, text in enumerate(table, 1):
                text = text.strip()
                if not text or text.startswith("#"):
                    continue
                words = text.split(None, 2)
                if len(words) < 3:
                    raise SystemExit(f"{path}:{number}: an exclusion needs a location, a kind "
                                     "and a reason")
                location, kind, reason = words
                if "@" in location:
                    file_name, _, name = location.partition("@")
                    first, last = function_lines(file_name, name)
                else:
                    file_name, _, lines = location.partition(":")
                    first, _, last = lines.partition("-")
                    first = int(first) if first else 0
                    last = int(last) if last else (first if first else 1 << 30)
                self.entries.append((file_name, first, last, kind, reason, location))

    def match(self, file_name, line, kind):
        for entry in self.entries:
            path, first, last, entry_kind, _, location = entry
            if path.endswith("/"):
                if not file_name.startswith(path):
                    continue
            elif file_name != path:
                continue
            if not first <= line <= last:
                continue
            if entry_kind not in ("all", kind) and not (entry_kind == "branch" and kind in ARMS):
                continue
            self.used[location].add((file_name, line, kind))
            return True
        return False


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = None
    for number in numbers + [None]:
        if start is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            parts.append(str(start) if start == previous else f"{start}-{previous}")
        start = previous = number
    return ", ".join(parts)


def read_runs(path):
    runs = []
    if path:
        with open(path, encoding="utf-8") as table:
            for text in table:
                words = text.split()
                if len(words) >= 3:
                    runs.append(words[:3])
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--runs", help="file of 'name status seconds' rows")
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    exclusions = Exclusions(args.exclusions)
    branches = collections.Counter()
    branch_seen = set()
    line_hits = collections.defaultdict(int)
    covers = collections.defaultdict(lambda: collections.Counter())
    excluded = collections.Counter()

    for point in parse_points(args.coverage):
        file_name = point.get("f", "")
        kind = point.get("o", "")
        if point.get("t") == "user":
            label = kind or point.get("page", "")
            covers[(file_name, label)][point.get("h", "")] += point["count"]
            continue
        if point.get("t") not in ("line", "branch") or not file_name.startswith(args.root):
            continue
        line = int(point.get("l", 0))
        if kind in ARMS:
            key = (file_name, line, point.get("n", ""), kind)
            if exclusions.match(file_name, line, kind):
                excluded["branch"] += 1
            else:
                branch_seen.add(key)
                branches[key] += point["count"]
        for number in span_lines(point.get("S", "")):
            if exclusions.match(file_name, number, "line"):
                continue
            line_hits[(file_name, number)] += point["count"]

    files = sorted({key[0] for key in line_hits} | {key[0] for key in branch_seen})
    per_file = {}
    for file_name in files:
        lines = [key for key in line_hits if key[0] == file_name]
        arms = [key for key in branch_seen if key[0] == file_name]
        per_file[file_name] = (
            len(lines), sum(1 for key in lines if line_hits[key] > 0),
            len(arms), sum(1 for key in arms if branches[key] > 0))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = []
    out.append("Coverage report")
    out.append("===============")
    out.append("")

    out.append("Runs")
    out.append("----")
    runs = read_runs(args.runs)
    failed = [run for run in runs if run[1] != "PASS"]
    for name, status, seconds in runs:
        out.append(f"{status:5} {seconds:>6} s  {name}")
    out.append(f"{len(runs) - len(failed)} passed, {len(failed)} failed")
    out.append("")

    out.append("Coverage per file")
    out.append("-----------------")
    out.append(f"{'file':44} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for file_name in files:
        lines, lines_hit, arms, arms_hit = per_file[file_name]
        out.append(f"{file_name:44} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):6.1f} "
                   f"{arms_hit:>6}/{arms:<6} {percent(arms_hit, arms):6.1f}")
    out.append("")

    total_lines = sum(value[0] for value in per_file.values())
    total_lines_hit = sum(value[1] for value in per_file.values())
    total_arms = sum(value[2] for value in per_file.values())
    total_arms_hit = sum(value[3] for value in per_file.values())
    line_percent = percent(total_lines_hit, total_lines)
    branch_percent = percent(total_arms_hit, total_arms)
    out.append("Totals")
    out.append("------")
    out.append(f"lines     {total_lines_hit}/{total_lines} {line_percent:.1f}%")
    out.append(f"branches  {total_arms_hit}/{total_arms} {branch_percent:.1f}%")
    out.append(f"minimum   {args.minimum:.1f}%")
    out.append("")

    out.append("Uncovered lines and branches")
    out.append("----------------------------")
    for file_name in files:
        missed_lines = [key[1] for key in line_hits if key[0] == file_name and line_hits[key] == 0]
        missed_arms = sorted((key[1], key[3]) for key in branch_seen
                             if key[0] == file_name and branches[key] == 0)
        if not missed_lines and not missed_arms:
            continue
        out.append(file_name)
        if missed_lines:
            out.append(f"  lines: {ranges(missed_lines)}")
        if missed_arms:
            out.append("  branches: " + ", ".join(f"{line} {arm}" for line, arm in missed_arms))
    out.append("")

    out.append("Exclusions")
    out.append("----------")
    for _, _, _, kind, reason, location in exclusions.entries:
        out.append(f"{location} ({kind}, {len(exclusions.used[location])} lines and arms): {reason}")
    out.append("")

    out.append("Cover points")
    out.append("------------")
    unreached = 0
    for (file_name, label), counts in sorted(covers.items()):
        hit = sum(1 for count in counts.values() if count > 0)
        if hit == 0:
            unreached += 1
        status = "reached" if hit else "UNREACHED"
        out.append(f"{status:9} {label:32} {hit:>3}/{len(counts):<3} hierarchies "
                   f"{sum(counts.values()):>9} hits  {file_name}")
    out.append(f"{len(covers) - unreached} of {len(covers)} cover points reached")
    out.append("")

    print("\n".join(out))

    verdict = []
    if line_percent < args.minimum:
        verdict.append(f"line coverage {line_percent:.1f}% is below {args.minimum:.1f}%")
    if branch_percent < args.minimum:
        verdict.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum:.1f}%")
    if failed:
        verdict.append(f"{len(failed)} runs failed")
    if not runs:
        verdict.append("no run results")
    for message in verdict:
        print(f"coverage: {message}", file=sys.stderr)
    return 1 if verdict else 0


if __name__ == "__main__":
    sys.exit(main())
