import os

import cocotb
import pyuvm
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import coverage, traffic
from env.env import HOST_WINDOW_BASE, DcohEnv
from env.host_agent import Birsp
from env.signals import value_of
from env.uvm_env import DcohBaseTest
from model import spec
from model.atomics import atomic_form_ok
from model.host_cache import STATE_E, STATE_I, STATE_S
from model.reference import LogEntry, Request

# RUN SIZE
# Good messages per host, with one bad message mixed in for every hundred.
# The 1H run is 4,000 good and 40 bad messages, the 2H run 2 x 1,800 good and
# 36 bad, each with ten silent snoops and six memory faults besides.
MESSAGES_1H = 4000
MESSAGES_2H = 1800
FAULT_RATE = 0.01
SILENT_SNOOPS = 10
SILENT_FIRST = 0.04  # share of the run before the first silent snoop
SILENT_STEP = 0.05
FILTER_ERROR_AT = 0.55
ACCEPT_WATCHDOG = 200_000

# Reset in mid-traffic: the acceptance mix for a while, then fresh clean traffic
RESET_AFTER_CYCLES = 2500
RESET_PLANNED_MESSAGES = 2000  # paces the faults before the reset
RESET_SILENT_SNOOPS = 3
FRESH_MESSAGES_1H = 500
FRESH_MESSAGES_2H = 250
RESET_WATCHDOG = 120_000

AFTER_RESET_WATCHDOG = 120_000

# SNOOP SETTINGS
# A short timeout keeps the silent snoops cheap. A low quarantine count
# releases their tags during the run, and a released tag is the one value a
# response can carry that no snoop to that host will ever take again.
SNOOP_TIMEOUT = 1000
QUARANTINE = 2
SNOOP_ANSWER_DELAY_MAX = 40
RELEASE_MARGIN = 64
RESERVED_STATES = (2, 3)

# LINES
# Window line indices. At 4,096 filter sets each group sits in sets of its
# own, away from the random traffic. Every base is a multiple of 512, so at
# 512 sets the groups share their sets with the traffic.
TRAFFIC_LINES_1H = 40
PRIVATE_LINES_2H = 16
SHARED_LINES_2H = 24
FRESH_BASE = 0x2400
DIRECTED_BASE = 0x4800
SHARED_DIRECTED_BASE = 0x1800
SCRATCH_BASE = 0x8C00
REUSE_BASE = 0xCE00
REUSE_LINES = 64
OUTSIDE_GRANULE = 0x10100  # 1 MB granule that no window covers

# FAULTS
HOST_FAULTS = (
    "opcode_req",
    "opcode_rwd",
    "atomic_misaligned",
    "atomic_size",
    "atomic_op",
    "window",
    "tag_reuse",
    "beat_count",
    "write_poison",
    "operand_poison",
    "writeback_poison",
    "snoop_tag",
    "snoop_state",
    "snoop_dirty_sharer",
)
MEMORY_FAULTS = ("read_poison", "read_slverr", "read_decerr", "write_slverr", "write_decerr", "read_poison")
REQ_RESERVED = (0x4, 0x5, 0x6, 0x7, 0xB, 0xC, 0xD, 0xE, 0xF, spec.OP_WR, spec.OP_WR_EVICT, spec.OP_ATOMIC)
RWD_RESERVED = (
    spec.OP_RD, spec.OP_RD_S, spec.OP_RD_E, spec.OP_EVICT, 0x4, 0x5, 0x6, 0x7, 0xB, 0xC, 0xD, 0xE, 0xF,
)  # fmt: skip
ARM_WAIT = 3000  # cycles a snoop response fault waits for a snoop from the traffic
PROVOKE_TRIES = 3
DEFER_LIMIT = 4 * SNOOP_TIMEOUT
REQUEST_WAIT = 20_000
WRITE_SETTLE = 64

# ERROR LOG
LOG_DRAIN_PERIOD = 64
ELOG_HELD_MASK = 0x3F
ELOG_HEAD_FIELDS = 0x1F | (0x3 << 8) | (0x3FF << 16)
STAMP_SLACK = 4  # cycles between the testbench count and the block's counter
RESET_LOG_SLACK = 512
# Entries of one group from one channel follow the channel order. Ingress
# decides the first six classes together, in order, per channel.
ORDER_GROUPS = {
    spec.ELOG_OPCODE: "ingress",
    spec.ELOG_BEAT_COUNT: "ingress",
    spec.ELOG_ATOMIC_FORM: "ingress",
    spec.ELOG_WINDOW: "ingress",
    spec.ELOG_TAG_REUSE: "ingress",
    spec.ELOG_CONTAINED: "ingress",
    spec.ELOG_SNOOP_TAG: "snoop_tag",
    spec.ELOG_SNOOP_STATE: "snoop_state",
}
# Writebacks leave through a queue of their own, so a message carrying their
# opcode value has no place in the channel order.
WRITEBACK_OPCODES = (spec.OP_EVICT, spec.OP_WR_EVICT)


# FILTER TAG RAM
# Path of the filter's RAM macro models below the top, one word per set row.
# The bank is the low bits of the set index, and the rows of a bank fill one
# macro after the other. Bits 0 and 1 of a word are the presence bits of way
# 0, inside one code word.
FILTER_TAG_RAM_PATH = ("u_core.u_filter.u_banks.g_bank[{bank}].u_ram.g_macros"
                       ".g_bank[{macro}].g_slice[0].g_ram.u_macro.mem")
FILTER_BANKS = 8
FILTER_RAM_CHECKER_PATH = "u_core.u_filter.u_banks.g_bank[{bank}].u_ram.u_ak_ram_sp_chk"
# Sets in the read, decide and write stages of the pass lanes
FILTER_PATH = "u_core.u_filter"
QUIET_SET_WAIT = 2000  # cycles to find no pass of the set in flight


def find_handle(root, path):
    handle = root
    for part in path.split("."):
        name, _, index = part.partition("[")
        handle = getattr(handle, name)
        if index:
            handle = handle[int(index.rstrip("]"), 0)]
    return handle


def set_in_flight(lanes, set_index, set_bits):
    """A pass lane holds the set between its RAM read and its write-back, or
    the lane signals hold X."""
    valid = value_of(lanes.flight_valid)
    sets = value_of(lanes.flight_set)
    if valid is None or sets is None:
        return True
    mask = (1 << set_bits) - 1
    for stage in range(len(lanes.flight_valid)):
        if (valid >> stage) & 1 and (sets >> (stage * set_bits)) & mask == set_index:
            return True
    return False


async def inject_filter_tag_error(dut, path, set_index, sets, bits=(0, 1)):
    """Flip two bits of the filter tag word of a set. Returns an error text or None.

    A pass that read the set before the flip writes the whole set back after
    it and so removes the error. The flip is therefore made between clock
    edges once no lane holds the set, and the next pass of the set finds it."""
    if not path:
        return "no filter tag RAM path is given, so no uncorrectable filter error can be injected"
    bank = set_index % FILTER_BANKS
    row = set_index // FILTER_BANKS
    try:
        depth = len(find_handle(dut, path.format(bank=bank, macro=0)))
        word = find_handle(dut, path.format(bank=bank, macro=row // depth))[row % depth]
        lanes = find_handle(dut, FILTER_PATH)
    except (AttributeError, IndexError, TypeError, ValueError) as problem:
        return f"no filter tag word for set {set_index:#x} at {path} ({problem})"
    set_bits = sets.bit_length() - 1
    for _ in range(QUIET_SET_WAIT):
        await FallingEdge(dut.clk)
        if not set_in_flight(lanes, set_index, set_bits):
            break
    else:
        return (f"a pass of filter set {set_index:#x} was in flight in each of {QUIET_SET_WAIT} cycles, "
                "so no error was injected")
    stored = value_of(word)
    if stored is None:
        return f"filter tag word for set {set_index:#x} at {path} holds X"
    mask = 0
    for position in bits:
        mask |= 1 << position
    word.value = stored ^ mask
    # the RAM wrapper's checker must not flag the corrupted row when it is read
    checker = find_handle(dut, FILTER_RAM_CHECKER_PATH.format(bank=bank))
    written = int(checker.written_q.value)
    checker.written_q.value = Immediate(written & ~(1 << row))
    return None


# HELPERS
def klass_matches(want, klass):
    if isinstance(want, (set, frozenset, tuple)):
        return klass in want
    return want == klass


def entry_text(entry):
    return (
        f"class {entry.klass} source {entry.source} tag {entry.tag if entry.tag is None else hex(entry.tag)} "
        f"addr {entry.addr if entry.addr is None else hex(entry.addr)}"
    )


async def answered(env, requests, limit=REQUEST_WAIT):
    requests = [request for request in requests if request is not None]
    for _ in range(0, limit, 4):
        if all(request.response_cycle >= 0 for request in requests):
            return True
        await ClockCycles(env.dut.clk, 4)
    for request in requests:
        if request.response_cycle < 0:
            env.error(f"{request.describe()} got no response within {limit} cycles")
    return False


def eligible(env, kind, host, snoop):
    """A bad response of this kind can answer the snoop without changing its outcome."""
    agent = env.host[host]
    if kind == "snoop_set_data":
        return snoop.opcode == spec.SNP_INV_SET
    if snoop.opcode != spec.SNP_INV or snoop.line is None:
        return False
    if agent.config.snoop_silent or snoop.line in agent.silent_plan:
        return False
    if kind == "snoop_state":
        return True
    # Dirty data counts as a fault only from a host the filter records as a
    # sharer, which an own RD_E in flight could already have changed.
    if agent.state(snoop.line) != STATE_S:
        return False
    return not any(
        request.opcode in (spec.OP_RD_S, spec.OP_RD_E) and line == snoop.line
        for request, line in agent.in_flight.values()
    )


def send_bad_response(env, host, snoop, kind):
    """Queue a malformed answer ahead of the host's own answer to the snoop."""
    if kind == "snoop_state":
        state = env.rng.choice(RESERVED_STATES)
    else:
        state = spec.RSP_I_DIRTY
    item = Birsp(snoop.tag, state, env.rng.getrandbits(spec.LINE_BITS))
    env.host[host].queues["birsp"].append(item)
    env.bad_responses[id(item)] = item
    return item


# ERROR LOG CHECK
class LogCheck:
    """Matches the entries drained from the block against the entries the
    model expects, as they come."""

    def __init__(self, env):
        self.env = env
        self.unmatched = []
        self.offset = 0
        self.last_stamp = None
        self.classes = 0
        self.matched = 0
        self.lost_reported = False

    def restart(self, cycle):
        """The block's cycle counter and log start again at reset."""
        self.offset = cycle
        self.last_stamp = None
        self.classes = 0
        self.lost_reported = False

    def annotate(self, start, stream, cycle):
        for want in self.env.model.expected_log[start:]:
            want.stream = stream
            want.cause = cycle

    def status(self, value):
        held = value & ELOG_HELD_MASK
        lost = (value >> 8) & 0xFF
        if held > spec.ELOG_DEPTH:
            self.env.error(f"ELOG_STATUS holds {held} entries, the log has {spec.ELOG_DEPTH}")
        if lost and not self.lost_reported:
            self.lost_reported = True
            self.env.error(f"error log lost {lost} entries while it was drained every {LOG_DRAIN_PERIOD} cycles")

    def take(self, entry):
        coverage.sample_log(entry)
        self.classes |= 1 << entry.klass
        if self.last_stamp is not None and entry.cycle < self.last_stamp:
            self.env.error(f"log entry {entry_text(entry)} stamped {entry.cycle}, after an older entry stamped {self.last_stamp}")
        self.last_stamp = entry.cycle
        if entry.cycle > entry.popped - self.offset + STAMP_SLACK:
            self.env.error(f"log entry {entry_text(entry)} stamped {entry.cycle}, later than it was read")
        self.unmatched.append(entry)
        self.settle()

    def settle(self):
        self.unmatched = [entry for entry in self.unmatched if not self._match(entry)]

    def _find(self, expected, entry):
        optional = None
        for index, want in enumerate(expected):
            if not klass_matches(want.klass, entry.klass) or want.source != entry.source:
                continue
            if want.tag is not None and want.tag != entry.tag:
                continue
            if want.addr is not None and want.addr != entry.addr:
                continue
            if not want.optional:
                return index
            if optional is None:
                optional = index
        return optional

    def _match(self, entry):
        expected = self.env.model.expected_log
        index = self._find(expected, entry)
        if index is None:
            return False
        want = expected.pop(index)
        self.matched += 1
        cause = getattr(want, "cause", None)
        if cause is not None and entry.cycle < cause - self.offset - STAMP_SLACK:
            self.env.error(f"log entry {entry_text(entry)} stamped {entry.cycle}, before its message arrived")
        stream = getattr(want, "stream", None)
        group = ORDER_GROUPS.get(want.klass)
        if stream is not None and group is not None:
            for earlier in expected[:index]:
                if (
                    ORDER_GROUPS.get(earlier.klass) == group
                    and getattr(earlier, "stream", None) == stream
                    and not earlier.optional
                    and not self._ambiguous(earlier)
                ):
                    self.env.error(
                        f"log entry {entry_text(entry)} came ahead of {entry_text(earlier)}, "
                        f"whose message reached h{stream[0]} {stream[1]} first"
                    )
                    break
        return True

    def _ambiguous(self, want):
        return want.klass == spec.ELOG_TAG_REUSE and (want.source, want.tag) in self.env.scoreboard.maybe_new

    def final(self):
        self.settle()
        for entry in self.unmatched:
            self.env.error(f"unexpected error log entry {entry_text(entry)}")
        for want in self.env.model.expected_log:
            if not want.optional:
                self.env.error(f"error log is missing {entry_text(want)}")
        self.unmatched.clear()
        self.env.model.expected_log.clear()

    def before_reset(self, drain_cycle):
        """Entries the reset will clear are no longer owed, except ingress
        faults that had long been answered."""
        self.settle()
        for entry in self.unmatched:
            self.env.error(f"unexpected error log entry {entry_text(entry)} before the reset")
        for want in self.env.model.expected_log:
            cause = getattr(want, "cause", None)
            if (
                cause is not None
                and want.klass in ORDER_GROUPS
                and cause < drain_cycle - RESET_LOG_SLACK
                and not want.optional
                and not self._ambiguous(want)
            ):
                self.env.error(f"error log is missing {entry_text(want)}, {drain_cycle - cause} cycles after its message")
        self.unmatched.clear()
        self.env.model.expected_log.clear()


# ENVIRONMENT
class AcceptanceEnv(DcohEnv):
    def __init__(self, dut, **options):
        super().__init__(dut, coherent=True, **options)
        self.log_check = LogCheck(self)
        self.bad_responses = {}  # id -> malformed BIRsp sent ahead of a good answer
        self.snoop_watchers = []
        self.stale_tags = [set(), set()]  # tags in flight at a reset, never used again
        self.draining = False

    def attach(self, **parts):
        super().attach(**parts)
        self.scoreboard.check_log = self.log_check.final

    async def reset(self, cycles=8, check=True):
        await super().reset(cycles, check)
        self.log_check.restart(self.cycle)

    def on_request_accepted(self, host, req, cycle):
        start = len(self.model.expected_log)
        super().on_request_accepted(host, req, cycle)
        stream = None if req.opcode in WRITEBACK_OPCODES else (host, req.channel)
        self.log_check.annotate(start, stream, cycle)

    def on_birsp_accepted(self, host, item, cycle):
        start = len(self.model.expected_log)
        if self.bad_responses.pop(id(item), None) is not None:
            self.model.log(spec.ELOG_SNOOP_STATE, host, item.tag, 0)
        else:
            super().on_birsp_accepted(host, item, cycle)
        self.log_check.annotate(start, (host, "birsp"), cycle)

    def on_snoop(self, host, snoop):
        super().on_snoop(host, snoop)
        for watcher in list(self.snoop_watchers):
            if watcher(host, snoop):
                break

    def free_tag(self, host):
        while True:
            tag = super().free_tag(host)
            if tag not in self.stale_tags[host]:
                return tag

    # ERROR LOG
    async def pop_entry(self):
        registers = self.registers
        status = await registers.read(spec.REG_ELOG_STATUS)
        self.log_check.status(status)
        if status & ELOG_HELD_MASK == 0:
            return None
        head = await registers.read(spec.REG_ELOG_HEAD0)
        low = await registers.read(spec.REG_ELOG_ADDR_LO)
        high = await registers.read(spec.REG_ELOG_ADDR_HI)
        stamp = await registers.read(spec.REG_ELOG_CYCLE)
        await registers.write(spec.REG_ELOG_POP, 0)
        if head & ~ELOG_HEAD_FIELDS or high >> 20:
            self.error(f"unused bits set in the log head: ELOG_HEAD0 {head:#x}, ELOG_ADDR_HI {high:#x}")
        entry = LogEntry(head & 0x1F, (head >> 8) & 0x3, (head >> 16) & 0x3FF, ((high & 0xFFFFF) << 32) | low)
        entry.cycle = stamp
        entry.popped = self.cycle
        return entry

    async def drain_log(self):
        while True:
            entry = await self.pop_entry()
            if entry is None:
                return
            self.log_check.take(entry)

    async def drainer(self):
        self.draining = True
        while self.draining:
            await ClockCycles(self.dut.clk, LOG_DRAIN_PERIOD)
            await self.drain_log()

    async def stop_drainer(self, task):
        # Stopped between pops, so that no entry is read and left unpopped
        self.draining = False
        await task

    # RESET
    async def reset_in_traffic(self, cycles):
        """Reset with traffic in flight: every tag then in flight is never
        answered, and is kept out of later traffic so that a stray answer shows."""
        for host in range(self.hosts):
            self.stale_tags[host] |= self.host[host].outstanding
            self.stale_tags[host] |= {tag for (owner, tag) in self.scoreboard.pending if owner == host}
        self.forget_in_flight()
        self.timeouts_expected = 0
        await self.reset(cycles, check=True)
        self.model.snoop_timeout = spec.SNOOP_TIMEOUT_RESET
        self.model.quarantine_limit = spec.QUARANTINE_RESET

    async def configure_snoops(self):
        await self.set_snoop_timeout(SNOOP_TIMEOUT)
        await self.registers.write(spec.REG_QUARANTINE, QUARANTINE)
        self.model.quarantine_limit = QUARANTINE


class AcceptanceTest(DcohBaseTest):
    bench_class = AcceptanceEnv


async def set_up(env):
    env.require_commit_monitor()
    await env.configure_snoops()
    for agent in env.host:
        agent.config.snoop_delay_max = SNOOP_ANSWER_DELAY_MAX
    return env


async def finish(env, name):
    """Every host writes back, then the log, tracker and memory are checked."""
    await env.flush_caches()
    await env.wait_quiet()
    await ClockCycles(env.dut.clk, 16)
    await env.check_coherence_end()
    await env.drain_log()
    env.log_check.final()
    registers = env.registers
    status = await registers.read(spec.REG_ELOG_STATUS)
    if status & 0xFF3F:
        env.error(f"ELOG_STATUS {status:#x} after the log was drained, expected 0")
    head = await registers.read(spec.REG_ELOG_HEAD0)
    if head:
        env.error(f"ELOG_HEAD0 reads {head:#x} while the log is empty")
    sticky = await registers.read(spec.REG_ELOG_STICKY)
    if sticky != env.log_check.classes:
        env.error(f"ELOG_STICKY {sticky:#x}, the classes drained since reset are {env.log_check.classes:#x}")
    expected_irq = 0
    if env.log_check.classes:
        expected_irq |= spec.IRQ_ERROR_LOGGED
    if env.timeouts_expected:
        expected_irq |= spec.IRQ_SNOOP_TIMEOUT
    irq_status = await registers.read(spec.REG_IRQ_STATUS)
    if irq_status != expected_irq:
        env.error(f"IRQ_STATUS {irq_status:#x}, expected {expected_irq:#x}")
    for _ in range(64):
        if await registers.read(spec.REG_STATUS) & spec.STATUS_IDLE:
            break
    else:
        env.error("STATUS.IDLE is low after every response arrived")
    env.compare_memory()
    coverage.export()
    env.log.info(
        "%s: %d responses, %d commits, %d log entries matched, longest latency %d cycles",
        name, env.scoreboard.responses, env.model.commits, env.log_check.matched, env.scoreboard.max_latency,
    )  # fmt: skip
    env.check()


# ACCEPTANCE TRAFFIC
class Armed:
    def __init__(self, host, kind):
        self.host = host
        self.kind = kind
        self.done = False


class AcceptanceRun:
    """Coherent random traffic from every host, with bad messages, silent
    snoops and memory faults mixed in."""

    def __init__(self, env, messages, faults=True, silent=SILENT_SNOOPS, memory_faults=MEMORY_FAULTS, fresh=False,
                 filter_error=False):  # fmt: skip
        self.env = env
        self.rng = env.rng
        self.clock = env.dut.clk
        self.hosts = list(range(env.hosts))
        base = FRESH_BASE if fresh else 0
        if env.two_hosts:
            self.generators = [
                traffic.CoherentTraffic(
                    env, host, range(base, base + PRIVATE_LINES_2H), range(base, base + SHARED_LINES_2H)
                )
                for host in self.hosts
            ]
        else:
            self.generators = [traffic.CoherentTraffic(env, 0, range(base, base + TRAFFIC_LINES_1H))]
        self.messages = messages
        self.total = messages * len(self.hosts)
        self.faults = faults
        count = max(round(self.total * FAULT_RATE), len(HOST_FAULTS)) if faults else 0
        self.plan = [HOST_FAULTS[number % len(HOST_FAULTS)] for number in range(count)]
        self.rng.shuffle(self.plan)
        self.silent = silent
        self.memory_faults = list(memory_faults)
        self.filter_error = filter_error
        self.sent = {kind: 0 for kind in HOST_FAULTS + ("snoop_set_data",)}
        self.memory_sent = {kind: 0 for kind in MEMORY_FAULTS}
        self.directed = 0  # good messages sent outside the generators
        self.provoked = 0  # snoops made for a bad response that traffic gave no chance to
        self.deferred = []
        self.armed = []
        self.tasks = []
        self.plan_done = False
        self.traffic_done = False
        self.counters = {"directed": 0, "shared": 0, "scratch": 0, "reuse": 0}
        env.snoop_watchers.append(self.snoop_taken)

    # RUN
    async def run(self):
        if self.faults:
            await self._unknown_tags_before_traffic()
        senders = [self._spawn(generator.run(self.messages)) for generator in self.generators]
        schedulers = [
            self._spawn(self._host_faults()),
            self._spawn(self._retry_deferred()),
            self._spawn(self._silent_snoops()),
            self._spawn(self._memory_faults()),
        ]
        if self.filter_error:
            schedulers.append(self._spawn(self._filter_error()))
        for sender in senders:
            await sender
        self.traffic_done = True
        for scheduler in schedulers:
            await scheduler
        # Spawned sequences may spawn others, so wait until none is left
        while True:
            running = [task for task in self.tasks if not task.done()]
            if not running:
                break
            for task in running:
                await task
        self.stop()

    def stop(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        if self.snoop_taken in self.env.snoop_watchers:
            self.env.snoop_watchers.remove(self.snoop_taken)

    def _spawn(self, coroutine):
        task = cocotb.start_soon(coroutine)
        self.tasks.append(task)
        return task

    def good_messages(self):
        return sum(generator.sent for generator in self.generators) + self.directed

    async def _until(self, count):
        while self.good_messages() < count and not self.traffic_done:
            await ClockCycles(self.clock, 8)

    def report(self):
        bad = sum(self.sent.values())
        self.env.log.info(
            "%d good messages, %d bad (%.2f%%): %s; memory faults %s; %d silent snoops, %d snoops provoked",
            self.good_messages(), bad, 100.0 * bad / max(1, bad + self.good_messages()),
            {kind: count for kind, count in self.sent.items() if count}, self.memory_sent,
            self.silent_count(), self.provoked,
        )  # fmt: skip

    def silent_count(self):
        return sum(1 for agent in self.env.host for snoop in agent.snoops if snoop.silent)

    def check_counts(self):
        env = self.env
        if self.faults:
            for kind in HOST_FAULTS:
                if not self.sent[kind]:
                    env.error(f"no {kind} fault was sent in the run")
        for kind in self.memory_faults:
            if not self.memory_sent[kind]:
                env.error(f"no {kind} memory fault was applied in the run")
        silent = self.silent_count()
        if silent != self.silent:
            env.error(f"{silent} snoops went unanswered, the run plans {self.silent}")
        if self.filter_error and not self.sent["snoop_set_data"]:
            env.error("no INV_SET came after the filter error, so no data for INV_SET was sent")

    # LINES
    def _directed_line(self, host, shared=False):
        key = "shared" if shared else "directed"
        index = (SHARED_DIRECTED_BASE if shared else DIRECTED_BASE) + self.counters[key]
        self.counters[key] += 1
        address = self.env.host_address(host, index, shared=shared)
        return index, self.env.host[host].dpa_line(address)

    def _scratch_line(self, host):
        index = SCRATCH_BASE + self.counters["scratch"]
        self.counters["scratch"] += 1
        return index, self.env.host[host].dpa_line(self.env.host_address(host, index))

    def _reuse_address(self, host):
        index = REUSE_BASE + self.counters["reuse"] % REUSE_LINES
        self.counters["reuse"] += 1
        return self.env.host_address(host, index)

    def _free_target(self, host):
        """A traffic line with nothing of this host in flight."""
        generator = self.generators[self.hosts.index(host)]
        agent = self.env.host[host]
        for _ in range(16):
            target = self.rng.choice(generator.targets)
            if not agent.busy.get(generator.lines[target]):
                return target
        return None

    def outside_address(self, host):
        granule = OUTSIDE_GRANULE + self.rng.randrange(0x1000)
        if self.env.two_hosts and self.rng.random() < 0.5:
            # The other host's private window, which this host does not search
            granule = HOST_WINDOW_BASE[1 - host] + self.rng.randrange(16)
        return (granule << 20) | (self.rng.getrandbits(20) & ~0x3F)

    # HOST FAULTS
    async def _host_faults(self):
        step = self.total / max(1, len(self.plan))
        for number, kind in enumerate(self.plan):
            await self._until((number + self.rng.random()) * step)
            host = self.rng.choice(self.hosts)
            if not self._send_fault(kind, host):
                self.deferred.append((kind, host))
        self.plan_done = True

    async def _retry_deferred(self):
        waited = 0
        while not self.plan_done or self.deferred:
            await ClockCycles(self.clock, 32)
            for item in list(self.deferred):
                if self._send_fault(*item):
                    self.deferred.remove(item)
            if self.traffic_done:
                waited += 32
            if waited > DEFER_LIMIT:
                for kind, host in self.deferred:
                    self.env.error(f"h{host}: a {kind} fault could not be sent before the run ended")
                self.deferred.clear()
                return

    def _send_fault(self, kind, host):
        env = self.env
        if kind in ("snoop_state", "snoop_dirty_sharer"):
            self._spawn(self._snoop_response_fault(host, kind))
            return True
        if kind == "write_poison":
            self._spawn(self._poisoned_write(host))
            return True
        if kind == "writeback_poison":
            self._spawn(self._poisoned_writeback(host))
            return True
        if kind == "snoop_tag":
            tag = self._released_tag(host)
            if tag is None:
                return False
            state = self.rng.choice((spec.RSP_I, spec.RSP_I_DIRTY))
            env.host[host].queues["birsp"].append(Birsp(tag, state, self.rng.getrandbits(spec.LINE_BITS)))
            self.sent[kind] += 1
            return True
        if kind == "tag_reuse":
            tag = self._reusable_tag(host)
            if tag is None:
                if self.traffic_done:
                    self._spawn(self._reuse_after_traffic(host))
                    return True
                return False
            env.send(Request(host, "req", spec.OP_RD, tag, self._reuse_address(host), note="reuse"))
            self.sent[kind] += 1
            return True
        target = self._free_target(host)
        if target is None:
            return False
        env.send(self._faulty(kind, host, target))
        self.sent[kind] += 1
        return True

    def _faulty(self, kind, host, target):
        env = self.env
        rng = self.rng
        index, shared = target
        address = env.host_address(host, index, shared=shared)
        if kind == "opcode_req":
            return Request(host, "req", rng.choice(REQ_RESERVED), env.free_tag(host), address, note=kind)
        if kind == "opcode_rwd":
            return Request(
                host, "rwd", rng.choice(RWD_RESERVED), env.free_tag(host), address,
                data=rng.getrandbits(spec.LINE_BITS), note=kind,
            )  # fmt: skip
        if kind.startswith("atomic_"):
            form = {"atomic_misaligned": "misaligned", "atomic_op": "reserved_op"}.get(kind)
            if form is None:
                form = rng.choice(("reserved_size", "wide"))
            request = malformed_atomic(env, form, host, address)
            request.note = kind
            return request
        if kind == "window":
            outside = self.outside_address(host)
            if rng.random() < 0.5:
                opcode = rng.choice((spec.OP_RD, spec.OP_RD_S, spec.OP_RD_E, spec.OP_EVICT))
                return Request(host, "req", opcode, env.free_tag(host), outside, note=kind)
            opcode = rng.choice((spec.OP_WR, spec.OP_WR_EVICT, spec.OP_ATOMIC))
            return Request(
                host, "rwd", opcode, env.free_tag(host), outside, data=rng.getrandbits(spec.LINE_BITS), note=kind,
            )  # fmt: skip
        if kind == "beat_count":
            if rng.random() < 0.3:
                request = traffic.random_atomic(env, rng, host, index, shared)
            else:
                request = traffic.write(env, host, index, rng.getrandbits(spec.LINE_BITS), shared=shared)
            request.extra_beats = rng.randint(1, 3)
            request.note = kind
            return request
        if kind == "operand_poison":
            request = traffic.random_atomic(env, rng, host, index, shared)
            request.poison = True
            request.note = kind
            return request
        raise ValueError(kind)

    def _reusable_tag(self, host):
        """A tag whose request is allocated and will stay in flight for a while."""
        candidates = [
            tag
            for (owner, tag), request in self.env.scoreboard.pending.items()
            if owner == host
            and request.outcome == "alloc"
            and request.commit_cycle >= 0
            and request.opcode in (spec.OP_RD, spec.OP_RD_S, spec.OP_RD_E, spec.OP_WR, spec.OP_ATOMIC)
            and (request.waiting_on or self.env.cycle - request.commit_cycle < 8)
        ]
        return self.rng.choice(candidates) if candidates else None

    async def _reuse_after_traffic(self, host):
        env = self.env
        first = traffic.read(env, host, REUSE_BASE + REUSE_LINES)
        env.send(first)
        self.directed += 1
        while first.commit_cycle < 0 and first.response_cycle < 0:
            await RisingEdge(self.clock)
        if first.response_cycle >= 0:
            env.error(f"{first.describe()} was answered before its tag could be reused")
            return
        env.send(Request(host, "req", spec.OP_RD, first.tag, self._reuse_address(host), note="reuse"))
        self.sent["tag_reuse"] += 1
        await answered(env, [first])

    def _released_tag(self, host):
        """Tag of a silent snoop that enough later timeouts have released.
        Counting only the host's own timeouts is the safe side."""
        silent = [snoop for snoop in self.env.host[host].snoops if snoop.silent and snoop.opcode == spec.SNP_INV]
        released = []
        for position, snoop in enumerate(silent):
            later = position + QUARANTINE + 1
            if later < len(silent) and self.env.cycle > silent[later].expires + RELEASE_MARGIN:
                released.append(snoop.tag)
        return self.rng.choice(released) if released else None

    async def _unknown_tags_before_traffic(self):
        """A response from every host while no host holds a line, so no snoop
        can be outstanding."""
        for host in self.hosts:
            tag = self.rng.randrange(spec.SNOOP_TAGS)
            state = self.rng.choice((spec.RSP_I, spec.RSP_I_DIRTY))
            self.env.host[host].queues["birsp"].append(Birsp(tag, state, self.rng.getrandbits(spec.LINE_BITS)))
            self.sent["snoop_tag"] += 1
        for _ in range(1000):
            if not any(agent.queues["birsp"] or agent.driving["birsp"] for agent in self.env.host):
                break
            await RisingEdge(self.clock)
        await ClockCycles(self.clock, 32)

    async def _poisoned_write(self, host):
        """Poisoned WR on a line of its own, then a read of the stored poison."""
        env = self.env
        index, line = self._scratch_line(host)
        request = traffic.write(env, host, index, self.rng.getrandbits(spec.LINE_BITS), poison=True)
        request.note = "write_poison"
        env.send(request)
        self.sent["write_poison"] += 1
        await answered(env, [request])
        await self._written(line)
        reader = traffic.read(env, host, index)
        env.send(reader)
        self.directed += 1
        await answered(env, [reader])

    async def _poisoned_writeback(self, host):
        env = self.env
        agent = env.host[host]
        index, line = self._directed_line(host)
        grant = agent.read_exclusive(env.host_address(host, index))
        self.directed += 1
        await answered(env, [grant])
        if agent.state(line) != STATE_E:
            env.error(f"h{host} holds line {line:#x} in {agent.state(line)} after RD_E, so it cannot write it back")
            return
        agent.modify(line)
        request = agent.evict(line)
        if request is None:
            env.error(f"h{host} could not write back line {line:#x}")
            return
        # Poisoned before its handshake, where the model reads the flag
        request.poison = True
        request.note = "writeback_poison"
        self.sent["writeback_poison"] += 1
        await answered(env, [request])

    async def _written(self, line):
        channel = self.env.memory[spec.mem_channel(line)]
        while line in channel.pending_write_lines():
            await ClockCycles(self.clock, 4)
        # The write's entry then leaves the line chain, so the next request reads memory
        await ClockCycles(self.clock, WRITE_SETTLE)

    # SNOOP RESPONSE FAULTS
    def snoop_taken(self, host, snoop):
        for armed in self.armed:
            if armed.host != host or not eligible(self.env, armed.kind, host, snoop):
                continue
            send_bad_response(self.env, host, snoop, armed.kind)
            armed.done = True
            self.armed.remove(armed)
            self.sent[armed.kind] += 1
            return True
        return False

    async def _snoop_response_fault(self, host, kind):
        armed = Armed(host, kind)
        self.armed.append(armed)
        waited = 0
        while not armed.done and waited < ARM_WAIT and not self.traffic_done:
            await ClockCycles(self.clock, 16)
            waited += 16
        for _ in range(PROVOKE_TRIES):
            if armed.done:
                return
            await self._provoke(host)
        if not armed.done:
            self.armed.remove(armed)
            self.env.error(f"h{host}: no snoop came that a {kind} response could go with")

    async def _provoke(self, host):
        """The host reads a line shared, then writes it, which snoops its own copy."""
        env = self.env
        agent = env.host[host]
        self.provoked += 1
        index, line = self._directed_line(host)
        grant = agent.read_shared(env.host_address(host, index))
        self.directed += 1
        await answered(env, [grant])
        if agent.state(line) != STATE_S:
            env.error(f"h{host} holds line {line:#x} in {agent.state(line)} after RD_S")
            return
        store = traffic.write(env, host, index, self.rng.getrandbits(spec.LINE_BITS))
        env.send(store)
        self.directed += 1
        await answered(env, [store])

    # SILENT SNOOPS
    async def _silent_snoops(self):
        for number in range(self.silent):
            await self._until(self.total * (SILENT_FIRST + number * SILENT_STEP))
            self._spawn(self._silent_snoop(number))

    async def _silent_snoop(self, number):
        """A host takes a line of its own, never answers its INV, and a
        request that must snoop it gets poison once the snoop times out."""
        env = self.env
        rng = self.rng
        holder = self.hosts[number % len(self.hosts)]
        agent = env.host[holder]
        shared = env.two_hosts and number % 4 >= 2
        index, line = self._directed_line(holder, shared)
        address = env.host_address(holder, index, shared=shared)
        exclusive = rng.random() < 0.6
        grant = agent.read_exclusive(address) if exclusive else agent.read_shared(address)
        self.directed += 1
        await answered(env, [grant])
        if agent.state(line) == STATE_I:
            env.error(f"h{holder} holds no copy of line {line:#x} after its cacheable read, so no snoop can go unanswered")
            return
        if exclusive and rng.random() < 0.5:
            agent.modify(line)
        agent.silence(line)
        requester = holder
        if shared and rng.random() < 0.5:
            requester = 1 - holder
        if rng.random() < 0.7:
            request = traffic.random_atomic(env, rng, requester, index, shared)
        else:
            request = traffic.write(env, requester, index, rng.getrandbits(spec.LINE_BITS), shared=shared)
        env.send(request)
        self.directed += 1
        await answered(env, [request], REQUEST_WAIT + 2 * SNOOP_TIMEOUT)

    # MEMORY FAULTS
    async def _memory_faults(self):
        step = self.total / (len(self.memory_faults) + 1)
        for number, kind in enumerate(self.memory_faults):
            await self._until((number + 0.5) * step)
            self._spawn(self._memory_fault(self.hosts[number % len(self.hosts)], kind))

    async def _memory_fault(self, host, kind):
        """One faulty memory transaction on a line of its own, so that the
        memory and the model see the same reads and writes."""
        env = self.env
        rng = self.rng
        index, line = self._scratch_line(host)
        channel = env.memory[spec.mem_channel(line)]
        use_atomic = rng.random() < 0.5
        if kind.startswith("read_"):
            fault = kind[len("read_"):]
            channel.arm_read_fault(line, fault)
            env.model.arm_read_fault(line, fault)
            coverage.sample_memory_fault(fault)
            if use_atomic:
                request = traffic.random_atomic(env, rng, host, index)
            else:
                request = traffic.read(env, host, index)
        else:
            fault = kind[len("write_"):]
            channel.arm_write_fault(line, fault)
            env.model.arm_write_fault(line, fault)
            coverage.sample_memory_fault(kind)
            if use_atomic:
                # An add of a nonzero operand always writes
                operand = 1 + rng.getrandbits(31)
                request = traffic.atomic(env, host, index, spec.AMO_ADD, 0, 4 * rng.randrange(16), operand)
            else:
                request = traffic.write(env, host, index, rng.getrandbits(spec.LINE_BITS))
        env.send(request)
        self.directed += 1
        self.memory_sent[kind] += 1
        await answered(env, [request])

    # FILTER ERROR
    async def _filter_error(self):
        """Uncorrectable error in the set of a line a host holds, found by the
        host's write of that line, which then waits for the set invalidation."""
        env = self.env
        await self._until(self.total * FILTER_ERROR_AT)
        host = self.rng.choice(self.hosts)
        agent = env.host[host]
        index, line = self._directed_line(host)
        grant = agent.read_shared(env.host_address(host, index))
        self.directed += 1
        await answered(env, [grant])
        set_index = line % env.filter_sets
        problem = await inject_filter_tag_error(env.dut, FILTER_TAG_RAM_PATH, set_index, env.filter_sets)
        if problem:
            env.error(problem)
            return
        env.model.expected_log.append(LogEntry(spec.ELOG_FILTER_ECC, spec.SRC_INTERNAL, None, None))
        armed = Armed(host, "snoop_set_data")
        self.armed.append(armed)
        store = traffic.write(env, host, index, self.rng.getrandbits(spec.LINE_BITS))
        env.send(store)
        self.directed += 1
        await answered(env, [store], REQUEST_WAIT + 2 * SNOOP_TIMEOUT)
        if not armed.done:
            self.armed.remove(armed)
            env.error(f"no INV_SET reached h{host} after the filter error in the set of line {line:#x}")


def malformed_atomic(env, form, host, line_address):
    """An ATOMIC that fails the form check: a misaligned offset, the reserved
    size, a 128-bit op other than CAS, or a reserved op."""
    rng = env.rng
    if form == "misaligned":
        op = rng.choice(spec.AMO_OPS)
        size = rng.choice((0, 1, 2)) if op == spec.AMO_CAS else rng.choice((0, 1))
        step = spec.AMO_SIZE_BITS[size] // 8
        offset = rng.choice([offset for offset in range(64) if offset % step])
    elif form == "reserved_size":
        op, size, offset = rng.choice(spec.AMO_OPS), 3, 8 * rng.randrange(8)
    elif form == "wide":
        op, size, offset = rng.randrange(spec.AMO_CAS), 2, 16 * rng.randrange(4)
    elif form == "reserved_op":
        op, size, offset = rng.randrange(10, 16), rng.choice((0, 1)), 8 * rng.randrange(8)
    else:
        raise ValueError(form)
    if atomic_form_ok(op, size, offset):
        raise ValueError(f"{form}: op {op} size {size} offset {offset} is a legal atomic")
    return Request(
        host, "rwd", spec.OP_ATOMIC, env.free_tag(host), line_address + offset,
        data=rng.getrandbits(256), amo_op=op, amo_size=size,
    )  # fmt: skip


# TESTS
@pyuvm.test()
class test_acceptance(AcceptanceTest):
    """Coherent random traffic with one bad message in a hundred of every kind
    a host can send, ten silent snoops and memory faults: no mismatch, every
    bad message in the log, every tag answered in its bound, the tracker idle."""

    watchdog_cycles = ACCEPT_WATCHDOG

    async def scenario(self, env):
        await set_up(env)
        messages = MESSAGES_2H if env.two_hosts else MESSAGES_1H
        run = AcceptanceRun(env, messages, filter_error=bool(FILTER_TAG_RAM_PATH))
        drainer = cocotb.start_soon(env.drainer())
        await run.run()
        await env.stop_drainer(drainer)
        run.report()
        run.check_counts()
        if not FILTER_TAG_RAM_PATH:
            env.error(
                "FILTER_TAG_RAM_PATH is empty, so the uncorrectable filter tag error and the data "
                "for INV_SET were not tested; set it to the filter tag RAM array below the top"
            )
        await finish(env, "acceptance")


async def check_registers_after_reset(env):
    """The log, containment, interrupt and snoop settings are control state, so
    reset clears them whatever they held."""
    registers = env.registers
    reset_values = spec.reset_values(env.trackers, env.two_hosts, env.has_accel)
    names = {
        spec.REG_CTRL: "CTRL",
        spec.REG_IRQ_STATUS: "IRQ_STATUS",
        spec.REG_IRQ_ENABLE: "IRQ_ENABLE",
        spec.REG_SNOOP_TIMEOUT: "SNOOP_TIMEOUT",
        spec.REG_QUARANTINE: "QUARANTINE",
        spec.REG_CONTAIN: "CONTAIN",
        spec.REG_CONTAIN_MASK: "CONTAIN_MASK",
        spec.REG_ELOG_STATUS: "ELOG_STATUS",
        spec.REG_ELOG_HEAD0: "ELOG_HEAD0",
        spec.REG_ELOG_ADDR_LO: "ELOG_ADDR_LO",
        spec.REG_ELOG_ADDR_HI: "ELOG_ADDR_HI",
        spec.REG_ELOG_CYCLE: "ELOG_CYCLE",
        spec.REG_ELOG_STICKY: "ELOG_STICKY",
    }
    for address, name in names.items():
        value = await registers.read(address)
        want = reset_values.get(address, 0)
        if value != want:
            env.error(f"{name} reads {value:#x} after the reset, expected {want:#x}")
    status = await registers.read(spec.REG_STATUS)
    if not status & spec.STATUS_IDLE or status & spec.STATUS_ENABLED:
        env.error(f"STATUS {status:#x} after the reset, expected IDLE set and ENABLED clear")
    if value_of(env.dut.irq) != 0:
        env.error("irq is high after the reset")


@pyuvm.test()
class test_reset_mid_traffic(AcceptanceTest):
    """Reset in the middle of the acceptance traffic, with log entries held,
    a contained source and interrupts enabled. Reset clears the log and
    containment, and fresh traffic afterwards runs clean."""

    watchdog_cycles = RESET_WATCHDOG

    async def scenario(self, env):
        dut = env.dut
        await set_up(env)
        registers = env.registers
        # Containment that no host traffic can change: the accelerator bit, and
        # a mask bit of a class that host traffic never logs.
        await registers.write(spec.REG_CONTAIN_MASK, 1 << spec.ELOG_BIAS_READ)
        await registers.write(spec.REG_CONTAIN, 1 << spec.SRC_ACCEL)
        await registers.write(spec.REG_IRQ_ENABLE, 0xF)
        env.model.contain_mask = 1 << spec.ELOG_BIAS_READ
        env.model.contained[spec.SRC_ACCEL] = True

        run = AcceptanceRun(env, RESET_PLANNED_MESSAGES // env.hosts, silent=RESET_SILENT_SNOOPS)
        drainer = cocotb.start_soon(env.drainer())
        runner = cocotb.start_soon(run.run())
        await ClockCycles(dut.clk, RESET_AFTER_CYCLES)
        await env.stop_drainer(drainer)
        drain_cycle = env.cycle
        runner.cancel()
        run.stop()
        run.report()
        coverage.sample_stress("reset_traffic")

        # Entries for the reset to clear. The window faults may queue behind
        # requests that wait for tracker entries, so their answers are awaited.
        faults = []
        for host in range(env.hosts):
            fault = Request(host, "req", spec.OP_RD, env.free_tag(host), run.outside_address(host), note="window")
            env.send(fault)
            faults.append(fault)
        sent_cycle = env.cycle
        await answered(env, faults)
        env.log.info("window faults answered %d cycles after they were queued", env.cycle - sent_cycle)
        await ClockCycles(dut.clk, 64)
        status = await registers.read(spec.REG_ELOG_STATUS)
        if status & ELOG_HELD_MASK == 0:
            env.error("the error log is empty just before the reset, so the reset clears nothing")
        contain = await registers.read(spec.REG_CONTAIN)
        if not contain & (1 << spec.SRC_ACCEL):
            env.error(f"CONTAIN reads {contain:#x} before the reset, the accelerator bit was set")
        if value_of(dut.irq) != 1:
            env.error("irq is low before the reset with errors logged and every interrupt enabled")

        env.log_check.before_reset(drain_cycle)
        await env.reset_in_traffic(env.rng.randrange(2, 20))
        await check_registers_after_reset(env)

        await env.wait_init_done()
        await env.set_default_windows()
        await env.configure_snoops()
        await env.enable()
        messages = FRESH_MESSAGES_2H if env.two_hosts else FRESH_MESSAGES_1H
        fresh = AcceptanceRun(env, messages, faults=False, silent=0, memory_faults=(), fresh=True)
        drainer = cocotb.start_soon(env.drainer())
        await fresh.run()
        await env.stop_drainer(drainer)
        fresh.report()
        await finish(env, "reset_mid_traffic")


# FAULTS RIGHT AFTER RESET
AFTER_RESET_CASES = (
    "opcode_req",
    "opcode_rwd",
    "atomic_misaligned",
    "atomic_size",
    "atomic_wide",
    "atomic_op",
    "window",
    "tag_reuse",
    "beat_count",
    "write_poison",
    "operand_poison",
    "contained",
    "snoop_tag",
    "snoop_tag_reserved_state",
    "snoop_state",
    "snoop_dirty_sharer",
    "stale_writeback",
)
AFTER_RESET_LINE = 0x3000  # window line index, one line per case
READ_STALL = 400


class Expected:
    def __init__(self, classes, source, tag, addresses, message=None):
        self.classes = set(classes)
        self.source = source
        self.tag = tag
        self.addresses = set(addresses)
        self.message = message  # the request whose handshake the entry follows

    def matches(self, entry):
        return (
            entry.klass in self.classes
            and entry.source == self.source
            and entry.tag == self.tag
            and entry.addr in self.addresses
        )

    def describe(self):
        return f"class {sorted(self.classes)} source {self.source} tag {self.tag:#x} addr {sorted(hex(a) for a in self.addresses)}"


class AfterResetCase:
    """One host fault, queued while the block is still disabled so that it
    goes out on the first credit, and the log entry it must leave."""

    def __init__(self, env, kind, index):
        self.env = env
        self.kind = kind
        self.rng = env.rng
        self.index = AFTER_RESET_LINE + index
        self.address = env.host_address(0, self.index)
        self.line = env.host[0].dpa_line(self.address)
        self.expected = []
        self.messages = []

    def queue(self):
        env = self.env
        rng = self.rng
        kind = self.kind
        agent = env.host[0]
        tag = env.free_tag(0)
        if kind == "opcode_req":
            self._send(Request(0, "req", rng.choice(REQ_RESERVED), tag, self.address), spec.ELOG_OPCODE)
        elif kind == "opcode_rwd":
            request = Request(0, "rwd", rng.choice(RWD_RESERVED), tag, self.address, data=rng.getrandbits(512))
            self._send(request, spec.ELOG_OPCODE)
        elif kind.startswith("atomic_"):
            form = {
                "atomic_misaligned": "misaligned",
                "atomic_size": "reserved_size",
                "atomic_wide": "wide",
                "atomic_op": "reserved_op",
            }[kind]
            self._send(malformed_atomic(env, form, 0, self.address), spec.ELOG_ATOMIC_FORM)
        elif kind == "window":
            outside = (OUTSIDE_GRANULE << 20) | (rng.getrandbits(20) & ~0x3F)
            self._send(Request(0, "req", spec.OP_RD, tag, outside), spec.ELOG_WINDOW)
        elif kind == "tag_reuse":
            # The read stays in flight while its R is held, well past the reuse
            for channel in env.memory:
                channel.config.stall_r_until = env.cycle + READ_STALL
            first = traffic.read(env, 0, self.index)
            env.send(first)
            self.messages.append(first)
            reuse_address = env.host_address(0, self.index + 1)
            self.reuse = Expected([spec.ELOG_TAG_REUSE], 0, first.tag, [reuse_address])
            self.expected.append(self.reuse)
            cocotb.start_soon(self._reuse_at_commit(first, reuse_address))
        elif kind == "beat_count":
            request = traffic.write(env, 0, self.index, rng.getrandbits(512))
            request.extra_beats = rng.randint(1, 3)
            self._send(request, spec.ELOG_BEAT_COUNT)
        elif kind == "write_poison":
            self._send(traffic.write(env, 0, self.index, rng.getrandbits(512), poison=True), spec.ELOG_WRITE_POISON)
        elif kind == "operand_poison":
            request = traffic.random_atomic(env, rng, 0, self.index)
            request.poison = True
            self._send(request, spec.ELOG_WRITE_POISON)
        elif kind == "contained":
            self._send(traffic.read(env, 0, self.index), spec.ELOG_CONTAINED)
        elif kind in ("snoop_tag", "snoop_tag_reserved_state"):
            snoop_tag = rng.randrange(spec.SNOOP_TAGS)
            if kind == "snoop_tag":
                state, classes = spec.RSP_I, [spec.ELOG_SNOOP_TAG]
            else:
                # With no snoop outstanding the state is wrong too, and the
                # specification sets no order between the two checks
                state, classes = rng.choice(RESERVED_STATES), [spec.ELOG_SNOOP_TAG, spec.ELOG_SNOOP_STATE]
            agent.queues["birsp"].append(Birsp(snoop_tag, state, rng.getrandbits(512)))
            self.expected.append(Expected(classes, 0, snoop_tag, [0]))
        elif kind in ("snoop_state", "snoop_dirty_sharer"):
            grant = agent.read_shared(self.address)
            self.messages.append(grant)
            env.snoop_watchers.append(self._snoop_taken)
            cocotb.start_soon(self._write_after_grant(grant))
        elif kind == "stale_writeback":
            request = Request(0, "rwd", spec.OP_WR_EVICT, tag, self.address, data=rng.getrandbits(512))
            # The log address of a stale writeback may be the host address or the DPA
            self._send(request, spec.ELOG_STALE_WRITEBACK, [self.address, self.line << 6])
        else:
            raise ValueError(kind)

    def _send(self, request, klass, addresses=None):
        self.env.send(request)
        self.messages.append(request)
        self.expected.append(Expected([klass], 0, request.tag, addresses or [request.addr], request))

    async def _reuse_at_commit(self, first, reuse_address):
        while first.commit_cycle < 0:
            await RisingEdge(self.env.dut.clk)
        reuse = Request(0, "req", spec.OP_RD, first.tag, reuse_address, note="reuse")
        self.env.send(reuse)
        self.messages.append(reuse)
        self.reuse.message = reuse

    async def _write_after_grant(self, grant):
        env = self.env
        while grant.response_cycle < 0:
            await RisingEdge(env.dut.clk)
        if env.host[0].state(self.line) != STATE_S:
            env.error(f"h0 holds line {self.line:#x} in {env.host[0].state(self.line)} after RD_S")
            return
        store = traffic.write(env, 0, self.index, self.rng.getrandbits(512))
        env.send(store)
        self.messages.append(store)

    def _snoop_taken(self, host, snoop):
        if host != 0 or not eligible(self.env, self.kind, host, snoop):
            return False
        send_bad_response(self.env, host, snoop, self.kind)
        self.expected.append(Expected([spec.ELOG_SNOOP_STATE], 0, snoop.tag, [0]))
        self.env.snoop_watchers.remove(self._snoop_taken)
        return True

    def cleanup(self):
        if self._snoop_taken in self.env.snoop_watchers:
            self.env.snoop_watchers.remove(self._snoop_taken)
            self.env.error(f"{self.kind}: no snoop came for the bad response")


async def fault_after_reset(env, kind, number):
    registers = env.registers
    await env.reset_in_traffic(env.rng.randrange(2, 12))
    await env.wait_init_done()
    await env.set_default_windows()
    if kind == "contained":
        await registers.write(spec.REG_CONTAIN, 1 << spec.SRC_HOST0)
        env.model.contained[spec.SRC_HOST0] = True
    case = AfterResetCase(env, kind, number)
    case.queue()
    await env.enable()
    await env.wait_quiet()
    for message in case.messages:
        if message.accept_cycle < 0:
            env.error(f"{kind}: {message.describe()} was never taken")
    await ClockCycles(env.dut.clk, 32)
    case.cleanup()

    entries = []
    while True:
        entry = await env.pop_entry()
        if entry is None:
            break
        coverage.sample_log(entry)
        entries.append(entry)
        if entry.cycle > entry.popped - env.log_check.offset + STAMP_SLACK:
            env.error(f"{kind}: log entry {entry_text(entry)} stamped {entry.cycle}, later than it was read")
    for want in case.expected:
        found = next((entry for entry in entries if want.matches(entry)), None)
        if found is None:
            env.error(f"{kind}: error log lacks {want.describe()}")
            continue
        entries.remove(found)
        env.log.info("%s: logged %s, stamped %d", kind, entry_text(found), found.cycle)
        if want.message is not None and found.cycle < want.message.accept_cycle - env.log_check.offset - STAMP_SLACK:
            env.error(f"{kind}: log entry stamped {found.cycle}, before its message arrived")
    for entry in entries:
        env.error(f"{kind}: unexpected error log entry {entry_text(entry)}")
    env.model.expected_log.clear()

    status = await registers.read(spec.REG_STATUS)
    if not status & spec.STATUS_IDLE:
        env.error(f"{kind}: STATUS {status:#x} with every response in, IDLE is low")
    for channel in env.memory:
        channel.config.stall_r_until = 0


if os.environ.get("COCOTB_TOPLEVEL", "ak_dcoh_1h") == "ak_dcoh_1h":

    @pyuvm.test()
    class test_fault_after_reset(AcceptanceTest):
        """Each host fault alone, sent on the first credit after reset ends and
        the block is enabled, with exactly its own log entry."""

        watchdog_cycles = AFTER_RESET_WATCHDOG

        async def scenario(self, env):
            await set_up(env)
            env.scoreboard.bound_extra = READ_STALL
            for number, kind in enumerate(AFTER_RESET_CASES):
                await fault_after_reset(env, kind, number)
            env.compare_memory()
            coverage.export()
            env.check()
