import logging
import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge

from model import spec
from model.windows import Window, WindowSet

from .commit_monitor import CommitMonitor
from .env import (
    HOST_WINDOW_BASE,
    HOST_WINDOW_DPA,
    PRIVATE_WINDOW_MB,
    SHARED_WINDOW_BASE,
    SHARED_WINDOW_DPA,
    SHARED_WINDOW_MB,
    hold_reset,
    idle_accelerator,
    start_clock,
)
from .host_agent import CREDIT_POOLS, CREDIT_RETURNS, credit_pool
from .memory_agent import MemoryChannel, MemoryStore, one_byte
from .registers import Registers
from .signals import Port, bit, value_of

INBOUND = ("req", "rwd", "birsp")
OUTBOUND = ("ndr", "drs", "bisnp")
FIELDS = {
    "req": ["valid", "ready", "opcode", "tag", "addr", "credit", "wb_credit"],
    "rwd": ["valid", "ready", "opcode", "tag", "addr", "amo_op", "amo_size",
            "data", "poison", "last", "credit", "wb_credit"],
    "birsp": ["valid", "ready", "tag", "state", "data", "poison", "credit"],
    "ndr": ["valid", "ready", "opcode", "tag", "err_code", "credit"],
    "drs": ["valid", "ready", "tag", "data", "poison", "state", "credit"],
    "bisnp": ["valid", "ready", "opcode", "tag", "addr", "credit"],
}  # fmt: skip

STATE_I = "I"
STATE_S = "S"
STATE_E = "E"
STATE_M = "M"

REQUEST_KINDS = {
    "RD": ("req", spec.OP_RD),
    "RD_S": ("req", spec.OP_RD_S),
    "RD_E": ("req", spec.OP_RD_E),
    "EVICT": ("req", spec.OP_EVICT),
    "WR": ("rwd", spec.OP_WR),
    "WR_EVICT": ("rwd", spec.OP_WR_EVICT),
    "ATOMIC": ("rwd", spec.OP_ATOMIC),
    "CAS_FAIL": ("rwd", spec.OP_ATOMIC),
}
WRITEBACKS = ("WR_EVICT", "EVICT")
GRANT_NAMES = {spec.GRANT_I: "GrantI", spec.GRANT_S: "GrantS", spec.GRANT_E: "GrantE"}
ERROR_NAMES = {
    spec.ERR_UNSUPPORTED: "Unsupported",
    spec.ERR_BEAT_COUNT: "BeatCount",
    spec.ERR_ATOMIC_FORM: "AtomicForm",
    spec.ERR_WINDOW: "Window",
    spec.ERR_POISON: "Poison",
    spec.ERR_CONTAINED: "Contained",
}

# Atomics act on the low 64 bits of the line, so a line that holds a small
# integer reads back as that integer.
ATOMIC_SIZE = 1
CAS_SWAP_VALUE = 0x5A5A_0000_C0DE
CAS_NEVER_EQUAL = (1 << 64) - 1

OUTBOUND_BUFFER = 32
LINES_PER_MB = 1 << 14
SNOOPS_PER_HOST = 32
SNOOPS_IN_ALL = 64

# The timer of a snoop starts when egress takes it, which can be a few cycles
# before the host sees it, so a device write this close to the timeout is
# taken as written after it.
TIMEOUT_MARGIN = 16
# The engine checks its snoops one a cycle, so a timeout can fire this much
# after it falls due
TIMEOUT_SCAN = 128

# Bias table, placed above every window
BIAS_BASE_MB = 0x100
BIAS_SIZE_MB = 1
BIAS_CLEAR_LIMIT = 60_000

# FILTER TAG RAM
# The hierarchical path of the filter tag RAM array below the top and the word
# that holds a given set belong to the filter's RAM wrapper. Until the path is
# filled in, a test that injects a filter error fails at the injection.
FILTER_TAG_RAM_PATH = ("u_core.u_filter.u_banks.g_bank[{bank}].u_ram.g_macros"
                       ".g_bank[{macro}].g_slice[0].g_ram.u_macro.mem")
FILTER_BANKS = 8


def filter_tag_word(dut, set_index):
    """RAM path and word of a set. The bank is the low bits of the set index,
    and the rows of a bank fill one macro after the other. Bits 0 and 1 of
    the word are the presence bits of way 0."""
    bank = set_index % FILTER_BANKS
    row = set_index // FILTER_BANKS
    depth = len(find_handle(dut, FILTER_TAG_RAM_PATH.format(bank=bank, macro=0)))
    return FILTER_TAG_RAM_PATH.format(bank=bank, macro=row // depth), row % depth


FILTER_RAM_CHECKER_PATH = "u_core.u_filter.u_banks.g_bank[{bank}].u_ram.u_ak_ram_sp_chk"


def forget_filter_row(dut, set_index):
    """Tell the RAM wrapper's checker that a set's row no longer holds what was
    written, so that reading the corrupted row back is not flagged."""
    checker = find_handle(dut, FILTER_RAM_CHECKER_PATH.format(bank=set_index % FILTER_BANKS))
    written = int(checker.written_q.value)
    checker.written_q.value = Immediate(written & ~(1 << (set_index // FILTER_BANKS)))


def find_handle(root, path):
    """Handle at a dotted path, where a part may carry an index (gen_bank[1])."""
    handle = root
    for part in path.split("."):
        name, _, index = part.partition("[")
        handle = getattr(handle, name)
        if index:
            handle = handle[int(index.rstrip("]"), 0)]
    return handle


def inject_filter_double_bit_error(dut, ram_path, word, bits=(0, 1)):
    """Flip two bits of one stored word of a RAM model. Returns an error text or None."""
    try:
        entry = find_handle(dut, ram_path)[word]
    except (AttributeError, IndexError, TypeError, ValueError) as problem:
        return f"no RAM word {word} at {ram_path} ({problem})"
    stored = value_of(entry)
    if stored is None:
        return f"RAM word {word} at {ram_path} holds X"
    mask = 0
    for position in bits:
        mask |= 1 << position
    entry.value = stored ^ mask
    return None


def atomic_fields(kind, operand=1):
    """amo_op, amo_size and data of an ATOMIC (add operand) or a CAS_FAIL."""
    if kind == "CAS_FAIL":
        data = CAS_SWAP_VALUE | (CAS_NEVER_EQUAL << (8 * spec.CAS_COMPARE_BYTE))
        return spec.AMO_CAS, ATOMIC_SIZE, data
    return spec.AMO_ADD, ATOMIC_SIZE, operand


def shared_line(index):
    """DPA line of line index of the shared window."""
    return SHARED_WINDOW_DPA * LINES_PER_MB + index


def parameter(name, default):
    for word in os.environ.get("SIM_PARAMETERS", "").split():
        key, _, value = word.partition("=")
        if key == name:
            return int(value, 0)
    return default


# RECORDS
@dataclass
class CacheLine:
    state: str
    data: int
    poison: bool = False


@dataclass
class Response:
    host: int
    tag: int
    channel: str
    kind: str  # CMP, ERR or DRS
    err_code: int = 0
    data: int = 0
    poison: bool = False
    state: int = spec.GRANT_I
    cycle: int = -1

    def describe(self):
        if self.kind == "DRS":
            grant = GRANT_NAMES.get(self.state, str(self.state))
            return f"DRS {grant} poison {int(self.poison)} data {self.data:#x}"
        if self.kind == "ERR":
            return f"NDR ERR({ERROR_NAMES.get(self.err_code, self.err_code)})"
        return "NDR CMP"


@dataclass
class Request:
    host: int
    kind: str
    line: int
    tag: int
    channel: str
    opcode: int
    addr: int
    data: int = 0
    poison: bool = False
    amo_op: int = 0
    amo_size: int = 0
    queued_cycle: int = -1
    accept_cycle: int = -1
    commit_cycle: int = -1
    response: Response = None
    forced: bool = False

    def describe(self):
        return f"h{self.host} {self.kind} tag {self.tag:#x} line {self.line:#x}"


@dataclass
class Snoop:
    host: int
    opcode: int
    tag: int
    addr: int
    cycle: int
    line: int = None
    set_index: int = None
    answered_cycle: int = -1
    silent: bool = False

    @property
    def name(self):
        return "INV" if self.opcode == spec.SNP_INV else "INV_SET"

    def covers(self, line, filter_sets):
        if self.opcode == spec.SNP_INV:
            return self.line == line
        return self.set_index == line % filter_sets

    def describe(self):
        where = f"line {self.line:#x}" if self.line is not None else f"set {self.set_index:#x}"
        return f"h{self.host} {self.name} tag {self.tag:#x} {where}"


@dataclass
class SnoopAnswer:
    tag: int
    state: int
    data: int = 0
    poison: bool = False
    snoop: Snoop = None
    after: list = field(default_factory=list)
    accept_cycle: int = -1
    forced: bool = False


@dataclass
class LogExpect:
    """An expected error log entry. A field of None takes any value, and a set
    takes any of its members. An optional entry may be missing."""

    klass: int
    source: object = None
    tag: object = None
    addr: object = None
    optional: bool = False

    def matches(self, entry):
        for want, got in ((self.klass, entry.klass), (self.source, entry.source),
                          (self.tag, entry.tag), (self.addr, entry.addr)):
            if want is None:
                continue
            if isinstance(want, (set, frozenset)):
                if got not in want:
                    return False
            elif got != want:
                return False
        return True


def describe_entry(entry):
    return (f"class {entry.klass} source {entry.source} tag {entry.tag:#x} "
            f"address {entry.addr:#x}")


def expected_response(request):
    """Channel, NDR opcode or DRS grant, and error code the specification gives."""
    if request.kind in ("RD", "RD_S", "RD_E"):
        grant = {"RD": spec.GRANT_I, "RD_S": spec.GRANT_S, "RD_E": spec.GRANT_E}[request.kind]
        return "DRS", grant, 0
    if request.kind in ("ATOMIC", "CAS_FAIL"):
        if request.poison:
            return "ERR", None, spec.ERR_POISON
        return "DRS", spec.GRANT_I, 0
    if request.kind in ("WR", "WR_EVICT") and request.poison:
        return "ERR", None, spec.ERR_POISON
    return "CMP", None, 0


# HOST
class DirectedHost:
    """One host port driven step by step. Snoops are answered at once from the
    cache, held until release, or left unanswered for chosen lines and sets."""

    def __init__(self, bench, host):
        self.bench = bench
        self.host = host
        prefix = f"h{host}_"
        self.ports = {ch: Port(bench.dut, f"{prefix}{ch}_", FIELDS[ch]) for ch in FIELDS}
        self.hold = False
        self.silent_lines = set()
        self.silent_sets = set()
        self.next_tag = 0
        self.reset_state()

    def reset_state(self):
        self.queues = {ch: deque() for ch in INBOUND}
        self.driving = {ch: None for ch in INBOUND}
        self.credits = {pool: 0 for pool in CREDIT_POOLS}
        self.granted = {ch: 0 for ch in OUTBOUND}
        self.to_grant = {ch: OUTBOUND_BUFFER for ch in OUTBOUND}
        self.ready = {ch: 0 for ch in OUTBOUND}
        self.expect_ready = False
        self.cache = {}
        self.outstanding = {}
        self.requests = []
        self.responses = []
        self.snoops = []
        self.held = []
        self.last_snoop = {}
        self.hold = False
        self.silent_lines = set()
        self.silent_sets = set()
        for port in self.ports.values():
            port.forget()

    def error(self, text):
        self.bench.error(f"h{self.host}: {text}")

    # STIMULUS
    def send(self, kind, line, value=0, operand=1, poison=False):
        """Queue one request to a DPA line. WR writes value, ATOMIC adds operand
        to the low 64 bits, and WR_EVICT carries the cached line."""
        channel, opcode = REQUEST_KINDS[kind]
        tag = self._free_tag()
        request = Request(self.host, kind, line, tag, channel, opcode,
                          self.bench.host_address(self.host, line), poison=poison)
        if kind == "WR":
            request.data = value
        elif kind in ("ATOMIC", "CAS_FAIL"):
            request.amo_op, request.amo_size, request.data = atomic_fields(kind, operand)
        elif kind in WRITEBACKS:
            entry = self.cache.pop(line, None)
            if kind == "WR_EVICT":
                request.data = entry.data if entry is not None else value
                request.poison = entry.poison if entry is not None else poison
        request.queued_cycle = self.bench.cycle
        self.outstanding[tag] = request
        self.requests.append(request)
        self.queues[channel].append(request)
        return request

    def force(self, request_or_answer):
        """Drive a queued message from the next cycle on, before the host holds a credit."""
        channel = request_or_answer.channel if isinstance(request_or_answer, Request) else "birsp"
        self.queues[channel].remove(request_or_answer)
        request_or_answer.forced = True
        self.driving[channel] = request_or_answer
        self._drive_payload(channel, request_or_answer)
        self.ports[channel].drive("valid", 1)

    def send_birsp(self, tag, state, data=0, poison=False, snoop=None):
        answer = SnoopAnswer(tag, state, data, poison, snoop, self._writebacks_in_flight())
        self.queues["birsp"].append(answer)
        return answer

    def store(self, line, value=None):
        """Host-local store to a line held E or M, by default the old value plus one."""
        entry = self.cache.get(line)
        if entry is None or entry.state not in (STATE_E, STATE_M):
            self.error(f"store to line {line:#x}, which the host holds in "
                       f"{entry.state if entry else STATE_I}")
            return
        entry.state = STATE_M
        entry.data = (entry.data + 1) & spec.LINE_MASK if value is None else value

    def state(self, line):
        entry = self.cache.get(line)
        return entry.state if entry is not None else STATE_I

    def hold_snoops(self):
        self.hold = True

    def release_snoops(self):
        self.hold = False
        waiting = [snoop for snoop in self.held if not snoop.silent]
        self.held = [snoop for snoop in self.held if snoop.silent]
        for snoop in waiting:
            self.answer(snoop)

    def answer(self, snoop, state=None, data=0, poison=False):
        """Answer a snoop from the cache as it is now, or with the given fields."""
        if snoop in self.held:
            self.held.remove(snoop)
        if state is not None:
            return self.send_birsp(snoop.tag, state, data, poison, snoop)
        if snoop.opcode == spec.SNP_INV:
            entry = self.cache.pop(snoop.line, None)
            if entry is not None and entry.state == STATE_M:
                return self.send_birsp(snoop.tag, spec.RSP_I_DIRTY, entry.data, entry.poison, snoop)
            return self.send_birsp(snoop.tag, spec.RSP_I, 0, False, snoop)
        # Modified lines of the set go back first, clean ones are dropped
        for line in sorted(self.cache):
            if line % self.bench.filter_sets != snoop.set_index:
                continue
            if self.cache[line].state == STATE_M:
                self.send("WR_EVICT", line)
            else:
                del self.cache[line]
        return self.send_birsp(snoop.tag, spec.RSP_I, 0, False, snoop)

    def idle(self):
        return (not any(self.queues.values()) and not any(self.driving.values())
                and not self.outstanding)

    def live_snoops(self, cycle):
        timeout = self.bench.snoop_timeout
        return [snoop for snoop in self.snoops
                if snoop.answered_cycle < 0 and cycle < snoop.cycle + timeout]

    def _free_tag(self):
        for _ in range(spec.TAGS_PER_HOST):
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % spec.TAGS_PER_HOST
            if tag not in self.outstanding:
                return tag
        raise RuntimeError(f"h{self.host} has no free tag")

    def _writebacks_in_flight(self):
        return [request for request in self.outstanding.values()
                if request.kind in WRITEBACKS and request.accept_cycle < 0]

    # CYCLE
    def clock(self, cycle):
        self._sample_inbound(cycle)
        self._sample_outbound(cycle)
        self._drive_outbound_controls()
        self._drive_inbound()

    def _sample_inbound(self, cycle):
        for ch in INBOUND:
            port = self.ports[ch]
            for pool, name in CREDIT_RETURNS[ch]:
                if bit(port[name]):
                    self.credits[pool] += 1
                    if self.credits[pool] > spec.INBOUND_CREDITS:
                        self.error(f"{pool}: block returned more than {spec.INBOUND_CREDITS} credits")
            item = self.driving[ch]
            if item is None:
                continue
            if bit(port["ready"]):
                self.driving[ch] = None
                item.accept_cycle = cycle
                if item.forced:
                    # A message driven before any credit uses the first credit returned
                    if not self.bench.enabled:
                        self.error(f"{ch}: message taken before the block was enabled")
                    self.credits[self._pool(ch, item)] -= 1
                if isinstance(item, SnoopAnswer) and item.snoop is not None:
                    item.snoop.answered_cycle = cycle
            elif self.expect_ready and not item.forced:
                self.error(f"{ch}: ready low while the host held a credit")

    def _sample_outbound(self, cycle):
        for ch in OUTBOUND:
            if not self.ready[ch]:
                continue
            port = self.ports[ch]
            valid = value_of(port["valid"])
            if valid is None:
                self.error(f"{ch}: valid is X")
                continue
            if not valid:
                continue
            self.granted[ch] -= 1
            if self.granted[ch] < 0:
                self.error(f"{ch}: message sent without a credit")
                self.granted[ch] = 0
            self.to_grant[ch] += 1
            if ch == "ndr":
                opcode = value_of(port["opcode"])
                kind = {spec.NDR_CMP: "CMP", spec.NDR_ERR: "ERR"}.get(opcode, f"op{opcode}")
                fields = {"kind": kind, "err_code": value_of(port["err_code"])}
                self._take_response(value_of(port["tag"]), ch, fields, cycle)
            elif ch == "drs":
                poison = value_of(port["poison"])
                data = value_of(port["data"])
                if data is None and poison == 1:
                    # The data of a poisoned DRS may be X, kept as -1 so that
                    # it never matches a value
                    data = -1
                fields = {"kind": "DRS", "data": data, "poison": poison, "state": value_of(port["state"])}
                self._take_response(value_of(port["tag"]), ch, fields, cycle)
            else:
                self._take_snoop(port, cycle)

    def _drive_outbound_controls(self):
        for ch in OUTBOUND:
            port = self.ports[ch]
            self.ready[ch] = 1
            port.drive("ready", 1)
            give = self.to_grant[ch] > 0 and self.granted[ch] < spec.OUTBOUND_CREDIT_MAX
            if give:
                self.to_grant[ch] -= 1
                self.granted[ch] += 1
            port.drive("credit", int(give))

    def _drive_inbound(self):
        for ch in INBOUND:
            if self.driving[ch] is not None:
                continue
            port = self.ports[ch]
            queue = self.queues[ch]
            item = self._next_item(ch)
            if item is None:
                port.drive("valid", 0)
                continue
            queue.remove(item)
            self.credits[self._pool(ch, item)] -= 1
            self.driving[ch] = item
            self._drive_payload(ch, item)
            port.drive("valid", 1)

    @staticmethod
    def _pool(ch, item):
        return ch if ch == "birsp" else credit_pool(ch, item.opcode)

    def _next_item(self, ch):
        """The queue head while its credit class holds a credit, otherwise the
        first message of a class that does, so a writeback never waits for a
        credit behind requests."""
        queue = self.queues[ch]
        if not queue:
            return None
        if ch == "birsp":
            ready = self.credits[ch] > 0 and all(writeback.accept_cycle >= 0 for writeback in queue[0].after)
            return queue[0] if ready else None
        return next((item for item in queue if self.credits[self._pool(ch, item)] > 0), None)

    def _drive_payload(self, ch, item):
        port = self.ports[ch]
        if ch == "birsp":
            port.drive("tag", item.tag)
            port.drive("state", item.state)
            port.drive("data", item.data)
            port.drive("poison", int(item.poison))
            return
        port.drive("opcode", item.opcode)
        port.drive("tag", item.tag)
        port.drive("addr", item.addr)
        if ch == "rwd":
            port.drive("amo_op", item.amo_op)
            port.drive("amo_size", item.amo_size)
            port.drive("data", item.data)
            port.drive("poison", int(item.poison))
            port.drive("last", 1)

    # RESPONSES
    def _take_response(self, tag, channel, fields, cycle):
        if tag is None or None in fields.values():
            self.error(f"{channel}: X in a response")
            return
        request = self.outstanding.pop(tag, None)
        if request is None:
            self.error(f"{channel}: response for tag {tag:#x}, which is not in flight")
            return
        response = Response(self.host, tag, channel, fields["kind"],
                            err_code=fields.get("err_code", 0), data=fields.get("data", 0),
                            poison=bool(fields.get("poison", 0)),
                            state=fields.get("state", spec.GRANT_I), cycle=cycle)
        request.response = response
        self.responses.append(response)
        self._check_response(request, response)
        if response.kind == "DRS":
            self._install(request, response)

    def _check_response(self, request, response):
        kind, grant, err_code = expected_response(request)
        if response.kind == "DRS" and response.poison:
            grant = spec.GRANT_I
        if kind == "ERR" and request.kind == "WR_EVICT":
            # A stale poisoned writeback is discarded and answered CMP
            good = response.kind == "CMP" or (response.kind == "ERR" and response.err_code == err_code)
            want = f"NDR ERR({ERROR_NAMES[err_code]}) or CMP"
        elif kind == "ERR":
            good = response.kind == "ERR" and response.err_code == err_code
            want = f"NDR ERR({ERROR_NAMES[err_code]})"
        elif kind == "CMP":
            good = response.kind == "CMP" and response.err_code == 0
            want = "NDR CMP"
        else:
            good = response.kind == "DRS" and response.state == grant
            want = f"DRS {GRANT_NAMES[grant]}"
        if not good:
            self.error(f"{request.describe()} answered {response.describe()}, expected {want}")

    def _install(self, request, response):
        if request.kind not in ("RD_S", "RD_E"):
            return
        if response.poison or response.state == spec.GRANT_I:
            # A poisoned upgrade drops the shared copy
            if request.kind == "RD_E":
                self.cache.pop(request.line, None)
            return
        state = STATE_E if response.state == spec.GRANT_E else STATE_S
        self.cache[request.line] = CacheLine(state, response.data)

    # SNOOPS
    def _take_snoop(self, port, cycle):
        opcode = value_of(port["opcode"])
        tag = value_of(port["tag"])
        addr = value_of(port["addr"])
        if None in (opcode, tag, addr):
            self.error("bisnp: X in a snoop")
            return
        snoop = Snoop(self.host, opcode, tag, addr, cycle)
        filter_sets = self.bench.filter_sets
        if opcode == spec.SNP_INV:
            dpa = self.bench.windows.translate(self.host, addr)
            if dpa is None or addr & 0x3F:
                self.error(f"INV tag {tag:#x} to address {addr:#x}, which is no line of the host")
                return
            snoop.line = dpa >> 6
            snoop.set_index = snoop.line % filter_sets
        elif opcode == spec.SNP_INV_SET:
            if addr & ~((filter_sets - 1) << 6):
                self.error(f"INV_SET tag {tag:#x} address {addr:#x} has bits outside the set index")
            snoop.set_index = (addr >> 6) % filter_sets
        else:
            self.error(f"snoop with reserved opcode {opcode}")
            return

        earlier = self.last_snoop.get(tag)
        if earlier is not None and earlier.answered_cycle < 0:
            self.error(f"{snoop.describe()} reuses the tag of {earlier.describe()}, "
                       f"sent at cycle {earlier.cycle} and never answered")
        self.last_snoop[tag] = snoop
        self.snoops.append(snoop)
        live = len(self.live_snoops(cycle))
        if self.bench.two_hosts and live > SNOOPS_PER_HOST:
            self.error(f"{live} snoops outstanding to the host, at most {SNOOPS_PER_HOST}")
        if sum(len(host.live_snoops(cycle)) for host in self.bench.host) > SNOOPS_IN_ALL:
            self.error(f"more than {SNOOPS_IN_ALL} snoops outstanding")
        self.bench.on_snoop(snoop)

        snoop.silent = (snoop.opcode == spec.SNP_INV and snoop.line in self.silent_lines) or (
            snoop.opcode == spec.SNP_INV_SET and snoop.set_index in self.silent_sets)
        if snoop.silent or self.hold:
            self.held.append(snoop)
        else:
            self.answer(snoop)

    def check_device_write(self, line, cycle):
        """The device must not write a line this host may still write."""
        timeout = self.bench.snoop_timeout - TIMEOUT_MARGIN
        filter_sets = self.bench.filter_sets
        unanswered = [snoop for snoop in self.snoops
                      if snoop.answered_cycle < 0 and snoop.covers(line, filter_sets)]
        live = [snoop for snoop in unanswered
                if snoop.opcode == spec.SNP_INV and cycle < snoop.cycle + timeout]
        orphan = any(cycle >= snoop.cycle + timeout for snoop in unanswered)
        entry = self.cache.get(line)
        if live:
            self.error(f"device wrote line {line:#x} before the host answered {live[0].describe()}")
        elif entry is not None and entry.state in (STATE_E, STATE_M) and not orphan:
            self.error(f"device wrote line {line:#x}, which the host holds in {entry.state}")

    def drive_reset(self):
        for ch in INBOUND:
            self.ports[ch].drive("valid", 0)
        for ch in OUTBOUND:
            self.ports[ch].drive("ready", 0)
            self.ports[ch].drive("credit", 0)
        self.reset_state()


# BENCH
class DirectedBench:
    """Clock, reset, registers, memory and directed hosts of one top."""

    def __init__(self, dut, watchdog_cycles=200_000):
        self.dut = dut
        hold_reset(dut)
        self.log = logging.getLogger("cocotb.directed")
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.two_hosts = hasattr(dut, "h1_req_valid")
        self.hosts = 2 if self.two_hosts else 1
        self.trackers = parameter("TRACKERS", 256)
        self.filter_sets = parameter("FILTER_SETS", 4096)
        self.reset_values = spec.reset_values(self.trackers, self.two_hosts, hasattr(dut, "acc_awvalid"))
        if hasattr(dut, "acc_awvalid"):
            idle_accelerator(dut)
        self.windows = WindowSet(self.two_hosts)
        self.watchdog_cycles = watchdog_cycles
        self.errors = []
        self.cycle = 0
        self.in_reset = True
        self.enabled = False
        self.snoop_timeout = self.reset_values[spec.REG_SNOOP_TIMEOUT]
        self.store = MemoryStore()
        self.memory = [MemoryChannel(self, channel, self.store) for channel in (0, 1)]
        self.registers = Registers(self)
        self.commit_monitor = CommitMonitor(self)
        self.host = [DirectedHost(self, host) for host in range(self.hosts)]
        self.commits = []
        self.writes = []
        self.snoops = []
        self.log_seen = []
        self.write_holds = {}

    # ERRORS
    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 30:
            self.log.error("cycle %d: %s", self.cycle, text)

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # START
    def launch(self):
        start_clock(self.dut)
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._watchdog())

    async def start(self, **settings):
        self.launch()
        await self.start_up(**settings)

    async def start_up(self, **settings):
        if self.commit_monitor.handle is None:
            self.error(f"commit monitor {self.commit_monitor.path()} not found")
        await self.reset()
        await self.bring_up(**settings)

    async def reset(self, cycles=8, first_cycle=None):
        """Reset. first_cycle is called once the hosts are reset, to force the
        messages that arrive in the first cycle after reset."""
        self.in_reset = True
        self.enabled = False
        self.snoop_timeout = self.reset_values[spec.REG_SNOOP_TIMEOUT]
        self.dut.rst_n.value = 0
        for host in self.host:
            host.drive_reset()
        for channel in self.memory:
            channel.drive_reset()
        await ClockCycles(self.dut.clk, cycles)
        if first_cycle is not None:
            first_cycle()
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.in_reset = False

    async def bring_up(self, snoop_timeout=None, part_ways_shared=None, flip_threshold=None,
                       bias_table=False):
        await self.wait_init_done()
        for host in range(self.hosts):
            await self.set_window(host, HOST_WINDOW_BASE[host], PRIVATE_WINDOW_MB, HOST_WINDOW_DPA[host])
        if self.two_hosts:
            await self.set_window(2, SHARED_WINDOW_BASE, SHARED_WINDOW_MB, SHARED_WINDOW_DPA)
        if snoop_timeout is not None:
            await self.registers.write(spec.REG_SNOOP_TIMEOUT, snoop_timeout)
            self.snoop_timeout = snoop_timeout
        if part_ways_shared is not None:
            await self.registers.write(spec.REG_PART_WAYS_SHARED, part_ways_shared)
        if flip_threshold is not None:
            await self.registers.write(spec.REG_FLIP_THRESHOLD, flip_threshold)
        if bias_table:
            await self.clear_bias_table()
        await self.enable()

    async def wait_init_done(self):
        for _ in range(spec.INIT_DONE_LIMIT // 4):
            if await self.registers.read(spec.REG_STATUS) & spec.STATUS_INIT_DONE:
                return
        self.error("STATUS.INIT_DONE did not rise")
        self.check()

    async def set_window(self, window, host_base, size, dpa_base):
        await self.registers.write(spec.win_reg(window, 0), host_base)
        await self.registers.write(spec.win_reg(window, 4), size)
        await self.registers.write(spec.win_reg(window, 8), dpa_base)
        await self.registers.write(spec.win_reg(window, 12), 1)
        self.windows.windows[window] = Window(True, host_base, size, dpa_base)

    async def clear_bias_table(self):
        await self.registers.write(spec.REG_BIAS_BASE, BIAS_BASE_MB)
        await self.registers.write(spec.REG_BIAS_SIZE, BIAS_SIZE_MB)
        first = (BIAS_BASE_MB << 20) >> 6
        for channel in self.memory:
            # A flip writes its page's byte of the table alone
            channel.byte_write_allowed = lambda line, strb: one_byte(strb) and first <= line < first + ((BIAS_SIZE_MB << 20) >> 6)
        await self.registers.write(spec.REG_BIAS_CLEAR, 1)
        start = self.cycle
        while await self.registers.read(spec.REG_BIAS_CLEAR) & 1:
            if self.cycle - start > BIAS_CLEAR_LIMIT:
                self.error(f"BIAS_CLEAR still reads 1 after {BIAS_CLEAR_LIMIT} cycles")
                self.check()
            await ClockCycles(self.dut.clk, 64)

    async def enable(self):
        self.enabled = True
        await self.registers.write(spec.REG_CTRL, 1)
        await ClockCycles(self.dut.clk, spec.INBOUND_CREDITS + 4)
        for host in self.host:
            host.expect_ready = True

    # ADDRESSES
    def line(self, index):
        """DPA line of line index of the shared window (of host 0's window in 1H)."""
        if self.two_hosts:
            return shared_line(index)
        return HOST_WINDOW_DPA[0] * LINES_PER_MB + index

    def host_address(self, host, line):
        dpa = line << 6
        for index in self.windows.search_order(host):
            window = self.windows.windows[index]
            low = window.dpa_base << 20
            if window.valid and low <= dpa < low + (window.size << 20):
                return window.host_address(dpa)
        raise ValueError(f"line {line:#x} is in no window of host {host}")

    def bias_line(self, line):
        """Line of the bias table that holds the byte of this line's page."""
        return ((BIAS_BASE_MB << 20) + (line >> 6)) >> 6

    # CYCLE LOOP
    async def _cycle_loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            for channel in self.memory:
                channel.clock(self.cycle)
            self.commit_monitor.clock(self.cycle)
            for host in self.host:
                host.clock(self.cycle)

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, self.watchdog_cycles)
        self.error(f"watchdog: test still running after {self.watchdog_cycles} cycles")
        raise AssertionError("watchdog expired")

    # CALLBACKS
    def on_commit(self, lane, source, tag, line, cycle):
        if None in (source, tag, line):
            self.error(f"commit on lane {lane} with X fields")
            return
        self.commits.append((cycle, lane, source, tag, line))
        if source >= self.hosts:
            self.error(f"commit from source {source} on lane {lane}, which is no host port")
            return
        request = self.host[source].outstanding.get(tag)
        if request is None or request.accept_cycle < 0:
            self.error(f"commit of h{source} tag {tag:#x}, which is not in flight")
            return
        request.commit_cycle = cycle
        if request.line != line:
            self.error(f"{request.describe()} committed on line {line:#x}")
        if self.two_hosts and lane != source:
            self.error(f"{request.describe()} committed on lane {lane}")

    def on_memory_write(self, line, data, poison):
        self.writes.append((self.cycle, line, data, poison))
        for host in self.host:
            host.check_device_write(line, self.cycle)
        hold = self.write_holds.get(line)
        if hold:
            channel = self.memory[spec.mem_channel(line)]
            channel.config.stall_b_until = max(channel.config.stall_b_until, self.cycle + hold)

    def on_memory_write_response(self, line):
        pass

    def on_snoop(self, snoop):
        self.snoops.append(snoop)

    # MEMORY
    def memory_line(self, line):
        return self.store.read(line)

    def hold_writes(self, line, cycles):
        """Hold the write responses of the line's channel after every write of the line."""
        self.write_holds[line] = cycles

    def arm_read_fault(self, line, kind):
        self.memory[spec.mem_channel(line)].arm_read_fault(line, kind)

    def inject_filter_error(self, line):
        """Uncorrectable error in the filter set of the line."""
        if not FILTER_TAG_RAM_PATH:
            self.error("the filter tag RAM path is not set, so no double-bit error can be injected")
            return False
        ram_path, word = filter_tag_word(self.dut, line % self.filter_sets)
        problem = inject_filter_double_bit_error(self.dut, ram_path, word)
        if not problem:
            forget_filter_row(self.dut, line % self.filter_sets)
        if problem:
            self.error(problem)
            return False
        return True

    # SET-UP
    async def acquire(self, host, line, state, value):
        """The host gets the line in S, E or M through ordinary requests. The
        other host writes value first, or 0 for M, where the host then stores
        value itself."""
        self.host[1 - host].send("WR", line, value=0 if state == STATE_M else value)
        await self.wait_idle()
        read = self.host[host].send("RD_S" if state == STATE_S else "RD_E", line)
        await self.wait_response(read)
        if state == STATE_M:
            self.host[host].store(line, value)
        if self.host[host].state(line) != state:
            self.error(f"set-up: h{host} could not get line {line:#x} in {state}")
        return read

    # WAITING
    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk)
        if condition():
            return True
        self.error(f"{what} did not happen within {limit} cycles")
        return False

    async def wait_response(self, request, limit=4000):
        await self.wait_until(lambda: request.response is not None, limit,
                              f"the response of {request.describe()}")
        return request.response

    async def wait_snoop(self, host, opcode, line, since=0, limit=4000):
        """The first snoop of this kind to the host, from index since on, that
        covers the line."""
        agent = self.host[host]
        found = []

        def arrived():
            for snoop in agent.snoops[since:]:
                if snoop.opcode == opcode and snoop.covers(line, self.filter_sets):
                    found.append(snoop)
                    return True
            return False

        name = "INV" if opcode == spec.SNP_INV else "INV_SET"
        await self.wait_until(arrived, limit, f"{name} to h{host} for line {line:#x}")
        return found[0] if found else None

    def quiet(self):
        return (all(host.idle() for host in self.host)
                and all(channel.outstanding() == 0 for channel in self.memory))

    async def wait_idle(self, limit=20_000):
        if not await self.wait_until(self.quiet, limit, "idle"):
            for host in self.host:
                for request in list(host.outstanding.values())[:8]:
                    self.error(f"still waiting: {request.describe()} queued at {request.queued_cycle}")
            return False
        for _ in range(64):
            if await self.registers.read(spec.REG_STATUS) & spec.STATUS_IDLE:
                return True
        self.error("STATUS.IDLE is low after every response arrived")
        return False

    # ERROR LOG
    async def collect_log(self):
        """Pop every entry of the error log into log_seen; returns the new ones."""
        fresh = []
        while True:
            entry = await self.registers.pop_log()
            if entry is None:
                break
            fresh.append(entry)
        status = await self.registers.read(spec.REG_ELOG_STATUS)
        if (status >> 8) & 0xFF:
            self.error(f"error log lost {(status >> 8) & 0xFF} entries")
        self.log_seen += fresh
        return fresh

    def check_log(self, entries, expected, what, ordered=True):
        """Entries against the expected list, one for one."""
        left = list(expected)
        unmatched = []
        for entry in entries:
            if ordered:
                match = 0 if left and left[0].matches(entry) else None
            else:
                match = next((index for index, want in enumerate(left) if want.matches(entry)), None)
            if match is None:
                unmatched.append(entry)
            else:
                left.pop(match)
        for entry in unmatched:
            self.error(f"{what}: unexpected error log entry {describe_entry(entry)}")
        for want in left:
            if not want.optional:
                self.error(f"{what}: error log has no entry like {want}")

    async def read_irq_status(self):
        return await self.registers.read(spec.REG_IRQ_STATUS)

    async def clear_irq_status(self):
        await self.registers.write(spec.REG_IRQ_STATUS, 0xF)

    async def finish(self):
        await self.wait_idle()
        await ClockCycles(self.dut.clk, 16)
        await self.collect_log()
        self.check()

