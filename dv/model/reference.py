"""Transaction-level reference model of the block."""

import hashlib
from collections import deque
from dataclasses import dataclass, field

from . import spec
from .atomics import apply_to_line, atomic_form_ok, operand_fields
from .bias import BiasModel
from .windows import WindowSet

WRITEBACK_OPCODES = (spec.OP_WR_EVICT, spec.OP_EVICT)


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
    loose: bool = False  # only the channel is known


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
    response_cycle: int = -1
    predecessors: int = 0
    note: str = ""
    waiting_on: tuple = ()  # hosts whose release the request still needs
    merged: bool = False  # a writeback whose data another request took
    taken_by: object = None  # the request that took it
    stale: bool = False  # a writeback the block must discard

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
    addr: int  # None matches any address
    optional: bool = False  # the block may or may not log it


@dataclass
class Release:
    """A host gave up its copy of a line."""

    host: int
    kind: str  # "clean", "dirty", "poison", "writeback" or "evict"
    data: int = 0
    request: Request = None  # the WR_EVICT or EVICT that carries it
    grant: Request = None  # the RD_S or RD_E whose copy is given up, when known
    stale: bool = False  # a writeback the block must discard


@dataclass
class Quarantine:
    host: int
    tag: int
    line: int = None  # quarantined for one line, or
    set_index: int = None  # for every line of a filter set
    further: int = 0  # timeouts since
    covering: bool = True  # until the host is granted a covered line exclusive


@dataclass
class Effect:
    """What the releases applied just before a request brought it."""

    dirty: bool = False
    poison: bool = False


@dataclass
class LineState:
    owner: int = None  # host that holds the line in E or M
    sharers: set = field(default_factory=set)
    grants: dict = field(default_factory=dict)  # holder -> the request that granted it
    releases: list = field(default_factory=list)  # not yet applied, in arrival order
    waiting: deque = field(default_factory=deque)  # committed, not yet applied
    brought: Effect = None  # releases the first waiting request has brought so far


class DcohModel:
    """Serial model: ingress checks at acceptance, effects in commit order.

    With coherence on, a committed request that must snoop a holder waits in
    its line until that host lets go of the line (snoop answer, timeout or
    writeback). The host side reports those releases as they happen, so the
    line takes the host's data exactly where the serial order needs it.
    """

    def __init__(self, two_hosts=False, has_accel=True, coherent=False):
        self.two_hosts = two_hosts
        self.has_accel = has_accel
        self.coherent = coherent  # hosts cache lines, so snoops add to the bound
        self.windows = WindowSet(two_hosts)
        self.contained = [False, False, False]
        self.contain_mask = 0
        self.memory = {}  # line -> [data, poison]
        self.undefined = set()
        self.unwritten = {}  # line -> memory writes without a write response yet
        self.in_flight = [dict(), dict()]  # per host: tag -> Request
        self.awaiting_commit = {}  # (host, tag) -> Request
        self.writebacks = {}  # (host, tag) -> writeback that may never take an entry
        self.line_outstanding = {}
        self.line_last = {}  # line -> request applied last
        self.expected_log = []
        self.read_faults = {}  # line -> list of "poison", "slverr", "decerr"
        self.write_faults = {}  # line -> list of "slverr", "decerr"
        self.bias = BiasModel(self)
        self.commits = 0
        self.atomics_executed = 0  # ran on a clean line, as event 2 counts them
        self.atomics_poisoned = 0  # refused because the line or its read was poisoned
        self.snoop_timeout = spec.SNOOP_TIMEOUT_RESET
        self.quarantine_limit = spec.QUARANTINE_RESET
        self.filter_sets = spec.FILTER_SETS
        self.quarantined = []  # Quarantine
        self.retired = [set(), set()]  # per host, released tags not used again while it is not contained
        self.tagless_timeouts = 0
        self.on_tagless = None  # callable(host, line), for a snoop timed out without a tag
        self.lines = {}  # line -> LineState
        self.problems = []
        self.on_problem = self.problems.append
        self.trace = None  # callable taking a line of text, for debugging

    # MEMORY
    def read_line(self, line):
        if line in self.memory:
            return tuple(self.memory[line])
        if line in self.bias.cleared:
            return 0, False
        return initial_line(line), False

    def forget_line(self, line):
        self.memory.pop(line, None)

    def lines_written(self):
        return list(self.memory)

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
        return int(self.bias.is_device(dpa >> 12))

    # LOG
    def log(self, klass, source, tag, addr, optional=False):
        self.expected_log.append(LogEntry(klass, source, tag, addr, optional))
        if self.contain_mask >> klass & 1 and source < 3:
            self.contained[source] = True
            if source < len(self.retired):
                self.retired[source].clear()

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
        poisoned = req.poison and req.opcode in (spec.OP_WR, spec.OP_WR_EVICT, spec.OP_ATOMIC)
        if poisoned:
            self.log(spec.ELOG_WRITE_POISON, source, req.tag, req.addr)
        if req.opcode in WRITEBACK_OPCODES:
            # The same answer whether it takes an entry or merges
            if poisoned:
                req.expect = Expect("ndr", opcode=spec.NDR_ERR, err_code=spec.ERR_POISON)
            else:
                req.expect = Expect("ndr", opcode=spec.NDR_CMP)
            self.writebacks[(req.host, req.tag)] = req
        else:
            self.awaiting_commit[(req.host, req.tag)] = req
        return req

    def _opcode_ok(self, req):
        if req.channel == "req":
            return req.opcode in spec.REQ_OPCODES
        return req.opcode in spec.RWD_OPCODES

    # COMMIT
    def commit(self, host, tag, line, cycle):
        """Queue one allocated request on its line in commit order; returns it."""
        key = (host, tag)
        req = self.awaiting_commit.pop(key, None)
        if req is None:
            req = self.writebacks.pop(key, None)
        if req is None:
            raise LookupError(f"commit of h{host} tag {tag:#x} with no accepted request")
        if req.line != line:
            raise ValueError(
                f"{req.describe()} committed on line {line:#x}, expected {req.line:#x}"
            )
        req.commit_cycle = cycle
        self.bias.allocated(req, cycle)
        req.predecessors = self.line_outstanding.get(line, 0)
        self.line_outstanding[line] = req.predecessors + 1
        self.commits += 1
        self._line_state(line).waiting.append(req)
        self._advance(line)
        return req

    def _line_state(self, line):
        state = self.lines.get(line)
        if state is None:
            state = self.lines[line] = LineState()
        return state

    def _advance(self, line):
        """Apply the waiting requests of a line until one still needs a holder."""
        state = self.lines.get(line)
        while state is not None and state.waiting:
            req = state.waiting[0]
            effect = self._settle(line, state, skip=req, taker=req, effect=state.brought)
            targets = self._snoop_targets(req, state)
            for host in sorted(targets):
                if host < len(self.retired) and self.tags_exhausted(host):
                    self._tagless_timeout(line, state, host, effect)
                    targets.discard(host)
            if targets:
                # The effect of holders that let go first is kept for the
                # request, so a timeout of one target is not lost when the
                # other target answers later.
                state.brought = effect
                req.waiting_on = tuple(sorted(targets))
                return
            state.brought = None
            state.waiting.popleft()
            req.waiting_on = ()
            self._take_effect(req, state, effect)

    def _snoop_targets(self, req, state):
        """Holders the request snoops before it takes effect."""
        owner = state.owner
        if req.opcode in (spec.OP_RD, spec.OP_RD_S):
            return {owner} if owner is not None and owner != req.host else set()
        holders = set(state.sharers)
        if owner is not None:
            holders.add(owner)
        if req.opcode == spec.OP_RD_E:
            return holders - {req.host}
        if req.opcode in (spec.OP_WR, spec.OP_ATOMIC):
            return holders
        return set()

    def _take_effect(self, req, state, effect):
        opcode = req.opcode
        if opcode == spec.OP_RD:
            req.expect = self._read(req, effect)
        elif opcode in (spec.OP_RD_S, spec.OP_RD_E):
            req.expect = self._cacheable_read(req, state, effect)
        elif opcode == spec.OP_WR:
            req.expect = self._write(req, effect)
        elif opcode == spec.OP_ATOMIC:
            req.expect = self._atomic(req, effect)
        else:
            self._own_writeback(req, state)
        self.line_last[req.line] = req

    # RELEASES
    def host_release(self, host, line, kind, data=0, request=None, grant=None):
        """A host let go of a line: kind is "clean", "dirty" (RspIDirty data),
        "poison" (its snoop times out), "writeback" or "evict". `grant` is the
        request that gave the host the copy it drops."""
        state = self._line_state(line)
        release = Release(host, kind, data & spec.LINE_MASK, request, grant)
        # The block checks a writeback against quarantined tags when it arrives
        release.stale = kind == "writeback" and self.is_quarantined(host, line)
        state.releases.append(release)
        self._advance(line)
        self._advance_exhausted(host)

    # QUARANTINE
    def snoop_timed_out(self, host, tag, line=None, set_index=None):
        """A snoop to the host timed out, so its tag is quarantined. Older
        quarantined tags are released after enough further timeouts."""
        for entry in self.quarantined:
            entry.further += 1
        kept = []
        for entry in self.quarantined:
            if entry.further < self.quarantine_limit:
                kept.append(entry)
            elif not self.contained[entry.host]:
                self.retired[entry.host].add(entry.tag)
        self.quarantined = kept
        self.quarantined.append(Quarantine(host, tag, line, set_index))

    def late_answer(self, host, tag):
        self.quarantined = [
            entry for entry in self.quarantined if (entry.host, entry.tag) != (host, tag)
        ]

    def tags_lost(self, host):
        """Snoop tags of the host that are quarantined or retired."""
        held = sum(1 for entry in self.quarantined if entry.host == host)
        return held + len(self.retired[host])

    def tags_exhausted(self, host):
        return self.tags_lost(host) >= spec.SNOOP_TAGS

    def _advance_exhausted(self, host):
        """Once the host has lost its last tag, every request that waits for
        its snoop takes the timeout without one."""
        if not self.tags_exhausted(host):
            return
        for line, state in list(self.lines.items()):
            if state.waiting and host in state.waiting[0].waiting_on:
                self._advance(line)

    def _tagless_timeout(self, line, state, host, effect):
        """The outcome of a timeout, with nothing quarantined or released."""
        self._apply_release(line, state, Release(host, "poison"), effect)
        self.log(spec.ELOG_SNOOP_TIMEOUT, host, 0, None)
        self.tagless_timeouts += 1
        if self.on_tagless is not None:
            self.on_tagless(host, line)

    def _quarantine_covers(self, entry, host, line):
        return entry.host == host and (entry.line == line or entry.set_index == line % self.filter_sets)

    def is_quarantined(self, host, line):
        return any(
            entry.covering and self._quarantine_covers(entry, host, line) for entry in self.quarantined
        )

    def _regranted(self, host, line):
        """An exclusive grant of a covered line ends the writeback match of the
        quarantined tag, for every line of an INV_SET's set too. The tag
        itself stays quarantined."""
        for entry in self.quarantined:
            if self._quarantine_covers(entry, host, line):
                entry.covering = False

    def _settle(self, line, state, skip=None, taker=None, effect=None):
        """Apply every pending release except the one a writeback brings itself."""
        effect = Effect() if effect is None else effect
        keep = []
        for release in state.releases:
            if skip is not None and release.request is skip:
                keep.append(release)
                continue
            if release.request is not None:
                release.request.taken_by = taker
            self._apply_release(line, state, release, effect)
        state.releases = keep
        return effect

    def _apply_release(self, line, state, release, effect):
        host = release.host
        if release.request is not None:
            release.request.merged = True
        if self.trace is not None:
            holder = state.grants.get(host)
            self.trace(
                f"line {line:#x}: h{host} {release.kind} of {release.grant and release.grant.describe()}, "
                f"model holds {holder and holder.describe()}"
            )
        if release.grant is not None and state.grants.get(host) is not release.grant:
            # A copy the model has already seen replaced, such as an S copy
            # recalled while the host's upgrade was on its way
            if release.kind == "dirty":
                self.on_problem(f"h{host} answered dirty data for line {line:#x} from a copy it no longer holds")
            return
        if release.kind == "poison":
            # The owning entry gets poison even if the silent host held the line clean
            data, _ = self.read_line(line)
            self.write_line(line, data, True)
            effect.poison = True
        elif release.kind in ("dirty", "writeback"):
            poison = release.request is not None and release.request.poison
            if host == state.owner and not release.stale:
                self._host_data(line, release.data, poison)
                effect.dirty = True
            elif release.kind == "writeback":
                # A stale writeback is discarded and answered CMP, poisoned or not
                self.log(spec.ELOG_STALE_WRITEBACK, host, release.request.tag, line << 6)
                release.request.expect = Expect("ndr", opcode=spec.NDR_CMP)
                release.request.stale = True
            else:
                self.on_problem(
                    f"h{host} answered dirty data for line {line:#x}, which it does not "
                    "hold exclusively in the model"
                )
        self._drop_holder(state, host)

    def _drop_holder(self, state, host):
        if host == state.owner:
            state.owner = None
        state.sharers.discard(host)
        state.grants.pop(host, None)

    def _host_data(self, line, data, poison=False):
        self.write_line(line, data, poison)
        self.unwritten[line] = self.unwritten.get(line, 0) + 1

    def _own_writeback(self, req, state):
        """A WR_EVICT or EVICT that took a tracker entry."""
        release = next((item for item in state.releases if item.request is req), None)
        if release is None:
            if req.merged:
                # A stale writeback is discarded wherever the block finds it
                if req.opcode == spec.OP_WR_EVICT and not req.stale:
                    taker = req.taken_by.describe() if req.taken_by is not None else "a request"
                    self.on_problem(
                        f"{req.describe()} (accepted at cycle {req.accept_cycle}) was allocated "
                        f"at cycle {req.commit_cycle}, after {taker} on its line had to take its "
                        "data, so it should have merged and taken no entry"
                    )
                return
            # Sent by hand rather than through a host cache
            kind = "writeback" if req.opcode == spec.OP_WR_EVICT else "evict"
            release = Release(req.host, kind, req.data & spec.LINE_MASK, req)
        else:
            state.releases.remove(release)
        effect = Effect()
        self._apply_release(req.line, state, release, effect)
        req.merged = False

    def settle_all(self):
        """Apply the releases no later request needed, before memory is compared."""
        for line, state in self.lines.items():
            self._settle(line, state)

    def blocked(self):
        """Committed requests still waiting for a holder to let go."""
        return [req for state in self.lines.values() for req in state.waiting]

    def holders(self, line):
        state = self.lines.get(line)
        if state is None:
            return None, set()
        return state.owner, set(state.sharers)

    # EFFECTS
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
            and ahead.expect is not None
            and ahead.expect.poison
            and self.in_flight[ahead.host].get(ahead.tag) is ahead
        )

    def _value(self, req, effect, optional_log=False):
        """Data, poison and whether the data is known when the request takes effect."""
        line = req.line
        if effect.poison:
            data, _ = self.read_line(line)
            self.log(spec.ELOG_MEM_POISON, req.host, req.tag, line << 6, True)
            return data, True, True
        if effect.dirty:
            data, poison = self.read_line(line)
            return data, poison, line not in self.undefined
        return self._memory_read(req, optional_log)

    def _memory_read(self, req, optional_log=False):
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

    def _read(self, req, effect):
        data, poison, known = self._value(req, effect)
        return Expect(
            "drs",
            data=data,
            data_known=known and not poison,
            poison=poison,
            poison_known=known,
            state=spec.GRANT_I,
        )

    def _cacheable_read(self, req, state, effect):
        data, poison, known = self._value(req, effect)
        self._drop_holder(state, req.host)
        if poison:
            return Expect("drs", data_known=False, poison=True, poison_known=known)
        if req.opcode == spec.OP_RD_S:
            state.sharers.add(req.host)
            grant = spec.GRANT_S
        else:
            state.owner = req.host
            grant = spec.GRANT_E
            self._regranted(req.host, req.line)
        state.grants[req.host] = req
        return Expect("drs", data=data, data_known=known, poison_known=known, state=grant)

    def _write(self, req, effect):
        if effect.poison:
            # A timed-out snoop of a full-line write leaves its outcome open
            self.undefined.add(req.line)
            return Expect("ndr", loose=True)
        self._memory_write(req, req.data, req.poison)
        if req.poison:
            return Expect("ndr", opcode=spec.NDR_ERR, err_code=spec.ERR_POISON)
        return Expect("ndr", opcode=spec.NDR_CMP)

    def _atomic(self, req, effect):
        if req.poison:
            return Expect("ndr", opcode=spec.NDR_ERR, err_code=spec.ERR_POISON)
        data, poison, known = self._value(req, effect, self._may_forward_poison(req))
        if poison:
            self.atomics_poisoned += 1
            return Expect("drs", data=0, data_known=known, poison=True, poison_known=known)
        self.atomics_executed += 1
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
        if req is None:
            return None
        self.writebacks.pop((host, tag), None)
        self.bias.answered(req)
        if req.outcome == "alloc" and req.commit_cycle >= 0:
            left = self.line_outstanding[req.line] - 1
            if left:
                self.line_outstanding[req.line] = left
            else:
                del self.line_outstanding[req.line]
        return req

    def bound(self, req):
        bound = spec.BOUND_BASE + spec.BOUND_PER_PREDECESSOR * req.predecessors
        if self.coherent:
            bound += spec.BOUND_SNOOP_TIMEOUTS * self.snoop_timeout + spec.BOUND_SNOOP_EXTRA
        return bound

    # RESET
    def reset(self):
        """Reset in mid-traffic: in-flight requests vanish and their lines are lost.

        A line also becomes undefined when the memory has not yet answered one
        of its writes, even if the response left already (an atomic answers
        before its write). Host caches are reset with the link, so a line a
        host held exclusively loses whatever the host wrote.
        """
        self.undefined.update(self.unwritten)
        self.unwritten.clear()
        self.line_last.clear()
        self.atomics_executed = 0
        self.atomics_poisoned = 0
        for flight in self.in_flight:
            for req in flight.values():
                if req.outcome == "alloc" and req.opcode != spec.OP_RD:
                    self.undefined.add(req.line)
            flight.clear()
        for req in self.awaiting_commit.values():
            if req.opcode != spec.OP_RD:
                self.undefined.add(req.line)
        self.awaiting_commit.clear()
        self.writebacks.clear()
        for line, state in self.lines.items():
            if state.owner is not None or state.releases or state.waiting:
                self.undefined.add(line)
        self.lines.clear()
        self.quarantined.clear()
        self.retired = [set(), set()]
        self.line_outstanding.clear()
        self.contained = [False, False, False]
        self.contain_mask = 0
        self.windows = WindowSet(self.two_hosts)
        self.read_faults.clear()
        self.write_faults.clear()
        self.bias.reset()
