"""Transaction-level reference model of the block."""

import hashlib
from dataclasses import dataclass, field

from . import spec
from .atomics import apply_to_line, atomic_form_ok, operand_fields
from .windows import WindowSet


def initial_line(line):
    """Contents of a line that was never written, shared with the memory model."""
    digest = hashlib.blake2b(line.to_bytes(8, "little"), digest_size=64).digest()
    return int.from_bytes(digest, "little")


@dataclass
class Expect:
    channel: str  # "ndr" or "drs"
    opcode: int = spec.NDR_CMP
    err_code: int = spec.ERR_NONE
    data: int = 0
    data_known: bool = True
    poison: bool = False
    poison_known: bool = True
    state: int = spec.GRANT_I


@dataclass
class Request:
    host: int
    channel: str  # "req" or "rwd"
    opcode: int
    tag: int
    addr: int
    data: int = 0
    poison: bool = False
    amo_op: int = 0
    amo_size: int = 0
    extra_beats: int = 0  # beats after a first beat with last=0
    outcome: str = ""  # "drop", "error" or "alloc"
    line: int = -1
    expect: Expect = None
    accept_cycle: int = -1
    commit_cycle: int = -1
    predecessors: int = 0
    note: str = ""

    @property
    def malformed(self):
        return self.extra_beats > 0

    def describe(self):
        name = spec.OPCODE_NAMES.get(self.opcode, f"op{self.opcode:#x}")
        return f"h{self.host} {name} tag {self.tag:#x} addr {self.addr:#x}"


@dataclass
class LogEntry:
    klass: int
    source: int
    tag: int
    addr: int
    optional: bool = False  # the block may or may not log it


class DcohModel:
    """Serial model: ingress checks at acceptance, effects in commit order."""

    def __init__(self, two_hosts=False, has_accel=True):
        self.two_hosts = two_hosts
        self.has_accel = has_accel
        self.windows = WindowSet(two_hosts)
        self.contained = [False, False, False]
        self.contain_mask = 0
        self.memory = {}  # line -> [data, poison]
        self.undefined = set()
        self.unwritten = {}  # line -> memory writes without a write response yet
        self.in_flight = [dict(), dict()]  # per host: tag -> Request
        self.awaiting_commit = {}  # (host, tag) -> Request
        self.line_outstanding = {}
        self.line_last = {}  # line -> request committed last
        self.expected_log = []
        self.read_faults = {}  # line -> list of "poison", "slverr", "decerr"
        self.write_faults = {}  # line -> list of "slverr", "decerr"
        self.bias = {}  # page -> 1 when device-biased
        self.commits = 0

    # MEMORY
    def read_line(self, line):
        if line in self.memory:
            return tuple(self.memory[line])
        return initial_line(line), False

    def write_line(self, line, data, poison):
        self.memory[line] = [data & spec.LINE_MASK, bool(poison)]
        self.undefined.discard(line)

    def write_response(self, line):
        """The memory took a write of the line, so a reset no longer loses it."""
        left = self.unwritten.get(line, 0) - 1
        if left > 0:
            self.unwritten[line] = left
        else:
            self.unwritten.pop(line, None)

    def set_poison(self, line, poison=True):
        data, _ = self.read_line(line)
        self.memory[line] = [data, poison]

    def arm_read_fault(self, line, kind):
        self.read_faults.setdefault(line, []).append(kind)

    def arm_write_fault(self, line, kind):
        self.write_faults.setdefault(line, []).append(kind)

    def page_bias(self, dpa):
        return self.bias.get(dpa >> 12, 0)

    # LOG
    def log(self, klass, source, tag, addr, optional=False):
        self.expected_log.append(LogEntry(klass, source, tag, addr, optional))
        if self.contain_mask >> klass & 1 and source < 3:
            self.contained[source] = True

    # INGRESS
    def accept(self, req, cycle):
        """Classify a message at its handshake, as ingress must."""
        req.accept_cycle = cycle
        flight = self.in_flight[req.host]
        source = req.host

        if req.tag in flight:
            req.outcome = "drop"
            self.log(spec.ELOG_TAG_REUSE, source, req.tag, req.addr)
            return req

        error = None
        if req.malformed:
            error = (spec.ERR_BEAT_COUNT, spec.ELOG_BEAT_COUNT)
        elif self.contained[source]:
            error = (spec.ERR_CONTAINED, spec.ELOG_CONTAINED)
        elif not self._opcode_ok(req):
            error = (spec.ERR_UNSUPPORTED, spec.ELOG_OPCODE)
        elif req.opcode == spec.OP_ATOMIC and not atomic_form_ok(
            req.amo_op, req.amo_size, req.addr & 0x3F
        ):
            error = (spec.ERR_ATOMIC_FORM, spec.ELOG_ATOMIC_FORM)
        else:
            dpa = self.windows.translate(req.host, req.addr)
            if dpa is None:
                error = (spec.ERR_WINDOW, spec.ELOG_WINDOW)
            else:
                req.line = dpa >> 6

        flight[req.tag] = req
        if error is not None:
            req.outcome = "error"
            req.expect = Expect("ndr", opcode=spec.NDR_ERR, err_code=error[0])
            self.log(error[1], source, req.tag, req.addr)
            return req

        req.outcome = "alloc"
        if req.poison and req.opcode in (spec.OP_WR, spec.OP_ATOMIC):
            self.log(spec.ELOG_WRITE_POISON, source, req.tag, req.addr)
        self.awaiting_commit[(req.host, req.tag)] = req
        return req

    def _opcode_ok(self, req):
        if req.opcode in spec.UNBUILT_OPCODES:
            return False
        if req.channel == "req":
            return req.opcode in spec.REQ_OPCODES
        return req.opcode in spec.RWD_OPCODES

    # COMMIT
    def commit(self, host, tag, line, cycle):
        """Apply one allocated request in commit order; returns it."""
        req = self.awaiting_commit.pop((host, tag), None)
        if req is None:
            raise LookupError(f"commit of h{host} tag {tag:#x} with no accepted request")
        if req.line != line:
            raise ValueError(
                f"{req.describe()} committed on line {line:#x}, expected {req.line:#x}"
            )
        req.commit_cycle = cycle
        req.predecessors = self.line_outstanding.get(line, 0)
        self.line_outstanding[line] = req.predecessors + 1
        self.commits += 1
        if req.opcode == spec.OP_RD:
            req.expect = self._read(req)
        elif req.opcode == spec.OP_WR:
            req.expect = self._write(req)
        else:
            req.expect = self._atomic(req)
        self.line_last[line] = req
        return req

    def _may_forward_poison(self, req):
        """The atomic may take a poisoned line from the atomic ahead of it.

        Whether it does depends on timing, and a forwarded atomic makes no
        memory read of its own, so its poison is logged only when it reads.
        """
        ahead = self.line_last.get(req.line)
        return (
            ahead is not None
            and ahead.opcode == spec.OP_ATOMIC
            and not ahead.poison
            and ahead.expect.poison
            and self.in_flight[ahead.host].get(ahead.tag) is ahead
        )

    def _memory_read(self, req, optional_log=False):
        """Data, poison and whether the data is known for a memory read."""
        line = req.line
        data, poison = self.read_line(line)
        known = line not in self.undefined
        faults = self.read_faults.get(line)
        if faults:
            kind = faults.pop(0)
            klass = spec.ELOG_MEM_POISON if kind == "poison" else spec.ELOG_MEM_READ_ERR
            self.log(klass, req.host, req.tag, line << 6)
            return data, True, known
        if poison and known:
            self.log(spec.ELOG_MEM_POISON, req.host, req.tag, line << 6, optional_log)
        return data, poison, known

    def _memory_write(self, req, data, poison):
        faults = self.write_faults.get(req.line)
        self.write_line(req.line, data, poison)
        self.unwritten[req.line] = self.unwritten.get(req.line, 0) + 1
        if faults:
            faults.pop(0)
            self.log(spec.ELOG_MEM_WRITE_ERR, req.host, req.tag, req.line << 6)
            self.undefined.add(req.line)

    def _read(self, req):
        data, poison, known = self._memory_read(req)
        return Expect(
            "drs",
            data=data,
            data_known=known and not poison,
            poison=poison,
            poison_known=known,
            state=spec.GRANT_I,
        )

    def _write(self, req):
        self._memory_write(req, req.data, req.poison)
        if req.poison:
            return Expect("ndr", opcode=spec.NDR_ERR, err_code=spec.ERR_POISON)
        return Expect("ndr", opcode=spec.NDR_CMP)

    def _atomic(self, req):
        if req.poison:
            return Expect("ndr", opcode=spec.NDR_ERR, err_code=spec.ERR_POISON)
        data, poison, known = self._memory_read(req, self._may_forward_poison(req))
        if poison:
            return Expect("drs", data=0, data_known=known, poison=True, poison_known=known)
        operand, compare = operand_fields(req.data, req.amo_size)
        offset = req.addr & 0x3F
        old, new_line, writes = apply_to_line(
            data, req.amo_op, req.amo_size, offset, operand, compare
        )
        if writes:
            self._memory_write(req, new_line, False)
            if not known:
                # Only the atomic's own bytes are known now, so the line stays undefined.
                self.undefined.add(req.line)
        return Expect("drs", data=old, data_known=known, poison_known=known)

    # RESPONSE
    def respond(self, host, tag):
        req = self.in_flight[host].pop(tag, None)
        if req is not None and req.outcome == "alloc" and req.commit_cycle >= 0:
            left = self.line_outstanding[req.line] - 1
            if left:
                self.line_outstanding[req.line] = left
            else:
                del self.line_outstanding[req.line]
        return req

    def bound(self, req):
        return spec.BOUND_BASE + spec.BOUND_PER_PREDECESSOR * req.predecessors

    # RESET
    def reset(self):
        """Reset in mid-traffic: in-flight requests vanish and their lines are lost.

        A line also becomes undefined when the memory has not yet answered one
        of its writes, even if the response left already (an atomic answers
        before its write).
        """
        self.undefined.update(self.unwritten)
        self.unwritten.clear()
        self.line_last.clear()
        for flight in self.in_flight:
            for req in flight.values():
                if req.outcome == "alloc" and req.opcode != spec.OP_RD:
                    self.undefined.add(req.line)
            flight.clear()
        for req in self.awaiting_commit.values():
            if req.opcode != spec.OP_RD:
                self.undefined.add(req.line)
        self.awaiting_commit.clear()
        self.line_outstanding.clear()
        self.contained = [False, False, False]
        self.contain_mask = 0
        self.windows = WindowSet(self.two_hosts)
        self.read_faults.clear()
        self.write_faults.clear()
