#!/usr/bin/env python3
"""Run the mutant table: each fault on a copy of the tree, against its test."""
import argparse
import concurrent.futures
import csv
import importlib.util
import json
import re
import shutil
import subprocess
import sys
import tomllib
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutate  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "status"]
COPIED = ["rtl", "dv"]
UNIT_TIMEOUT = 900
MAX_WAIVED = 2

# Statuses that a row can carry in the table before a run
WAIVED = "waived"
EQUIVALENT = "equivalent"


@dataclass
class Outcome:
    status: str
    note: str = ""


# TABLE

def read_table(path):
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t",
                                quoting=csv.QUOTE_NONE)
        if reader.fieldnames != COLUMNS:
            raise SystemExit(f"mutants: {path} must have the columns "
                             + " ".join(COLUMNS))
        rows = [dict(row) for row in reader]
    for row in rows:
        row["status"] = row["status"] or ""
    return rows


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                quoting=csv.QUOTE_NONE, escapechar=None,
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def status_word(row):
    return row["status"].split(":", 1)[0].strip()


def excused(row):
    """A waiver or an equivalence proof, with its reason."""
    return status_word(row) in (WAIVED, EQUIVALENT)


# TEST SELECTION

def parse_test(test):
    """unit/<name>:<module>.<test> runs on a unit bench, <module>.<test>
    on the top-level list."""
    if ":" in test:
        bench, name = test.split(":", 1)
        if not bench.startswith("unit/"):
            raise ValueError(f"cannot read test {test!r}")
        return bench[len("unit/"):], name
    return None, test


def unit_table(tree, bench, module, timeout):
    """A one-job test list for a unit bench, unless the copied list has one."""
    files = f"dv/unit/{bench}/files.f"
    listed = tree / "dv" / "tests" / "tests.toml"
    if listed.is_file():
        with open(listed, "rb") as handle:
            for job in tomllib.load(handle).get("job", []):
                if job.get("files") == files and job.get("module") == module:
                    return listed
    top = tree / "dv" / "unit" / bench / f"tb_{bench}.sv"
    if not top.is_file():
        raise ValueError(f"unit bench {bench} has no tb_{bench}.sv")
    table = tree / "mutant_tests.toml"
    table.write_text(
        "[[job]]\n"
        f'module = "{module}"\n'
        f'files = "{files}"\n'
        f'toplevel = "tb_{bench}"\n'
        f'name = "{bench}"\n'
        f"timeout = {timeout}\n")
    return table


# TREE COPIES

def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build",
                                    "results.xml")
    for folder in COPIED:
        shutil.copytree(REPO / folder, destination / folder, ignore=ignore)


def line_matches(row, tree=REPO):
    path = tree / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    return 0 <= index < len(lines) and lines[index] == row["old"]


def apply_row(tree, row):
    """Put the new text on the line, in the copy only."""
    if not line_matches(row, tree):
        return False
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    lines[int(row["line"]) - 1] = row["new"]
    path.write_text("\n".join(lines))
    return True


# BUILD CHECK
# The simulator compiles and runs in one step and its messages stay out of
# this script, so a mutant is elaborated with slang first. A mutant that
# fails here is a build error, never a kill.

def load_runner(tree):
    spec = importlib.util.spec_from_file_location(
        "mutant_runner", tree / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    return runner


def build_check(tree, table, test, folder):
    runner = load_runner(tree)
    jobs = runner.load_jobs(table)
    selected = runner.select_jobs(jobs, [test])
    for job, _ in selected:
        flat = []
        runner.flatten_filelist(job.filelists[0], tree, flat, frozenset())
        for extra in job.filelists[1:]:
            runner.flatten_filelist(extra, tree, flat, frozenset())
        listing = folder / f"build_{job.label}.f"
        listing.write_text("\n".join(flat) + "\n")
        command = ["slang", "--top", job.toplevel, "--error-limit=1", "-f",
                   str(listing)]
        command += [f"-D{key}={value}" for key, value in job.defines.items()]
        command += [f"-G{key}={value}"
                    for key, value in job.parameters.items()]
        log = folder / f"build_{job.label}.log"
        with open(log, "w") as handle:
            status = subprocess.run(command, stdout=handle,
                                    stderr=subprocess.STDOUT).returncode
        if status != 0:
            return f"elaboration failed, see {log}"
    return None


# EQUIVALENCE PROOF
# A row marked equivalent is proved again on every run. The net that the
# mutated line drives is left unmatched and every other net is matched by
# name, which is stricter than comparing the outputs alone.

def design_sources(tree, unit):
    runner = load_runner(tree)
    sources = [str(tree / "rtl" / "pkg" / "ak_pkg.sv")]
    for listing in ("rtl/common.f", "rtl/if/if.f", f"rtl/{unit}/{unit}.f"):
        runner.flatten_filelist(tree / listing, tree, sources, frozenset())
    return [source for source in sources
            if not source.endswith(("_chk.sv", "_bind.sv"))]


def driven_net(row):
    target = mutate.target_of(mutate.masked(mutate.split_comment(
        row["old"])[0]))
    if target is None:
        return None
    return re.split(r"[\s\[.]", target.strip(), maxsplit=1)[0]


def prove(row, tree, folder, jobs):
    """Prove the copy equal to itself with the old line put back."""
    mutated = tree / row["file"]
    lines = mutated.read_text().split("\n")
    lines[int(row["line"]) - 1] = row["old"]
    original = folder / "gold" / mutated.name
    original.parent.mkdir(exist_ok=True)
    original.write_text("\n".join(lines))

    module = re.search(r"^\s*module\s+(\w+)", original.read_text(),
                       re.MULTILINE)
    net = driven_net(row)
    if module is None or net is None:
        return Outcome("not-proved", "cannot find the module or the net "
                                     "that the line drives")
    module = module.group(1)
    gate = design_sources(tree, row["unit"])
    gold = [str(original) if source == str(mutated.resolve()) else source
            for source in gate]
    if gold == gate:
        return Outcome("not-proved", f"{row['file']} is not in the design "
                                     f"list of {row['unit']}")
    sections = []
    for name, files in (("gold", gold), ("gate", gate)):
        sections.append(f"[{name}]\nread_slang {' '.join(files)} "
                        f"--top {module}\nprep -top {module}\n")
    sections.append(f"[match *]\ngold-nomatch {net}\n")
    sections.append("[strategy sby]\nuse sby\ndepth 4\n"
                    "engine smtbmc bitwuzla\n")
    config = folder / f"{row['id']}.eqy"
    config.write_text("\n".join(sections))
    with open(folder / "eqy.log", "w") as log:
        status = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d",
                                 str(folder / "eqy"), str(config)],
                                cwd=folder, stdout=log,
                                stderr=subprocess.STDOUT).returncode
    if status != 0:
        return Outcome("not-proved", f"eqy exit {status}, see "
                                     f"{folder / 'eqy.log'}")
    return Outcome("survived", f"proved equivalent ({module}, {net} left "
                               "unmatched)")


# ONE RUN

def run_test(tree, row_test, arguments, folder):
    """Run one test in a copied tree. Returns (outcome, None) when the run
    cannot be judged, else (None, list of failed results)."""
    bench, test = parse_test(row_test)
    if bench is None:
        table = tree / "dv" / "tests" / "tests.toml"
    else:
        table = unit_table(tree, bench, test.split(".")[0],
                           arguments.unit_timeout)

    try:
        problem = build_check(tree, table, test, folder)
    except (SystemExit, Exception) as error:
        return Outcome("error", f"cannot read the test list: {error}"), None
    if problem:
        return Outcome("no-build", problem), None

    build_dir = folder / "test"
    command = [sys.executable, str(tree / "dv" / "run_tests.py"),
               "--build-dir", str(build_dir), "--backend", arguments.backend,
               "--seed", str(arguments.seed), "--jobs", "1",
               "--tests", test, "--table", str(table),
               "--readme", str(tree / "no-known-issues")]
    if arguments.sim_hook:
        command += ["--sim-hook", str(arguments.sim_hook)]
    with open(folder / "runner.log", "w") as log:
        subprocess.run(command, cwd=tree, stdout=log,
                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    summary = build_dir / "summary.json"
    if not summary.is_file():
        return Outcome("error", f"runner wrote no summary, see "
                                f"{folder / 'runner.log'}"), None
    results = json.loads(summary.read_text())["tests"]
    if not results:
        return Outcome("error", "runner ran no test"), None
    return None, [result for result in results if not result["passed"]]


def judge(failures):
    """A failing test kills the mutant. A time-out or a run that left no
    results does not."""
    if not failures:
        return Outcome("survived")
    for failure in failures:
        reason = failure["reason"]
        if "time-out" in reason:
            return Outcome("timeout", f"{failure['id']}: {reason}")
        if "no results" in reason or "results file" in reason \
                or reason == "skipped" or reason.startswith("runner error"):
            return Outcome("error", f"{failure['id']}: {reason}")
    first = failures[0]
    return Outcome("killed", f"{first['id']}: {first['reason']}")


def run_baseline(test, arguments):
    folder = arguments.build_dir / "baseline" / safe_name(test)
    tree = folder / "tree"
    copy_tree(tree)
    outcome, failures = run_test(tree, test, arguments, folder)
    if outcome is not None:
        return outcome
    if failures:
        return Outcome("baseline-fail",
                       f"{failures[0]['id']}: {failures[0]['reason']}")
    return Outcome("pass")


def run_row(row, arguments):
    folder = arguments.build_dir / row["id"]
    tree = folder / "tree"
    copy_tree(tree)
    if not apply_row(tree, row):
        return Outcome("gone", f"{row['file']}:{row['line']} no longer "
                               "holds the old text")
    outcome, failures = run_test(tree, row["test"], arguments, folder)
    if outcome is not None:
        return outcome
    outcome = judge(failures)
    if outcome.status == "survived" and status_word(row) == EQUIVALENT:
        return prove(row, tree, folder, arguments.jobs)
    return outcome


def safe_name(text):
    return "".join(c if c.isalnum() or c in "._-" else "_" for c in text)


# MAIN

def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--units", default="",
                        help="units to run, separated by spaces or commas")
    parser.add_argument("--ids", default="",
                        help="row ids to run, separated by spaces or commas")
    parser.add_argument("--backend", choices=["hook", "verilator"],
                        default="hook")
    parser.add_argument("--sim-hook", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--unit-timeout", type=int, default=UNIT_TIMEOUT,
                        help="seconds for a unit bench run")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the run of each test on the clean tree")
    parser.add_argument("--update", action="store_true",
                        help="write the results into the status column")
    parser.add_argument("--check", action="store_true",
                        help="only check that every selected line still "
                             "holds its old text")
    parser.add_argument("--relocate", action="store_true",
                        help="with --check, renumber a row whose old text "
                             "occurs exactly once in its file")
    return parser.parse_args()


def words(text):
    return [word for word in text.replace(",", " ").split() if word]


def select_rows(rows, arguments):
    units = set(words(arguments.units))
    ids = set(words(arguments.ids))
    return [row for row in rows
            if (not units or row["unit"] in units)
            and (not ids or row["id"] in ids)]


def check_statuses(rows):
    waived = [row["id"] for row in rows if status_word(row) == WAIVED]
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"mutants: {len(waived)} rows are waived "
                         f"({', '.join(waived)}), at most {MAX_WAIVED} may be")
    for row in rows:
        reason = row["status"].partition(":")[2].strip()
        if excused(row) and not reason:
            raise SystemExit(f"mutants: {row['id']} is {row['status']} "
                             "without a reason")


def relocate(row):
    """New line number of a row whose old text moved, when the text occurs
    exactly once in its file."""
    path = REPO / row["file"]
    if not path.is_file():
        return None
    found = [number for number, text in
             enumerate(path.read_text().split("\n"), start=1)
             if text == row["old"]]
    return found[0] if len(found) == 1 else None


def check_lines(rows, table, move):
    gone = []
    moved = 0
    for row in rows:
        if line_matches(row):
            continue
        number = relocate(row) if move else None
        if number is None:
            gone.append(row)
            print(f"gone  {row['id']} {row['file']}:{row['line']}")
        else:
            print(f"moved {row['id']} {row['file']}:{row['line']} to "
                  f"line {number}")
            row["line"] = str(number)
            moved += 1
    if moved:
        write_table(table, merge_rows(read_table(table), rows))
    print(f"{len(rows) - len(gone)} passed, {len(gone)} failed")
    return 1 if gone else 0


def merge_rows(table_rows, changed):
    by_id = {row["id"]: row for row in changed}
    return [by_id.get(row["id"], row) for row in table_rows]


def run_all(function, items, arguments):
    results = {}
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {pool.submit(function, item, arguments): key
                   for key, item in items.items()}
        for future in concurrent.futures.as_completed(futures):
            try:
                results[futures[future]] = future.result()
            except Exception as error:
                results[futures[future]] = Outcome("error", repr(error))
    return results


def report(selected, outcomes):
    """Print the table and return the ids that count as failed."""
    failed = []
    print()
    print(f"{'id':5} {'unit':8} {'class':8} {'operator':10} {'result':14} "
          "test")
    for row in selected:
        outcome = outcomes[row["id"]]
        result = outcome.status
        if outcome.status == "survived" and excused(row):
            result = status_word(row)
        elif outcome.status != "killed":
            failed.append(row["id"])
        print(f"{row['id']:5} {row['unit']:8} {row['class']:8} "
              f"{row['operator']:10} {result:14} {row['test']}")
        if outcome.note:
            print(f"      {outcome.note[:100]}")
        if outcome.status == "killed" and excused(row):
            print(f"      killed, so its {status_word(row)} note can go")
    return failed


def main():
    arguments = parse_arguments()
    rows = read_table(arguments.table)
    selected = select_rows(rows, arguments)
    if arguments.check:
        return check_lines(selected, arguments.table, arguments.relocate)
    if arguments.build_dir is None:
        raise SystemExit("mutants: --build-dir is needed for a run")
    arguments.build_dir = arguments.build_dir.resolve()
    if arguments.sim_hook is not None:
        arguments.sim_hook = arguments.sim_hook.resolve()
    if arguments.backend == "hook" and (arguments.sim_hook is None
                                        or not arguments.sim_hook.is_file()):
        raise SystemExit(f"mutants: simulator hook {arguments.sim_hook} "
                         "not found")
    check_statuses(rows)
    if not selected:
        print("mutants: no row selected")
        print("0 passed, 1 failed")
        return 1
    arguments.build_dir.mkdir(parents=True, exist_ok=True)

    # A test that fails on the clean tree cannot kill anything
    baselines = {}
    if not arguments.no_baseline:
        tests = sorted({row["test"] for row in selected if line_matches(row)})
        baselines = run_all(run_baseline, {test: test for test in tests},
                            arguments)
        for test in tests:
            print(f"baseline {test}: {baselines[test].status} "
                  f"{baselines[test].note}".rstrip(), flush=True)

    outcomes = {}
    runnable = {}
    for row in selected:
        baseline = baselines.get(row["test"])
        if baseline is not None and baseline.status != "pass":
            outcomes[row["id"]] = Outcome("baseline-fail", baseline.note)
        else:
            runnable[row["id"]] = row
    outcomes.update(run_all(run_row, runnable, arguments))

    failed = report(selected, outcomes)
    (arguments.build_dir / "results.json").write_text(json.dumps(
        [{"id": row["id"], "status": outcomes[row["id"]].status,
          "note": outcomes[row["id"]].note} for row in selected],
        indent=2) + "\n")

    if arguments.update:
        for row in selected:
            status = outcomes[row["id"]].status
            if not (excused(row) and status == "survived"):
                row["status"] = status
        write_table(arguments.table, rows)

    if failed:
        print(f"not killed: {', '.join(failed)}")
    print(f"{len(selected) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
