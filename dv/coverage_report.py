#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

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


def planned_cover_points(test_plan):
    """Names in the first column of the test plan's cover point table."""
    text = test_plan.read_text()
    section = text.split("\nCover points\n", 1)
    if len(section) < 2:
        return None
    return re.findall(r'^\s+"``([\w.\[\]]+)``"', section[1], re.MULTILINE)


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
    for path in (arguments.exclusions, arguments.test_plan, info, data):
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
    planned = planned_cover_points(arguments.test_plan)
    if not planned:
        failures.append(f"{arguments.test_plan} has no cover point table")
        planned = []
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

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
