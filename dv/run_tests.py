#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
import tomllib
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TEST_TABLE = REPO / "dv" / "tests" / "tests.toml"

BUILD_LISTS = {
    "1h": ["rtl/ak_dcoh_1h.f", "rtl/sim.f"],
    "2h": ["rtl/ak_dcoh_2h.f", "rtl/sim.f"],
}
BUILD_TOPLEVELS = {
    "1h": "ak_dcoh_1h",
    "2h": "ak_dcoh_2h",
}
DEFAULT_TIMEOUT = 300
JOB_FIELDS = {"module", "toplevel", "build", "files", "name", "parameters",
              "defines", "timeout", "random_start"}

BUILD_LOCKS = {}
LOCKS_GUARD = threading.Lock()
ACTIVE_GROUPS = set()

KNOWN_ISSUE = re.compile(r"^\s*[-*]\s+`([^`]+)`\s*:?\s*(.*)$")
HEADING_UNDERLINE = re.compile(r"^([=\-~^\"'`#*+])\1{2,}\s*$")


@dataclass
class Job:
    module: str
    toplevel: str
    label: str
    filelists: list
    module_dir: Path
    parameters: dict = field(default_factory=dict)
    defines: dict = field(default_factory=dict)
    timeout: int = DEFAULT_TIMEOUT
    random_start: str = ""


@dataclass
class Result:
    module: str
    test: str
    label: str
    passed: bool
    reason: str = ""
    log: str = ""

    @property
    def ident(self):
        name = f"{self.module}.{self.test}" if self.test else self.module
        return f"{name}[{self.label}]"


# TEST TABLE

def load_jobs(table_path):
    with open(table_path, "rb") as handle:
        table = tomllib.load(handle)
    entries = table.get("job", [])
    if not entries:
        raise SystemExit(f"run_tests: {table_path} lists no job")

    jobs = []
    for entry in entries:
        unknown = set(entry) - JOB_FIELDS
        if unknown:
            raise SystemExit(f"run_tests: unknown fields {sorted(unknown)} "
                             f"in job {entry.get('module')}")
        module = entry["module"]
        if ("build" in entry) == ("files" in entry):
            raise SystemExit(f"run_tests: job {module} needs exactly one of "
                             "build and files")
        if "build" in entry:
            build = entry["build"]
            if build not in BUILD_LISTS:
                raise SystemExit(f"run_tests: job {module} has unknown build "
                                 f"{build}")
            filelists = [REPO / path for path in BUILD_LISTS[build]]
            toplevel = entry.get("toplevel", BUILD_TOPLEVELS[build])
            label = entry.get("name", build)
            module_dir = REPO / "dv" / "tests"
        else:
            files = REPO / entry["files"]
            filelists = [files]
            if "toplevel" not in entry:
                raise SystemExit(f"run_tests: unit job {module} needs a "
                                 "toplevel")
            toplevel = entry["toplevel"]
            label = entry.get("name", files.parent.name)
            module_dir = files.parent
        jobs.append(Job(module=module, toplevel=toplevel, label=label,
                        filelists=filelists, module_dir=module_dir,
                        parameters=entry.get("parameters", {}),
                        defines=entry.get("defines", {}),
                        timeout=int(entry.get("timeout", DEFAULT_TIMEOUT)),
                        random_start=entry.get(
                            "random_start",
                            toplevel if "build" in entry else "")))

    labels = [(job.module, job.label) for job in jobs]
    if len(labels) != len(set(labels)):
        raise SystemExit("run_tests: two jobs share a module and name")
    return jobs


def select_jobs(jobs, selection):
    """Keep the jobs named by module, module[label] or module.test."""
    if not selection:
        return [(job, None) for job in jobs]
    chosen = []
    for word in selection:
        match = re.fullmatch(r"([\w]+)(?:\.([\w]+))?(?:\[([\w\-]+)\])?", word)
        if not match:
            raise SystemExit(f"run_tests: cannot read test name {word!r}")
        module, test, label = match.groups()
        found = [job for job in jobs if job.module == module
                 and (label is None or job.label == label)]
        if not found:
            raise SystemExit(f"run_tests: no job matches {word!r}")
        chosen += [(job, test) for job in found]
    return chosen


# FILE LISTS

class FileListError(Exception):
    pass


def flatten_filelist(path, base, output, seen):
    """Expand nested -f/-F lists into absolute paths for the simulators.
    Paths in a list read by -F are relative to that list, others to base."""
    path = Path(path).resolve()
    if path in seen:
        raise FileListError(f"{path} includes itself")
    if not path.is_file():
        raise FileListError(f"file list {path} not found")
    seen = seen | {path}
    words = []
    for line in path.read_text().splitlines():
        line = re.split(r"//|#", line, maxsplit=1)[0]
        words += line.split()

    def absolute(text, relative_to):
        text = os.path.expandvars(text)
        return str((relative_to / text).resolve()) if not os.path.isabs(text) \
            else text

    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = Path(absolute(words[index + 1], base))
            nested_base = nested.parent if word == "-F" else base
            flatten_filelist(nested, nested_base, output, seen)
            index += 2
            continue
        if word.startswith("+incdir+"):
            for directory in word[len("+incdir+"):].split("+"):
                if directory:
                    output.append("+incdir+" + absolute(directory, base))
        elif word in ("-I", "-v", "-y"):
            output.append(f"{word} {absolute(words[index + 1], base)}")
            index += 1
        elif word.startswith("-I"):
            output.append("-I" + absolute(word[2:], base))
        elif word in ("-D",):
            output.append(f"-D{words[index + 1]}")
            index += 1
        elif word.startswith(("+define+", "-D", "+libext+")):
            output.append(word)
        elif word.startswith(("-", "+")):
            raise FileListError(f"{path}: option {word} is not supported "
                                "in file lists")
        else:
            output.append(absolute(word, base))
        index += 1
    return output


# KNOWN ISSUES

def read_known_issues(readme):
    """Return {test id: reason} from the README's Known issues section."""
    if readme is None or not readme.is_file():
        return {}
    lines = readme.read_text().splitlines()
    issues = {}
    inside = False
    fenced = False
    for number, line in enumerate(lines):
        if line.lstrip().startswith("```"):
            fenced = not fenced
            continue
        if fenced:
            continue
        next_line = lines[number + 1] if number + 1 < len(lines) else ""
        is_heading = line.lstrip().startswith("#") or (
            line.strip() and HEADING_UNDERLINE.match(next_line)
            and not HEADING_UNDERLINE.match(line))
        if is_heading:
            title = line.strip().lstrip("#").strip().lower()
            inside = title == "known issues"
            continue
        if inside:
            match = KNOWN_ISSUE.match(line)
            if match:
                issues[match.group(1).strip()] = match.group(2).strip()
    return issues


def known_issue(result, issues):
    """A listed id matches with or without its [label] and test name."""
    candidates = [result.ident,
                  f"{result.module}.{result.test}" if result.test else "",
                  result.module, f"{result.module}[{result.label}]"]
    for candidate in candidates:
        if candidate and candidate in issues:
            return candidate
    return None


# BACKENDS

def cocotb_environment(job, arguments, workdir, results_file, test):
    environment = dict(os.environ)
    python_path = [str(REPO / "dv"), str(REPO / "dv" / "tests")]
    if job.module_dir not in (REPO / "dv", REPO / "dv" / "tests"):
        python_path.insert(0, str(job.module_dir))
    if environment.get("PYTHONPATH"):
        python_path.append(environment["PYTHONPATH"])
    environment.update({
        "PYTHONPATH": os.pathsep.join(python_path),
        "COCOTB_TEST_MODULES": job.module,
        "COCOTB_TOPLEVEL": job.toplevel,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RANDOM_SEED": str(arguments.seed),
        "COCOTB_RESULTS_FILE": str(results_file),
        "COCOTB_ANSI_OUTPUT": "0",
        "SIM_PYTHON": sys.executable,
        "SIM_FILELIST": str(workdir / "files.f"),
        "SIM_TOPLEVEL": job.toplevel,
        "SIM_WORKDIR": str(workdir),
        "SIM_SEED": str(arguments.seed),
        "SIM_DEFINES": " ".join(f"{key}={value}"
                                for key, value in job.defines.items()),
        "SIM_PARAMETERS": " ".join(f"{key}={value}"
                                   for key, value in job.parameters.items()),
        "SIM_RANDOM_START": job.random_start,
    })
    if test:
        environment["COCOTB_TEST_FILTER"] = f"^{job.module}\\.{test}$"
    return environment


def hook_commands(job, arguments, workdir):
    return [("run", [str(arguments.sim_hook)], workdir)]


def cocotb_config(option):
    return subprocess.run([sys.executable, "-m", "cocotb_tools.config",
                           option], check=True, text=True,
                          stdout=subprocess.PIPE).stdout.strip()


def verilator_build_dir(job, arguments, flat):
    """Jobs with the same design and options share one build."""
    key = json.dumps([flat, job.toplevel, sorted(job.defines.items()),
                      sorted(job.parameters.items()), arguments.coverage])
    digest = hashlib.sha256(key.encode()).hexdigest()[:12]
    return (arguments.build_dir / "verilator" / "builds" /
            f"{job.toplevel}-{digest}").resolve()


def verilator_commands(job, arguments, workdir, object_dir):
    library_dir = cocotb_config("--lib-dir")
    share_dir = Path(cocotb_config("--share"))
    build = ["verilator", "--cc", "--exe", "--build", "-j",
             str(arguments.build_threads), "--Mdir", str(object_dir),
             "--top-module", job.toplevel, "--prefix", "Vtop", "-o", "Vtop",
             "--vpi", "--public-flat-rw", "--timing", "--assert",
             "--timescale", "1ns/1ps", "-Wno-fatal",
             "--x-assign", "unique", "--x-initial", "unique",
             "-LDFLAGS",
             f"-Wl,-rpath,{library_dir} -L{library_dir} "
             "-lcocotbvpi_verilator",
             "-f", str(workdir / "files.f")]
    if arguments.coverage:
        build += ["--coverage-line", "--coverage-user"]
    build += [f"-D{key}={value}" for key, value in job.defines.items()]
    build += [f"-G{key}={value}" for key, value in job.parameters.items()]
    build.append(str(share_dir / "lib" / "verilator" / "verilator.cpp"))

    # Random initial state, drawn from the run seed
    run = [str(object_dir / "Vtop"), "+verilator+rand+reset+2",
           f"+verilator+seed+{arguments.seed}"]
    if arguments.coverage:
        run.append(f"+verilator+coverage+file+{workdir / 'coverage.dat'}")
    return [("build", build, object_dir), ("run", run, workdir)]


def verilator_environment(environment):
    environment = dict(environment)
    environment["PYGPI_PYTHON_BIN"] = sys.executable
    environment["GPI_USERS"] = (f"{cocotb_config('--libpython')};"
                                f"{cocotb_config('--pygpi-entry-point')}")
    environment["COCOTB_TRUST_INERTIAL_WRITES"] = "1"
    return environment


# RUNNING ONE JOB

def run_command(command, environment, workdir, log, deadline):
    """Run in a process group of its own so that a time-out ends it all."""
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    log.write(" ".join(command) + "\n")
    log.flush()
    process = subprocess.Popen(command, env=environment, cwd=workdir,
                               stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL,
                               start_new_session=True)
    with LOCKS_GUARD:
        ACTIVE_GROUPS.add(process.pid)
    try:
        return process.wait(timeout=remaining)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None
    finally:
        with LOCKS_GUARD:
            ACTIVE_GROUPS.discard(process.pid)


def stop_everything(signal_number, frame):
    """Simulations run in their own process groups, which an interrupt of
    the runner would not reach."""
    with LOCKS_GUARD:
        groups = list(ACTIVE_GROUPS)
    for group in groups:
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signal_number)


def read_results(results_file, job):
    tree = ElementTree.parse(results_file)
    results = []
    for case in tree.getroot().iter("testcase"):
        name = case.get("name", "")
        failure = case.find("failure")
        error = case.find("error")
        skipped = case.find("skipped")
        if failure is not None or error is not None:
            problem = failure if failure is not None else error
            reason = (problem.get("message") or problem.get("type")
                      or "failed").splitlines()[0]
            results.append(Result(job.module, name, job.label, False, reason))
        elif skipped is not None:
            # A skipped cocotb test has not shown anything, so it fails
            results.append(Result(job.module, name, job.label, False,
                                  "skipped"))
        else:
            results.append(Result(job.module, name, job.label, True))
    return results


def run_job(job, test, arguments):
    workdir = (arguments.build_dir / arguments.backend / job.label /
               job.module).resolve()
    workdir.mkdir(parents=True, exist_ok=True)
    results_file = workdir / "results.xml"
    results_file.unlink(missing_ok=True)
    log_path = workdir / "sim.log"

    def job_failure(reason):
        return [Result(job.module, test or "", job.label, False, reason,
                       str(log_path))]

    try:
        flat = []
        for filelist in job.filelists:
            flatten_filelist(filelist, REPO, flat, frozenset())
    except FileListError as error:
        return job_failure(str(error))
    (workdir / "files.f").write_text("\n".join(flat) + "\n")

    environment = cocotb_environment(job, arguments, workdir, results_file,
                                     test)
    build_lock = None
    if arguments.backend == "verilator":
        environment = verilator_environment(environment)
        object_dir = verilator_build_dir(job, arguments, flat)
        commands = verilator_commands(job, arguments, workdir, object_dir)
        with LOCKS_GUARD:
            build_lock = BUILD_LOCKS.setdefault(object_dir, threading.Lock())
    else:
        commands = hook_commands(job, arguments, workdir)

    # A build has its own allowance, so that the job time-out covers the
    # simulation alone.
    limits = {"build": arguments.build_timeout,
              "run": job.timeout * arguments.timeout_scale}
    status = 0
    with open(log_path, "w") as log:
        for phase, command, folder in commands:
            folder.mkdir(parents=True, exist_ok=True)
            deadline = time.monotonic() + limits[phase]
            if phase == "build":
                with build_lock:
                    status = run_command(command, environment, folder, log,
                                         deadline)
            else:
                status = run_command(command, environment, folder, log,
                                     deadline)
            if status is None:
                return job_failure(f"{phase} time-out after "
                                   f"{limits[phase]:.0f} s")
            if status != 0 and not results_file.exists():
                return job_failure(f"{phase} exit {status} with no results")

    if not results_file.is_file():
        return job_failure("no results file")
    try:
        results = read_results(results_file, job)
    except ElementTree.ParseError as error:
        return job_failure(f"unreadable results file ({error})")
    if not results:
        return job_failure("results file holds no test")

    # The simulator exits non-zero on a failed assertion or $error, which
    # cocotb does not see, so every test of the run is failed with it.
    if status != 0:
        for result in results:
            if result.passed:
                result.passed = False
                result.reason = f"simulator exited {status} (assertion or " \
                                "$error in the log)"
    for result in results:
        result.log = str(log_path)
    return results


# MAIN

def parse_arguments():
    parser = argparse.ArgumentParser(description="Run the cocotb tests.")
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--backend", choices=["hook", "verilator"],
                        default="hook")
    parser.add_argument("--sim-hook", type=Path,
                        help="script that compiles and runs one test module")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-threads", type=int, default=2)
    parser.add_argument("--tests", default="",
                        help="module, module[name] or module.test, "
                             "separated by spaces or commas")
    parser.add_argument("--table", type=Path, default=TEST_TABLE)
    parser.add_argument("--readme", type=Path, default=REPO / "README.md")
    parser.add_argument("--timeout-scale", type=float, default=1.0)
    parser.add_argument("--build-timeout", type=float, default=1800,
                        help="seconds allowed for one Verilator build")
    parser.add_argument("--coverage", action="store_true")
    return parser.parse_args()


def main():
    arguments = parse_arguments()
    signal.signal(signal.SIGINT, stop_everything)
    signal.signal(signal.SIGTERM, stop_everything)
    if arguments.backend == "hook" and (arguments.sim_hook is None
                                        or not arguments.sim_hook.is_file()):
        raise SystemExit(f"run_tests: simulator hook {arguments.sim_hook} "
                         "not found")
    if arguments.sim_hook is not None:
        arguments.sim_hook = arguments.sim_hook.resolve()
    jobs = load_jobs(arguments.table)
    selected = select_jobs(jobs, arguments.tests.replace(",", " ").split())
    issues = read_known_issues(arguments.readme)
    arguments.build_dir.mkdir(parents=True, exist_ok=True)
    print(f"running {len(selected)} test modules, seed {arguments.seed}, "
          f"{arguments.jobs} at a time")

    results = []
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        # Longest time-outs first, so that a long module does not start last
        ordered = sorted(selected, key=lambda pair: -pair[0].timeout)
        futures = {pool.submit(run_job, job, test, arguments): job
                   for job, test in ordered}
        for future in concurrent.futures.as_completed(futures):
            job = futures[future]
            try:
                job_results = future.result()
            except Exception as error:
                job_results = [Result(job.module, "", job.label, False,
                                      f"runner error: {error!r}")]
            for result in job_results:
                results.append(result)
                listed = known_issue(result, issues)
                if result.passed:
                    note = f" (listed as a known issue: {listed})" \
                        if listed else ""
                    print(f"PASS  {result.ident}{note}", flush=True)
                elif listed:
                    print(f"XFAIL {result.ident}: {result.reason} "
                          f"(known issue: {issues[listed]})", flush=True)
                else:
                    print(f"FAIL  {result.ident}: {result.reason}",
                          flush=True)
                    print(f"      log: {result.log}", flush=True)

    passed = [result for result in results if result.passed]
    expected = [result for result in results
                if not result.passed and known_issue(result, issues)]
    failed = [result for result in results
              if not result.passed and not known_issue(result, issues)]

    summary = {
        "seed": arguments.seed,
        "backend": arguments.backend,
        "passed": len(passed),
        "failed": len(failed),
        "expected_failures": len(expected),
        "tests": [{"id": result.ident, "passed": result.passed,
                   "known_issue": bool(known_issue(result, issues)),
                   "reason": result.reason, "log": result.log}
                  for result in sorted(results, key=lambda r: r.ident)],
    }
    (arguments.build_dir / "summary.json").write_text(
        json.dumps(summary, indent=2) + "\n")

    if expected:
        print("expected failures (known issues): "
              + ", ".join(sorted(result.ident for result in expected)))
    print(f"{len(passed)} passed, {len(failed)} failed")
    if not results:
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
