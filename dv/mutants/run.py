#!/usr/bin/env python3
"""Run mutant rows, each on a copy of the tree, against the test it names."""
import argparse
import csv
import importlib.util
import json
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "status"]
EXCUSES = ("waived", "equivalent", "bounded")
MAX_WAIVED = 2
# A proof that runs past this many seconds counts as not proved.
PROOF_LIMIT = 1800


# TABLE

def read_table(path):
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        if reader.fieldnames != COLUMNS:
            raise SystemExit(f"mutants: {path} must have the columns {' '.join(COLUMNS)}")
        return [dict(row, status=row["status"] or "") for row in reader]


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def excuse(row):
    word, _, reason = row["status"].partition(":")
    return (word.strip(), reason.strip()) if word.strip() in EXCUSES else (None, "")


def holds_old(row, tree):
    lines = (tree / row["file"]).read_text().split("\n") if (tree / row["file"]).is_file() else []
    index = int(row["line"]) - 1
    return 0 <= index < len(lines) and lines[index] == row["old"]


# COPY AND BUILD

def copy_tree(tree, row=None):
    """Copy rtl/ and dv/, with the row's new text on its line."""
    shutil.rmtree(tree, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(REPO / folder, tree / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "sim_build"))
    if row is not None:
        path = tree / row["file"]
        lines = path.read_text().split("\n")
        lines[int(row["line"]) - 1] = row["new"]
        path.write_text("\n".join(lines))


def load_runner(tree):
    spec = importlib.util.spec_from_file_location("runner", tree / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    return runner


def elaborates(tree, test, folder):
    """slang on the test's file lists. The simulator builds and runs in one
    step, so a build error is told apart from a failure here."""
    runner = load_runner(tree)
    for job, _ in runner.select_jobs(runner.load_jobs(tree / "dv" / "tests" / "tests.toml"),
                                     [test]):
        files = []
        for listing in job.filelists:
            runner.flatten_filelist(listing, tree, files, frozenset())
        command = ["slang", "--top", job.toplevel, "--error-limit=1", *files]
        command += [f"-D{key}={value}" for key, value in job.defines.items()]
        command += [f"-G{key}={value}" for key, value in job.parameters.items()]
        with open(folder / "build.log", "w") as log:
            if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode:
                return False
    return True


# RUN

def run_test(tree, test, arguments, folder):
    """Result word and note for one test on one copy."""
    folder.mkdir(parents=True, exist_ok=True)
    if not elaborates(tree, test, folder):
        return "no-build", f"see {folder / 'build.log'}"
    command = [sys.executable, str(tree / "dv" / "run_tests.py"), "--build-dir",
               str(folder / "test"), "--backend", arguments.backend, "--seed",
               str(arguments.seed), "--jobs", "1", "--tests", test,
               "--readme", str(tree / "no-known-issues")]
    if arguments.sim_hook:
        command += ["--sim-hook", str(arguments.sim_hook)]
    with open(folder / "runner.log", "w") as log:
        subprocess.run(command, cwd=tree, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL)
    summary = folder / "test" / "summary.json"
    results = json.loads(summary.read_text())["tests"] if summary.is_file() else []
    if not results:
        return "error", f"no results, see {folder / 'runner.log'}"
    failures = [result for result in results if not result["passed"]]
    if not failures:
        return "survived", ""

    # A wall-clock time-out or a run without results is no kill
    for failure in failures:
        reason = failure["reason"]
        if "time-out" in reason:
            return "timeout", f"{failure['id']}: {reason}"
        if "no results" in reason or "results file" in reason or reason == "skipped":
            return "error", f"{failure['id']}: {reason}"
    return "killed", f"{failures[0]['id']}: {failures[0]['reason']}"


def prove_equivalent(row, tree, folder):
    """eqy between the unit with and without the change. The net the line
    drives is left unmatched, every other net is matched by name."""
    module = re.search(r"^\s*module\s+(\w+)", (tree / row["file"]).read_text(), re.MULTILINE)
    target = re.match(r"\s*(?:assign\s+)?(\w+)", row["old"])
    if module is None or target is None:
        return False
    gold = folder / "gold"
    copy_tree(gold)
    config = ""
    for name, root in (("gold", gold), ("gate", tree)):
        files = [str(root / "rtl" / "pkg" / "ak_pkg.sv")]
        for listing in ("rtl/common.f", "rtl/if/if.f", f"rtl/{row['unit']}/{row['unit']}.f"):
            load_runner(root).flatten_filelist(root / listing, root, files, frozenset())
        config += (f"[{name}]\nread_slang {' '.join(files)} --top {module.group(1)}\n"
                   f"prep -top {module.group(1)}\n\n")
    config += f"[match *]\ngold-nomatch {target.group(1)}\n\n"
    config += "[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n"
    (folder / "mutant.eqy").write_text(config)
    with open(folder / "eqy.log", "w") as log:
        return subprocess.run(["timeout", str(PROOF_LIMIT), "eqy", "-f", "-d", str(folder / "eqy"),
                               "mutant.eqy"],
                              cwd=folder, stdout=log, stderr=subprocess.STDOUT).returncode == 0


def prove_bound(row, folder):
    """The bound proof named in the status, run with sby."""
    proof = re.search(r"\S+\.sby", row["status"])
    if proof is None:
        return False
    path = REPO / proof.group(0)
    with open(folder / "sby.log", "w") as log:
        status = subprocess.run(["timeout", str(PROOF_LIMIT), "sby", "-f", "-d", str(folder / "sby"),
                                 path.name],
                                cwd=path.parent, stdout=log, stderr=subprocess.STDOUT).returncode
    return status == 0


def run_row(row, arguments):
    start = time.monotonic()
    folder = arguments.build_dir / row["id"]
    if not holds_old(row, REPO):
        return "gone", f"{row['file']}:{row['line']} no longer holds the old text", 0
    copy_tree(folder / "tree", row)
    result, note = run_test(folder / "tree", row["test"], arguments, folder)
    word, _ = excuse(row)
    if result == "survived" and word == "equivalent":
        result = "equivalent" if prove_equivalent(row, folder / "tree", folder) else "not-proved"
    elif result == "survived" and word == "bounded":
        result = "bounded" if prove_bound(row, folder) else "not-proved"
    elif result == "survived" and word == "waived":
        result = "waived"
    return result, note, round(time.monotonic() - start)


def run_baseline(test, arguments):
    folder = arguments.build_dir / "baseline" / re.sub(r"[^\w.-]", "_", test)
    copy_tree(folder / "tree")
    result, note = run_test(folder / "tree", test, arguments, folder)
    return {"survived": "pass", "killed": "fail"}.get(result, result), note


# CHECK AND RELOCATE

def check_lines(rows, table, relocate):
    gone = 0
    for row in rows:
        if holds_old(row, REPO):
            continue
        path = REPO / row["file"]
        found = [number for number, text in enumerate(
            path.read_text().split("\n") if path.is_file() else [], start=1) if text == row["old"]]
        if relocate and len(found) == 1:
            print(f"moved {row['id']} {row['file']}:{row['line']} to line {found[0]}")
            row["line"] = str(found[0])
        else:
            print(f"gone  {row['id']} {row['file']}:{row['line']}")
            gone += 1
    if relocate:
        write_table(table, rows)
    print(f"{len(rows) - gone} passed, {gone} failed")
    return 1 if gone else 0


# MAIN

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path)
    parser.add_argument("--table", type=Path, default=REPO / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--backend", choices=["hook", "verilator"], default="hook")
    parser.add_argument("--sim-hook", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--no-baseline", action="store_true")
    parser.add_argument("--update", action="store_true", help="write results into the table")
    parser.add_argument("--check", action="store_true", help="only compare lines with old text")
    parser.add_argument("--relocate", action="store_true", help="with --check, follow moved lines")
    arguments = parser.parse_args()

    rows = read_table(arguments.table)
    waived = [row["id"] for row in rows if excuse(row)[0] == "waived"]
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"mutants: {len(waived)} rows waived ({', '.join(waived)}), "
                         f"at most {MAX_WAIVED} may be")
    for row in rows:
        if row["status"].split(":")[0].strip() in EXCUSES and not excuse(row)[1]:
            raise SystemExit(f"mutants: {row['id']} is excused without a reason")
    units = set(arguments.units.replace(",", " ").split())
    ids = set(arguments.ids.replace(",", " ").split())
    selected = [row for row in rows if (not units or row["unit"] in units)
                and (not ids or row["id"] in ids)]
    if arguments.check:
        return check_lines(selected if not arguments.relocate else rows, arguments.table,
                           arguments.relocate)
    if not selected or arguments.build_dir is None:
        print("mutants: no row selected or no build folder\n0 passed, 1 failed")
        return 1
    if arguments.sim_hook:
        arguments.sim_hook = arguments.sim_hook.resolve()
    arguments.build_dir = arguments.build_dir.resolve()
    arguments.build_dir.mkdir(parents=True, exist_ok=True)

    # A test that fails without a mutant kills nothing
    with ThreadPoolExecutor(arguments.jobs) as pool:
        tests = sorted({row["test"] for row in selected})
        baselines = {} if arguments.no_baseline else dict(
            zip(tests, pool.map(lambda test: run_baseline(test, arguments), tests)))
        for test, (result, note) in baselines.items():
            print(f"baseline {test}: {result} {note}".rstrip(), flush=True)
        runnable = [row for row in selected if baselines.get(row["test"], ("pass",))[0] == "pass"]
        outcomes = dict(zip([row["id"] for row in runnable],
                            pool.map(lambda row: run_row(row, arguments), runnable)))

    failed = []
    print(f"\n{'id':5} {'unit':8} {'class':8} {'result':14} {'time':>6}  test")
    for row in selected:
        result, note, seconds = outcomes.get(row["id"], ("baseline-fail", "", 0))
        if result not in ("killed",) + EXCUSES:
            failed.append(row["id"])
        print(f"{row['id']:5} {row['unit']:8} {row['class']:8} {result:14} {seconds:5}s  "
              f"{row['test']}")
        if note:
            print(f"      {note[:110]}")
        if arguments.update and result not in EXCUSES:
            row["status"] = result
    (arguments.build_dir / "results.json").write_text(json.dumps(
        {row["id"]: outcomes.get(row["id"]) for row in selected}, indent=2) + "\n")
    if arguments.update:
        write_table(arguments.table, rows)
    print(f"{len(selected) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
