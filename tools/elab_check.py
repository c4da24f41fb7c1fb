#!/usr/bin/env python3
import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

# Lines that gatesyn lint prints on its own. Anything else in the log is
# treated as an unparsed result and fails the check.
LINE_PATTERNS = [
    re.compile(r"^generated-by: gatesyn \S+"),
    re.compile(r"^(Note|Info|Warning|ERROR): \[[A-Z]+-\d+(/\w+)?\] "),
]

# A latch found under --no-latches is also listed by its hierarchical name
LATCH_NAME = re.compile(r"^[A-Za-z_][\w$]*(/[\w$\[\]\.]+)+$")


def parse_arguments():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--model", action="append", default=[])
    parser.add_argument("--blackbox", action="append", default=[])
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    return parser.parse_args()


def fail(top, message):
    print(f"elab {top}: FAIL: {message}")
    return 1


def main():
    arguments = parse_arguments()
    top = arguments.top
    out_dir = Path(arguments.out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    record_path = out_dir / "lint.run.json"
    log_path = out_dir / "lint.log"
    record_path.unlink(missing_ok=True)

    if shutil.which("gatesyn") is None:
        return fail(top, "gatesyn is not on PATH")
    if not Path(arguments.filelist).is_file():
        return fail(top, f"file list {arguments.filelist} not found")

    # COMMAND LINE
    command = ["gatesyn", "--run-record", str(record_path), "lint",
               "--top", top, "--rules", "chip", "--no-latches",
               "--threads", str(arguments.threads)]
    for model in arguments.model:
        command += ["--ours", model]
    for module in arguments.blackbox:
        command += ["--blackbox", module]
    command += ["-f", arguments.filelist]

    try:
        run = subprocess.run(command, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True,
                             timeout=arguments.timeout)
    except subprocess.TimeoutExpired:
        return fail(top, f"no verdict within {arguments.timeout} s")
    log_path.write_text(" ".join(command) + "\n" + run.stdout)

    # LOG
    warnings = {}
    errors = []
    unparsed = []
    for line in run.stdout.splitlines():
        line = line.rstrip()
        if not line:
            continue
        if not any(pattern.match(line) for pattern in LINE_PATTERNS):
            if not (run.returncode != 0 and LATCH_NAME.match(line)):
                unparsed.append(line)
            continue
        code = re.search(r"\[([A-Z]+-\d+)", line)
        if line.startswith("Warning:") and code:
            warnings.setdefault(code.group(1), []).append(line)
        elif line.startswith("ERROR:"):
            errors.append(line)

    for code, lines in sorted(warnings.items()):
        for line in lines:
            print(f"  {line}")
    for line in errors:
        print(f"  {line}")

    # RUN RECORD
    # The exit status alone is not trusted: only a record written by this
    # run, with an end and exit code matching what was seen, gives a verdict.
    if not record_path.is_file():
        return fail(top, f"no run record (exit {run.returncode}), see {log_path}")
    try:
        record = json.loads(record_path.read_text())
    except json.JSONDecodeError as error:
        return fail(top, f"run record is not JSON ({error})")
    if record.get("schema") != "run-record/0":
        return fail(top, f"unknown run record schema {record.get('schema')!r}")
    if record.get("exit_code") != run.returncode:
        return fail(top, "run record does not match the exit status "
                    f"({record.get('exit_code')} against {run.returncode})")

    checks = {check.get("name"): check.get("state")
              for check in record.get("checks", [])}
    end = record.get("end")
    if end != "pass" or run.returncode != 0:
        reasons = "; ".join(f"{reason.get('code')}: {reason.get('detail')}"
                            for reason in record.get("reasons", []))
        return fail(top, f"{end} (exit {run.returncode}) {reasons}")
    if checks.get("lint_rules") != "pass" or checks.get("ran") != "pass":
        return fail(top, f"rule checks not passed: {checks}")
    if errors:
        return fail(top, f"{len(errors)} error lines in a passing run")
    if unparsed:
        for line in unparsed:
            print(f"  unparsed: {line}")
        return fail(top, f"{len(unparsed)} unparsed lines in {log_path}")

    warning_count = sum(len(lines) for lines in warnings.values())
    print(f"elab {top}: pass ({warning_count} warnings)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
