import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import LINE_BYTES, LINES_PER_PAGE, AccelEnv
from env.bias_watch import BiasWatch, TABLE_BASE_MB, TABLE_SIZE_MB, wait_flip_idle
from env.uvm_env import DcohBaseTest
from model import spec

BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"

# Window pages of the flip tests, each in a table line of its own
STARVED_PAGE = 0x040
MINIMUM_PAGE = 0x080
HELD_OFFSET = 63
FLIP_ATOMICS = 2
EXTRA_READS = 16  # lane 1 reads beyond TRACKERS
MINIMUM_READS = range(16, 63)  # lines that the atomics leave alone
SETTLE_CYCLES = 256

# Victim recall
RECALL_BASE = 0x100

# Lane 1 at a QUOTA_MAX of 1
QUOTA_PAGE = 0x0C0
QUOTA_READS = range(0, 16)

# INT_RESERVE writes, beside the internal pool and pool + 1 of the build
INT_RESERVE_WRITES = (0, 1, 8, 255, 511, 0x200, 0xFFFF_FE05, 0xFFFF_FFFF)

# Both lanes beside an INT_RESERVE written past the internal pool
LANE_READS = 8
LANE_STRIDE = 2  # every other line, so the accelerator sends single-beat reads
LANE_PAGES = (0x100, 0x140)  # lane 0's page and lane 1's


# HELPERS
class Page:
    """A 4 KB page of a window as host 0 addresses it, shared with host 1 in 2H."""

    def __init__(self, env, index, shared):
        self.env = env
        self.index = index
        self.shared = shared

    def line_index(self, offset):
        return (self.index << 6) + offset

    def address(self, host, offset):
        return self.env.host_address(host, self.line_index(offset), shared=self.shared)

    def line(self, offset):
        return self.env.host[0].dpa_line(self.address(0, offset))

    @property
    def dpa_page(self):
        return self.line(0) // LINES_PER_PAGE


def response_bound(env, predecessors):
    return (spec.BOUND_BASE + spec.BOUND_PER_PREDECESSOR * predecessors
            + spec.BOUND_SNOOP_TIMEOUTS * env.model.snoop_timeout + spec.BOUND_SNOOP_EXTRA)


class PageReads:
    """Reads of a page on one lane, all queued at once. Lane 0 is host 0, and
    lane 1 is host 1 in 2H and the accelerator in 1H, which reads each run of
    consecutive lines as one burst."""

    def __init__(self, env, page, offsets, lane):
        self.env = env
        self.requests = []
        self.transfers = []
        if lane == 1 and env.has_accel:
            runs = []
            for offset in offsets:
                if runs and offset == runs[-1][0] + runs[-1][1]:
                    runs[-1][1] += 1
                else:
                    runs.append([offset, 1])
            for first, beats in runs:
                self.transfers.append(env.accel.read(page.line(first) * LINE_BYTES, beats))
        else:
            for offset in offsets:
                request = traffic.read(env, lane, page.line_index(offset), shared=page.shared)
                env.send(request)
                self.requests.append(request)

    def allocated(self):
        if not self.transfers:
            return [request for request in self.requests if request.commit_cycle >= 0]
        return [line.model for transfer in self.transfers for line in transfer.lines if line.model is not None]

    def held(self):
        return sum(1 for request in self.allocated() if request.response_cycle < 0)

    def done(self):
        if self.transfers:
            return all(transfer.done for transfer in self.transfers)
        return all(request.response_cycle >= 0 for request in self.requests)


async def wait_done(env, finished, limit, what):
    """Wait for finished() to hold; False after an error. A bound that the
    scoreboard or the port has already reported ends the wait, so a hung
    block fails on cycles."""
    start = env.cycle
    while env.cycle - start < limit:
        if finished():
            return True
        if env.errors:
            break
        await RisingEdge(env.dut.clk)
    env.error(f"{what}: not done after {env.cycle - start} cycles")
    for request in list(env.scoreboard.pending.values())[:8]:
        env.error(f"still waiting: {request.describe()}")
    return False


def inv_of(env, line, since=0):
    return next((snoop for snoop in env.host[0].snoops[since:]
                 if snoop.opcode == spec.SNP_INV and snoop.line == line), None)


def device_flip(watch, page):
    return next((flip for flip in watch.flips(True) if flip.page == page.dpa_page), None)


async def settle(env):
    await env.wait_quiet()
    await wait_flip_idle(env)
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    await env.wait_quiet()


async def place_table(env, threshold=None):
    """The table laid out as a clear leaves it, then enable."""
    env.require_commit_monitor()
    if env.has_accel:
        env.accel.bias_base = TABLE_BASE_MB
        env.accel.bias_size = TABLE_SIZE_MB
    watch = BiasWatch(env)
    await watch.set_up(threshold=threshold, clear=False)
    return watch


async def take_held_line(env, page):
    agent = env.host[0]
    request = agent.read_shared(page.address(0, HELD_OFFSET))
    if not await wait_done(env, lambda: request.response_cycle >= 0, response_bound(env, 0), "the RD_S"):
        env.check()
    await env.wait_quiet()
    if agent.state(page.line(HELD_OFFSET)) != "S":
        env.error(f"h0 holds line {page.line(HELD_OFFSET):#x} in {agent.state(page.line(HELD_OFFSET))} after its RD_S")
    return request


def check_flip(env, watch, page, mark):
    """INV of the held line to host 0 and the table write of the flip."""
    line = page.line(HELD_OFFSET)
    inv = inv_of(env, line, mark)
    flip = device_flip(watch, page)
    if inv is None:
        env.error(f"h0 took no INV of line {line:#x}, which it held when page {page.dpa_page:#x} flipped")
    if flip is None:
        env.error(f"no table write flipped page {page.dpa_page:#x} to device bias")
    if flip is not None and env.host[0].state(line) != "I":
        env.error(f"h0 still holds line {line:#x} after the flip")
    return inv, flip


# FLIP WITH NO INTERNAL RESERVE
class ReserveTest(DcohBaseTest):
    coherent = True
    start_options = {"enable": False}
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv


@pyuvm.test()
class test_flip_with_no_internal_reserve(ReserveTest):
    """INT_RESERVE written 0 and FLIP_THRESHOLD 2. Host 0 holds line 63 of a
    page shared, two atomics flip the page to device bias, and lane 1 then
    reads the page TRACKERS + 16 times as fast as its port takes them. The
    flip must find an entry for its probe and INV although the waiters of
    the page lock ask for every entry, and every read is answered."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        await env.registers.write(spec.REG_INT_RESERVE, 0)
        watch = await place_table(env, threshold=FLIP_ATOMICS)
        page = Page(env, STARVED_PAGE, shared=env.two_hosts)
        await take_held_line(env, page)
        mark = len(env.host[0].snoops)

        # ATOMICS, THEN LANE 1 READS
        atomics = []
        for offset in range(FLIP_ATOMICS):
            request = traffic.atomic(env, 0, page.line_index(offset), spec.AMO_ADD, 1, 0, offset + 1,
                                     shared=page.shared)
            env.send(request)
            atomics.append(request)
        if not await wait_done(env, lambda: atomics[-1].commit_cycle >= 0, response_bound(env, 0), "the atomics"):
            env.check()
        count = env.trackers + EXTRA_READS
        reads = PageReads(env, page, [index % LINES_PER_PAGE for index in range(count)], lane=1)

        # PEAK OF READS HELD BEFORE THE TABLE WRITE
        peak = {"held": 0, "cycle": env.cycle}

        async def watch_peak():
            while device_flip(watch, page) is None:
                held = reads.held()
                if held > peak["held"]:
                    peak.update(held=held, cycle=env.cycle)
                await RisingEdge(env.dut.clk)

        cocotb.start_soon(watch_peak())
        per_line = -(-count // LINES_PER_PAGE) + FLIP_ATOMICS
        limit = response_bound(env, per_line) + 4 * count
        answered = await wait_done(env, lambda: reads.done() and all(r.response_cycle >= 0 for r in atomics),
                                   limit, f"{count} lane 1 reads and {FLIP_ATOMICS} atomics")

        inv, flip = check_flip(env, watch, page, mark)
        parked = 0
        if inv is not None and flip is not None:
            parked = sum(1 for request in reads.allocated()
                         if request.commit_cycle < inv.cycle and request.response_cycle > flip.cycle)
            if not parked:
                env.error("no lane 1 read allocated before the INV waited for the flip's table write")
        env.log.info(
            "%d lane 1 reads: at most %d held at once (cycle %d), INV to h0 at cycle %s, table write at cycle %s, "
            "%d reads allocated before the INV waited for the table write",
            count, peak["held"], peak["cycle"], None if inv is None else inv.cycle,
            None if flip is None else flip.cycle, parked,
        )  # fmt: skip
        if not answered:
            env.check()
        await settle(env)
        await watch.check(flips=1)
        await env.finish("flip_with_no_internal_reserve")


# REGISTER
@pyuvm.test()
class test_int_reserve_zero_reads_back_one(ReserveTest):
    """INT_RESERVE holds 1 to the internal pool: a write of 0, or with bits
    8:0 clear, reads back 1, a value of bits 8:0 up to the pool reads back as
    written, and a larger one reads back the pool."""

    watchdog_cycles = 20_000
    start_options = {}
    coherent = False

    async def scenario(self, env):
        pool = spec.internal_pool(env.trackers)
        got = await env.registers.read(spec.REG_INT_RESERVE)
        want = spec.int_reserve_reset(env.trackers)
        if got != want:
            env.error(f"INT_RESERVE reads {got} out of reset with {env.trackers} trackers, expected {want}")
        for value in sorted(set(INT_RESERVE_WRITES) | {pool, pool + 1}):
            await env.registers.write(spec.REG_INT_RESERVE, value)
            got = await env.registers.read(spec.REG_INT_RESERVE)
            want = spec.int_reserve_read_back(value, env.trackers)
            if got != want:
                env.error(f"INT_RESERVE reads {got} after a write of {value:#x}, expected {want} "
                          f"(internal pool {pool})")
        await env.registers.write(spec.REG_INT_RESERVE, spec.int_reserve_reset(env.trackers))
        await env.finish("int_reserve_zero_reads_back_one")


# MINIMUM OVER CAPACITY
class MinimumTest(ReserveTest):
    """QUOTA_MIN_0 written TRACKERS, more than the lanes can be given beside
    the writeback reserves. Host 0 holds line 63 of a page shared, sends
    FLIP_THRESHOLD atomics to it, and then the reading lane reads the page's
    other lines. The flip must still get its internal entries, invalidate the
    line and write the table, and every request is answered."""

    watchdog_cycles = 200_000
    reader = 0

    async def scenario(self, env):
        await env.registers.write(spec.REG_QUOTA_MIN_0, env.trackers)
        watch = await place_table(env)
        page = Page(env, MINIMUM_PAGE, shared=env.two_hosts and self.reader == 1)
        await take_held_line(env, page)
        mark = len(env.host[0].snoops)

        threshold = watch.bias.threshold
        atomics = []
        for offset in range(threshold):
            request = traffic.atomic(env, 0, page.line_index(offset), spec.AMO_ADD, 1, 0, offset + 1,
                                     shared=page.shared)
            env.send(request)
            atomics.append(request)
        if not await wait_done(env, lambda: atomics[-1].commit_cycle >= 0, response_bound(env, 0), "the atomics"):
            env.check()
        reads = PageReads(env, page, MINIMUM_READS, lane=self.reader)
        count = len(MINIMUM_READS)
        limit = response_bound(env, 1) + 4 * (count + threshold)
        if self.reader == 1:
            # Lane 0's minimum leaves lane 1 one entry at a time, so each read
            # also waits for the reads of its lane ahead of it. The accelerator
            # sends a burst only once all its lines have landed.
            limit += spec.BOUND_PER_QUEUED * count
            if env.has_accel:
                env.accel.progress_limit = max(env.accel.progress_limit, limit)
        answered = await wait_done(env, lambda: reads.done() and all(r.response_cycle >= 0 for r in atomics),
                                   limit, f"{threshold} atomics and {count} reads on lane {self.reader}")

        inv, flip = check_flip(env, watch, page, mark)
        waited = 0
        if flip is not None:
            waited = sum(1 for request in reads.allocated() if request.response_cycle > flip.cycle)
        env.log.info("INV to h0 at cycle %s, table write at cycle %s, %d of %d reads on lane %d allocated, "
                     "%d answered after the table write", None if inv is None else inv.cycle,
                     None if flip is None else flip.cycle, len(reads.allocated()), count, self.reader, waited)
        if not answered:
            env.check()
        await settle(env)
        await watch.check(flips=1)
        await env.finish(type(self).__name__.removeprefix("test_"))


@pyuvm.test()
class test_flip_with_minimum_over_capacity(MinimumTest):
    """Host 0 reads the page behind its own flip."""

    reader = 0


@pyuvm.test()
class test_flip_with_minimum_over_capacity_other_lane(MinimumTest):
    """Lane 1 reads the page behind host 0's flip."""

    reader = 1


# VICTIM RECALL
@pyuvm.test()
class test_recall_with_minimum_over_capacity(ReserveTest):
    """QUOTA_MIN_0 written TRACKERS. Host 0 fills one filter set and reads a
    17th line of it, whose pass needs a victim recall. The recall must get
    its internal entry, and the read is answered with GrantS."""

    watchdog_cycles = 100_000
    start_options = {}

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.registers.write(spec.REG_QUOTA_MIN_0, env.trackers)
        agent = env.host[0]
        indices = [RECALL_BASE + way * env.filter_sets for way in range(spec.FILTER_WAYS + 1)]
        fills = [agent.read_shared(env.host_address(0, index)) for index in indices[:-1]]
        if not await wait_done(env, lambda: all(r.response_cycle >= 0 for r in fills),
                               response_bound(env, 0) + 4 * len(fills), "the reads that fill the set"):
            env.check()
        await env.wait_quiet()
        held = {agent.dpa_line(env.host_address(0, index)) for index in indices[:-1]}
        for line in held:
            if agent.state(line) != "S":
                env.error(f"h0 holds line {line:#x} in {agent.state(line)} after its RD_S")

        mark = len(agent.snoops)
        newcomer = agent.read_shared(env.host_address(0, indices[-1]))
        answered = await wait_done(env, lambda: newcomer.response_cycle >= 0, response_bound(env, 0),
                                   "the read that needs a victim recall")
        recalls = [snoop for snoop in agent.snoops[mark:] if snoop.opcode == spec.SNP_INV and snoop.line in held]
        if not recalls:
            env.error("h0 took no INV of a line of the full set, so no victim recall ran")
        if not answered:
            env.check()
        line = agent.dpa_line(newcomer.addr)
        if agent.state(line) != "S":
            env.error(f"h0 holds line {line:#x} in {agent.state(line)} after its RD_S")
        env.log.info("read answered %d cycles after acceptance, %d recall INV",
                     newcomer.response_cycle - newcomer.accept_cycle, len(recalls))
        await env.wait_quiet()
        await env.finish("recall_with_minimum_over_capacity")


# QUOTA_MAX OF 0
@pyuvm.test()
class test_lane_runs_with_quota_max_zero(ReserveTest):
    """QUOTA_MAX_1 written 0 reads back 1, and lane 1 keeps going one entry at
    a time: 16 reads of a page are all answered, each allocated only after
    the one before it could have had its memory read."""

    watchdog_cycles = 100_000
    start_options = {}
    coherent = False

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.registers.write(spec.REG_QUOTA_MAX_1, 0)
        got = await env.registers.read(spec.REG_QUOTA_MAX_1)
        if got != 1:
            env.error(f"QUOTA_MAX_1 reads {got} after a write of 0, expected 1")

        page = Page(env, QUOTA_PAGE, shared=env.two_hosts)
        limit = response_bound(env, 0) + spec.BOUND_PER_QUEUED * len(QUOTA_READS)
        if env.has_accel:
            env.accel.progress_limit = max(env.accel.progress_limit, limit)
        reads = PageReads(env, page, QUOTA_READS, lane=1)
        start = env.cycle
        while not reads.done() and not env.errors and env.cycle - start < limit:
            await RisingEdge(env.dut.clk)
        if not reads.done():
            env.error(f"{len(reads.allocated())} of {len(QUOTA_READS)} lane 1 reads allocated and not all "
                      f"answered after {env.cycle - start} cycles")

        # A single entry retires no sooner than its memory read returns
        commits = sorted(request.commit_cycle for request in reads.allocated())
        gaps = [later - earlier for earlier, later in zip(commits, commits[1:])]
        if len(commits) != len(QUOTA_READS):
            env.error(f"{len(commits)} of {len(QUOTA_READS)} lane 1 reads allocated")
        elif min(gaps) < spec.MEMORY_LATENCY:
            env.error(f"lane 1 reads allocated {min(gaps)} cycles apart with QUOTA_MAX_1 at 1, "
                      f"less than the memory latency of {spec.MEMORY_LATENCY}")
        env.log.info("QUOTA_MAX_1 at 1: %d lane 1 reads answered in %d cycles, allocations at least %s cycles apart",
                     len(commits), env.cycle - start, min(gaps) if gaps else None)
        await env.registers.write(spec.REG_QUOTA_MAX_1, env.trackers)
        await env.wait_quiet()
        await env.finish("lane_runs_with_quota_max_zero")


# INT_RESERVE PAST THE INTERNAL POOL
class LanesBesideReserveTest(ReserveTest):
    """QUOTA_MAX_0 and QUOTA_MAX_1 at TRACKERS, QUOTA_MIN_0 and QUOTA_MIN_1
    at 0, and INT_RESERVE written a value past the internal pool, which reads
    back clamped to the pool. Host 0 then reads eight lines of its window and
    lane 1 (host 1 in 2H, the accelerator with single-beat reads in 1H) eight
    other lines, all at once, and every read is answered within the response
    bound with the line's data."""

    watchdog_cycles = 60_000
    start_options = {}
    coherent = False

    def reserve(self, env):
        raise NotImplementedError

    async def scenario(self, env):
        env.require_commit_monitor()
        value = self.reserve(env)
        for register in (spec.REG_QUOTA_MAX_0, spec.REG_QUOTA_MAX_1):
            await env.registers.write(register, env.trackers)
        for register in (spec.REG_QUOTA_MIN_0, spec.REG_QUOTA_MIN_1):
            await env.registers.write(register, 0)
        await env.registers.write(spec.REG_INT_RESERVE, value)
        got = await env.registers.read(spec.REG_INT_RESERVE)
        want = spec.int_reserve_read_back(value, env.trackers)
        # A wrong read-back is reported after the reads, which are checked whatever it is
        wrong_read_back = got != want

        offsets = range(0, LANE_READS * LANE_STRIDE, LANE_STRIDE)
        lanes = [PageReads(env, Page(env, page, shared=False), offsets, lane) for lane, page in enumerate(LANE_PAGES)]
        start = env.cycle
        limit = response_bound(env, 0)
        answered = await wait_done(env, lambda: all(reads.done() for reads in lanes), limit,
                                   f"{LANE_READS} reads of each lane with INT_RESERVE written {value}")
        counts = [(len(reads.allocated()), LANE_READS) for reads in lanes]
        env.log.info("INT_RESERVE written %d reads %d: lane 0 allocated %d of %d reads, lane 1 %d of %d, "
                     "all answered: %s after %d cycles", value, got, *counts[0], *counts[1], answered,
                     env.cycle - start)
        if wrong_read_back:
            env.error(f"INT_RESERVE reads {got} after a write of {value}, expected {want} "
                      f"(internal pool {spec.internal_pool(env.trackers)})")
        if not answered:
            for lane, (allocated, asked) in enumerate(counts):
                env.error(f"lane {lane}: {allocated} of {asked} reads allocated with INT_RESERVE written {value}")
            env.check()
        await env.registers.write(spec.REG_INT_RESERVE, spec.int_reserve_reset(env.trackers))
        await env.wait_quiet()
        await env.finish(type(self).__name__.removeprefix("test_"))


@pyuvm.test()
class test_lanes_run_with_int_reserve_trackers(LanesBesideReserveTest):
    """INT_RESERVE written TRACKERS."""

    def reserve(self, env):
        return env.trackers


@pyuvm.test()
class test_lanes_run_with_int_reserve_511(LanesBesideReserveTest):
    """INT_RESERVE written 511, all of bits 8:0."""

    def reserve(self, env):
        return spec.INT_RESERVE_MASK


@pyuvm.test()
class test_lanes_run_with_int_reserve_general_pool(LanesBesideReserveTest):
    """INT_RESERVE written TRACKERS less the writeback reserves of the build's
    hosts, the least value that, stored as written, would leave the lanes no
    entry."""

    def reserve(self, env):
        return env.trackers - spec.writeback_reserves(env.trackers, env.hosts)
