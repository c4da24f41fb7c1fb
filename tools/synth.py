#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parent / "synth.tcl"

# Slow corner of the platform, RVT cells only
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
DONT_USE = "*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*"

MESSAGE = re.compile(r"^(Note|Info|Warning|ERROR): \[([A-Z]+-\d+)(/\w+)?\] ")
TRACE = re.compile(r"^\s+at \S+:\d+$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")

# Warnings that name a design fault: latches, undriven, multiply driven or
# open nets, loops and constraints that were not applied
DESIGN_FAULTS = {"SV-226", "SV-227", "WIR-001", "WIR-002", "SV-249", "WIR-003", "WIR-004", "SDC-002"}

RAM_WRAPPERS = ("ak_ram_sp", "ak_ram_1r1w")
FLOP_MAX_BITS = 4096


class SynthError(Exception):
    pass


def read_filelist(path):
    files = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] in ("-f", "-F") and len(words) == 2:
            files += read_filelist((Path.cwd() if words[0] == "-f" else Path(path).parent) / words[1])
        elif len(words) == 1 and not line.startswith(("-", "+")) and Path(line).is_file():
            files.append(Path(line).resolve())
        else:
            raise SynthError(f"{path}:{number}: cannot use '{line}'")
    return files


def run(command, out_dir, name, timeout):
    """Runs one step and returns its log. Only a run record that agrees with
    the exit status, and a log whose every line is a message, count."""
    record_path = out_dir / f"{name}.run.json"
    record_path.unlink(missing_ok=True)
    full = ["gatesyn", "--run-record", str(record_path)] + command
    try:
        done = subprocess.run(full, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        raise SynthError(f"{name}: no result within {timeout} s")
    log_path = out_dir / f"{name}.log"
    log_path.write_text(" ".join(full) + "\n" + done.stdout)
    if not record_path.is_file():
        raise SynthError(f"{name}: no run record (exit {done.returncode}), see {log_path}")
    record = json.loads(record_path.read_text())
    if record.get("exit_code") != done.returncode or done.returncode != 0 or record.get("end") != "pass":
        reasons = "; ".join(f"{r.get('code')}: {r.get('detail')}" for r in record.get("reasons", []))
        raise SynthError(f"{name}: {record.get('end')} (exit {done.returncode}) {reasons}, see {log_path}")

    messages = []
    for line in done.stdout.splitlines():
        if not line.strip() or line.startswith("generated-by: gatesyn") or TRACE.match(line):
            continue
        match = MESSAGE.match(line)
        if not match:
            raise SynthError(f"{name}: unparsed line in {log_path}: {line!r}")
        if match.group(1) == "ERROR" or (match.group(1) == "Warning" and match.group(2) in DESIGN_FAULTS):
            raise SynthError(f"{name}: design fault: {line}")
        messages.append((match.group(1), match.group(2), line))
    return messages


def report(out_dir, name):
    path = out_dir / name
    if not path.is_file() or path.stat().st_size == 0:
        raise SynthError(f"report {name} is missing or empty")
    return [line for line in path.read_text().splitlines() if not line.startswith("# generated-by:")]


def results(out_dir):
    values = {}
    for line in report(out_dir, "results.txt"):
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (.+)$", line)
        if match:
            values[match.group(1)] = match.group(2)
        elif not line.startswith("slacks are by ideal clocks"):
            raise SynthError(f"results.txt: unparsed line {line!r}")
    if values.get("worst slack", "none") == "none" or "total negative slack" not in values:
        raise SynthError("results.txt: no timed path")
    return values


def groups(out_dir):
    """Failing endpoints grouped by name without indices: count, worst slack,
    and the cells and start point of the group's worst path."""
    table = {}
    for line in report(out_dir, "failing.txt"):
        match = ENDPOINT.match(line)
        if not match:
            raise SynthError(f"failing.txt: unparsed line {line!r}")
        group = re.sub(r"\[\d+\]", "", match.group(1))
        row = table.setdefault(group, {"count": 0, "slack": float(match.group(2)), "levels": None})
        row["count"] += 1
    current = None
    for line in report(out_dir, "groups.txt"):
        match = ENDPOINT.match(line)
        if match:
            current = table.get(re.sub(r"\[\d+\]", "", match.group(1)))
            if current is None:
                raise SynthError(f"groups.txt: {match.group(1)} is in no group")
            current["levels"] = 0
        elif current is not None and line.startswith("Startpoint "):
            current["start"] = line.split()[1].rstrip(",")
        elif current is not None and re.search(r" -> \S+ \(\w+\) ", line):
            current["levels"] += 1
    for group, row in table.items():
        if not row["levels"] or "start" not in row:
            raise SynthError(f"groups.txt: no path for {group}")
    return sorted(table.items(), key=lambda item: item[1]["slack"])


def wrapper_rows(out_dir, top, macros):
    """Each RAM wrapper instance must hold macros or a flop array of at most
    FLOP_MAX_BITS, and every macro must sit in a wrapper."""
    text = (out_dir / "elab.v").read_text()
    modules = {}
    for match in re.finditer(r"^module (\S+?)\((.*?)^endmodule", text, re.M | re.S):
        body = match.group(2)
        modules[match.group(1)] = {
            "instances": [(m, i.lstrip("\\")) for m, i in re.findall(r"^  (\S+) (\\\S+|\w+)\s+\(", body, re.M)],
            "memory": re.search(r"^\s+reg \[(\d+):0\] \S+\s+\[(\d+):(\d+)\];", body, re.M),
        }
    if top not in modules:
        raise SynthError(f"elab.v: top {top} not found")
    wrappers = []

    def walk(module, prefix):
        for child, instance in modules[module]["instances"]:
            if child.split("__")[0] in RAM_WRAPPERS:
                wrappers.append((prefix + instance, child))
            elif child in modules:
                walk(child, prefix + instance + ".")

    walk(top, "")
    rows = []
    for path, module in wrappers:
        memory = modules[module]["memory"]
        inside = sorted(cell for name, cell in macros if name.startswith(path + "."))
        if memory:
            bits = (int(memory.group(1)) + 1) * (abs(int(memory.group(2)) - int(memory.group(3))) + 1)
            if bits > FLOP_MAX_BITS:
                raise SynthError(f"RAM wrapper {path} holds {bits} bits in flops")
            rows.append(f"{path}: {bits} bits in flops")
        elif any(m not in modules for m, _ in modules[module]["instances"]):
            # Synthesis drops a macro whose read data nothing uses
            rows.append(f"{path}: {len(inside)} x {', '.join(sorted(set(inside))) or 'none kept'}")
        else:
            raise SynthError(f"RAM wrapper {path} has neither macros nor a flop array")
    for name, cell in macros:
        if not any(name.startswith(path + ".") for path, _ in wrappers):
            raise SynthError(f"macro {name} ({cell}) is outside every RAM wrapper")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--exclude-list", action="append", default=[])
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--effort", default="medium")
    parser.add_argument("--timeout", type=int, default=3600)
    arguments = parser.parse_args()
    top = arguments.top
    out_dir = Path(arguments.out_dir).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    for stale in list(out_dir.glob("*.txt")) + list(out_dir.glob("*.v")):
        stale.unlink()

    try:
        files = [source for filelist in arguments.filelist for source in read_filelist(filelist)]
        excluded = {source for filelist in arguments.exclude_list for source in read_filelist(filelist)}
        model_dir = (Path.cwd() / "rtl" / "macros").resolve()
        for source in files:
            if source in excluded or model_dir in source.parents:
                raise SynthError(f"simulation model {source} is in the design list")
        libs = [Path(arguments.lib_dir) / name for name in CELL_LIBS]
        libs += [Path(arguments.lib_dir) / f"{name}.lib" for name in arguments.macro]
        for path in libs + [Path(arguments.sdc)]:
            if not path.is_file():
                raise SynthError(f"{path} not found")

        # The elaborated netlist with its hierarchy serves the RAM wrapper check.
        command = ["elab", "--top", top, "--keep-hier", "--ignore-assertions",
                   "--threads", str(arguments.threads), "-o", str(out_dir / "elab.v")]
        command += [word for lib in libs for word in ("--lib", str(lib))]
        command += [word for parameter in arguments.param for word in ("-G", parameter)]
        run(command + [str(source) for source in files], out_dir, "elab", arguments.timeout)

        messages = run([
            str(SCRIPT), f"top={top}", f"sdc={Path(arguments.sdc).resolve()}", f"out_dir={out_dir}",
            "cell_libs=" + " ".join(str(lib) for lib in libs[:len(CELL_LIBS)]),
            "macro_libs=" + " ".join(str(lib) for lib in libs[len(CELL_LIBS):]),
            f"dont_use={DONT_USE}", "files=" + " ".join(str(source) for source in files),
            "parameters=" + " ".join(arguments.param), f"threads={arguments.threads}",
            f"effort={arguments.effort}",
        ], out_dir, "synth", arguments.timeout)
        if not (out_dir / "netlist.v").is_file():
            raise SynthError("no netlist written")

        values = results(out_dir)
        estimate = [line for _, code, line in messages if code == "FLOW-040"]
        match = re.search(r"is (met with|missed by) (\d+(?:\.\d+)?) ps", estimate[0] if len(estimate) == 1 else "")
        if not match:
            raise SynthError(f"expected one FLOW-040 note with a slack, found {estimate}")
        estimated = float(match.group(2)) * (-1 if match.group(1) == "missed by" else 1)
        out_of_reach = any(code == "FLOW-042" for _, code, _ in messages)
        macros = [tuple(line.split()) for line in (out_dir / "macros.txt").read_text().splitlines()]
        if any(len(macro) != 2 for macro in macros):
            raise SynthError("macros.txt: unparsed line")
        usage = {}
        for line in report(out_dir, "cells.txt"):
            match = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
            if match:
                usage[match.group(3)] = float(match.group(2))
        macro_area = sum(usage.get(cell, 0.0) for cell in {cell for _, cell in macros})
        memories = []
        for line in report(out_dir, "memories.txt"):
            match = re.search(r"(\d+) bits", line)
            if line.strip() and not match:
                raise SynthError(f"memories.txt: unparsed line {line!r}")
            if match and int(match.group(1)) > FLOP_MAX_BITS:
                raise SynthError(f"memory over {FLOP_MAX_BITS} bits built from flops: {line.strip()}")
            if match:
                memories.append(line.strip())
        reset = [ENDPOINT.match(line) for line in report(out_dir, "reset_path.txt") if ENDPOINT.match(line)]
        if not reset:
            raise SynthError("reset_path.txt: no timed path from rst_n")
        wrappers = wrapper_rows(out_dir, top, macros)
        failing = groups(out_dir) if float(values["worst slack"]) < 0 else []
    except (SynthError, OSError, ValueError) as error:
        print(f"synth {top}: FAIL: {error}")
        return 1

    counts = {}
    for _, cell in macros:
        counts[cell] = counts.get(cell, 0) + 1
    lines = [
        f"Synthesis of {top}", "",
        f"cells            {values['cells']}",
        f"registers        {values['registers']}",
        f"area             {values['area']} um2 ({macro_area:.1f} um2 in macros)",
        f"worst slack      {float(values['worst slack']):.1f} ps (ideal clock, fan-out wires)",
        f"total negative   {float(values['total negative slack']):.0f} ps",
        f"estimated slack  {estimated:.0f} ps (layout estimate)",
        f"clock            " + ("out of reach (FLOW-042): every path was built to the reach of the worst"
                              if out_of_reach else "in reach"),
        f"reset slack      {float(reset[0].group(2)):.1f} ps to {reset[0].group(1)} (unbuffered)",
        f"run time         {values.get('cpu', '?')} cpu, {values.get('peak memory', '?')}", "",
        "RAM macros",
    ]
    lines += [f"  {number:4d} x {cell}" for cell, number in sorted(counts.items())] or ["  none"]
    lines += ["", "RAM wrappers"] + [f"  {row}" for row in wrappers]
    lines += ["", "Memories built from flops"] + ([f"  {row}" for row in memories] or ["  none"])
    lines += ["", f"Failing endpoint groups: {len(failing)} (worst slack in ps, endpoints, cells on the worst path)"]
    for group, row in failing:
        lines.append(f"  {row['slack']:8.1f} {row['count']:6d} {row['levels']:4d}  {group}  from {row['start']}")
    warnings = [line for kind, _, line in messages if kind == "Warning"]
    lines += ["", f"Warnings: {len(warnings)}"] + [f"  {line}" for line in warnings]
    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    print(text + f"synth {top}: done, reports in {out_dir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
