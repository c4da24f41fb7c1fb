"""Host port model with all six channels, credits both ways and a host cache."""

import random
from collections import deque
from dataclasses import dataclass, field

from cocotb.triggers import RisingEdge

from model import spec
from model.host_cache import STATE_M, HostCache
from model.reference import Request

from . import coverage
from .signals import Port, bit, value_of

INBOUND = ("req", "rwd", "birsp")
OUTBOUND = ("ndr", "drs", "bisnp")

FIELDS = {
    "req": ["valid", "ready", "opcode", "tag", "addr", "credit", "wb_credit"],
    "rwd": [
        "valid",
        "ready",
        "opcode",
        "tag",
        "addr",
        "amo_op",
        "amo_size",
        "data",
        "poison",
        "last",
        "credit",
        "wb_credit",
    ],
    "birsp": ["valid", "ready", "tag", "state", "data", "poison", "credit"],
    "ndr": ["valid", "ready", "opcode", "tag", "err_code", "credit"],
    "drs": ["valid", "ready", "tag", "data", "poison", "state", "credit"],
    "bisnp": ["valid", "ready", "opcode", "tag", "addr", "credit"],
}

# Credit classes. Req and RwD return request and writeback credits apart, and
# EVICT and WR_EVICT (every beat of it) use the writeback class.
WRITEBACK_OPCODES = {"req": spec.OP_EVICT, "rwd": spec.OP_WR_EVICT}
CREDIT_POOLS = ("req", "req_wb", "rwd", "rwd_wb", "birsp")
CREDIT_RETURNS = {
    "req": (("req", "credit"), ("req_wb", "wb_credit")),
    "rwd": (("rwd", "credit"), ("rwd_wb", "wb_credit")),
    "birsp": (("birsp", "credit"),),
}


def credit_pool(channel, opcode):
    """Credit class of a message: its channel's writeback class or the channel itself."""
    if opcode is not None and WRITEBACK_OPCODES.get(channel) == opcode:
        return f"{channel}_wb"
    return channel


# The snoop timer starts when egress takes the snoop, a few cycles before the
# host sees it, so a silent snoop's poison write may come this much earlier.
TIMEOUT_SLACK = 128
CLOSED_WINDOWS_KEPT = 4
FLUSH_OUTSTANDING = 256


class HostConfig:
    def __init__(self):
        self.send_probability = 1.0  # chance to start a message when able
        self.ready_probability = {ch: 1.0 for ch in OUTBOUND}
        self.credit_probability = {ch: 1.0 for ch in OUTBOUND}
        self.buffer_depth = {ch: 32 for ch in OUTBOUND}  # credits the host grants
        self.snoop_delay = 0  # cycles from a snoop's handshake to its answer's, 1 at least
        self.snoop_delay_max = None  # when set, each answer waits a random delay up to it
        self.snoop_silent = False  # leave every snoop unanswered
        self.snoop_hold = False  # keep every answer back until released


class Beat:
    def __init__(self, request, last, first):
        self.request = request
        self.last = last
        self.first = first


@dataclass
class Snoop:
    opcode: int
    tag: int
    addr: int
    cycle: int  # BISnp handshake
    line: int = None  # DPA line of an INV
    set_index: int = None  # filter set of an INV_SET
    answer: int = None  # RspI or RspIDirty
    silent: bool = False
    late: bool = False
    crossed: bool = False  # a WR_EVICT of the line went ahead of the answer
    expires: int = None  # latest cycle the block can still wait on a silent snoop
    slot_free: int = None  # earliest cycle the block may time a silent snoop out and reuse its slot
    answered_cycle: int = None

    def covers(self, line, filter_sets):
        if self.opcode == spec.SNP_INV:
            return self.line == line
        return self.set_index == line % filter_sets

    def outstanding(self, cycle):
        if self.answered_cycle is not None:
            return False
        return self.slot_free is None or cycle < self.slot_free


@dataclass
class Birsp:
    tag: int
    state: int
    data: int = 0
    poison: bool = False
    snoop: Snoop = None  # None for a response made up by the test


@dataclass
class Answer:
    due: int
    snoop: Snoop
    state: int
    data: int
    waits_for: set = field(default_factory=set)  # writebacks that must be sent first


@dataclass
class Window:
    """A span in which the device must not change a line: the host holds it,
    or has an INV of it not yet answered."""

    kind: str  # "S", "E" or "INV"
    granted: int  # data the host was granted, or None
    opened: int
    closed: int = None
    closing: object = None  # the Snoop or writeback whose handshake closes it

    def covers(self, cycle):
        return self.opened <= cycle and (self.closed is None or cycle <= self.closed)


class HostAgent:
    def __init__(self, env, host):
        self.env = env
        self.dut = env.dut
        self.host = host
        self.rng = random.Random(env.seed * 31 + host)
        self.config = HostConfig()
        prefix = f"h{host}_"
        self.ports = {
            ch: Port(self.dut, f"{prefix}{ch}_", FIELDS[ch]) for ch in FIELDS
        }
        self.cache = HostCache()
        self.expect_ready = False
        self.reset_state()

    def reset_state(self):
        for line in self.cache.held():
            self.env.on_drop(self.host, line)
        self.cache.clear()
        self.queues = {ch: deque() for ch in INBOUND}
        self.driving = {ch: None for ch in INBOUND}
        self.credits = {pool: 0 for pool in CREDIT_POOLS}
        self.granted = {ch: 0 for ch in OUTBOUND}  # credits returned minus messages
        self.to_grant = {ch: self.config.buffer_depth[ch] for ch in OUTBOUND}
        self.ready = {ch: 0 for ch in OUTBOUND}
        self.snoops = []  # every snoop taken, in order
        self.answers = []  # answers waiting for their delay or writebacks
        self.live = {}  # snoop tag -> Snoop the block still waits on
        self.retired_tags = set()  # tags of snoops never answered
        self.silent_plan = {}  # DPA line -> delays of its next silent snoops (None: never)
        self.cross_plan = set()  # DPA lines written back ahead of their next INV answer
        self.windows = {}  # DPA line -> [Window]
        self.ever_held = set()
        self.busy = {}  # DPA line -> requests and writebacks in flight
        self.in_flight = {}  # tag -> (Request, DPA line)
        self.unsent = {}  # id -> writeback not yet taken by the block
        self.accepted = {ch: 0 for ch in INBOUND}
        self.received = {ch: 0 for ch in OUTBOUND}
        self.outstanding = set()  # tags the host waits on
        self.start_from = {ch: 0 for ch in INBOUND}  # first edge at which a message may be driven
        for port in self.ports.values():
            port.forget()

    # ADDRESSES
    def dpa_line(self, addr):
        dpa = self.env.model.windows.translate(self.host, addr)
        return None if dpa is None else dpa >> 6

    def state(self, line):
        return self.cache.state(line)

    # STIMULUS
    def send(self, request):
        """Queue a request; malformed ones become several beats."""
        if request.note != "reuse":
            line = self.dpa_line(request.addr)
            self.in_flight[request.tag] = (request, line)
            if line is not None:
                self.busy[line] = self.busy.get(line, 0) + 1
        if request.channel == "req":
            self.queues["req"].append(Beat(request, 1, True))
            return
        beats = 1 + request.extra_beats
        for index in range(beats):
            last = 1 if index == beats - 1 else 0
            if request.extra_beats and index == 0:
                last = 0
            self.queues["rwd"].append(Beat(request, last, index == 0))

    def send_birsp(self, tag, state, data=0, poison=False, snoop=None):
        self.queues["birsp"].append(Birsp(tag, state, data, poison, snoop))

    def idle(self):
        return not any(self.queues.values()) and not any(self.driving.values()) and not self.answers

    def hold_inbound(self, channel, cycle):
        """Drive no new message on the channel before the edge of `cycle`, so
        that its next handshake comes at cycle + 1 at the earliest."""
        self.start_from[channel] = cycle

    def set_credit_return(self, enabled):
        for ch in OUTBOUND:
            self.config.credit_probability[ch] = 1.0 if enabled else 0.0

    # CACHEABLE REQUESTS
    # Each refuses (returns None) when the host obligations forbid it: one
    # request or writeback per line in flight, no eviction of a busy line.
    def read_shared(self, addr):
        return self._cacheable(spec.OP_RD_S, addr)

    def read_exclusive(self, addr):
        return self._cacheable(spec.OP_RD_E, addr)

    def _cacheable(self, opcode, addr):
        line = self.dpa_line(addr)
        if line is None or self.busy.get(line):
            return None
        request = Request(self.host, "req", opcode, self.env.free_tag(self.host), addr & ~0x3F)
        self.env.send(request)
        return request

    def modify(self, line, data=None):
        """Silent write of a line held in E or M; False when not allowed."""
        if data is None:
            data = self.rng.getrandbits(spec.LINE_BITS)
        return self.cache.modify(line, data)

    def evict(self, line, force=False):
        """WR_EVICT of a modified line or EVICT of a clean one. Only an INV_SET
        forces out a line the host has a request on."""
        if self.busy.get(line) and not force:
            return None
        entry = self.cache.drop(line)
        if entry is None:
            return None
        self.env.on_drop(self.host, line)
        if entry.state == STATE_M:
            opcode, channel, kind, data = spec.OP_WR_EVICT, "rwd", "writeback", entry.data
        else:
            opcode, channel, kind, data = spec.OP_EVICT, "req", "evict", 0
        request = Request(
            self.host, channel, opcode, self.env.free_tag(self.host), entry.address, data=data
        )
        self.env.model.host_release(self.host, line, kind, data, request, entry.request)
        self.unsent[id(request)] = request
        self._closing_hold(line, request)
        self.env.send(request)
        return request

    async def flush(self):
        """Write back every modified line and drop every clean one, also those
        granted while the flush runs."""
        while self.cache.lines or self._cacheable_in_flight():
            for line in self.cache.held():
                if len(self.outstanding) >= FLUSH_OUTSTANDING:
                    break
                self.evict(line)
            await RisingEdge(self.dut.clk)

    def _cacheable_in_flight(self):
        return any(
            request.opcode in (spec.OP_RD_S, spec.OP_RD_E) for request, _ in self.in_flight.values()
        )

    # SNOOP CONTROL
    def silence(self, line, late_after=None, count=1):
        """Leave the next `count` INVs of a DPA line unanswered, or answer them
        `late_after` cycles after they arrive."""
        self.silent_plan.setdefault(line, []).extend([late_after] * count)

    def cross_next_snoop(self, line):
        """Send a WR_EVICT of the line just ahead of the answer to its next INV."""
        self.cross_plan.add(line)

    def answer_late(self, snoop):
        """Answer a silent snoop now, long after its timeout."""
        snoop.late = True
        snoop.answer = spec.RSP_I
        self.retired_tags.discard(snoop.tag)
        self.send_birsp(snoop.tag, spec.RSP_I, 0, False, snoop)

    def lose_line(self, line, cycle):
        """The block dropped the host from the line without a snoop, and may
        write it from this cycle on."""
        if self.cache.drop(line) is not None:
            self.env.on_drop(self.host, line)
        self._close_windows(line, cycle)

    def hold_snoops(self):
        self.config.snoop_hold = True

    def release_snoops(self):
        self.config.snoop_hold = False

    def live_snoops(self, cycle):
        return [snoop for snoop in self.live.values() if snoop.outstanding(cycle)]

    # CYCLE
    def clock(self, cycle):
        self._sample_inbound(cycle)
        self._sample_outbound(cycle)
        self._drive_outbound_controls()
        self._release_answers(cycle)
        self._drive_inbound(cycle)

    def _sample_inbound(self, cycle):
        for ch in INBOUND:
            port = self.ports[ch]
            for pool, name in CREDIT_RETURNS[ch]:
                if bit(port[name]):
                    self.credits[pool] += 1
                    if self.credits[pool] > spec.INBOUND_CREDITS:
                        self.env.error(
                            f"h{self.host} {pool}: block returned more than {spec.INBOUND_CREDITS} credits"
                        )
            item = self.driving[ch]
            if item is None:
                continue
            if bit(port["ready"]):
                self.driving[ch] = None
                self.accepted[ch] += 1
                if ch == "birsp":
                    self._answer_taken(item, cycle)
                    self.env.on_birsp_accepted(self.host, item, cycle)
                elif item.first:
                    self._request_taken(item.request, cycle)
                    self.env.on_request_accepted(self.host, item.request, cycle)
            elif self.expect_ready:
                self.env.error(f"h{self.host} {ch}: ready low while the host held a credit")

    def _sample_outbound(self, cycle):
        for ch in OUTBOUND:
            port = self.ports[ch]
            if not self.ready[ch]:
                continue
            valid = value_of(port["valid"])
            if valid is None:
                self.env.error(f"h{self.host} {ch}: valid is X")
                continue
            if not valid:
                continue
            self.received[ch] += 1
            self.granted[ch] -= 1
            if self.granted[ch] < 0:
                self.env.error(f"h{self.host} {ch}: message sent without a credit")
                self.granted[ch] = 0
            self.to_grant[ch] += 1
            if ch == "ndr":
                fields = {
                    "tag": value_of(port["tag"]),
                    "opcode": value_of(port["opcode"]),
                    "err_code": value_of(port["err_code"]),
                }
                self.env.on_response(self.host, "ndr", fields, cycle)
            elif ch == "drs":
                fields = {
                    "tag": value_of(port["tag"]),
                    "data": value_of(port["data"]),
                    "poison": value_of(port["poison"]),
                    "state": value_of(port["state"]),
                }
                self.env.on_response(self.host, "drs", fields, cycle)
            else:
                self._take_snoop(port, cycle)

    # RESPONSES
    def on_response(self, channel, fields, cycle):
        """Called by the environment after the scoreboard has seen the response."""
        tag = fields["tag"]
        self.outstanding.discard(tag)
        request, line = self.in_flight.pop(tag, (None, None))
        if request is None:
            return
        if line is not None:
            left = self.busy.get(line, 0) - 1
            if left > 0:
                self.busy[line] = left
            else:
                self.busy.pop(line, None)
        if request.opcode in (spec.OP_RD_S, spec.OP_RD_E) and line is not None:
            self._take_grant(request, line, channel, fields, cycle)

    def _take_grant(self, request, line, channel, fields, cycle):
        if channel != "drs":
            # Refused by ingress, so the cache stays as it was
            return
        wanted = spec.GRANT_S if request.opcode == spec.OP_RD_S else spec.GRANT_E
        good = fields["poison"] == 0 and fields["data"] is not None and fields["state"] == wanted
        coverage.sample_grant(request.opcode, fields["state"] if good else spec.GRANT_I)
        if self.cache.entry(line) is not None:
            # An upgrade drops the S copy, whatever the grant
            self.cache.drop(line)
            self._close_hold(line, cycle)
            self.env.on_drop(self.host, line)
        if not good:
            # A poisoned DRS grants nothing, and a wrong grant is the scoreboard's to report
            return
        state = self.cache.grant(line, wanted, fields["data"], request.addr, request)
        self.env.log.debug("h%d holds line %#x in %s from cycle %d", self.host, line, state, cycle)
        self.ever_held.add(line)
        self._open_window(line, state, fields["data"], cycle)
        self.env.on_hold(self.host, line)

    def _request_taken(self, request, cycle):
        if self.unsent.pop(id(request), None) is not None:
            self._close_by(request, cycle)

    # SNOOPS
    def _take_snoop(self, port, cycle):
        snoop = Snoop(value_of(port["opcode"]), value_of(port["tag"]), value_of(port["addr"]), cycle)
        self.snoops.append(snoop)
        self.env.log.debug("h%d takes snoop %s", self.host, snoop)
        if not self._check_snoop(snoop, cycle):
            return
        self.env.on_snoop(self.host, snoop)
        self.live[snoop.tag] = snoop
        if snoop.opcode == spec.SNP_INV:
            self._take_inv(snoop, cycle)
        else:
            self._take_inv_set(snoop, cycle)

    def _check_snoop(self, snoop, cycle):
        where = f"h{self.host} BISnp tag {snoop.tag}"
        if None in (snoop.opcode, snoop.tag, snoop.addr):
            self.env.error(f"{where}: X on the snoop")
            return False
        if snoop.tag in self.live:
            self.env.error(f"{where}: tag reused while the host still owes its answer")
        if snoop.tag in self.retired_tags:
            self.env.error(f"{where}: tag of a snoop that timed out and was never answered, used again")
        if snoop.opcode == spec.SNP_INV:
            snoop.line = self.dpa_line(snoop.addr)
            if snoop.addr & 0x3F or snoop.line is None:
                self.env.error(f"{where}: INV address {snoop.addr:#x} is not a line in the host's windows")
        elif snoop.opcode == spec.SNP_INV_SET:
            set_bits = (self.env.filter_sets - 1).bit_length()
            snoop.set_index = (snoop.addr >> 6) & (self.env.filter_sets - 1)
            if snoop.addr & 0x3F or snoop.addr >> (6 + set_bits):
                self.env.error(f"{where}: INV_SET address {snoop.addr:#x} carries more than a set index")
        else:
            self.env.error(f"{where}: reserved snoop opcode {snoop.opcode}")
            return False
        limit = spec.SNOOPS_PER_HOST_2H if self.env.two_hosts else spec.SNOOPS_OUTSTANDING
        live = len(self.live_snoops(cycle)) + 1
        if live > limit:
            self.env.error(f"{where}: {live} snoops outstanding to this host, at most {limit} allowed")
        return True

    def _take_inv(self, snoop, cycle):
        line = snoop.line
        if line is None:
            self._answer(snoop, spec.RSP_I, 0, cycle)
            return
        self._open_snoop_window(line, snoop, cycle)
        plan = self.silent_plan.get(line)
        if self.config.snoop_silent or plan:
            late_after = plan.pop(0) if plan else None
            self.env.model.snoop_timed_out(self.host, snoop.tag, line=line)
            if plan == []:
                del self.silent_plan[line]
            self._go_silent(snoop, line, late_after, cycle)
            return
        if line in self.cross_plan and self.cache.state(line) == STATE_M and not self.busy.get(line):
            # The writeback was already on its way when the snoop came
            self.cross_plan.discard(line)
            self.evict(line)
            snoop.crossed = True
            self._closing_snoop(line, snoop)
            self._answer(snoop, spec.RSP_I, 0, cycle)
            return
        entry = self.cache.entry(line)
        state, data = self.cache.invalidate(line)
        if entry is not None:
            # A host that holds nothing has nothing to give up, whatever the filter thinks
            self.env.on_drop(self.host, line)
            kind = "dirty" if state == spec.RSP_I_DIRTY else "clean"
            self.env.model.host_release(self.host, line, kind, data, grant=entry.request)
        self._closing_snoop(line, snoop)
        self._answer(snoop, state, data, cycle)

    def _go_silent(self, snoop, line, late_after, cycle):
        timeout = self.env.model.snoop_timeout
        snoop.silent = True
        snoop.expires = cycle + timeout + spec.SNOOP_TIMEOUT_SCAN
        snoop.slot_free = cycle + timeout - TIMEOUT_SLACK
        entry = self.cache.entry(line)
        state, data = self.cache.invalidate(line)
        if entry is not None:
            self.env.on_drop(self.host, line)
        self._close_windows(line, cycle + timeout - TIMEOUT_SLACK)
        self.env.model.host_release(self.host, line, "poison", grant=entry.request if entry else None)
        self.env.expect_snoop_timeout(self.host, snoop)
        if late_after is None:
            self.retired_tags.add(snoop.tag)
            coverage.sample_snoop("silent")
            return
        if late_after <= timeout + spec.SNOOP_TIMEOUT_SCAN:
            self.env.error(f"h{self.host}: an answer after {late_after} cycles may still count as in time")
        snoop.late = True
        snoop.answer = state
        self.answers.append(Answer(self._due(cycle, late_after), snoop, state, data))

    def _take_inv_set(self, snoop, cycle):
        """Write back every modified line of the set and drop the clean ones,
        then answer. A line with a request in flight goes too, because the host
        never waits on its own requests."""
        lines = self.cache.lines_in_set(snoop.set_index, self.env.filter_sets)
        if self.config.snoop_silent:
            for line in lines:
                entry = self.cache.drop(line)
                self.env.on_drop(self.host, line)
                self._close_windows(line, cycle + self.env.model.snoop_timeout - TIMEOUT_SLACK)
                self.env.model.host_release(self.host, line, "clean", grant=entry.request)
            snoop.silent = True
            snoop.expires = cycle + self.env.model.snoop_timeout + spec.SNOOP_TIMEOUT_SCAN
            snoop.slot_free = cycle + self.env.model.snoop_timeout - TIMEOUT_SLACK
            self.retired_tags.add(snoop.tag)
            self.env.model.snoop_timed_out(self.host, snoop.tag, set_index=snoop.set_index)
            self.env.expect_snoop_timeout(self.host, snoop)
            coverage.sample_snoop("silent")
            return
        for line in lines:
            if self.cache.state(line) == STATE_M:
                self.evict(line, force=True)
            else:
                entry = self.cache.drop(line)
                self.env.on_drop(self.host, line)
                self._closing_snoop(line, snoop)
                self.env.model.host_release(self.host, line, "clean", grant=entry.request)
        self._answer(snoop, spec.RSP_I, 0, cycle)

    def _answer(self, snoop, state, data, cycle):
        snoop.answer = state
        delay = self.config.snoop_delay
        if self.config.snoop_delay_max is not None:
            delay = self.rng.randint(self.config.snoop_delay, self.config.snoop_delay_max)
        self.answers.append(Answer(self._due(cycle, delay), snoop, state, data, self._writebacks_before(snoop)))

    def _writebacks_before(self, snoop):
        """Writebacks that the answer must follow. An INV answer waits only
        for a writeback of its own line, which would otherwise reach the block
        after the answer and be discarded as stale. Every other INV is
        answered at once, because the host never waits on its own requests.
        A writeback has credits of its own, so it never waits behind them
        either. An INV_SET answer follows every writeback sent before it."""
        if snoop.opcode != spec.SNP_INV or snoop.line is None:
            return set(self.unsent)
        return {key for key, request in self.unsent.items() if self.dpa_line(request.addr) == snoop.line}

    @staticmethod
    def _due(cycle, delay):
        # An answer released at cycle c is driven after that edge and taken at c + 1
        return cycle + max(delay - 1, 0)

    def _release_answers(self, cycle):
        if self.config.snoop_hold:
            return
        for answer in sorted(self.answers, key=lambda item: item.due):
            if answer.due > cycle:
                break
            # A writeback sent before the snoop was taken must reach the block first
            if answer.waits_for & self.unsent.keys():
                continue
            self.answers.remove(answer)
            self.send_birsp(answer.snoop.tag, answer.state, answer.data, False, answer.snoop)

    def _answer_taken(self, item, cycle):
        snoop = item.snoop
        if snoop is None:
            return
        snoop.answered_cycle = cycle
        self.env.log.debug("h%d answer taken at cycle %d: %s", self.host, cycle, snoop)
        self.live.pop(snoop.tag, None)
        if snoop.late:
            self.env.model.late_answer(self.host, snoop.tag)
        self._close_by(snoop, cycle)
        if snoop.late:
            coverage.sample_snoop("late")
        elif snoop.crossed:
            coverage.sample_snoop("crossed")
        elif snoop.opcode == spec.SNP_INV_SET:
            coverage.sample_snoop("set")
        else:
            coverage.sample_snoop("RspIDirty" if item.state == spec.RSP_I_DIRTY else "RspI")

    # DEVICE WRITE CHECK
    def _open_window(self, line, kind, data, cycle):
        self.windows.setdefault(line, []).append(Window(kind, data, cycle))

    def _open_snoop_window(self, line, snoop, cycle):
        granted = None
        for window in reversed(self.windows.get(line, [])):
            if window.kind != "INV":
                granted = window.granted
                break
        self.windows.setdefault(line, []).append(Window("INV", granted, cycle, closing=snoop))

    def _holds(self, line):
        return [
            window for window in self.windows.get(line, [])
            if window.kind != "INV" and window.closed is None and window.closing is None
        ]  # fmt: skip

    def _closing_snoop(self, line, snoop):
        for window in self._holds(line):
            window.closing = snoop

    def _closing_hold(self, line, request):
        for window in self._holds(line):
            window.closing = request

    def _close_hold(self, line, cycle):
        for window in self._holds(line):
            window.closed = cycle
        self._prune(line)

    def _close_windows(self, line, cycle):
        for window in self.windows.get(line, []):
            if window.closed is None:
                window.closed = cycle
                window.closing = None
        self._prune(line)

    def _close_by(self, closer, cycle):
        lines = []
        if isinstance(closer, Snoop):
            if closer.line is not None:
                lines = [closer.line]
            else:
                lines = [line for line in self.windows if line % self.env.filter_sets == closer.set_index]
        else:
            line = self.dpa_line(closer.addr)
            lines = [] if line is None else [line]
        for line in lines:
            for window in self.windows.get(line, []):
                if window.closing is closer and window.closed is None:
                    window.closed = cycle
                    window.closing = None
            self._prune(line)

    def _prune(self, line):
        windows = self.windows.get(line, [])
        closed = [window for window in windows if window.closed is not None]
        if len(closed) > CLOSED_WINDOWS_KEPT:
            drop = {id(window) for window in closed[:-CLOSED_WINDOWS_KEPT]}
            self.windows[line] = [window for window in windows if id(window) not in drop]

    def check_device_write(self, line, data, poison, cycle):
        """Flag a memory write that changes a line this host may hold or is
        still being asked to give up."""
        for window in self.windows.get(line, []):
            if not window.covers(cycle):
                continue
            if not poison and window.granted is not None and data == window.granted:
                # The entry that granted the line writes back the same data
                continue
            if window.kind == "E":
                what = f"may write it (GrantE at cycle {window.opened})"
            elif window.kind == "S":
                what = f"holds it shared (GrantS at cycle {window.opened})"
            else:
                what = f"has not answered the INV taken at cycle {window.opened}"
            self.env.error(
                f"h{self.host}: memory write of line {line:#x} at cycle {cycle} "
                f"(poison {int(poison)}) while the host {what}"
            )
            return

    # OUTBOUND CONTROLS
    def _drive_outbound_controls(self):
        for ch in OUTBOUND:
            port = self.ports[ch]
            ready = int(self.rng.random() < self.config.ready_probability[ch])
            self.ready[ch] = ready
            port.drive("ready", ready)
            give = (
                self.to_grant[ch] > 0
                and self.granted[ch] < spec.OUTBOUND_CREDIT_MAX
                and self.rng.random() < self.config.credit_probability[ch]
            )
            if give:
                self.to_grant[ch] -= 1
                self.granted[ch] += 1
            port.drive("credit", int(give))

    def _drive_inbound(self, cycle):
        for ch in INBOUND:
            port = self.ports[ch]
            if self.driving[ch] is not None:
                continue
            queue = self.queues[ch]
            pool = self._next_pool(ch)
            start = (
                pool is not None
                and cycle >= self.start_from[ch]
                and (ch == "birsp" or self.rng.random() < self.config.send_probability)
            )
            if not start:
                port.drive("valid", 0)
                continue
            item = queue.popleft()
            self.credits[pool] -= 1
            self.driving[ch] = item
            port.drive("valid", 1)
            if ch == "birsp":
                port.drive("tag", item.tag)
                port.drive("state", item.state)
                port.drive("data", item.data)
                port.drive("poison", int(item.poison))
                continue
            request = item.request
            port.drive("opcode", request.opcode)
            port.drive("tag", request.tag)
            port.drive("addr", request.addr)
            if ch == "rwd":
                port.drive("amo_op", request.amo_op)
                port.drive("amo_size", request.amo_size)
                port.drive("data", request.data)
                port.drive("poison", int(request.poison))
                port.drive("last", item.last)

    def _next_pool(self, ch):
        """Credit class of the next beat to send, or None while there is none.
        The queue keeps its order while the head's class holds a credit.
        Otherwise the first message of the other class goes ahead, whole, so
        a writeback never waits for a credit behind requests."""
        queue = self.queues[ch]
        if not queue:
            return None
        if ch == "birsp":
            return ch if self.credits[ch] > 0 else None
        head = credit_pool(ch, queue[0].request.opcode)
        if self.credits[head] > 0:
            return head
        if not queue[0].first:
            return None
        for index, beat in enumerate(queue):
            pool = credit_pool(ch, beat.request.opcode)
            if beat.first and pool != head and self.credits[pool] > 0:
                beats = [item for item in list(queue)[index:] if item.request is beat.request]
                for item in beats:
                    queue.remove(item)
                queue.extendleft(reversed(beats))
                return pool
        return None

    def drive_reset(self):
        """Quiet inbound valids and clear credits while the block is in reset."""
        for ch in INBOUND:
            self.ports[ch].drive("valid", 0)
        for ch in OUTBOUND:
            self.ports[ch].drive("ready", 0)
            self.ports[ch].drive("credit", 0)
        self.reset_state()
