#!/usr/bin/env python3
"""Line, branch and cover point figures from merged Verilator coverage data."""

import argparse
import os
import re
import sys
from collections import defaultdict


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_list(path):
    """Files of a Verilator file list, with nested -f lists expanded."""
    files = []
    if not os.path.isfile(path):
        fail(f"file list {path} not found")
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                files += read_list(line[3:].strip())
            elif line.startswith("+") or line.startswith("-"):
                continue
            else:
                files.append(os.path.normpath(line))
    return files


def read_exclusions(path):
    """Excluded files and lines; every entry follows a comment that gives its reason."""
    files = set()
    lines = defaultdict(set)
    reason = None
    if not os.path.isfile(path):
        fail(f"exclusion file {path} not found")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            where = f"{path}:{number}"
            if not text.strip():
                reason = None
                continue
            if text.startswith("#"):
                reason = text[1:].strip() or None
                continue
            if reason is None:
                fail(f"{where}: exclusion without a reason on the line above")
            fields = text.split(None, 3)
            kind = fields[0]
            if kind == "list" and len(fields) == 2:
                files.update(read_list(fields[1]))
            elif kind == "file" and len(fields) == 2:
                if not os.path.isfile(fields[1]):
                    fail(f"{where}: {fields[1]} not found")
                files.add(os.path.normpath(fields[1]))
            elif kind == "line" and len(fields) >= 3:
                source = fields[1]
                expected = text.split(None, 2)[2].strip()
                if not os.path.isfile(source):
                    fail(f"{where}: {source} not found")
                with open(source) as rtl:
                    found = [n for n, body in enumerate(rtl, 1) if expected in body]
                if len(found) != 1:
                    fail(f"{where}: '{expected}' is on {len(found)} lines of {source}, not exactly one")
                lines[os.path.normpath(source)].add(found[0])
            else:
                fail(f"{where}: cannot parse '{text}'")
    return files, lines


def read_info(path):
    """Per file, line hit counts and branch hit counts from an lcov report."""
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    source = None
    if not os.path.isfile(path):
        fail(f"report {path} not found")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("TN:"):
                continue
            if text.startswith("SF:"):
                source = os.path.normpath(text[3:])
            elif text == "end_of_record":
                source = None
            elif source is None:
                fail(f"{path}:{number}: record outside a source file: '{text}'")
            elif text.startswith("DA:"):
                line_no, count = text[3:].split(",")[:2]
                line_hits[source][int(line_no)] = line_hits[source].get(int(line_no), 0) + int(count)
            elif text.startswith("BRDA:"):
                line_no, block, branch, count = text[5:].split(",", 3)
                key = (int(line_no), block, branch)
                hits = 0 if count == "-" else int(count)
                branch_hits[source][key] = branch_hits[source].get(key, 0) + hits
            elif re.match(r"(BRF|BRH|LF|LH|FNF|FNH):\d+$", text):
                continue
            else:
                fail(f"{path}:{number}: cannot parse '{text}'")
    return line_hits, branch_hits


def read_points(dat_path):
    """Hit counts of cover properties and covergroup bins in a merged data file."""
    points = defaultdict(int)
    if not os.path.isfile(dat_path):
        fail(f"data file {dat_path} not found")
    entry = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat_path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = entry.match(text)
            if not match:
                fail(f"{dat_path}:{number}: cannot parse '{text[:80]}'")
            keys = dict(
                field.split("\x02", 1) for field in match.group(1).split("\x01") if "\x02" in field
            )
            page = keys.get("page", "")
            if page.startswith("v_user/"):
                # a parameterized module's page carries its parameters after a double underscore
                module = page[len("v_user/"):].split("__")[0]
                name = f"{module}.{keys.get('o', '')}"
            elif page.startswith("v_covergroup/"):
                name = keys.get("h", "")
            else:
                continue
            points[name] += int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="file list of the shipped RTL")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--info", required=True, help="lcov report of the merged data")
    parser.add_argument("--dat", required=True, help="merged data file")
    parser.add_argument("--points", required=True, help="cover points that must be hit")
    parser.add_argument("--inputs", nargs="*", default=[], help="data files the merge took")
    parser.add_argument("--min-lines", type=float, required=True)
    parser.add_argument("--min-branches", type=float, required=True)
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    parser.add_argument("--points-not-required", action="store_true",
                        help="report cover points without failing on one with no hit")
    args = parser.parse_args()

    for path in args.inputs:
        if not os.path.isfile(path):
            fail(f"data file {path} not found")

    excluded_files, excluded_lines = read_exclusions(args.exclusions)
    shipped = [f for f in dict.fromkeys(read_list(args.rtl)) if f not in excluded_files]
    line_hits, branch_hits = read_info(args.info)

    # a shipped module with procedural code that no run compiled would silently drop out
    no_data = []
    for source in shipped:
        with open(source) as handle:
            body = handle.read()
        has_code = re.search(r"\bmodule\b", body) and re.search(r"\b(always_ff|always_comb|always)\b", body)
        if has_code and source not in line_hits:
            no_data.append(source)

    units = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for source in shipped:
        unit = source.split(os.sep)[1] if source.startswith("rtl" + os.sep) else source
        skip = excluded_lines.get(source, set())
        for line_no, count in sorted(line_hits.get(source, {}).items()):
            if line_no in skip:
                continue
            units[unit][0] += count > 0
            units[unit][1] += 1
            if count == 0:
                uncovered.append(f"{source}:{line_no}: line")
        for (line_no, block, branch), count in sorted(branch_hits.get(source, {}).items()):
            if line_no in skip:
                continue
            units[unit][2] += count > 0
            units[unit][3] += 1
            if count == 0:
                uncovered.append(f"{source}:{line_no}: branch {branch}")

    for source in excluded_lines:
        if source not in shipped:
            fail(f"exclusion names {source}, which is not shipped RTL")

    print(f"{'unit':<8} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        print(f"{unit:<8} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f}% {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'all':<8} {total[0]:>7}/{total[1]:<7} {line_pct:6.1f}% {total[2]:>7}/{total[3]:<7} "
          f"{branch_pct:6.1f}%")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(uncovered) + "\n")

    # cover points: every listed one hit, and none in the data left off the list
    points = read_points(args.dat)
    listed = []
    known_fail = []
    with open(args.points) as handle:
        for raw in handle:
            name = raw.split("#")[0].strip()
            if name:
                listed.append(name.split()[0])
                # a point of a test that runs only in make test-known-fail is reported, not required
                if name.split()[-1] == "known-fail":
                    known_fail.append(name.split()[0])
    for name in known_fail:
        state = "hit" if points.get(name, 0) > 0 else "no hit"
        print(f"  {state}, not required (its test is a known failure): {name}")
    missed = [name for name in listed if points.get(name, 0) == 0 and name not in known_fail]
    unlisted = [name for name in points if name not in listed]
    hit = sum(1 for name in listed if points.get(name, 0) > 0)
    print(f"cover points: {hit} of {len(listed)} hit")
    for name in missed:
        print(f"  no hit: {name}" if name in points else f"  not in the data: {name}")
    for name in unlisted:
        print(f"  not listed: {name}")

    status = 0
    for source in no_data:
        print(f"coverage: {source} has code but no coverage data")
        status = 1
    if line_pct < args.min_lines:
        print(f"coverage: lines {line_pct:.1f}% below {args.min_lines}%")
        status = 1
    if branch_pct < args.min_branches:
        print(f"coverage: branches {branch_pct:.1f}% below {args.min_branches}%")
        status = 1
    if unlisted:
        status = 1
    if missed and args.points_not_required:
        print(f"coverage: {len(missed)} cover points with no hit, not required by this target")
    elif missed:
        print(f"coverage: {len(missed)} cover points with no hit")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
