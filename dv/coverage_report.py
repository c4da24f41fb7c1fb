#!/usr/bin/env python3
"""Merge the coverage of a coverage run and check it against its minimums."""

import argparse
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent

# Checkers, binds and the RAM macro models are not design logic
SKIPPED_SUFFIXES = ("_chk.sv", "_bind.sv")
SKIPPED_FOLDERS = ("rtl/macros/",)


def design_file(path):
    try:
        relative = Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None
    if not relative.startswith("rtl/"):
        return None
    if relative.endswith(SKIPPED_SUFFIXES) or relative.startswith(SKIPPED_FOLDERS):
        return None
    return relative


def read_exclusions(path):
    """Rows of file, line and reason; a row without a reason is an error."""
    excluded = {}
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) < 3 or not fields[2].strip() or not fields[1].strip().isdigit():
            problems.append(f"{path}:{number}: needs file, line and reason")
            continue
        excluded[(fields[0].strip(), int(fields[1]))] = fields[2].strip()
    return excluded, problems


def merge_lines(build_dir, out_dir):
    data = sorted(build_dir.rglob("coverage.dat"))
    if not data:
        return None, "no coverage.dat under the build folder"
    info = out_dir / "merged.info"
    command = ["verilator_coverage", "--write-info", str(info)] + [str(file) for file in data]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not info.exists():
        return None, f"verilator_coverage failed: {result.stderr.strip()[:400]}"
    return info, f"{len(data)} coverage files merged"


def read_info(info, excluded):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            current = design_file(text[3:])
        elif current is None:
            continue
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            key = int(line)
            if (current, key) not in excluded:
                lines[current][key] = max(lines[current].get(key, 0), int(count))
        elif text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")[:4]
            if (current, int(line)) not in excluded:
                hits = 0 if count == "-" else int(count)
                key = (int(line), block, branch)
                branches[current][key] = max(branches[current].get(key, 0), hits)
    return lines, branches


def unit_of(relative):
    parts = relative.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_lines(lines, branches, minimum):
    units = defaultdict(lambda: [0, 0, 0, 0])
    for file, points in lines.items():
        units[unit_of(file)][0] += sum(1 for count in points.values() if count)
        units[unit_of(file)][1] += len(points)
    for file, points in branches.items():
        units[unit_of(file)][2] += sum(1 for count in points.values() if count)
        units[unit_of(file)][3] += len(points)
    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        counts = units[unit]
        totals = [total + count for total, count in zip(totals, counts)]
        print(f"{unit:10} {counts[0]:6}/{counts[1]:<6} {percent(counts[0], counts[1]):5.1f}%"
              f" {counts[2]:6}/{counts[3]:<6} {percent(counts[2], counts[3]):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'all':10} {totals[0]:6}/{totals[1]:<6} {line_percent:5.1f}%"
          f" {totals[2]:6}/{totals[3]:<6} {branch_percent:5.1f}%")
    failures = []
    if not totals[1] or not totals[3]:
        failures.append("no design lines or branches in the merged coverage")
    if line_percent < minimum:
        failures.append(f"line coverage {line_percent:.1f}% is below {minimum}%")
    if branch_percent < minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {minimum}%")
    return failures


def report_points(build_dir):
    """Union of the hit bins of every test's cover point file."""
    files = sorted(build_dir.rglob("coverage_*.xml"))
    if not files:
        return ["no cover point files under the build folder"]
    hits = {}
    for file in files:
        for element in ElementTree.parse(file).getroot().iter():
            if "bin" in element.attrib and "hits" in element.attrib:
                name = element.attrib["abs_name"]
                hits[name] = hits.get(name, 0) + int(element.attrib["hits"])
    missed = sorted(name for name, count in hits.items() if count == 0)
    print(f"cover points: {len(hits) - len(missed)} of {len(hits)} bins hit in {len(files)} files")
    for name in missed:
        print(f"  never hit: {name}")
    return [f"{len(missed)} cover point bins never hit"] if missed else []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    arguments = parser.parse_args()

    excluded, failures = read_exclusions(arguments.exclusions)
    info, message = merge_lines(arguments.build_dir, arguments.build_dir)
    print(f"coverage: {message}")
    if info is None:
        failures.append(message)
    else:
        lines, branches = read_info(info, excluded)
        print(f"coverage: {len(excluded)} lines excluded")
        failures += report_lines(lines, branches, arguments.minimum)
    failures += report_points(arguments.build_dir)
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
