#!/usr/bin/env python3
import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

TOOLS = Path(__file__).resolve().parent
SCRIPT = TOOLS / "synth.tcl"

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

# Elaboration warnings that name a design fault. Any of them fails the run.
DESIGN_FAULTS = {
    "SV-226": "latch",
    "SV-227": "latch",
    "WIR-001": "undriven net",
    "WIR-002": "multiply driven net",
    "SV-249": "multiply driven variable",
    "WIR-003": "combinational loop",
    "WIR-004": "open input",
    "SDC-002": "constraint not applied",
}

RAM_WRAPPERS = ("ak_ram_sp", "ak_ram_1r1w")
FLOP_MAX_BITS = 4096


class SynthError(Exception):
    pass


def parse_arguments():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--exclude-list", action="append", default=[],
                        help="file lists whose files must not be read")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--effort", default="medium")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--paths", type=int, default=10)
    return parser.parse_args()


# FILE LISTS
def read_filelist(path, seen=None):
    path = Path(path)
    if not path.is_file():
        raise SynthError(f"file list {path} not found")
    seen = seen if seen is not None else set()
    if path.resolve() in seen:
        raise SynthError(f"file list {path} includes itself")
    seen.add(path.resolve())
    files = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] in ("-f", "-F") and len(words) == 2:
            base = Path.cwd() if words[0] == "-f" else path.parent
            files += read_filelist(base / words[1], seen)
        elif len(words) == 1 and not line.startswith(("-", "+")):
            source = Path(line)
            if not source.is_file():
                raise SynthError(f"{path}:{number}: {line} not found")
            files.append(source.resolve())
        else:
            raise SynthError(f"{path}:{number}: unsupported entry '{line}'")
    return files


# TOOL RUNS
def run_tool(command, log_path, record_path, timeout):
    record_path.unlink(missing_ok=True)
    full = ["gatesyn", "--run-record", str(record_path)] + command
    start = time.monotonic()
    try:
        run = subprocess.run(full, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        raise SynthError(f"no result within {timeout} s: {' '.join(command[:2])}")
    seconds = time.monotonic() - start
    log_path.write_text(" ".join(full) + "\n" + run.stdout)

    # The exit status counts only with a record of this run that agrees.
    if not record_path.is_file():
        raise SynthError(f"no run record (exit {run.returncode}), see {log_path}")
    try:
        record = json.loads(record_path.read_text())
    except json.JSONDecodeError as error:
        raise SynthError(f"run record {record_path} is not JSON ({error})")
    if record.get("schema") != "run-record/0":
        raise SynthError(f"unknown run record schema in {record_path}")
    if record.get("exit_code") != run.returncode:
        raise SynthError(f"run record exit {record.get('exit_code')} against {run.returncode}")
    if run.returncode != 0 or record.get("end") != "pass":
        reasons = "; ".join(f"{r.get('code')}: {r.get('detail')}"
                            for r in record.get("reasons", []))
        errors = [line for line in run.stdout.splitlines() if line.startswith("ERROR")]
        detail = reasons or "; ".join(errors[:5])
        raise SynthError(f"{record.get('end')} (exit {run.returncode}) {detail}, see {log_path}")
    return run.stdout, seconds


def check_log(text, log_path):
    warnings = []
    notes = {}
    unparsed = []
    faults = []
    for line in text.splitlines():
        line = line.rstrip()
        if not line or line.startswith("generated-by: gatesyn") or TRACE.match(line):
            continue
        match = MESSAGE.match(line)
        if not match:
            unparsed.append(line)
            continue
        kind, code = match.group(1), match.group(2)
        if kind == "ERROR":
            faults.append(line)
        elif kind == "Warning":
            warnings.append(line)
            if code in DESIGN_FAULTS:
                faults.append(f"{DESIGN_FAULTS[code]}: {line}")
        else:
            notes.setdefault(code, []).append(line)
    if unparsed:
        raise SynthError(f"{len(unparsed)} unparsed lines in {log_path}: {unparsed[0]!r}")
    if faults:
        raise SynthError("design faults in the log:\n  " + "\n  ".join(faults))
    return warnings, notes


# REPORTS
def read_report(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise SynthError(f"report {path.name} is missing or empty")
    return [line for line in path.read_text().splitlines()
            if not line.startswith("# generated-by:")]


RESULTS_REMARK = ("slacks are by ideal clocks and wires by fan-out alone, before any repair; "
                  "FLOW-040 counts an estimate of the layout")


def parse_results(out_dir):
    values = {}
    for line in read_report(out_dir / "results.txt"):
        if line == RESULTS_REMARK:
            continue
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (.+)$", line)
        if not match:
            raise SynthError(f"results.txt: unparsed line {line!r}")
        values[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in values:
            raise SynthError(f"results.txt: no '{key}' line")
    if values["worst slack"] == "none":
        raise SynthError("results.txt: no timed path")
    return values


def parse_estimate(notes):
    lines = notes.get("FLOW-040", [])
    if len(lines) != 1:
        raise SynthError(f"expected one FLOW-040 note, found {len(lines)}")
    match = re.search(r"the clock of (\d+) ps is (met with|missed by) (\d+(?:\.\d+)?) ps", lines[0])
    if not match:
        raise SynthError(f"FLOW-040 note not understood: {lines[0]!r}")
    slack = float(match.group(3))
    return -slack if match.group(2) == "missed by" else slack


def parse_cells(out_dir):
    total = None
    usage = {}
    for line in read_report(out_dir / "cells.txt"):
        match = re.match(r"^\s+(\d+)\s+([\d.]+) cells$", line)
        if match:
            total = (int(match.group(1)), float(match.group(2)))
            continue
        match = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if match:
            usage[match.group(3)] = (int(match.group(1)), float(match.group(2)))
    if total is None:
        raise SynthError("cells.txt: no cell total")
    return total, usage


def parse_macros(out_dir):
    path = out_dir / "macros.txt"
    if not path.is_file():
        raise SynthError("macros.txt is missing")
    macros = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise SynthError(f"macros.txt: unparsed line {line!r}")
        macros.append((words[0], words[1]))
    return macros


def parse_memories(out_dir):
    memories = []
    path = out_dir / "memories.txt"
    if not path.is_file():
        raise SynthError("memories.txt is missing")
    for line in path.read_text().splitlines():
        if line.startswith("# generated-by:") or not line.strip():
            continue
        match = re.search(r"(\d+) bits", line)
        if not match:
            raise SynthError(f"memories.txt: unparsed line {line!r}")
        memories.append((line.strip(), int(match.group(1))))
    return memories


def parse_paths(out_dir, count):
    paths = []
    current = None
    for line in read_report(out_dir / "paths.txt"):
        match = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)$", line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)),
                       "start": None, "levels": 0}
            paths.append(current)
            continue
        match = re.match(r"^Startpoint (\S+), ", line)
        if match and current is not None:
            current["start"] = match.group(1)
            continue
        if current is not None and re.search(r" -> \S+ \((\w+)\) ", line):
            current["levels"] += 1
    if not paths:
        raise SynthError("paths.txt: no path")
    for path in paths:
        if path["start"] is None:
            raise SynthError(f"paths.txt: no start point for {path['end']}")
    return paths[:count]


def parse_reset_path(out_dir):
    for line in read_report(out_dir / "reset_path.txt"):
        match = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)$", line)
        if match:
            return float(match.group(2)), match.group(1)
    raise SynthError("reset_path.txt: no timed path from rst_n")


# RAM WRAPPER CHECK
def elaborated_modules(text):
    modules = {}
    for match in re.finditer(r"^module (\S+?)\((.*?)^endmodule", text, re.M | re.S):
        name, body = match.group(1), match.group(2)
        instances = re.findall(r"^  (\S+) (\\\S+|\w+)\s+\(", body, re.M)
        ports = dict((port, int(high) + 1) for high, port in
                     re.findall(r"^\s+(?:input|output) \[(\d+):0\] (\w+);", body, re.M))
        memory = re.search(r"^\s+reg \[(\d+):0\] (\S+)\s+\[(\d+):(\d+)\];", body, re.M)
        modules[name] = {"instances": [(module, inst.lstrip("\\")) for module, inst in instances],
                         "ports": ports, "memory": memory}
    return modules


def check_ram_wrappers(elab_path, top, macros):
    modules = elaborated_modules(elab_path.read_text())
    if top not in modules:
        raise SynthError(f"{elab_path.name}: top {top} not found")
    wrappers = []

    def walk(module, prefix):
        for child, instance in modules[module]["instances"]:
            path = f"{prefix}{instance}"
            # Variants with other parameters are named module__hash
            if child.split("__")[0] in RAM_WRAPPERS:
                wrappers.append((path, child))
            elif child in modules:
                walk(child, path + ".")

    walk(top, "")
    rows = []
    for path, module in wrappers:
        info = modules.get(module)
        if info is None:
            raise SynthError(f"wrapper module {module} not in {elab_path.name}")
        width = info["ports"].get("wdata")
        inside = [cell for name, cell in macros if name.startswith(path + ".")]
        expected = [module for module, _ in info["instances"] if module not in modules]
        if info["memory"]:
            high, low = int(info["memory"].group(3)), int(info["memory"].group(4))
            bits = (abs(high - low) + 1) * (int(info["memory"].group(1)) + 1)
            if bits > FLOP_MAX_BITS:
                raise SynthError(f"RAM wrapper {path} holds {bits} bits in flops")
            rows.append((path, f"{bits} bits", "flops"))
        elif expected:
            # Synthesis drops a macro whose read data nothing uses
            kinds = sorted(set(inside)) or sorted(set(expected))
            kept = f"{len(inside)} of {len(expected)}" if len(inside) != len(expected) else f"{len(inside)}"
            rows.append((path, f"{width} bits wide", f"{kept} x {', '.join(kinds)}"))
        else:
            raise SynthError(f"RAM wrapper {path} has neither macros nor a flop array")
    wrapper_paths = [path + "." for path, _ in wrappers]
    for name, cell in macros:
        if not any(name.startswith(prefix) for prefix in wrapper_paths):
            raise SynthError(f"macro {name} ({cell}) is outside every RAM wrapper")
    return rows


# SUMMARY
def write_summary(out_dir, top, results, estimate, reset, cells, macros, wrappers, memories,
                  paths, warnings, seconds):
    lines = [f"Synthesis of {top}", ""]
    lines.append(f"cells            {results['cells']}")
    lines.append(f"registers        {results['registers']}")
    lines.append(f"area             {results['area']} um2")
    total, usage = cells
    kinds = {cell for _, cell in macros}
    macro_area = sum(area for name, (_, area) in usage.items() if name in kinds)
    lines.append(f"macro area       {macro_area:.1f} um2")
    lines.append(f"logic area       {total[1] - macro_area:.1f} um2")
    lines.append(f"worst slack      {results['worst slack']} ps (ideal clock, fan-out wires)")
    lines.append(f"total negative   {results['total negative slack']} ps")
    lines.append(f"estimated slack  {estimate:.0f} ps (layout estimate)")
    lines.append(f"reset slack      {reset[0]:.1f} ps to {reset[1]} (unbuffered, not in the worst paths)")
    lines.append(f"run time         {seconds:.0f} s")
    lines.append("")
    counts = {}
    for _, cell in macros:
        counts[cell] = counts.get(cell, 0) + 1
    lines.append("RAM macros")
    if counts:
        for cell, number in sorted(counts.items()):
            lines.append(f"  {number:4d} x {cell}")
    else:
        lines.append("  none")
    lines.append("")
    lines.append("RAM wrappers")
    if wrappers:
        for path, size, result in wrappers:
            lines.append(f"  {path}: {size}, {result}")
    else:
        lines.append("  none")
    lines.append("")
    lines.append("Memories built from flops")
    if memories:
        for text, _ in memories:
            lines.append(f"  {text}")
    else:
        lines.append("  none")
    lines.append("")
    lines.append(f"Worst {len(paths)} endpoints (slack in ps, logic levels)")
    for rank, path in enumerate(paths, 1):
        lines.append(f"  {rank:2d} {path['slack']:8.1f} {path['levels']:3d}  "
                     f"{path['start']} -> {path['end']}")
    lines.append("")
    lines.append(f"Warnings: {len(warnings)}")
    for line in warnings:
        lines.append(f"  {line}")
    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    return text


def main():
    arguments = parse_arguments()
    top = arguments.top
    out_dir = Path(arguments.out_dir).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    for stale in list(out_dir.glob("*.txt")) + [out_dir / "netlist.v", out_dir / "elab.v"]:
        stale.unlink(missing_ok=True)
    try:
        if shutil.which("gatesyn") is None:
            raise SynthError("gatesyn is not on PATH")
        files = []
        for filelist in arguments.filelist:
            files += read_filelist(filelist)
        excluded = set()
        for filelist in arguments.exclude_list:
            if Path(filelist).is_file():
                excluded.update(read_filelist(filelist))
        model_dir = (Path.cwd() / "rtl" / "macros").resolve()
        for source in files:
            if source in excluded or model_dir in source.parents:
                raise SynthError(f"simulation model {source} is in the design list")
        lib_dir = Path(arguments.lib_dir)
        cell_libs = [lib_dir / name for name in CELL_LIBS]
        macro_libs = [lib_dir / f"{name}.lib" for name in arguments.macro]
        for lib in cell_libs + macro_libs:
            if not lib.is_file():
                raise SynthError(f"Liberty file {lib} not found")
        sdc = Path(arguments.sdc).resolve()
        if not sdc.is_file():
            raise SynthError(f"constraints {sdc} not found")

        # ELABORATION WITH HIERARCHY
        elab_command = ["elab", "--top", top, "--keep-hier", "--ignore-assertions",
                        "--threads", str(arguments.threads), "-o", str(out_dir / "elab.v")]
        for lib in cell_libs + macro_libs:
            elab_command += ["--lib", str(lib)]
        for parameter in arguments.param:
            elab_command += ["-G", parameter]
        elab_command += [str(source) for source in files]
        elab_log, _ = run_tool(elab_command, out_dir / "elab.log",
                               out_dir / "elab.run.json", arguments.timeout)
        check_log(elab_log, out_dir / "elab.log")

        # SYNTHESIS
        words = [
            str(SCRIPT),
            f"top={top}",
            f"sdc={sdc}",
            f"out_dir={out_dir}",
            "cell_libs=" + " ".join(str(lib) for lib in cell_libs),
            "macro_libs=" + " ".join(str(lib) for lib in macro_libs),
            f"dont_use={DONT_USE}",
            "files=" + " ".join(str(source) for source in files),
            "parameters=" + " ".join(arguments.param),
            f"threads={arguments.threads}",
            f"effort={arguments.effort}",
            f"paths={arguments.paths}",
        ]
        log, seconds = run_tool(words, out_dir / "synth.log", out_dir / "synth.run.json",
                                arguments.timeout)
        warnings, notes = check_log(log, out_dir / "synth.log")
        if not (out_dir / "netlist.v").is_file():
            raise SynthError("no netlist written")

        results = parse_results(out_dir)
        estimate = parse_estimate(notes)
        cells = parse_cells(out_dir)
        macros = parse_macros(out_dir)
        memories = parse_memories(out_dir)
        for text, bits in memories:
            if bits > FLOP_MAX_BITS:
                raise SynthError(f"memory over {FLOP_MAX_BITS} bits built from flops: {text}")
        paths = parse_paths(out_dir, arguments.paths)
        reset = parse_reset_path(out_dir)
        if len(paths) < min(arguments.paths, 1):
            raise SynthError("fewer paths than asked for")
        wrappers = check_ram_wrappers(out_dir / "elab.v", top, macros)
        print(write_summary(out_dir, top, results, estimate, reset, cells, macros, wrappers,
                            memories, paths, warnings, seconds), end="")
    except SynthError as error:
        print(f"synth {top}: FAIL: {error}")
        return 1
    print(f"synth {top}: done, reports in {out_dir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
