#!/usr/bin/env python3
import argparse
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
from concurrent.futures import ThreadPoolExecutor, as_completed
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
BUILDS = {"1h": "ak_dcoh_1h", "2h": "ak_dcoh_2h"}
FIELDS = {"module", "toplevel", "build", "files", "name", "parameters",
          "defines", "environment", "timeout", "random_start", "coverage",
          "full_size_tests"}

groups = set()
guard = threading.Lock()
build_locks = {}
build_status = {}


@dataclass
class Job:
    module: str
    toplevel: str
    label: str
    filelists: list
    module_dir: Path
    parameters: dict = field(default_factory=dict)
    defines: dict = field(default_factory=dict)
    timeout: int = 300
    random_start: str = ""
    top: bool = False
    coverage: bool = True
    environment: dict = field(default_factory=dict)
    full_size_tests: list = field(default_factory=list)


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


# TEST LIST
def load_jobs(table_path):
    entries = tomllib.loads(Path(table_path).read_text()).get("job", [])
    if not entries:
        raise SystemExit(f"run_tests: {table_path} lists no job")
    jobs = []
    for entry in entries:
        module = entry["module"]
        if set(entry) - FIELDS or ("build" in entry) == ("files" in entry):
            raise SystemExit(f"run_tests: job {module} has unknown fields or "
                             "not exactly one of build and files")
        if "build" in entry:
            build = entry["build"]
            if build not in BUILDS:
                raise SystemExit(f"run_tests: job {module} has unknown build {build}")
            filelists = [REPO / f"rtl/ak_dcoh_{build}.f", REPO / "rtl/sim.f"]
            toplevel = entry.get("toplevel", BUILDS[build])
            label = entry.get("name", build)
            module_dir = REPO / "dv" / "tests"
        else:
            if "toplevel" not in entry:
                raise SystemExit(f"run_tests: unit job {module} needs a toplevel")
            filelists = [REPO / entry["files"]]
            toplevel = entry["toplevel"]
            label = entry.get("name", filelists[0].parent.name)
            module_dir = filelists[0].parent
        jobs.append(Job(module, toplevel, label, filelists, module_dir,
                        dict(entry.get("parameters", {})),
                        dict(entry.get("defines", {})),
                        int(entry.get("timeout", 300)),
                        entry.get("random_start", toplevel if "build" in entry else ""),
                        "build" in entry, entry.get("coverage", True),
                        {key: str(value) for key, value in entry.get("environment", {}).items()},
                        list(entry.get("full_size_tests", []))))
    if len({(job.module, job.label) for job in jobs}) != len(jobs):
        raise SystemExit("run_tests: two jobs share a module and name")
    return jobs


def select_jobs(jobs, selection):
    """Pairs of job and test function for module, module[name] or module.test."""
    if not selection:
        return [(job, None) for job in jobs]
    chosen = []
    for word in selection:
        match = re.fullmatch(r"(\w+)(?:\.(\w+))?(?:\[([\w\-]+)\])?", word)
        if not match:
            raise SystemExit(f"run_tests: cannot read test name {word!r}")
        module, test, label = match.groups()
        found = [job for job in jobs if job.module == module and label in (None, job.label)]
        if not found:
            raise SystemExit(f"run_tests: no job matches {word!r}")
        chosen += [(job, test) for job in found]
    return chosen


class FileListError(Exception):
    pass


def flatten_filelist(path, base, output, seen):
    """Nested -f and -F lists to absolute paths. Paths in a list read with -F
    are relative to that list, the others to base."""
    path = Path(path).resolve()
    if path in seen or not path.is_file():
        raise FileListError(f"file list {path} is missing or includes itself")
    words = re.sub(r"(//|#).*", "", path.read_text()).split()

    def absolute(text, folder):
        return str((folder / os.path.expandvars(text)).resolve())

    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F", "-I", "-D"):
            index += 1
            if index == len(words):
                raise FileListError(f"{path}: {word} without an argument")
            argument = words[index]
            if word == "-D":
                output.append(f"-D{argument}")
            elif word == "-I":
                output.append(f"+incdir+{absolute(argument, base)}")
            else:
                nested = Path(absolute(argument, base))
                flatten_filelist(nested, nested.parent if word == "-F" else base,
                                 output, seen | {path})
        elif word.startswith("+incdir+"):
            output += [f"+incdir+{absolute(folder, base)}"
                       for folder in word[8:].split("+") if folder]
        elif word.startswith("-I"):
            output.append(f"+incdir+{absolute(word[2:], base)}")
        elif word.startswith(("+define+", "-D")):
            output.append(word)
        elif word.startswith(("-", "+")):
            raise FileListError(f"{path}: option {word} is not supported in file lists")
        else:
            output.append(absolute(word, base))
        index += 1
    return output


# KNOWN ISSUES
def read_known_issues(readme):
    """Test id and reason of every bullet under the README's Known issues."""
    issues = {}
    inside = False
    text = readme.read_text() if readme.is_file() else ""
    for line in text.splitlines():
        if line.startswith("#"):
            inside = line.strip("# ").lower() == "known issues"
        elif inside:
            match = re.match(r"\s*[-*]\s+`([^`]+)`\s*:?\s*(.*)", line)
            if match:
                issues[match.group(1)] = match.group(2)
    return issues


def known_issue(result, issues):
    names = [result.ident, f"{result.module}[{result.label}]", result.module]
    if result.test:
        names.insert(1, f"{result.module}.{result.test}")
    return next((name for name in names if name in issues), None)


# ONE JOB
def run_command(command, environment, folder, log, seconds):
    """Run in a process group of its own, so that a time-out ends it all.
    Returns the exit status, None after a time-out, the CPU seconds and the
    peak resident memory in MiB of its largest process."""
    log.write(" ".join(command) + "\n")
    log.flush()
    process = subprocess.Popen(command, env=environment, cwd=folder, stdout=log,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                               start_new_session=True)
    with guard:
        groups.add(process.pid)
    timer = threading.Timer(seconds, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    with guard:
        groups.discard(process.pid)
    timed_out = timer.finished.is_set() and process.returncode == -signal.SIGKILL
    return (None if timed_out else process.returncode, usage.ru_utime + usage.ru_stime,
            usage.ru_maxrss / 1024)


def stop_everything(signal_number, frame):
    with guard:
        for group in list(groups):
            try:
                os.killpg(group, signal.SIGKILL)
            except ProcessLookupError:
                pass
    os._exit(128 + signal_number)


def read_results(results_file, job):
    results = []
    for case in ElementTree.parse(results_file).getroot().iter("testcase"):
        problem = case.find("failure") if case.find("failure") is not None else case.find("error")
        if problem is not None:
            reason = (problem.get("message") or problem.get("type") or "failed").splitlines()[0]
        elif case.find("skipped") is not None:
            reason = "skipped"
        else:
            reason = ""
        results.append(Result(job.module, case.get("name", ""), job.label, not reason, reason))
    return results


def build(environment, arguments):
    """Build a design once for every job that shares it. Returns a failure
    reason or None."""
    folder = Path(environment["SIM_BUILD"])
    with guard:
        lock = build_locks.setdefault(folder, threading.Lock())
    with lock:
        if folder not in build_status:
            folder.mkdir(parents=True, exist_ok=True)
            start = time.monotonic()
            with open(folder / "build.log", "w") as log:
                status, cpu, peak = run_command([str(arguments.sim_hook)],
                                                environment | {"SIM_STEP": "build"},
                                                REPO, log, arguments.build_timeout)
            elapsed = time.monotonic() - start
            print(f"BUILD {folder.name}: {elapsed:.0f} s, {cpu:.0f} s CPU, {peak:.0f} MiB, "
                  f"exit {status}",
                  flush=True)
            build_status[folder] = (None if status == 0 else
                                    f"build time-out after {arguments.build_timeout:.0f} s"
                                    if status is None else
                                    f"build exit {status}, see {folder / 'build.log'}")
        return build_status[folder]


def run_job(job, test, arguments):
    workdir = (arguments.build_dir / job.label / job.module).resolve()
    workdir.mkdir(parents=True, exist_ok=True)
    results_file = workdir / "results.xml"
    results_file.unlink(missing_ok=True)
    (workdir / "coverage.xml").unlink(missing_ok=True)
    (workdir / "seconds").unlink(missing_ok=True)
    log_path = workdir / "sim.log"

    def failure(reason):
        return [Result(job.module, test or "", job.label, False, reason, str(log_path))]

    parameters = dict(job.parameters)
    filelists = list(job.filelists)
    if job.top:
        filelists += arguments.top_files
        parameters = arguments.top_parameters | parameters
    flat = []
    try:
        for filelist in filelists:
            flatten_filelist(filelist, REPO, flat, frozenset())
    except FileListError as error:
        return failure(str(error))
    (workdir / "files.f").write_text("\n".join(flat) + "\n")
    defines = " ".join(f"{key}={value}" for key, value in job.defines.items())
    parameters = " ".join(f"{key}={value}" for key, value in parameters.items())
    key = json.dumps([flat, job.toplevel, defines, parameters, arguments.coverage])
    python_path = [str(job.module_dir), str(REPO / "dv"), str(REPO / "dv" / "tests"),
                   os.environ.get("PYTHONPATH", "")]
    environment = os.environ | {
        "PYTHONPATH": os.pathsep.join(filter(None, python_path)),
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
        "SIM_BUILD": str(arguments.build_dir / "builds" /
                         f"{job.toplevel}-{hashlib.sha256(key.encode()).hexdigest()[:12]}"),
        "SIM_BUILD_THREADS": str(arguments.build_threads),
        "SIM_SEED": str(arguments.seed),
        "SIM_DEFINES": defines,
        "SIM_PARAMETERS": parameters,
        "SIM_RANDOM_START": job.random_start,
        "SIM_COVERAGE": "1" if arguments.coverage else "",
        "AK_COVERAGE_FILE": str(workdir / "coverage.xml"),
    } | job.environment
    if test:
        environment["COCOTB_TEST_FILTER"] = f"^{job.module}\\.{test}$"
    elif arguments.coverage and job.full_size_tests:
        environment["COCOTB_TEST_FILTER"] = \
            f"^{job.module}\\.(?!({'|'.join(job.full_size_tests)})$)\\w+$"

    problem = build(environment, arguments)
    if problem:
        return failure(problem)
    limit = job.timeout * arguments.timeout_scale
    start = time.monotonic()
    with open(log_path, "w") as log:
        status, cpu, peak = run_command([str(arguments.sim_hook)], environment | {"SIM_STEP": "run"},
                                        workdir, log, limit)
    (workdir / "seconds").write_text(f"{time.monotonic() - start:.0f} {cpu:.0f} {peak:.0f}\n")
    if status is None:
        return failure(f"run time-out after {limit:.0f} s")
    if not results_file.is_file():
        return failure(f"run exit {status} with no results file")
    try:
        results = read_results(results_file, job)
    except ElementTree.ParseError as error:
        return failure(f"unreadable results file ({error})")
    if not results:
        return failure("results file holds no test")

    # A failed assertion or $error shows only in the exit status, so every
    # test of the run fails with it.
    for result in results:
        result.log = str(log_path)
        if status != 0 and result.passed:
            result.passed = False
            result.reason = f"simulator exited {status} (assertion or $error in the log)"
    return results


def timed_job(job, test, arguments):
    """Results with the wall and CPU seconds of the simulation, which leave
    out the build and the wait for it."""
    try:
        results = run_job(job, test, arguments)
    except Exception as error:
        results = [Result(job.module, test or "", job.label, False, f"runner error: {error!r}")]
    seconds = arguments.build_dir / job.label / job.module / "seconds"
    elapsed, cpu, peak = (map(float, seconds.read_text().split()) if seconds.is_file()
                          else (0.0, 0.0, 0.0))
    return results, elapsed, cpu, peak


# MAIN
def parse_arguments():
    parser = argparse.ArgumentParser(description="Run the cocotb tests.")
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--sim-hook", type=Path, required=True,
                        help="script that builds and runs one test module")
    # Accepted for the mutant script, which passes it on
    parser.add_argument("--backend", choices=["hook"], default="hook")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-threads", type=int, default=2)
    parser.add_argument("--tests", default="",
                        help="module, module[name] or module.test, separated by spaces or commas")
    parser.add_argument("--table", type=Path, default=REPO / "dv" / "tests" / "tests.toml")
    parser.add_argument("--readme", type=Path, default=REPO / "README.md")
    parser.add_argument("--timeout-scale", type=float, default=1.0)
    parser.add_argument("--build-timeout", type=float, default=1800)
    parser.add_argument("--top-parameters", default="",
                        help="NAME=VALUE words for the top-level builds, under the jobs' own")
    parser.add_argument("--top-files", type=Path, nargs="*", default=[],
                        help="file lists added to the top-level builds")
    parser.add_argument("--coverage", action="store_true",
                        help="count coverage, leaving out the jobs marked coverage = false "
                        "and the tests named in full_size_tests")
    return parser.parse_args()


def main():
    arguments = parse_arguments()
    signal.signal(signal.SIGINT, stop_everything)
    signal.signal(signal.SIGTERM, stop_everything)
    arguments.sim_hook = arguments.sim_hook.resolve()
    if not arguments.sim_hook.is_file():
        raise SystemExit(f"run_tests: simulator hook {arguments.sim_hook} not found")
    arguments.build_dir = arguments.build_dir.resolve()
    arguments.top_files = [path.resolve() for path in arguments.top_files]
    arguments.top_parameters = dict(word.split("=", 1) for word in arguments.top_parameters.split())
    selected = select_jobs(load_jobs(arguments.table), arguments.tests.replace(",", " ").split())
    issues = read_known_issues(arguments.readme)
    if arguments.coverage:
        for job, _ in selected:
            if not job.coverage:
                print(f"LEFT  {job.module}[{job.label}]: coverage = false")
            elif job.full_size_tests:
                print(f"LEFT  {job.module}[{job.label}]: {', '.join(job.full_size_tests)}")
        selected = [(job, test) for job, test in selected if job.coverage]
    if not selected:
        raise SystemExit("run_tests: no selected job runs here")
    arguments.build_dir.mkdir(parents=True, exist_ok=True)
    summary_path = arguments.build_dir / "summary.json"

    # Longest first, by the last run's times where there are any, so that the
    # pool drains evenly. The longest job of each design goes ahead of the
    # rest, so that every build starts early.
    last = {}
    if summary_path.is_file():
        last = json.loads(summary_path.read_text()).get("seconds", {})

    def length(pair):
        return last.get(f"{pair[0].module}[{pair[0].label}]", pair[0].timeout)

    def design(job):
        parameters = (arguments.top_parameters if job.top else {}) | job.parameters
        return repr((job.filelists, job.toplevel, job.defines, parameters))

    selected.sort(key=length, reverse=True)
    heads = list({design(job): (job, test) for job, test in reversed(selected)}.values())
    selected = sorted(heads, key=length, reverse=True) + [
        pair for pair in selected if pair not in heads]
    print(f"running {len(selected)} test modules, seed {arguments.seed}, "
          f"{arguments.jobs} at a time", flush=True)

    results = []
    seconds = {}
    with ThreadPoolExecutor(arguments.jobs) as pool:
        futures = {pool.submit(timed_job, job, test, arguments): job for job, test in selected}
        for future in as_completed(futures):
            job = futures[future]
            job_results, elapsed, cpu, peak = future.result()
            seconds[f"{job.module}[{job.label}]"] = round(elapsed)
            print(f"TIME  {job.module}[{job.label}]: {elapsed:.0f} s, {cpu:.0f} s CPU, "
                  f"{peak:.0f} MiB", flush=True)
            for result in job_results:
                results.append(result)
                listed = known_issue(result, issues)
                if result.passed:
                    note = f" (listed as a known issue: {listed})" if listed else ""
                    print(f"PASS  {result.ident}{note}", flush=True)
                elif listed:
                    print(f"XFAIL {result.ident}: {result.reason} "
                          f"(known issue: {issues[listed]})", flush=True)
                else:
                    print(f"FAIL  {result.ident}: {result.reason}\n      log: {result.log}",
                          flush=True)

    passed = [result for result in results if result.passed]
    expected = [result for result in results if not result.passed and known_issue(result, issues)]
    failed = len(results) - len(passed) - len(expected)
    summary_path.write_text(json.dumps({
        "seed": arguments.seed,
        "passed": len(passed),
        "failed": failed,
        "expected_failures": len(expected),
        "seconds": seconds,
        "cover_exports": sorted({str(arguments.build_dir / job.label / job.module / "coverage.xml")
                                 for job, _ in selected if job.top}),
        "tests": [{"id": result.ident, "passed": result.passed,
                   "known_issue": bool(known_issue(result, issues)),
                   "reason": result.reason, "log": result.log}
                  for result in sorted(results, key=lambda result: result.ident)],
    }, indent=2) + "\n")
    if expected:
        print("expected failures (known issues): "
              + ", ".join(sorted(result.ident for result in expected)))
    print(f"{len(passed)} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
