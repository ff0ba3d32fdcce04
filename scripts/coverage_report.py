#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line and branch coverage gate per RTL file
# =============================================================================
#
# Reads a coverage file merged by verilator_coverage and prints line, branch
# and cover point figures for every RTL file. Exits 1 when a gated file holds
# logic that no test reached, when lines or branches of the gated files fall
# below the gate, or when a cover point was never hit.

import argparse
import fnmatch
import glob
import re
import sys

KINDS = ("file", "line", "cover")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_points(path):
    """Coverage points as (fields, count), fields keyed by letter."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = {kind: [] for kind in KINDS}
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            if len(words) < 3 or words[0] not in KINDS:
                errors.append(f"{path}:{number}: want KIND PATTERN REASON, KIND one of {', '.join(KINDS)}")
                continue
            exclusions[words[0]].append(words[1])
    return exclusions, errors


def holds_logic(path):
    """True when a file has processes, the only code that carries line points."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    return re.search(r"\b(always|always_ff|always_comb|always_latch)\b", text) is not None


# -----------------------------------------------------------------------------
# Exclusion rules
# -----------------------------------------------------------------------------
def file_excluded(path, exclusions):
    return any(fnmatch.fnmatch(path, pattern) for pattern in exclusions["file"])


def line_excluded(path, line, exclusions):
    for pattern in exclusions["line"]:
        name, _, lines = pattern.rpartition(":")
        first, _, last = lines.partition("-")
        if fnmatch.fnmatch(path, name) and int(first) <= line <= int(last or first):
            return True
    return False


def span_lines(fields):
    lines = set()
    for part in fields.get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage gate over the RTL files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--gate", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("coverage", help="coverage file merged by verilator_coverage")
    args = parser.parse_args()

    exclusions, errors = read_exclusions(args.exclusions)
    if errors:
        print("\n".join(errors))
        return 1

    # Points merged over instances, parameter sets and runs
    lines = {}
    branches = {}
    covers = {}
    for fields, count in read_points(args.coverage):
        path = fields.get("f", "")
        page = fields.get("page", "")
        if page.startswith("v_user"):
            name = f"{fields.get('h', '')}.{fields.get('o', '')} ({path}:{fields.get('l', '')})"
            covers[name] = covers.get(name, 0) + count
            continue
        if not path.startswith(args.rtl + "/"):
            continue
        if line_excluded(path, int(fields.get("l", 0)), exclusions):
            continue
        for line in span_lines(fields):
            if not line_excluded(path, line, exclusions):
                key = (path, line)
                lines[key] = lines.get(key, 0) + count
        if fields.get("t") == "branch":
            key = (path, fields.get("l"), fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, 0) + count

    # Per file
    rtl_files = sorted(glob.glob(f"{args.rtl}/**/*.sv", recursive=True))
    totals = [0, 0, 0, 0]
    unreached = []
    print(f"{'file':56} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for path in rtl_files:
        if file_excluded(path, exclusions):
            continue
        line_counts = [count for (name, _), count in lines.items() if name == path]
        branch_counts = [count for (name, *_), count in branches.items() if name == path]
        line_hit = sum(1 for count in line_counts if count)
        branch_hit = sum(1 for count in branch_counts if count)
        if not line_counts and not branch_counts:
            if holds_logic(path):
                unreached.append(path)
                print(f"{path:56} {'reached by no test':>41}")
            continue
        totals[0] += line_hit
        totals[1] += len(line_counts)
        totals[2] += branch_hit
        totals[3] += len(branch_counts)
        print(f"{path:56} {line_hit:6}/{len(line_counts):<6} {percent(line_hit, len(line_counts))} "
              f"{branch_hit:6}/{len(branch_counts):<6} {percent(branch_hit, len(branch_counts))}")
    print(f"{'total':56} {totals[0]:6}/{totals[1]:<6} {percent(totals[0], totals[1])} "
          f"{totals[2]:6}/{totals[3]:<6} {percent(totals[2], totals[3])}")

    # Cover points
    missed = sorted(name for name, count in covers.items()
                    if not count and not any(fnmatch.fnmatch(name, f"*{pattern}*") for pattern in exclusions["cover"]))
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit or excluded")
    for name in missed:
        print(f"cover point never hit: {name}")

    # Gate
    failed = False
    if unreached:
        print(f"coverage: {len(unreached)} gated files with logic that no test reached")
        failed = True
    for label, hit, total in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if not total or 100.0 * hit / total < args.gate:
            print(f"coverage: {label} below the gate of {args.gate:g} %")
            failed = True
    if missed:
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
