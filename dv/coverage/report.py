#!/usr/bin/env python3
"""Coverage report: merged line, branch and cover-point figures of the RTL."""

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage files or folders of them")
    parser.add_argument("--root", default=".", help="project root")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--min", type=float, default=90.0, help="required percentage")
    parser.add_argument("--design", default="rtl/", help="path prefix of the design sources")
    parser.add_argument("--unique", metavar="FILE",
                        help="also write, for each coverage file, the points that no other reaches")
    parser.add_argument("--choose", metavar="FILE",
                        help="also write a CI tier: runs of --candidates that reach every point")
    parser.add_argument("--candidates", default="build/dv/pt_llc_cov/coverage",
                        help="folder of the top-level runs that --choose picks from")
    parser.add_argument("--tier", default="dv/tests/tier",
                        help="current tier, whose target, harness and mutants runs --choose keeps")
    parser.add_argument("--reach", type=int, default=2,
                        help="runs that --choose makes reach each cover point, where that many do")
    parser.add_argument("--costs", action="append", default=[], metavar="LOG",
                        help="runner logs that give each run's CPU seconds, for --choose")
    return parser.parse_args()


def read_table(path):
    """Rows of a tab-separated file, without comments and blank lines."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field for field in line.split("\t") if field != ""]
            rows.append((number, fields))
    return rows


def data_files(paths):
    files = []
    for path in paths:
        if os.path.isdir(path):
            files += sorted(glob.glob(os.path.join(path, "*.dat")))
        elif os.path.isfile(path):
            files.append(path)
        else:
            sys.exit(f"coverage: no data at {path}")
    if not files:
        sys.exit("coverage: no coverage files found")
    return files


def parse_point(line):
    """Fields of one 'C' line of a Verilator coverage file, and its count."""
    match = re.match(r"^C '(.*)' (\d+)$", line)
    if not match:
        return None, 0
    fields = {}
    for item in match.group(1).split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, int(match.group(2))


def merge(files, design):
    """Sum the counts of each point over files and instances, and keep the points each file hit."""
    points = defaultdict(int)
    user = defaultdict(int)
    kinds = {}
    spans = {}
    hits = defaultdict(set)
    unparsed = 0
    for path in files:
        with open(path, errors="replace") as handle:
            for line in handle:
                if not line.startswith("C "):
                    continue
                fields, count = parse_point(line.rstrip("\n"))
                if fields is None:
                    unparsed += 1
                    continue
                kind = fields.get("t", "")
                if kind == "user":
                    user[fields.get("o", "?")] += count
                    if count:
                        hits[path].add(("cover", fields.get("o", "?")))
                    continue
                source = os.path.normpath(fields.get("f", ""))
                if not source.startswith(design):
                    continue
                key = (source, int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))
                points[key] += count
                kinds[key] = kind
                spans[key] = span_lines(fields.get("S", ""), key[1])
                if count:
                    hits[path].add(("point", key))
    return points, kinds, spans, user, hits, unparsed


def span_lines(text, default):
    """Source lines of a point: its S field ("12", "4-6,9"), or its own line."""
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            if first.isdigit() and last.isdigit():
                lines.update(range(int(first), int(last) + 1))
        elif part.isdigit():
            lines.add(int(part))
    return lines or {default}


def sim_only_lines(path):
    """Lines inside `ifndef SYNTHESIS, or in the `else of `ifdef SYNTHESIS."""
    lines = set()
    stack = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
            if directive:
                word, name = directive.groups()
                if word in ("ifdef", "ifndef"):
                    stack.append((word, name == "SYNTHESIS", False))
                elif word == "else" and stack:
                    kind, synth, _ = stack[-1]
                    stack[-1] = (kind, synth, True)
                elif word == "elsif" and stack:
                    stack[-1] = ("ifdef", name == "SYNTHESIS", False)
                elif word == "endif" and stack:
                    stack.pop()
                continue
            for kind, synth, in_else in stack:
                if synth and ((kind == "ifndef") != in_else):
                    lines.add(number)
                    break
    return lines


class Exclusions:
    def __init__(self, path, root):
        self.rules = []
        self.root = root
        self.sim_only = {}
        self.text = {}
        for number, fields in read_table(path):
            if len(fields) < 3:
                sys.exit(f"coverage: {path}:{number}: expected kind, pattern and reason")
            kind, pattern, reason = fields[0], fields[1], fields[2]
            if kind not in ("sim_only", "file", "line_text"):
                sys.exit(f"coverage: {path}:{number}: unknown exclusion kind '{kind}'")
            self.rules.append({"kind": kind, "pattern": pattern, "reason": reason,
                               "line": number, "lines": 0, "branches": 0})

    def source_lines(self, source):
        if source not in self.text:
            with open(os.path.join(self.root, source), errors="replace") as handle:
                self.text[source] = handle.read().split("\n")
        return self.text[source]

    def match(self, source, line):
        for rule in self.rules:
            if not fnmatch.fnmatch(source, rule["pattern"]) and rule["kind"] != "line_text":
                continue
            if rule["kind"] == "file":
                return rule
            if rule["kind"] == "sim_only":
                if source not in self.sim_only:
                    self.sim_only[source] = sim_only_lines(os.path.join(self.root, source))
                if line in self.sim_only[source]:
                    return rule
            if rule["kind"] == "line_text":
                lines = self.source_lines(source)
                if 0 < line <= len(lines) and re.search(rule["pattern"], lines[line - 1]):
                    return rule
        return None


def write_unique(path, hits, lines, branches, spans, kinds, exclusions):
    """List each file's lines, branches and cover points that no other file reaches."""
    counted = defaultdict(set)
    for source, hit in hits.items():
        for kind, key in hit:
            if kind == "cover":
                counted[source].add(("cover", key))
                continue
            if key in branches:
                counted[source].add(("branch", key))
            if kinds[key] == "line":
                for line in spans[key]:
                    if (key[0], line) in lines:
                        counted[source].add(("line", (key[0], line)))
    reached_by = defaultdict(int)
    for items in counted.values():
        for item in items:
            reached_by[item] += 1
    with open(path, "w") as handle:
        handle.write("# file, then the lines, branches and cover points that only it reaches\n")
        for source in sorted(counted):
            only = [item for item in counted[source] if reached_by[item] == 1]
            totals = [sum(1 for kind, _ in only if kind == name)
                      for name in ("line", "branch", "cover")]
            names = sorted(key for kind, key in only if kind == "cover")
            handle.write(f"{source}\t{totals[0]}\t{totals[1]}\t{totals[2]}\t{' '.join(names)}\n")


def run_items(hit, lines, branches, spans, kinds):
    """Lines, branches and cover points of the report that one coverage file reaches."""
    items = set()
    for kind, key in hit:
        if kind == "cover":
            items.add(("cover", key))
            continue
        if key in branches:
            items.add(("branch", key))
        if kinds[key] == "line":
            for line in spans[key]:
                if (key[0], line) in lines:
                    items.add(("line", (key[0], line)))
    return items


def run_costs(paths):
    """CPU seconds of each passing top-level run, keyed by test name and seed, from runner logs.
    A failed run is left out, because it may have stopped early."""
    costs = {}
    for path in paths:
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.search(r"PASS (\S+) seed (\d+) in \d+ s.*, (\d+) s of CPU", line)
                if match:
                    costs[(match.group(1), match.group(2))] = int(match.group(3))
    return costs


def choose_tier(path, files, hits, lines, branches, spans, kinds, args):
    """Write a tier that keeps the runs of the current tier that measure a target, check the
    harness or serve as mutant tests, and adds, cheapest per point first, runs until every
    point is reached twice, or once where only one run reaches it. The unit testbench runs
    always count. Longest runs come first, so that they start first."""
    candidates = os.path.normpath(args.candidates)
    run_of = {}
    for source in files:
        if os.path.dirname(os.path.normpath(source)) == candidates:
            name, _, seed = os.path.basename(source)[:-4].rpartition("_")
            run_of[source] = (name, seed)
    if not run_of:
        sys.exit(f"coverage: no runs in {candidates} to choose a tier from")
    costs = run_costs(args.costs)
    known = sorted(costs.values())
    typical = known[len(known) // 2] if known else 60
    cost = {source: costs.get(run, typical) for source, run in run_of.items()}
    items = {source: run_items(hits.get(source, set()), lines, branches, spans, kinds)
             for source in files}
    reached_by = defaultdict(int)
    for reached in items.values():
        for item in reached:
            reached_by[item] += 1
    need = {item: min(args.reach if item[0] == "cover" else 1, count)
            for item, count in reached_by.items()}
    have = defaultdict(int)
    reasons = {}
    targets = {}
    if os.path.exists(args.tier):
        for _, fields in read_table(args.tier):
            if len(fields) >= 3 and fields[2].startswith(("target", "mutants", "harness")):
                targets[(fields[0], fields[1])] = re.sub(r" \(\d+ s\)$", "", fields[2])
    chosen = []
    for source in files:
        run = run_of.get(source)
        if run is None or run in targets:
            for item in items[source]:
                have[item] += 1
        if run in targets:
            chosen.append(source)
            reasons[source] = targets[run]
    # Keep a kept run that the coverage data lacks, with no points of its own
    for run in sorted(set(targets) - set(run_of.values())):
        source = os.path.join(candidates, f"{run[0]}_{run[1]}.dat")
        print(f"coverage: no coverage file for the kept run {run[0]} {run[1]}")
        run_of[source] = run
        cost[source] = costs.get(run, typical)
        items[source] = set()
        chosen.append(source)
        reasons[source] = targets[run]
    while True:
        gain = {source: [item for item in items[source] if have[item] < need[item]]
                for source in run_of if source not in chosen}
        gain = {source: found for source, found in gain.items() if found}
        if not gain:
            break
        best = max(gain, key=lambda source: (len(gain[source]) / (cost[source] + 5), source))
        rare = sorted(key for kind, key in gain[best] if kind == "cover" and reached_by[(kind, key)] <= 2)
        point = "point" if len(gain[best]) == 1 else "points"
        reason = f"{len(gain[best])} {point} that the runs before it miss"
        if rare:
            reason = "one of at most two runs of " + " ".join(rare) + ", " + reason
        reasons[best] = reason
        chosen.append(best)
        for item in items[best]:
            have[item] += 1
    chosen.sort(key=lambda source: (-cost[source], run_of[source]))
    with open(path, "w") as handle:
        handle.write("# CI tier: test name, seed and the reason it runs, longest run first (CPU seconds\n")
        handle.write("# of the coverage run). Written by dv/coverage/report.py --choose.\n")
        for source in chosen:
            name, seed = run_of[source]
            figure = f" ({cost[source]} s)" if (name, seed) in costs else ""
            handle.write(f"{name}\t{seed}\t{reasons[source]}{figure}\n")
    total = sum(cost.values())
    kept = sum(cost[source] for source in chosen)
    print(f"coverage: tier of {len(chosen)} runs of {len(run_of)}, {kept} of {total} CPU seconds, "
          f"in {path}")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    args = parse_args()
    os.chdir(args.root)
    files = data_files(args.data)
    points, kinds, spans, user, hits, unparsed = merge(files, args.design)
    failures = []
    if unparsed:
        failures.append(f"{unparsed} unparsed lines in the coverage files")
    if not points:
        sys.exit("coverage: no design points in the coverage files")
    exclusions = Exclusions(args.exclusions, ".")
    os.makedirs(args.out, exist_ok=True)

    # Split each point into a line and, where it is a decision arm, a branch
    lines = defaultdict(int)
    branches = {}
    for key, count in points.items():
        source, line, column, comment = key
        rule = exclusions.match(source, line)
        is_branch = kinds[key] == "branch" or comment != "block"
        if rule:
            if kinds[key] == "line":
                rule["lines"] += 1
            if is_branch:
                rule["branches"] += 1
            continue
        if kinds[key] == "line":
            for covered in spans[key]:
                if exclusions.match(source, covered):
                    continue
                lines[(source, covered)] = max(lines[(source, covered)], count)
        if is_branch:
            branches[key] = count

    line_hit = sum(1 for count in lines.values() if count > 0)
    branch_hit = sum(1 for count in branches.values() if count > 0)
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))

    # Per-file figures and the holes
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        per_file[source][1] += 1
        per_file[source][0] += count > 0
    for (source, _, _, _), count in branches.items():
        per_file[source][3] += 1
        per_file[source][2] += count > 0
    with open(os.path.join(args.out, "holes.txt"), "w") as handle:
        for (source, line), count in sorted(lines.items()):
            if count == 0:
                handle.write(f"line   {source}:{line}\n")
        for (source, line, column, comment), count in sorted(branches.items()):
            if count == 0:
                handle.write(f"branch {source}:{line}:{column} {comment}\n")

    if args.unique:
        write_unique(args.unique, hits, lines, branches, spans, kinds, exclusions)
    if args.choose:
        choose_tier(args.choose, files, hits, lines, branches, spans, kinds, args)

    # Cover points
    cover_rows = read_table(args.cover_points)
    listed = {}
    waived = {}
    for number, fields in cover_rows:
        if fields[0] == "waive":
            if len(fields) < 3:
                sys.exit(f"coverage: {args.cover_points}:{number}: waive needs a name and reason")
            waived[fields[1]] = fields[2]
        else:
            if len(fields) < 2:
                sys.exit(f"coverage: {args.cover_points}:{number}: expected a name and description")
            listed[fields[0]] = fields[1]

    report = []
    report.append(f"coverage: {len(files)} coverage files merged")
    report.append("")
    report.append(f"{'file':34} {'lines':>15} {'branches':>15}")
    for source in sorted(per_file):
        lh, lt, bh, bt = per_file[source]
        report.append(f"{source:34} {lh:6}/{lt:<5} {percent(lh, lt):5.1f}% "
                      f"{bh:6}/{bt:<5} {percent(bh, bt):5.1f}%")
    report.append("")
    report.append("exclusions:")
    for rule in exclusions.rules:
        report.append(f"  {rule['kind']} {rule['pattern']}: {rule['lines']} line points, "
                      f"{rule['branches']} branch points ({rule['reason']})")
    report.append("")
    report.append("cover points:")
    hit_count = 0
    missed = []
    for name, description in listed.items():
        if name not in user:
            state = "ABSENT"
            failures.append(f"cover point {name} is not in the coverage data")
        elif user[name] > 0:
            state = "hit"
            hit_count += 1
        elif name in waived:
            state = "missed, waived"
            missed.append(name)
        else:
            state = "MISSED"
            missed.append(name)
            failures.append(f"cover point {name} missed")
        count = user.get(name, 0)
        report.append(f"  {state:15} {count:>10}  {name}: {description}")
        if name in waived and user.get(name, 0) == 0:
            report.append(f"  {'':15} {'':>10}  reason: {waived[name]}")
    for name in sorted(user):
        if name not in listed:
            failures.append(f"cover point {name} is not listed in {args.cover_points}")
    for name in waived:
        if name not in listed:
            failures.append(f"waiver for unknown cover point {name}")
    report.append("")
    report.append(f"cover points: {hit_count} of {len(listed)} hit, {len(missed)} missed "
                  f"({sum(1 for name in missed if name in waived)} waived)")
    report.append(f"lines: {line_hit} of {len(lines)} ({line_pct:.1f}%)")
    report.append(f"branches: {branch_hit} of {len(branches)} ({branch_pct:.1f}%)")
    if line_pct < args.min:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.min}%")
    if branch_pct < args.min:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.min}%")
    for failure in failures:
        report.append(f"coverage: FAIL: {failure}")
    report.append("coverage: " + ("FAILED" if failures else "passed"))
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
