import os
import random
import re
import shutil
import subprocess
from dataclasses import dataclass
from pathlib import Path

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.signals import value_of
from env.uvm_env import BenchBaseTest, DcohBaseTest

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "include" / "ak_dcoh_regs.h"

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 16
# The first edges of reset are not checked: one lets the synchronous reset
# act and the second allows for a registered copy of rst_n.
RESET_SETTLE_CYCLES = 2
POST_RESET_CYCLES = 4
INIT_DONE_LIMIT = 1024
MAX_WAIT_STATES = 1
APB_HANG_WAITS = 32
# irq may lag its register bits by a register stage, since no latency is given
IRQ_SETTLE_CYCLES = 2
MAX_ERRORS_SHOWN = 20

# Every word of the 4 KB space is visited by the sweep
SPACE_SIZE = 0x1000
SWEEP_STEP = 4
ALL_ONES = 0xFFFFFFFF

# REGISTER MAP
# Typed from the specification's register tables, apart from the header.
# Symbolic resets: TRACKERS is the top parameter, BUILD the build bits,
# INT_RESERVE_RESET 8 or the internal pool where that is smaller.
TRACKERS = "TRACKERS"
BUILD = "BUILD"
INT_RESERVE_RESET = "INT_RESERVE_RESET"

# The internal pool, the most internal entries held at once and the top of
# INT_RESERVE: TRACKERS / 16, and 4 below 64 entries
INTERNAL_POOL_SHARE = 16
INTERNAL_POOL_SMALL = 4
INTERNAL_POOL_SMALL_BELOW = 64
INT_RESERVE_LARGE_RESET = 8


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str
    bits: int
    reset: object
    instances: int = 1
    stride: int = 0


REGISTER_MAP = [
    Register("ID", 0x000, "RO", 0xFFFFFFFF, 0x414B4443),
    Register("VERSION", 0x004, "RO", 0x0003FFFF, BUILD),
    Register("CTRL", 0x008, "RW", 0x00000001, 0),
    Register("STATUS", 0x00C, "RO", 0x00000007, 0x4),
    Register("IRQ_STATUS", 0x010, "W1C", 0x0000000F, 0),
    Register("IRQ_ENABLE", 0x014, "RW", 0x0000000F, 0),
    Register("WIN_HBASE", 0x020, "RW", 0xFFFFFFFF, 0, 3, 0x10),
    Register("WIN_SIZE", 0x024, "RW", 0x000FFFFF, 0, 3, 0x10),
    Register("WIN_DBASE", 0x028, "RW", 0x000FFFFF, 0, 3, 0x10),
    Register("WIN_CTRL", 0x02C, "RW", 0x00000001, 0, 3, 0x10),
    Register("QUOTA_MAX_0", 0x060, "RW", 0x000001FF, TRACKERS),
    Register("QUOTA_MAX_1", 0x064, "RW", 0x000001FF, TRACKERS),
    Register("QUOTA_MIN_0", 0x068, "RW", 0x000001FF, 0),
    Register("QUOTA_MIN_1", 0x06C, "RW", 0x000001FF, 0),
    Register("INT_RESERVE", 0x070, "RW", 0x000001FF, INT_RESERVE_RESET),
    Register("SNOOP_TIMEOUT", 0x080, "RW", 0x00FFFFFF, 8192),
    Register("QUARANTINE", 0x084, "RW", 0x000000FF, 16),
    Register("FLIP_THRESHOLD", 0x088, "RW", 0x000000FF, 16),
    Register("FLIP_WINDOW", 0x08C, "RW", 0x0000FFFF, 4096),
    Register("BIAS_BASE", 0x090, "RW", 0x000FFFFF, 0),
    Register("BIAS_SIZE", 0x094, "RW", 0x000FFFFF, 0),
    Register("BIAS_CLEAR", 0x098, "W1S", 0x00000001, 0),
    Register("PART_WAYS_0", 0x0A0, "RW", 0x0000FFFF, 0xFFFF),
    Register("PART_WAYS_1", 0x0A4, "RW", 0x0000FFFF, 0xFFFF),
    Register("PART_WAYS_SHARED", 0x0A8, "RW", 0x0000FFFF, 0xFFFF),
    Register("CONTAIN", 0x0C0, "RW", 0x00000007, 0),
    Register("CONTAIN_MASK", 0x0C4, "RW", 0x0007FFFF, 0),
    Register("ELOG_STATUS", 0x100, "RO", 0x0000FF3F, 0),
    Register("ELOG_HEAD0", 0x104, "RO", 0x03FF031F, 0),
    Register("ELOG_ADDR_LO", 0x108, "RO", 0xFFFFFFFF, 0),
    Register("ELOG_ADDR_HI", 0x10C, "RO", 0x000FFFFF, 0),
    Register("ELOG_CYCLE", 0x110, "RO", 0xFFFFFFFF, 0),
    Register("ELOG_POP", 0x114, "WO", 0xFFFFFFFF, 0),
    Register("ELOG_STICKY", 0x118, "W1C", 0x0007FFFF, 0),
    Register("EVENT_COUNT", 0x200, "RO", 0xFFFFFFFF, 0, 32, 4),
    Register("EVENT_CLEAR", 0x280, "W1S", 0x00000001, 0),
]
REGISTERS = {register.name: register for register in REGISTER_MAP}

VERSION_MINOR = 1
VERSION_MAJOR = 0
VERSION_TWO_HOSTS = 1 << 16
VERSION_ACCEL_PORT = 1 << 17

STATUS_INIT_DONE = 1 << 0
STATUS_ENABLED = 1 << 1
STATUS_IDLE = 1 << 2

IRQ_ERROR_LOGGED = 1 << 0
IRQ_ELOG_OVERFLOW = 1 << 1
IRQ_SNOOP_TIMEOUT = 1 << 2
IRQ_CONTAINED = 1 << 3

ELOG_DEPTH = 32
ELOG_HELD_MASK = 0x3F
ELOG_LOST_SHIFT = 8
ELOG_LOST_MASK = 0xFF

ERROR_CLASSES = {
    "ElogOpcode": 0,
    "ElogBeatCount": 1,
    "ElogAtomicForm": 2,
    "ElogWindow": 3,
    "ElogTagReuse": 4,
    "ElogWritePoison": 5,
    "ElogContained": 6,
    "ElogMemPoison": 7,
    "ElogMemReadErr": 8,
    "ElogMemWriteErr": 9,
    "ElogSnoopTag": 10,
    "ElogSnoopState": 11,
    "ElogSnoopTimeout": 12,
    "ElogSnoopLate": 13,
    "ElogFilterEcc": 14,
    "ElogStaleWriteback": 15,
    "ElogAccSlverr": 16,
    "ElogAccDecerr": 17,
    "ElogBiasRead": 18,
}
SOURCES = {"HOST0": 0, "HOST1": 1, "ACCEL": 2, "INTERNAL": 3}
EVENTS = {
    "HOST0_REQUEST": 0,
    "HOST1_REQUEST": 1,
    "ATOMIC": 2,
    "MEM_READ": 3,
    "MEM_WRITE": 4,
    "SNOOP_SENT": 5,
    "SNOOP_TIMEOUT": 6,
    "BIAS_FLIP": 7,
    "FILTER_CORRECTED": 8,
}
EVENT_COUNTERS = 32
WINDOWS = 3

# Other header constants the specification fixes
HEADER_CONSTANTS = {
    "AK_WIN_COUNT": WINDOWS,
    "AK_WIN_STRIDE": 0x10,
    "AK_WIN_HOST0": 0,
    "AK_WIN_HOST1": 1,
    "AK_WIN_SHARED": 2,
    "AK_EVENT_COUNTERS": EVENT_COUNTERS,
    "AK_EVENTS": len(EVENTS),
    "AK_ELOG_CLASSES": len(ERROR_CLASSES),
    "AK_ELOG_DEPTH": ELOG_DEPTH,
    "AK_ELOG_LOST_MAX": 255,
    "AK_REG_SPACE_SIZE": SPACE_SIZE,
}


def trackers_constants(trackers):
    """Header constants that follow the tracker count."""
    return {"AK_INT_RESERVE_POOL": internal_pool(trackers)}


def class_macro(spec_name):
    words = re.findall(r"[A-Z][a-z]*", spec_name[len("Elog"):])
    return "AK_ELOG_CLASS_" + "_".join(word.upper() for word in words)


def top_parameter(name, default):
    for word in os.environ.get("SIM_PARAMETERS", "").split():
        key, _, value = word.partition("=")
        if key == name:
            return int(value, 0)
    return default


def build_of(dut):
    return "2h" if dut._name == "ak_dcoh_2h" else "1h"


def version_value(build):
    value = VERSION_MINOR | (VERSION_MAJOR << 8)
    return value | (VERSION_TWO_HOSTS if build == "2h" else VERSION_ACCEL_PORT)


def internal_pool(trackers):
    if trackers < INTERNAL_POOL_SMALL_BELOW:
        return INTERNAL_POOL_SMALL
    return trackers // INTERNAL_POOL_SHARE


def reset_value(register, build, trackers):
    if register.reset == TRACKERS:
        return trackers
    if register.reset == BUILD:
        return version_value(build)
    if register.reset == INT_RESERVE_RESET:
        return min(INT_RESERVE_LARGE_RESET, internal_pool(trackers))
    return register.reset


@dataclass(frozen=True)
class Word:
    register: Register
    instance: int
    address: int

    @property
    def label(self):
        if self.register.instances > 1:
            return f"{self.register.name}_{self.instance}"
        return self.register.name


def map_words():
    words = []
    for register in REGISTER_MAP:
        for instance in range(register.instances):
            words.append(Word(register, instance, register.address + register.stride * instance))
    return words


def expected_after_init(build, trackers):
    """Every word as it reads once the block is initialized and left alone."""
    values = {}
    for word in map_words():
        values[word.address] = reset_value(word.register, build, trackers)
    values[REGISTERS["STATUS"].address] |= STATUS_INIT_DONE
    return values


# HEADER PARSER

TOKEN = re.compile(r"\s*(?:(0[xX][0-9a-fA-F]+|[0-9]+)[uUlL]*|([A-Za-z_]\w*)|(<<|>>|<=|>=|==|!=|[-+*/|&^()<>]))")
DEFINE = re.compile(r"#\s*define\s+([A-Za-z_]\w*)(?:\(([A-Za-z_]\w*)\))?(?:\s+(.*))?$")
DIRECTIVE = re.compile(r"#\s*([A-Za-z_]*)\s*(.*)$")
# Operators whose C precedence Python does not keep once they share a level:
# comparisons chain in Python and bind looser than & ^ |, tighter in C.
COMPARISONS = ("<", ">", "<=", ">=", "==", "!=")
ORDER_TOKEN = re.compile(r"<<|>>|<=|>=|==|!=|[<>()&|^]")


class RegisterHeader:
    """The #define lines of a C header and its conditionals (#ifdef, #ifndef,
    #if, #elif, #else, #endif), with a small evaluator for the integer
    expressions a register header uses. Division is integer division, and a
    comparison yields 0 or 1."""

    def __init__(self, path, predefined=None):
        self.objects = {name: str(value) for name, value in (predefined or {}).items()}
        self.functions = {}
        text = Path(path).read_text()
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        # One frame per open conditional: [enclosing text live, this branch
        # live, a branch taken, #else seen]
        frames = []
        for number, line in enumerate(text.splitlines(), start=1):
            line = line.strip()
            live = not frames or frames[-1][1]
            if not line.startswith("#"):
                if line and live:
                    raise ValueError(f"line {number}: not a preprocessor line: {line}")
                continue
            keyword, rest = DIRECTIVE.match(line).groups()
            if keyword in ("ifndef", "ifdef"):
                if not re.fullmatch(r"[A-Za-z_]\w*", rest):
                    raise ValueError(f"line {number}: cannot read {line}")
                defined = rest in self.objects or rest in self.functions
                taken = live and (defined if keyword == "ifdef" else not defined)
                frames.append([live, taken, taken, False])
            elif keyword == "if":
                taken = live and self._condition(rest, number)
                frames.append([live, taken, taken, False])
            elif keyword == "elif":
                if not frames or frames[-1][3]:
                    raise ValueError(f"line {number}: #elif outside a conditional or after #else")
                frame = frames[-1]
                taken = frame[0] and not frame[2] and self._condition(rest, number)
                frame[1] = taken
                frame[2] = frame[2] or taken
            elif keyword == "else":
                if not frames or frames[-1][3] or rest:
                    raise ValueError(f"line {number}: unexpected {line}")
                frame = frames[-1]
                frame[1] = frame[0] and not frame[2]
                frame[2] = True
                frame[3] = True
            elif keyword == "endif":
                if not frames or rest:
                    raise ValueError(f"line {number}: unexpected {line}")
                frames.pop()
            elif keyword == "define":
                if not live:
                    continue
                match = DEFINE.match(line)
                if not match:
                    raise ValueError(f"line {number}: cannot read {line}")
                name, parameter, body = match.groups()
                if parameter:
                    self.functions[name] = (parameter, body or "")
                else:
                    self.objects[name] = body or ""
            else:
                raise ValueError(f"line {number}: unexpected directive {line}")
        if frames:
            raise ValueError("unbalanced conditionals")

    def _condition(self, text, number):
        if not text:
            raise ValueError(f"line {number}: #if or #elif without an expression")
        try:
            return self._evaluate(text, {}) != 0
        except ValueError as error:
            raise ValueError(f"line {number}: {error}") from None

    def names(self):
        return set(self.objects) | set(self.functions)

    def value(self, name):
        return self._evaluate(self.objects[name], {})

    def call(self, name, argument):
        parameter, body = self.functions[name]
        return self._evaluate(body, {parameter: str(argument)})

    def _evaluate(self, text, bindings):
        expression = self._expand(text, bindings, 0)
        self._check_order(expression, text)
        try:
            result = int(eval(expression, {"__builtins__": {}}, {}))  # noqa: S307
        except ZeroDivisionError:
            raise ValueError(f"{text} divides by zero") from None
        if not 0 <= result < 1 << 32:
            raise ValueError(f"{text} gives {result}, not a 32-bit unsigned value")
        return result

    def _expand(self, text, bindings, depth):
        if depth > 16:
            raise ValueError(f"macros nest too deep in {text}")
        tokens = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = TOKEN.match(text, position)
            if not match or match.end() == position:
                raise ValueError(f"cannot evaluate {text!r} at {text[position:]!r}")
            tokens.append(match.groups())
            position = match.end()
        output = []
        index = 0
        while index < len(tokens):
            number, name, operator = tokens[index]
            index += 1
            if number is not None:
                output.append(str(int(number, 0)))
            elif operator == "/":
                output.append("//")
            elif operator is not None:
                output.append(operator)
            elif name in bindings:
                output.append("(" + self._expand(bindings[name], {}, depth + 1) + ")")
            elif name in self.objects:
                output.append("(" + self._expand(self.objects[name], {}, depth + 1) + ")")
            elif name in self.functions and index < len(tokens) and tokens[index][2] == "(":
                level = 0
                argument = []
                while index < len(tokens):
                    token = tokens[index]
                    index += 1
                    if token[2] == "(":
                        level += 1
                        if level == 1:
                            continue
                    elif token[2] == ")":
                        level -= 1
                        if level == 0:
                            break
                    argument.append(next(part for part in token if part is not None))
                parameter, body = self.functions[name]
                inner = {parameter: "(" + self._expand(" ".join(argument), bindings, depth + 1) + ")"}
                output.append("(" + self._expand(body, inner, depth + 1) + ")")
            else:
                raise ValueError(f"unknown name {name} in {text!r}")
        return " ".join(output)

    @staticmethod
    def _check_order(expression, text):
        """Refuses a comparison that shares its level of parentheses with
        another comparison or with & ^ |, where Python's order is not C's."""
        levels = [[0, False]]
        for match in ORDER_TOKEN.finditer(expression):
            token = match.group()
            if token == "(":
                levels.append([0, False])
            elif token == ")":
                levels.pop()
                if not levels:
                    raise ValueError(f"unbalanced parentheses in {text!r}")
            elif token in COMPARISONS:
                levels[-1][0] += 1
            elif token in ("&", "|", "^"):
                levels[-1][1] = True
            if levels[-1][0] > 1 or (levels[-1][0] and levels[-1][1]):
                raise ValueError(f"{text!r} needs parentheses around its comparisons to keep C's order")


def header_register_names(header):
    return {name[3:-len("_OFFSET")] for name in header.names() if name.startswith("AK_") and name.endswith("_OFFSET")}


def header_offsets(header, register):
    macro = f"AK_{register.name}_OFFSET"
    if macro in header.functions:
        return [header.call(macro, instance) for instance in range(register.instances)]
    return [header.value(macro)]


def header_reset(header, register, build):
    if register.name == "VERSION":
        return header.value(f"AK_VERSION_RESET_{build.upper()}")
    return header.value(f"AK_{register.name}_RESET")


def header_fields(header):
    """{register name: {field: (shift, mask)}}, each field given to the
    register with the longest name that prefixes it."""
    registers = sorted(header_register_names(header), key=len, reverse=True)
    fields = {}
    for name in header.names():
        if not name.endswith("_MASK") or name not in header.objects:
            continue
        owner = next((register for register in registers if name.startswith(f"AK_{register}_")), None)
        if owner is None:
            continue
        field = name[len(f"AK_{owner}_"):-len("_MASK")]
        shift_name = f"AK_{owner}_{field}_SHIFT"
        shift = header.value(shift_name) if shift_name in header.objects else None
        fields.setdefault(owner, {})[field] = (shift, header.value(name))
    return fields


def compare_header(header, build, trackers):
    """Problems found between the header and the typed map."""
    problems = []

    def check(label, got, want):
        if got != want:
            shown_got = f"{got:#x}" if isinstance(got, int) else repr(got)
            problems.append(f"{label}: header gives {shown_got}, the specification {want:#x}")

    names = header_register_names(header)
    for name in sorted(names - set(REGISTERS)):
        problems.append(f"header has register {name}, which is not in the map")
    for name in sorted(set(REGISTERS) - names):
        problems.append(f"header lacks register {name}")

    fields = header_fields(header)
    for register in REGISTER_MAP:
        if register.name not in names:
            continue
        try:
            offsets = header_offsets(header, register)
            for instance, offset in enumerate(offsets):
                check(f"{register.name} instance {instance} offset", offset, register.address + register.stride * instance)
            reset = header_reset(header, register, build)
            check(f"{register.name} reset", reset, reset_value(register, build, trackers))
        except (KeyError, ValueError) as error:
            problems.append(f"{register.name}: {error}")
            continue
        union = 0
        for field, (shift, mask) in sorted(fields.get(register.name, {}).items()):
            if shift is None:
                problems.append(f"{register.name}.{field} has a mask but no shift")
                continue
            if mask == 0 or mask & (mask >> shift << shift) != mask or (mask >> shift) & 1 != 1:
                problems.append(f"{register.name}.{field}: shift {shift} does not start mask {mask:#x}")
            width = (mask >> shift).bit_length()
            if mask >> shift != (1 << width) - 1:
                problems.append(f"{register.name}.{field}: mask {mask:#x} is not contiguous")
            if union & mask:
                problems.append(f"{register.name}.{field} overlaps another field")
            union |= mask
        if register.access != "WO":
            check(f"{register.name} field masks together", union, register.bits)
        if reset & ~union and register.access != "WO":
            problems.append(f"{register.name} reset {reset:#x} sets bits outside its fields")

    for spec_name, number in ERROR_CLASSES.items():
        macro = class_macro(spec_name)
        if macro not in header.objects:
            problems.append(f"header lacks {macro} for {spec_name}")
        else:
            check(macro, header.value(macro), number)
    for name, number in SOURCES.items():
        macro = f"AK_SOURCE_{name}"
        if macro not in header.objects:
            problems.append(f"header lacks {macro}")
        else:
            check(macro, header.value(macro), number)
    for name, number in EVENTS.items():
        macro = f"AK_EVENT_{name}"
        if macro not in header.objects:
            problems.append(f"header lacks {macro}")
        else:
            check(macro, header.value(macro), number)
    for macro, number in (HEADER_CONSTANTS | trackers_constants(trackers)).items():
        if macro not in header.objects:
            problems.append(f"header lacks {macro}")
        else:
            check(macro, header.value(macro), number)
    return problems


def c_checks(build, trackers):
    """A C file that compiles only when the header agrees with the map."""
    lines = ['#include "ak_dcoh_regs.h"', "", "#define AK_CHECK(name, condition) typedef char name[(condition) ? 1 : -1]", ""]

    def check(name, expression, value):
        lines.append(f"AK_CHECK(check_{name}, ({expression}) == {value:#x}u);")

    for register in REGISTER_MAP:
        for instance in range(register.instances):
            address = register.address + register.stride * instance
            if register.instances > 1:
                check(f"{register.name}_{instance}_offset", f"AK_{register.name}_OFFSET({instance})", address)
            else:
                check(f"{register.name}_offset", f"AK_{register.name}_OFFSET", address)
        if register.name == "VERSION":
            check("VERSION_reset", f"AK_VERSION_RESET_{build.upper()}", reset_value(register, build, trackers))
        else:
            check(f"{register.name}_reset", f"AK_{register.name}_RESET", reset_value(register, build, trackers))
    for spec_name, number in ERROR_CLASSES.items():
        check(spec_name, class_macro(spec_name), number)
    for name, number in SOURCES.items():
        check(f"source_{name}", f"AK_SOURCE_{name}", number)
    for name, number in EVENTS.items():
        check(f"event_{name}", f"AK_EVENT_{name}", number)
    for macro, number in (HEADER_CONSTANTS | trackers_constants(trackers)).items():
        check(macro, macro, number)
    return "\n".join(lines) + "\n"


def compile_header(build, trackers):
    """Problems reported by the C compiler, or a failure when it is missing."""
    compiler = shutil.which("cc")
    if compiler is None:
        return ["no C compiler (cc) on PATH, the header cannot be compiled"]
    problems = []
    workdir = Path.cwd()
    for defined in (None, trackers):
        source = workdir / f"header_check_{defined or 'default'}.c"
        source.write_text(c_checks(build, 256 if defined is None else defined))
        command = [compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic-errors", "-Werror", "-fsyntax-only", f"-I{HEADER.parent}"]
        if defined is not None:
            command.append(f"-DAK_TRACKERS={defined}u")
        command.append(str(source))
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            problems.append(f"{' '.join(command)} failed:\n{result.stderr.strip()}")
    return problems


# APB

@dataclass
class Completion:
    data: int
    error: int
    waits: int


class ApbProbe:
    """APB master that reports every completion as it is, PSLVERR included."""

    def __init__(self, dut, error):
        self.dut = dut
        self.error = error
        self.transfers = 0
        self.worst_waits = 0
        self.idle()

    def idle(self):
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(dut, f"apb_{name}").value = 0

    async def transfer(self, address, write, data=0, strobe=0xF):
        """Starts in the cycle after the edge the caller last waited on."""
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data if write else 0
        dut.apb_pstrb.value = strobe if write else 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        waits = 0
        while True:
            await RisingEdge(dut.clk)
            ready = value_of(dut.apb_pready)
            if ready == 1:
                break
            if ready is None:
                self.error(f"APB {address:#05x}: PREADY is X")
            waits += 1
            if waits > APB_HANG_WAITS:
                self.error(f"APB {address:#05x}: no PREADY after {APB_HANG_WAITS} wait states")
                break
        read_data = value_of(dut.apb_prdata)
        error = value_of(dut.apb_pslverr)
        self.idle()
        self.transfers += 1
        self.worst_waits = max(self.worst_waits, waits)
        kind = "write" if write else "read"
        if waits > MAX_WAIT_STATES:
            self.error(f"APB {kind} of {address:#05x} took {waits} wait states, at most {MAX_WAIT_STATES} allowed")
        if error is None:
            self.error(f"APB {kind} of {address:#05x}: PSLVERR is X")
            error = -1
        if not write and read_data is None:
            self.error(f"APB read of {address:#05x}: PRDATA holds X")
            read_data = -1
        return Completion(read_data if not write else 0, error, waits)

    async def read(self, address, error=0):
        completion = await self.transfer(address, False)
        if completion.error != error:
            self.error(f"read of {address:#05x}: PSLVERR {completion.error}, expected {error}")
        if error and completion.data != 0:
            self.error(f"read of {address:#05x} with PSLVERR returned {completion.data:#x}, expected 0")
        return completion.data

    async def write(self, address, value, error=0, strobe=0xF):
        completion = await self.transfer(address, True, value, strobe)
        if completion.error != error:
            self.error(f"write of {value:#x} to {address:#05x}: PSLVERR {completion.error}, expected {error}")

    async def expect(self, address, want, what):
        got = await self.read(address)
        if got != want:
            self.error(f"{what}: {address:#05x} reads {got:#x}, expected {want:#x}")
        return got

    def check_waits(self):
        if self.transfers == 0:
            self.error("no APB transfer was made")
        if self.worst_waits > MAX_WAIT_STATES:
            self.error(f"worst transfer took {self.worst_waits} wait states")


# BENCH FOR REGISTER-ONLY TESTS

HOST_INPUTS = {
    "req": ("valid", "opcode", "tag", "addr"),
    "rwd": ("valid", "opcode", "tag", "addr", "amo_op", "amo_size", "data", "poison", "last"),
    "birsp": ("valid", "tag", "state", "data", "poison"),
    "ndr": ("ready", "credit"),
    "drs": ("ready", "credit"),
    "bisnp": ("ready", "credit"),
}
MEMORY_INPUTS = ("awready", "wready", "bid", "bresp", "bvalid", "arready", "rid", "rdata", "rresp", "rlast", "ruser", "rvalid")
ACCEL_INPUTS = (
    "awid", "awaddr", "awlen", "awsize", "awburst", "awatop", "awvalid", "wdata", "wstrb", "wlast", "wpoison",
    "wvalid", "bready", "arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "rready",
)  # fmt: skip


class Bench:
    """Clock, reset and quiet ports around the APB probe. The memory takes
    every command and never answers, which no register test needs."""

    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.watchdog_cycles = watchdog_cycles
        self.build = build_of(dut)
        self.trackers = top_parameter("TRACKERS", 256)
        self.hosts = ["h0", "h1"] if self.build == "2h" else ["h0"]
        self.errors = []
        self.cycle = 0
        self.reset_end = 0
        self.memory_commands = 0
        self.apb = ApbProbe(dut, self.error)
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= MAX_ERRORS_SHOWN:
            self.dut._log.error("cycle %d: %s", self.cycle, text)

    def check(self):
        self.apb.check_waits()
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    def launch(self):
        self.drive_quiet_inputs()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._count_cycles())
        cocotb.start_soon(self._watchdog())

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, self.watchdog_cycles)
        self.error(f"watchdog: test still running after {self.watchdog_cycles} cycles")
        raise AssertionError("watchdog expired")

    def drive_quiet_inputs(self):
        dut = self.dut
        for host in self.hosts:
            for channel, names in HOST_INPUTS.items():
                for name in names:
                    getattr(dut, f"{host}_{channel}_{name}").value = 1 if name == "ready" else 0
        for memory in ("m0", "m1"):
            for name in MEMORY_INPUTS:
                getattr(dut, f"{memory}_{name}").value = 1 if name.endswith("ready") else 0
        if self.build == "1h":
            for name in ACCEL_INPUTS:
                getattr(dut, f"acc_{name}").value = 1 if name.endswith("ready") else 0

    async def _count_cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            for memory in ("m0", "m1"):
                for name in ("awvalid", "wvalid", "arvalid"):
                    if value_of(getattr(dut, f"{memory}_{name}")) != 0:
                        self.memory_commands += 1

    async def reset(self):
        """Returns right after the last reset edge, with rst_n driven high,
        so a transfer started next begins in the first cycle out of reset."""
        dut = self.dut
        dut.rst_n.value = 0
        self.apb.idle()
        self.drive_quiet_inputs()
        for index in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
            if index < RESET_SETTLE_CYCLES:
                continue
            for name in ("apb_pready", "apb_pslverr", "irq"):
                if value_of(getattr(dut, name)) != 0:
                    self.error(f"{name} is not low in reset")
        dut.rst_n.value = 1
        self.reset_end = self.cycle

    async def wait_init_done(self):
        """Polls STATUS and checks that INIT_DONE rose within its limit."""
        while True:
            status = await self.apb.read(REGISTERS["STATUS"].address)
            sampled = self.cycle - self.reset_end
            if status & STATUS_INIT_DONE:
                return status
            if sampled > INIT_DONE_LIMIT:
                self.error(f"STATUS.INIT_DONE still low {sampled} cycles after reset")
                return status

    async def bring_up(self):
        await self.reset()
        await ClockCycles(self.dut.clk, POST_RESET_CYCLES)
        return await self.wait_init_done()

    async def check_map(self, expected, what):
        for word in map_words():
            await self.apb.expect(word.address, expected[word.address], f"{what}, {word.label}")


class RegisterTest(BenchBaseTest):
    bench_class = Bench
    start_options = None


# TESTS

# QUARANTINE is clamped to the depth of the build's quarantine table,
# INT_RESERVE to the internal pool, and INT_RESERVE and QUOTA_MAX read 1
# after a write of 0
QUARANTINE_DEPTH = {"1h": 64, "2h": 32}


def read_back(register, value, build, trackers):
    field = value & register.bits
    if register.name == "QUARANTINE":
        return min(field, QUARANTINE_DEPTH[build])
    if register.name == "INT_RESERVE":
        return min(max(field, 1), internal_pool(trackers))
    if register.name in ("QUOTA_MAX_0", "QUOTA_MAX_1"):
        return max(field, 1)
    return field

@pyuvm.test()
class test_header_against_block(RegisterTest):
    """The software header agrees with the specification's map and with the block."""

    async def scenario(self, bench):
        header = RegisterHeader(HEADER, {"AK_TRACKERS": f"{bench.trackers}u"})
        for problem in compare_header(header, bench.build, bench.trackers):
            bench.error(f"header: {problem}")
        for problem in compile_header(bench.build, bench.trackers):
            bench.error(f"header: {problem}")

        await bench.bring_up()
        fields = header_fields(header)
        for name in sorted(header_register_names(header) & set(REGISTERS)):
            register = REGISTERS[name]
            reset = header_reset(header, register, bench.build)
            if name == "STATUS":
                reset |= header.value("AK_STATUS_INIT_DONE_MASK")
            for instance, offset in enumerate(header_offsets(header, register)):
                await bench.apb.expect(offset, reset, f"header reset of {name} instance {instance}")

        for name in sorted(header_register_names(header) & set(REGISTERS)):
            register = REGISTERS[name]
            if register.access != "RW":
                continue
            union = 0
            for _, mask in fields.get(name, {}).values():
                union |= mask
            reset = header_reset(header, register, bench.build)
            for instance, offset in enumerate(header_offsets(header, register)):
                await bench.apb.write(offset, ALL_ONES)
                await bench.apb.expect(offset, read_back(register, union, bench.build, bench.trackers),
                                       f"header fields of {name} instance {instance} after all ones")
                await bench.apb.write(offset, reset)
                await bench.apb.expect(offset, reset, f"{name} instance {instance} restored")
        bench.check()


@pyuvm.test()
class test_reset_values(RegisterTest):
    """Every register reads its reset value, from random flops and again after writes."""

    async def scenario(self, bench):
        dut = bench.dut
        rw_words = [word for word in map_words() if word.register.access == "RW"]
        for round_index in range(2):
            await bench.reset()
            await ClockCycles(dut.clk, POST_RESET_CYCLES)
            # INIT_DONE has only an upper bound on its rise, so it is not compared here
            status = await bench.apb.read(REGISTERS["STATUS"].address)
            if status & ~STATUS_INIT_DONE != STATUS_IDLE:
                bench.error(f"round {round_index}: STATUS reads {status:#x} right after reset, expected IDLE only")
            await bench.wait_init_done()
            expected = expected_after_init(bench.build, bench.trackers)
            await bench.check_map(expected, f"round {round_index} after reset")
            for word in rw_words:
                await bench.apb.write(word.address, ~expected[word.address] & word.register.bits)
        bench.check()


@pyuvm.test()
class test_version_build_bits(RegisterTest):
    """VERSION carries the version and the build bits of this top."""

    async def scenario(self, bench):
        dut = bench.dut
        await bench.reset()
        await ClockCycles(dut.clk, POST_RESET_CYCLES)
        version = await bench.apb.read(REGISTERS["VERSION"].address)
        two_hosts = int(bench.build == "2h")
        accel_port = int(hasattr(dut, "acc_awvalid"))
        if version & 0xFF != VERSION_MINOR or (version >> 8) & 0xFF != VERSION_MAJOR:
            bench.error(f"VERSION {version:#x}: expected version {VERSION_MAJOR}.{VERSION_MINOR}")
        if bool(version & VERSION_TWO_HOSTS) != bool(two_hosts):
            bench.error(f"VERSION {version:#x}: bit 16 should be {two_hosts} in the {bench.build} build")
        if bool(version & VERSION_ACCEL_PORT) != bool(accel_port):
            bench.error(f"VERSION {version:#x}: bit 17 should be {accel_port}, the top has{'' if accel_port else ' no'} accelerator port")
        if version & ~0x3FFFF:
            bench.error(f"VERSION {version:#x}: unused bits set")
        bench.check()


@pyuvm.test()
class test_register_access(RegisterTest):
    """RW bits hold what is written, RO and cleared bits ignore writes, ELOG_POP reads 0."""

    async def scenario(self, bench):
        dut = bench.dut
        await bench.bring_up()
        apb = bench.apb
        expected = expected_after_init(bench.build, bench.trackers)
        status = REGISTERS["STATUS"].address

        for word in map_words():
            register = word.register
            address = word.address
            label = word.label
            if register.access == "RW":
                await apb.write(address, ALL_ONES)
                await apb.expect(address, read_back(register, ALL_ONES, bench.build, bench.trackers), f"{label} after all ones")
                if register.name == "CTRL":
                    await apb.expect(status, STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE, "STATUS with ENABLE set")
                if register.name == "IRQ_ENABLE":
                    await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
                    if value_of(dut.irq) != 0:
                        bench.error("irq is high with every enable set and IRQ_STATUS clear")
                await apb.write(address, 0)
                await apb.expect(address, read_back(register, 0, bench.build, bench.trackers), f"{label} after zeros")
                if register.name == "CTRL":
                    await apb.expect(status, STATUS_INIT_DONE | STATUS_IDLE, "STATUS with ENABLE clear")
                # The strobe is ignored, so a write with one strobe bit is a full word
                pattern = bench.rng.getrandbits(32)
                await apb.write(address, pattern, strobe=0x1)
                await apb.expect(address, read_back(register, pattern, bench.build, bench.trackers),
                                 f"{label} after {pattern:#x} with strobe 0x1")
                await apb.write(address, expected[address])
                await apb.expect(address, expected[address], f"{label} restored")
            elif register.access == "RO":
                for value in (ALL_ONES, 0, bench.rng.getrandbits(32)):
                    await apb.write(address, value)
                    await apb.expect(address, expected[address], f"read-only {label} after writing {value:#x}")
            elif register.access == "WO":
                await apb.expect(address, 0, f"write-only {label}")
            elif register.access == "W1C":
                await apb.write(address, ALL_ONES)
                await apb.expect(address, 0, f"{label} after writing ones while clear")

        # W1S with nothing written as 1
        bias_clear = REGISTERS["BIAS_CLEAR"].address
        event_clear = REGISTERS["EVENT_CLEAR"].address
        commands = bench.memory_commands
        await apb.write(bias_clear, 0)
        await apb.write(event_clear, 0)
        await ClockCycles(dut.clk, 64)
        await apb.expect(bias_clear, 0, "BIAS_CLEAR after writing 0")
        await apb.expect(event_clear, 0, "EVENT_CLEAR after writing 0")
        if bench.memory_commands != commands:
            bench.error("a write of 0 to BIAS_CLEAR or EVENT_CLEAR sent memory commands")

        # ELOG_POP on an empty log
        await apb.write(REGISTERS["ELOG_POP"].address, ALL_ONES)
        await apb.expect(REGISTERS["ELOG_STATUS"].address, 0, "ELOG_STATUS after a pop of the empty log")

        event_count = REGISTERS["EVENT_COUNT"]
        for event in range(len(EVENTS), EVENT_COUNTERS):
            await apb.expect(event_count.address + 4 * event, 0, f"EVENT_COUNT_{event}")
        await bench.check_map(expected, "after the access checks")
        bench.check()


@pyuvm.test()
class test_error_responses(RegisterTest):
    """Unaligned and unmapped addresses give PSLVERR, read 0 and write nothing."""

    async def scenario(self, bench):
        dut = bench.dut
        await bench.bring_up()
        apb = bench.apb
        expected = expected_after_init(bench.build, bench.trackers)
        mapped = set(expected)
        unmapped = [address for address in range(0, SPACE_SIZE, SWEEP_STEP) if address not in mapped]
        unaligned = [address + offset for address in sorted(mapped) for offset in (1, 2, 3)]
        if len(unmapped) + len(mapped) != SPACE_SIZE // SWEEP_STEP:
            bench.error("the sweep does not cover the space")

        for pattern in (ALL_ONES, 0):
            for address in unmapped + unaligned:
                await apb.write(address, pattern, error=1)
                await apb.read(address, error=1)
            await bench.check_map(expected, f"after writing {pattern:#x} to every unmapped and unaligned address")
        dut._log.info("swept %d unmapped words and %d unaligned addresses", len(unmapped), len(unaligned))
        bench.check()


@pyuvm.test()
class test_transfer_in_first_cycle(RegisterTest):
    """A transfer whose setup phase is the first cycle out of reset completes normally."""

    async def scenario(self, bench):
        apb = bench.apb
        identifier = REGISTERS["ID"]
        irq_enable = REGISTERS["IRQ_ENABLE"].address

        await bench.reset()
        completion = await apb.transfer(identifier.address, False)
        if completion.error != 0 or completion.data != identifier.reset:
            bench.error(
                f"ID read in the first cycle: data {completion.data:#x} PSLVERR {completion.error}, "
                f"expected {identifier.reset:#x} without error"
            )

        await bench.reset()
        pattern = 0xA
        completion = await apb.transfer(irq_enable, True, pattern)
        if completion.error != 0:
            bench.error("IRQ_ENABLE write in the first cycle ended with PSLVERR")
        await apb.expect(irq_enable, pattern, "IRQ_ENABLE written in the first cycle")
        bench.check()


# TESTS WITH TRAFFIC

class RegisterTrafficEnv(DcohEnv):
    """Notes the cycle reset ends, which ELOG_CYCLE counts from."""

    async def reset(self, cycles=8, check=True):
        await super().reset(cycles, check)
        self.reset_end = self.cycle


class RegisterTrafficTest(DcohBaseTest):
    watchdog_cycles = 100_000
    start_options = {"check_reset": True}
    bench_class = RegisterTrafficEnv


@pyuvm.test()
class test_write_one_to_clear(RegisterTrafficTest):
    """IRQ_STATUS and ELOG_STICKY clear only the bits written as 1."""

    async def scenario(self, env):
        dut = env.dut
        apb = ApbProbe(env.dut, env.error)
        window_class = ERROR_CLASSES["ElogWindow"]
        contained_class = ERROR_CLASSES["ElogContained"]
        irq_status = REGISTERS["IRQ_STATUS"].address
        irq_enable = REGISTERS["IRQ_ENABLE"].address
        sticky = REGISTERS["ELOG_STICKY"].address

        # One window fault contains host 0, and the rest of its messages overflow the log
        await apb.write(REGISTERS["CONTAIN_MASK"].address, 1 << window_class)
        env.model.contain_mask = 1 << window_class
        fault = traffic.faulty(env, env.rng, 0, 0, "window")
        env.send(fault)
        await env.wait_quiet()
        await ClockCycles(dut.clk, 32)
        await apb.expect(REGISTERS["CONTAIN"].address, 1 << SOURCES["HOST0"], "CONTAIN after the window fault")
        await apb.expect(irq_status, IRQ_ERROR_LOGGED | IRQ_CONTAINED, "IRQ_STATUS after the window fault")
        read_cycle = env.cycle

        head = await apb.read(REGISTERS["ELOG_HEAD0"].address)
        want = window_class | (SOURCES["HOST0"] << 8) | (fault.tag << 16)
        if head != want:
            env.error(f"ELOG_HEAD0 {head:#x}, expected {want:#x} (class, source, tag)")
        await apb.expect(REGISTERS["ELOG_ADDR_LO"].address, fault.addr & 0xFFFFFFFF, "ELOG_ADDR_LO")
        await apb.expect(REGISTERS["ELOG_ADDR_HI"].address, fault.addr >> 32, "ELOG_ADDR_HI")
        logged = await apb.read(REGISTERS["ELOG_CYCLE"].address)
        earliest = fault.accept_cycle - env.reset_end - 4
        latest = read_cycle - env.reset_end + 4
        if not earliest <= logged <= latest:
            env.error(f"ELOG_CYCLE {logged}, expected between {earliest} and {latest}")
        await apb.expect(REGISTERS["ELOG_POP"].address, 0, "ELOG_POP with entries held")

        contained = ELOG_DEPTH + 1
        for line in range(contained):
            env.send(traffic.read(env, 0, line))
        await env.wait_quiet()
        await ClockCycles(dut.clk, 32)
        lost = 1 + contained - ELOG_DEPTH
        await apb.expect(REGISTERS["ELOG_STATUS"].address, ELOG_DEPTH | (lost << ELOG_LOST_SHIFT), "ELOG_STATUS when full")
        both = (1 << window_class) | (1 << contained_class)
        await apb.expect(sticky, both, "ELOG_STICKY")
        set_bits = IRQ_ERROR_LOGGED | IRQ_ELOG_OVERFLOW | IRQ_CONTAINED
        await apb.expect(irq_status, set_bits, "IRQ_STATUS with the log overflowed")
        if value_of(dut.irq) != 0:
            env.error("irq is high with IRQ_ENABLE clear")

        # IRQ_STATUS, with irq following the enabled bits
        await apb.write(irq_enable, IRQ_ELOG_OVERFLOW)
        await ClockCycles(dut.clk, IRQ_SETTLE_CYCLES)
        if value_of(dut.irq) != 1:
            env.error("irq is low with ELOG_OVERFLOW set and enabled")
        steps = [
            (0, set_bits),
            (IRQ_SNOOP_TIMEOUT, set_bits),
            (IRQ_ERROR_LOGGED, IRQ_ELOG_OVERFLOW | IRQ_CONTAINED),
            (~IRQ_ELOG_OVERFLOW & ALL_ONES, IRQ_ELOG_OVERFLOW),
            (IRQ_ELOG_OVERFLOW, 0),
        ]
        for written, remaining in steps:
            await apb.write(irq_status, written)
            await apb.expect(irq_status, remaining, f"IRQ_STATUS after writing {written:#x}")
            want_irq = int(bool(remaining & IRQ_ELOG_OVERFLOW))
            if value_of(dut.irq) != want_irq:
                env.error(f"irq {value_of(dut.irq)} with IRQ_STATUS {remaining:#x} and only ELOG_OVERFLOW enabled")

        # ELOG_STICKY
        steps = [
            (0, both),
            (1 << ERROR_CLASSES["ElogOpcode"], both),
            (1 << window_class, 1 << contained_class),
            (~(1 << contained_class) & ALL_ONES, 1 << contained_class),
            (1 << contained_class, 0),
        ]
        for written, remaining in steps:
            await apb.write(sticky, written)
            await apb.expect(sticky, remaining, f"ELOG_STICKY after writing {written:#x}")

        # Popping leaves the lost count and empties the head registers at the end
        await apb.write(REGISTERS["ELOG_POP"].address, 0)
        head = await apb.read(REGISTERS["ELOG_HEAD0"].address)
        if head & 0x1F != contained_class:
            env.error(f"ELOG_HEAD0 {head:#x} after one pop, expected class {contained_class}")
        for count in range(ELOG_DEPTH - 1, 0, -1):
            status = await apb.read(REGISTERS["ELOG_STATUS"].address)
            if status & ELOG_HELD_MASK != count:
                env.error(f"ELOG_STATUS {status:#x}, expected {count} held")
                break
            await apb.write(REGISTERS["ELOG_POP"].address, ALL_ONES)
        status = await apb.read(REGISTERS["ELOG_STATUS"].address)
        if status & ELOG_HELD_MASK != 0:
            env.error(f"ELOG_STATUS {status:#x} after popping every entry")
        for name in ("ELOG_HEAD0", "ELOG_ADDR_LO", "ELOG_ADDR_HI", "ELOG_CYCLE"):
            await apb.expect(REGISTERS[name].address, 0, f"{name} with the log empty")
        await apb.write(REGISTERS["ELOG_POP"].address, 0)
        await apb.expect(REGISTERS["ELOG_STATUS"].address, status, "ELOG_STATUS after a pop of the empty log")

        await apb.write(REGISTERS["CONTAIN"].address, 0)
        await apb.write(REGISTERS["CONTAIN_MASK"].address, 0)
        env.model.contained[0] = False
        env.model.contain_mask = 0
        await apb.expect(irq_status, 0, "IRQ_STATUS at the end")
        apb.check_waits()
        env.check()


@pyuvm.test()
class test_event_clear(RegisterTrafficTest):
    """A 1 written to EVENT_CLEAR zeroes every counter, other writes leave them."""

    async def scenario(self, env):
        dut = env.dut
        apb = ApbProbe(env.dut, env.error)
        counters = [REGISTERS["EVENT_COUNT"].address + 4 * event for event in range(EVENT_COUNTERS)]
        clear = REGISTERS["EVENT_CLEAR"].address

        def memory_counts():
            return (sum(channel.read_count for channel in env.memory), sum(channel.write_count for channel in env.memory))

        async def check_counters(want, what):
            for event, address in enumerate(counters):
                await apb.expect(address, want.get(event, 0), f"EVENT_COUNT_{event} {what}")

        lines = 6
        for line in range(lines):
            env.send(traffic.read(env, 0, line))
            env.send(traffic.write(env, 0, 64 + line, env.rng.getrandbits(512)))
        await env.wait_quiet()
        await ClockCycles(dut.clk, 16)
        reads, writes = memory_counts()
        if reads == 0 or writes == 0:
            env.error(f"the memory saw {reads} reads and {writes} writes")
        counts = {EVENTS["HOST0_REQUEST"]: 2 * lines, EVENTS["MEM_READ"]: reads, EVENTS["MEM_WRITE"]: writes}
        await check_counters(counts, "after traffic")

        await apb.write(clear, 0)
        await check_counters(counts, "after writing 0 to EVENT_CLEAR")
        await apb.write(clear, ALL_ONES & ~1)
        await check_counters(counts, "after writing EVENT_CLEAR with bit 0 clear")
        await apb.write(clear, 1)
        await check_counters({}, "after EVENT_CLEAR")

        env.send(traffic.read(env, 0, lines))
        await env.wait_quiet()
        await ClockCycles(dut.clk, 16)
        after_reads, after_writes = memory_counts()
        counts = {EVENTS["HOST0_REQUEST"]: 1, EVENTS["MEM_READ"]: after_reads - reads, EVENTS["MEM_WRITE"]: after_writes - writes}
        await check_counters(counts, "counting again after the clear")
        apb.check_waits()
        env.check()


@pyuvm.test()
class test_bias_clear(RegisterTrafficTest):
    """BIAS_CLEAR zeroes the table and reads 1 until every write response is back."""

    start_options = {"enable": False, "windows": False, "check_reset": True}

    async def scenario(self, env):
        dut = env.dut
        apb = ApbProbe(env.dut, env.error)
        base_mb = 0x010
        size_mb = 1
        first_line = (base_mb << 20) >> 6
        table_lines = (size_mb << 20) >> 6
        table = range(first_line, first_line + table_lines)
        written = {}
        outside = []
        responses = [0]
        pass_response = env.on_memory_write_response

        def on_write(line, data, poison):
            if line in table:
                written[line] = written.get(line, 0) + 1
                if data != 0 or poison:
                    env.error(f"bias clear wrote line {line:#x} with data {data:#x} poison {poison}")
            else:
                outside.append(line)

        def on_response(line):
            responses[0] += 1
            pass_response(line)

        env.on_memory_write = on_write
        env.on_memory_write_response = on_response
        clear = REGISTERS["BIAS_CLEAR"].address
        await apb.write(REGISTERS["BIAS_BASE"].address, base_mb)
        await apb.write(REGISTERS["BIAS_SIZE"].address, size_mb)

        await apb.write(clear, 0)
        await ClockCycles(dut.clk, 64)
        await apb.expect(clear, 0, "BIAS_CLEAR after writing 0")
        if written or outside:
            env.error("writing 0 to BIAS_CLEAR started memory writes")

        await apb.write(clear, 1)
        started = env.cycle
        await apb.expect(clear, 1, "BIAS_CLEAR right after the start")
        # Back-to-back reads, so that a 0 read early is seen within a few cycles.
        # Two channels take a line each per cycle at best, and four times the line
        # count leaves room for a clear at a quarter of that rate.
        limit = 4 * table_lines
        while True:
            value = await apb.read(clear)
            if value == 0:
                break
            if value != 1:
                env.error(f"BIAS_CLEAR reads {value:#x}")
                break
            if env.cycle - started > limit:
                env.error(f"BIAS_CLEAR still reads 1 after {limit} cycles, {len(written)} of {table_lines} lines written")
                break
        waited = env.cycle - started

        total = sum(written.values())
        if responses[0] != total + len(outside) or any(channel.outstanding() for channel in env.memory):
            env.error(f"BIAS_CLEAR read 0 with {responses[0]} of {total + len(outside)} write responses returned")
        if len(written) != table_lines:
            env.error(f"the clear wrote {len(written)} of {table_lines} table lines")
        if outside:
            env.error(f"the clear wrote {len(outside)} lines outside the table, first {outside[0]:#x}")
        for line in table:
            data, poison = env.store.read(line)
            if data != 0 or poison:
                env.error(f"table line {line:#x} holds {data:#x} poison {poison} after the clear")
                break
        await apb.expect(clear, 0, "BIAS_CLEAR after the clear")
        env.log.info("bias clear of %d lines took about %d cycles", table_lines, waited)
        apb.check_waits()
        env.check()
