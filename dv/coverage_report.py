#!/usr/bin/env python3
import argparse
import csv
import json
import re
import sys
from collections import defaultdict
from pathlib import Path
from xml.etree import ElementTree

from cocotb_coverage.coverage import merge_coverage

REPO = Path(__file__).resolve().parents[1]
DESIGN_LISTS = ("rtl/ak_dcoh_1h.f", "rtl/ak_dcoh_2h.f")
LCOV_RECORDS = ("TN:", "SF:", "DA:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:",
                "FN:", "FNDA:", "FNF:", "FNH:", "end_of_record")


def design_file(path):
    """Path inside rtl/ of a design file, or None for checkers, binds, macro
    models and anything outside rtl/."""
    try:
        relative = Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None
    if not relative.startswith("rtl/") or relative.startswith("rtl/macros/"):
        return None
    if relative.endswith(("_chk.sv", "_bind.sv")):
        return None
    return relative


def listed_design_files():
    """Design files of either top that hold a procedural block. Verilator
    puts no line or branch point on a continuous assignment, so files of
    assignments and instances alone have no data."""
    sys.path.insert(0, str(REPO / "dv"))
    from run_tests import flatten_filelist

    files = set()
    for filelist in DESIGN_LISTS:
        for word in flatten_filelist(REPO / filelist, REPO, [], frozenset()):
            if not word.startswith(("+", "-")) and design_file(word) and \
                    re.search(r"^\s*always", Path(word).read_text(), re.MULTILINE):
                files.add(design_file(word))
    return files


def read_exclusions(path):
    excluded = {}
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = [part.strip() for part in text.split("\t")]
        if len(fields) != 3 or not fields[1].isdigit() or not fields[2]:
            problems.append(f"{path}:{number}: needs file, line and reason")
        elif not (REPO / fields[0]).is_file():
            problems.append(f"{path}:{number}: {fields[0]} does not exist")
        else:
            excluded[(fields[0], int(fields[1]))] = fields[2]
    return excluded, problems


def read_info(info, excluded):
    """Line and branch counts of the design files in an lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    problems = []
    current = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        if not text.startswith(LCOV_RECORDS):
            problems.append(f"{info}:{number}: cannot read {text[:60]!r}")
        elif text.startswith("SF:"):
            current = design_file(text[3:])
        elif current and text.startswith(("DA:", "BRDA:")):
            fields = text.split(":", 1)[1].split(",")
            line = int(fields[0])
            if (current, line) in excluded:
                continue
            if text.startswith("DA:"):
                lines[current][line] = max(lines[current].get(line, 0), int(fields[1]))
            else:
                key = (line, fields[1], fields[2])
                count = 0 if fields[3] == "-" else int(fields[3])
                branches[current][key] = max(branches[current].get(key, 0), count)
    return lines, branches, problems


def read_cover_points(data):
    """Hits of every covergroup bin (group.point.bin) and cover property
    (module.label) of the files in dv/cover, in the merged coverage data.
    The checkers' own cover properties are not test plan points."""
    hits = defaultdict(int)
    problems = []
    for number, text in enumerate(data.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            problems.append(f"{data}:{number}: cannot read {text[:60]!r}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        page = fields.get("page", "")
        try:
            in_plan = Path(fields.get("f", "")).resolve().is_relative_to(REPO / "dv" / "cover")
        except OSError:
            in_plan = False
        if not in_plan:
            continue
        if page.startswith("v_covergroup/"):
            hits[fields["h"]] += int(match.group(2))
        elif page.startswith("v_user/"):
            hits[f"{page[7:]}.{fields['o']}"] += int(match.group(2))
    return hits, problems


def plan_tables(test_plan):
    """Rows of the csv tables in the test plan's Cover points section, by
    their header line, with the literal quotes taken off every cell."""
    section = test_plan.read_text().split("\nCover points\n", 1)
    tables = {}
    for table in section[1].split(".. csv-table::")[1:] if len(section) == 2 else []:
        header = re.search(r":header:\s*(.*)", table).group(1)
        rows = re.findall(r'^\s+(".*")\s*$', table, re.MULTILINE)
        tables[header] = [[cell.strip("`") for cell in next(csv.reader([row], skipinitialspace=True))]
                          for row in rows]
    return tables


def read_sampled_points(summary, merged):
    """Bins and hits of the testbench's cocotb-coverage points, merged over
    the exports of every top-level job of the run."""
    problems = []
    exports = json.loads(summary.read_text()).get("cover_exports", [])
    for name in exports:
        try:
            ElementTree.parse(name)
        except (OSError, ElementTree.ParseError) as error:
            problems.append(f"cover point export {name} is missing or unreadable ({error})")
    if problems or not exports:
        return {}, problems or [f"{summary} names no cover point export"]
    merge_coverage(lambda text: None, str(merged), *exports)
    points = {}
    for point in ElementTree.parse(merged).getroot().iter():
        if "at_least" in point.attrib:
            points[point.get("abs_name")] = {item.get("bin"): int(item.get("hits"))
                                             for item in point if "hits" in item.attrib}
    return points, problems


def report_sampled_points(points, unreachable):
    failures = []
    for name, bins in sorted(points.items()):
        hit = sum(1 for count in bins.values() if count)
        print(f"  {name:28} {hit:3} of {len(bins):3} bins hit {percent(hit, len(bins)):6.1f}%")
        for label, count in bins.items():
            if not count and (name, label) not in unreachable:
                failures.append(f"sampled bin {name} {label} never hit")
            elif count and (name, label) in unreachable:
                failures.append(f"sampled bin {name} {label} was hit, the test plan says it cannot be")
    known = {(name, label) for name, bins in points.items() for label in bins}
    failures += [f"unreachable bin {name} {label} of the test plan is not in the data"
                 for name, label in sorted(set(unreachable) - known)]
    total = len(known)
    hit = sum(1 for bins in points.values() for count in bins.values() if count)
    excused = sum(1 for name, label in unreachable if points.get(name, {}).get(label) == 0)
    print(f"sampled points: {hit} of {total} bins hit ({percent(hit, total):.1f}%), "
          f"{excused} unreachable, {percent(hit, total - excused):.1f}% of the reachable bins")
    return failures


def unit_of(relative):
    parts = relative.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report_lines(lines, branches, minimum):
    units = defaultdict(lambda: [0, 0, 0, 0])
    for file, points in lines.items():
        units[unit_of(file)][0] += sum(1 for count in points.values() if count)
        units[unit_of(file)][1] += len(points)
    for file, points in branches.items():
        units[unit_of(file)][2] += sum(1 for count in points.values() if count)
        units[unit_of(file)][3] += len(points)
    print(f"{'unit':10} {'lines':>22} {'branches':>22}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units) + ["all"]:
        counts = units[unit] if unit != "all" else totals
        print(f"{unit:10} {counts[0]:7}/{counts[1]:<7} {percent(counts[0], counts[1]):5.1f}%"
              f" {counts[2]:7}/{counts[3]:<7} {percent(counts[2], counts[3]):5.1f}%")
        if unit != "all":
            totals = [total + count for total, count in zip(totals, counts)]
    failures = []
    for name, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if percent(hit, total) < minimum:
            failures.append(f"{name} coverage {percent(hit, total):.1f}% is below {minimum}%")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check the merged coverage of a coverage run.")
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--test-plan", type=Path, required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    arguments = parser.parse_args()

    failures = []
    info = arguments.build_dir / "merged.info"
    data = arguments.build_dir / "merged.dat"
    summary = arguments.build_dir / "summary.json"
    for path in (arguments.exclusions, arguments.test_plan, info, data, summary):
        if not path.is_file():
            failures.append(f"{path} is missing")
    if failures:
        print("\n".join(f"coverage: FAIL {failure}" for failure in failures))
        return 1

    excluded, problems = read_exclusions(arguments.exclusions)
    failures += problems
    lines, branches, problems = read_info(info, excluded)
    failures += problems
    missing = sorted(listed_design_files() - set(lines))
    failures += [f"{file} has no line coverage" for file in missing]
    print(f"coverage: {len(lines)} design files, {len(excluded)} lines excluded")
    failures += report_lines(lines, branches, arguments.minimum)

    hits, problems = read_cover_points(data)
    failures += problems
    tables = plan_tables(arguments.test_plan)
    planned = [row[0] for row in tables.get('"Cover point", "Bins"', [])]
    unreachable = {}
    for row in tables.get('"Sampled point", "Bin", "Why it is never hit"', []):
        if len(row) != 3 or not row[2]:
            failures.append(f"unreachable bin row {row} needs a point, a bin and a reason")
        else:
            unreachable[(row[0], row[1])] = row[2]
    if not planned:
        failures.append(f"{arguments.test_plan} has no cover point table")
    for name in planned:
        bins = {point: count for point, count in hits.items()
                if point == name or point.startswith(name + ".")}
        hit = sum(1 for count in bins.values() if count)
        print(f"  {name:28} {hit:3} of {len(bins):3} bins hit")
        if not bins:
            failures.append(f"cover point {name} is not in the coverage data")
        failures += [f"cover point bin {point} never hit"
                     for point, count in sorted(bins.items()) if not count]
    unplanned = sorted(point for point in hits
                       if not any(point == name or point.startswith(name + ".")
                                  for name in planned))
    failures += [f"cover point bin {point} is not in the test plan" for point in unplanned]
    print(f"cover points: {sum(1 for count in hits.values() if count)} of {len(hits)} bins hit")

    points, problems = read_sampled_points(summary, arguments.build_dir / "sampled.xml")
    failures += problems
    failures += report_sampled_points(points, unreachable)

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
