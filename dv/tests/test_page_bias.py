import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.env import HOST_WINDOW_BASE, HOST_WINDOW_DPA, PRIVATE_WINDOW_MB
from env.bias_watch import BiasWatch, held_lines_of_page, snoops_of_page, wait_answered, wait_flip_idle
from env.uvm_env import DcohBaseTest, ModelOnlyTest
from model import spec
from model.bias import DETECTOR_PAGES, FILL_BUFFERS, PAGES_PER_TABLE_LINE, BiasModel, page_of_line
from model.reference import DcohModel, Request

THRESHOLD = 16
WINDOW = 4096
SHORT_THRESHOLD = 4
SHORT_WINDOW = 256
SETTLE_CYCLES = 256

# Window pages of the directed tests, each in a table line of its own
FLIP_PAGE = 0x040
RACE_PAGE = 0x080
BACK_PAGE = 0x0C0
UNDER_PAGE = 0x100
OVER_PAGE = 0x140
SPREAD_PAGE = 0x180
POISON_PAGES = (0x1C0, 0x200, 0x240)
R1_PAGE = 0x280
S3_PAGE = 0x2C0
S5_PAGE = 0x300
CREDIT_PAGE = 0x340
PAIR_PAGE = 0x3C0
POISON_CHAIN_PAGE = 0x3E0
SHORT_PAGE = 0x800
CROWD_PAGE = 0x900
FILL_PAGES = range(0x400, 0x400 + 3 * FILL_BUFFERS * PAGES_PER_TABLE_LINE, PAGES_PER_TABLE_LINE)
CLEAR_PAGE = 0x380

# A 1 MB table covers the pages of the first 4 GB
BEYOND_TABLE_MB = 0x1000

# Spread of the load tests: every page of a 64 MB window
WINDOW_PAGES = 64 << 8
RACE_OFFSETS = (-8, 0, 6, 24)
FILL_MIX_MESSAGES = 600
HOT_PAGES = 2
HOT_LINES = 8
HOT_MESSAGES = 400
HOT_ATOMIC_WEIGHT = 12
CLEAR_MIX_MESSAGES = 800
S5_WAITERS = 40
S5_LINES = 4
# Lane 0's quota in the writeback credit test, small enough for its lock
# waiters to fill it at every tracker size
CREDIT_QUOTA = 4
PAIR_DELAYS = range(-3, 4)
POISON_CHAIN_DELAYS = range(56, 88, 2)

# RATES
RATE_WINDOW = 8192
RATE_WARMUP = 1024
READ_WRITE_TARGET = 0.9
RANDOM_ATOMIC_LIMIT = 0.98
SAME_LINE_ATOMIC_LIMIT = 0.49


# JOBS
# Each job runs one group of tests, named by BIAS_GROUP in the job's
# environment, so that no job runs past a few minutes and every job shares
# one build. Without it every test is run.
GROUP = os.environ.get("BIAS_GROUP")
BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"


def bias_test(group, builds=("1h", "2h")):
    def register(test):
        if GROUP not in (None, group) or BUILD not in builds:
            return test
        return pyuvm.test()(test)

    return register


# HELPERS
class Page:
    """A 4 KB page of a window, as the hosts address it."""

    def __init__(self, env, index, shared=False):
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
        return page_of_line(self.line(0))

    def atomic(self, host, offset, operand=1, op=spec.AMO_ADD, size=1):
        request = traffic.atomic(self.env, host, self.line_index(offset), op, size, 0, operand, shared=self.shared)
        self.env.send(request)
        return request

    def write(self, host, offset, data=None):
        if data is None:
            data = self.env.rng.getrandbits(spec.LINE_BITS)
        request = traffic.write(self.env, host, self.line_index(offset), data, shared=self.shared)
        self.env.send(request)
        return request

    def read(self, host, offset):
        request = traffic.read(self.env, host, self.line_index(offset), shared=self.shared)
        self.env.send(request)
        return request

    def read_shared(self, host, offset):
        return self.env.host[host].read_shared(self.address(host, offset))

    def read_exclusive(self, host, offset):
        return self.env.host[host].read_exclusive(self.address(host, offset))


class BiasTest(DcohBaseTest):
    start_options = {"enable": False}
    bench_options = {"coherent": True}


async def set_up(env, threshold=None, window=None, clear=False):
    env.require_commit_monitor()
    watch = BiasWatch(env)
    await watch.set_up(threshold=threshold, window=window, clear=clear)
    return watch


async def settle(env):
    """Every response is in and any flip that follows them has run."""
    await env.wait_quiet()
    await wait_flip_idle(env)
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    await env.wait_quiet()


async def acquire(env, page, host, offsets, exclusive=True, modify=True):
    """The host reads lines of the page for ownership and writes them silently."""
    send = page.read_exclusive if exclusive else page.read_shared
    requests = [send(host, offset) for offset in offsets]
    if None in requests:
        env.error(f"h{host} could not send a cacheable read to page {page.index:#x}")
    await wait_answered(env, requests)
    agent = env.host[host]
    for offset in offsets:
        line = page.line(offset)
        if exclusive and modify:
            if not agent.modify(line):
                env.error(f"h{host} could not write line {line:#x} after its RD_E")
        elif agent.state(line) == "I":
            env.error(f"h{host} does not hold line {line:#x} after its read")
    return requests


async def make_device(env, watch, page, host=0, first_offset=32):
    """Sixteen atomics from one host flip the page to device bias."""
    requests = [page.atomic(host, first_offset + offset % 16) for offset in range(THRESHOLD)]
    await wait_answered(env, requests)
    await settle(env)
    if page.dpa_page not in watch.flipped_pages(True):
        env.error(f"page {page.dpa_page:#x} did not flip to device bias after {THRESHOLD} atomics")
    return requests


def expect_flips(env, watch, to_device, pages, since=0):
    seen = [flip.page for flip in watch.flips(to_device)[since:]]
    want = [page.dpa_page for page in pages]
    if sorted(seen) != sorted(want):
        name = "device" if to_device else "host"
        env.error(f"flips to {name} bias of pages {[hex(p) for p in seen]}, expected {[hex(p) for p in want]}")


def expect_byte(env, watch, page, value):
    got = watch.table_byte(page.dpa_page)
    if got != value:
        env.error(f"table byte of page {page.dpa_page:#x} reads {got}, expected {value}")


async def expect_count(env, watch, value, what):
    counted = await watch.flip_count()
    if counted != value:
        env.error(f"bias flip event counter reads {counted} {what}, expected {value}")


def hot_traffic(env, host, pages):
    """Mostly atomics over a few pages, with cacheable reads among them, so
    that the pages flip one way and the other under load."""
    lines = [page.line_index(offset) for page in pages for offset in range(HOT_LINES)]
    return traffic.CoherentTraffic(env, host, lines, weights={"amo": HOT_ATOMIC_WEIGHT})


async def finish(env, watch, name, flips=None):
    await settle(env)
    await watch.check(flips)
    await env.finish(name)


# MODEL
def check_model_rules():
    """The bias part of the model against the specification, by hand."""
    problems = []

    def expect(condition, text):
        if not condition:
            problems.append(text)

    model = DcohModel(two_hosts=False, has_accel=True, coherent=True)
    bias = model.bias
    bias.configure(base_mb=0x100, size_mb=1)
    bias.clear()
    expect(bias.table_line(0x45) == ((0x100 << 20) + 0x45) >> 6, "table line of a page")
    expect(model.read_line(bias.table_line(0x45)) == (0, False), "cleared table reads zero")
    expect(bias.in_table((1 << 20) - 1) and not bias.in_table(1 << 20), "1 MB of table covers 2^20 pages")

    # Threshold and window
    for cycle in range(15):
        expect(not bias.count_atomic(1, 100 + cycle), f"atomic {cycle + 1} of 15 asks for a flip")
    expect(bias.count_atomic(1, 200), "the 16th atomic in the window asks for a flip")
    for index in range(16):
        asked = bias.count_atomic(2, 1000 + index * 274)
        expect(not asked, f"atomic {index + 1} spread over {15 * 274} cycles asks for a flip")
    expect(bias.count_of(2) == 1, "an atomic a window after the first starts a new count")

    # Sixteen young counts keep a new page out
    fresh = BiasModel(model)
    fresh.configure(base_mb=0x100, size_mb=1)
    for page in range(DETECTOR_PAGES):
        fresh.count_atomic(0x10 + page, 10)
    fresh.count_atomic(0x99, 20)
    expect(fresh.count_of(0x99) == 0, "a 17th page is counted while 16 counts are young")
    fresh.count_atomic(0x99, 10 + WINDOW)
    expect(fresh.count_of(0x99) == 1, "a new page is not counted once the old counts have aged")

    # Atomics allocated while a flip to device runs start a new count, which
    # goes on after a flip back to host bias
    hot = BiasModel(model)
    hot.configure(base_mb=0x100, size_mb=1)
    page = 0x1000
    to_device = 1 << (8 * (page % PAGES_PER_TABLE_LINE))
    for index in range(THRESHOLD):
        hot.count_atomic(page, 100 + index)
    for index in range(3):
        hot.count_atomic(page, 150 + index)
    flip, problem = hot.classify_write(hot.table_line(page), to_device, False)
    expect(problem is None and hot.flip_problem(flip) is None, "16 atomics do not allow a flip of a fresh page")
    hot.apply_flip(flip, 300)
    hot.apply_flip(hot.classify_write(hot.table_line(page), 0, False)[0], 400)
    for index in range(THRESHOLD - 4):
        hot.count_atomic(page, 500 + index)
    flip, problem = hot.classify_write(hot.table_line(page), to_device, False)
    expect(problem is None and hot.flip_problem(flip) is not None, "15 atomics since the last flip allow a flip")
    hot.count_atomic(page, 600)
    expect(hot.flip_problem(flip) is None, "3 atomics during the flip and 13 after it do not allow a flip")

    # A threshold of zero asks for nothing, pages past the table are not counted
    fresh.configure(threshold=0)
    expect(not any(fresh.count_atomic(0x77, cycle) for cycle in range(40)), "threshold 0 asks for a flip")
    fresh.configure(threshold=16)
    expect(not fresh.count_atomic(1 << 21, 5), "a page past the table is counted")

    # Table writes: one byte to 1 is a flip to device, two bytes are a fault
    line = bias.table_line(1)
    flip, problem = bias.classify_write(line, 1 << 8, False)
    expect(problem is None and flip.page == 1 and flip.to_device, "flip write of page 1")
    expect(bias.flip_problem(flip) is None, "page 1 was asked for")
    bias.apply_flip(flip, 300)
    expect(bias.is_device(1) and bias.table_byte(1) == 1, "page 1 is device-biased")
    _, problem = bias.classify_write(line, (1 << 8) | (1 << 16) | 1, False)
    expect(problem is not None, "a write of three bytes passes")
    flip, problem = bias.classify_write(bias.table_line(3), (1 << 8) | (1 << 24), False)
    expect(problem is None and bias.flip_problem(flip) is not None, "a flip of a page never counted passes")

    # An RD_S to a device page needs a flip to host first
    model.windows.windows[0].valid = True
    model.windows.windows[0].size = 64
    model.windows.windows[0].host_base = 0x100
    request = Request(0, "req", spec.OP_RD_S, 5, (0x100 << 20) + (1 << 12))
    model.accept(request, 400)
    model.commit(0, 5, request.line, 401)
    expect(bias.missing_flips() and bias.missing_flips()[0].page == 1, "RD_S to a device page expects a flip")
    flip, problem = bias.classify_write(line, 0, False)
    expect(problem is None and not flip.to_device and bias.flip_problem(flip) is None, "flip back to host")
    bias.apply_flip(flip, 402)
    expect(not bias.missing_flips() and not bias.is_device(1), "page 1 is host-biased again")

    # A failed fill makes the pages of its line host-biased, and the line is
    # written back as host bias: zeros in full, no poison
    full = (1 << PAGES_PER_TABLE_LINE) - 1
    bias.apply_flip(bias.classify_write(line, 1 << 8, False)[0], 500)
    bias.read_failed(line)
    expect(not bias.is_device(1) and bias.table_byte(1) == 1, "page of a poisoned fill is host-biased before its write back")
    expect(bias.repair_problem(line, 0, True, full) is not None, "a poisoned write back passes")
    expect(bias.repair_problem(line, 1 << 8, False, full) is not None, "a write back that keeps a device byte passes")
    expect(not bias.repair_strobe_allowed(line, full & ~(1 << 1)), "a write back leaves out the byte of a page that did not flip")
    expect(bias.take_repair(line, 0, False, 510, full), "a full-line write of zeros is not taken as the write back")
    expect(not bias.repairs_due and bias.table_byte(1) == 0, "the write back leaves the byte of page 1 at 1")
    bias.configure(size_mb=2)
    bias.configure(size_mb=1)
    expect(not bias.is_device(1), "a table line read after its write back says device")

    # A page that flips while the write back waits keeps the byte of its flip
    bias.apply_flip(bias.classify_write(line, 1 << 8, False)[0], 600)
    bias.read_failed(line)
    for cycle in range(THRESHOLD):
        bias.count_atomic(2, 700 + cycle)
    flip, problem = bias.classify_write(line, (1 << 8) | (1 << 16), False)
    expect(problem is None and flip.page == 2 and flip.to_device, "flip of page 2 in a line whose read failed")
    bias.apply_flip(flip, 720)
    expect(bias.is_device(2) and not bias.is_device(1), "page 2 flipped after the failed read is not device-biased")
    left_out = full & ~(1 << 2)
    expect(bias.repair_strobe_allowed(line, left_out), "the write back may not leave out the byte of a flipped page")
    expect(bias.take_repair(line, 1 << 16, False, 730, left_out), "a write back without the flipped byte is refused")
    expect(bias.is_device(2) and bias.table_byte(2) == 1 and bias.table_byte(1) == 0, "the write back undid the flip of page 2")
    bias.configure(size_mb=2)
    bias.configure(size_mb=1)
    expect(bias.is_device(2) and not bias.is_device(1), "the table line read again lost the flip of page 2")
    return problems


@bias_test("flip")
class test_model_bias_rules(ModelOnlyTest):
    """The model's bias table, detector and flip rules on hand-made cases."""

    async def scenario(self, env):
        problems = check_model_rules()
        assert not problems, "; ".join(problems)


# USE CASE
@bias_test("flip")
class test_flip_to_device_and_back(BiasTest):
    """Sixteen atomics flip a page with held lines to device bias, with more
    atomics queued to other lines of the page, and an RD_S flips it back
    while atomics to other lines are in flight."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, FLIP_PAGE, shared=env.two_hosts)
        holders = [0, 1] if env.two_hosts else [0]
        await acquire(env, page, 0, [0, 2])
        await acquire(env, page, holders[-1], [1], exclusive=False)
        await acquire(env, page, 0, [3], modify=False)
        held = {agent.host: held_lines_of_page(agent, page.dpa_page) for agent in env.host}
        snoops_before = [len(agent.snoops) for agent in env.host]

        requests = []
        for offset in range(THRESHOLD + 16):
            requests.append(page.atomic(holders[offset % len(holders)], 8 + offset, operand=offset + 1))
        await wait_answered(env, requests)
        await settle(env)
        expect_flips(env, watch, True, [page])
        expect_byte(env, watch, page, 1)
        await expect_count(env, watch, 1, "after the flip to device bias")
        for agent in env.host:
            if held_lines_of_page(agent, page.dpa_page):
                env.error(f"h{agent.host} still holds lines of page {page.dpa_page:#x} after its flip")
            snooped = {snoop.line for snoop in snoops_of_page(agent, page.dpa_page, snoops_before[agent.host])}
            if not set(held[agent.host]) <= snooped:
                env.error(f"h{agent.host}: held lines {held[agent.host]} of the page, INVs only for {sorted(snooped)}")

        # Device bias: atomics make no filter pass, so no snoop of the page
        snoops_before = [len(agent.snoops) for agent in env.host]
        requests = [page.atomic(0, 40 + offset) for offset in range(8)]
        await wait_answered(env, requests)
        for agent in env.host:
            if snoops_of_page(agent, page.dpa_page, snoops_before[agent.host]):
                env.error(f"h{agent.host} snooped for a device-biased page")

        # Back to host bias, with atomics before and after the RD_S
        requests = [page.atomic(holders[-1], 48 + offset) for offset in range(6)]
        reader = page.read_shared(0, 0)
        requests += [page.atomic(holders[-1], 56 + offset) for offset in range(6)]
        await wait_answered(env, requests + [reader])
        await settle(env)
        expect_flips(env, watch, False, [page])
        expect_byte(env, watch, page, 0)
        if env.host[0].state(page.line(0)) != "S":
            env.error(f"h0 holds line {page.line(0):#x} in {env.host[0].state(page.line(0))} after its RD_S")
        await finish(env, watch, "flip_to_device_and_back", flips=2)


@bias_test("flip")
class test_flip_races_dirty_eviction(BiasTest):
    """The host writes back a modified line of a page while the page flips to
    device bias: just ahead of the INV answer, and at offsets around the
    allocation of the atomic that reaches the threshold."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        watch = await set_up(env)
        agent = env.host[0]
        pages = []
        for round_index, offset in enumerate(RACE_OFFSETS):
            page = Page(env, RACE_PAGE + round_index * PAGES_PER_TABLE_LINE)
            pages.append(page)
            await acquire(env, page, 0, [0, 1, 2])
            agent.cross_next_snoop(page.line(0))
            atomics = [page.atomic(0, 8 + index) for index in range(THRESHOLD - 1)]
            if offset < 0:
                await ClockCycles(env.dut.clk, -offset)
                evictions = [agent.evict(page.line(1))]
                last = page.atomic(0, 8 + THRESHOLD)
            else:
                last = page.atomic(0, 8 + THRESHOLD)
                while last.accept_cycle < 0:
                    await RisingEdge(env.dut.clk)
                await ClockCycles(env.dut.clk, offset + 1)
                evictions = [agent.evict(page.line(1)), agent.evict(page.line(2))]
            if None in evictions:
                env.error(f"round {round_index}: the host could not write back its line")
            await wait_answered(env, atomics + [last] + evictions)
            await settle(env)
            agent.cross_plan.discard(page.line(0))
            if held_lines_of_page(agent, page.dpa_page):
                env.error(f"round {round_index}: h0 still holds lines of page {page.dpa_page:#x}")
            expect_byte(env, watch, page, 1)
        expect_flips(env, watch, True, pages)
        crossed = sum(1 for snoop in agent.snoops if snoop.crossed)
        if not crossed:
            env.error("no writeback crossed a flip's INV")
        await finish(env, watch, "flip_races_dirty_eviction", flips=len(pages))


@bias_test("review")
class test_flip_back_with_atomics_in_tracker(BiasTest):
    """A device-biased page flips back to host bias while atomics to its other
    lines wait in the tracker for their memory reads; they finish under device
    bias and the RD_E sees their effect in commit order."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, BACK_PAGE, shared=env.two_hosts)
        await make_device(env, watch, page)
        other = 1 if env.two_hosts else 0
        stall = 400
        for channel in env.memory:
            channel.config.stall_r_until = env.cycle + stall
        env.scoreboard.bound_extra = stall
        requests = [page.atomic(other, 1 + offset % 12, operand=offset) for offset in range(24)]
        await ClockCycles(env.dut.clk, 16)
        reader = page.read_exclusive(0, 0)
        requests += [page.atomic(other, 20 + offset) for offset in range(8)]
        if env.two_hosts:
            requests.append(page.atomic(1, 0, operand=7))
        await wait_answered(env, requests + [reader])
        await settle(env)
        env.scoreboard.bound_extra = 0
        expect_flips(env, watch, False, [page])
        expect_byte(env, watch, page, 0)
        await finish(env, watch, "flip_back_with_atomics_in_tracker", flips=2)


# THRESHOLD AND WINDOW
@bias_test("flip")
class test_threshold_and_window(BiasTest):
    """Fifteen atomics to a page in the window leave it host-biased, sixteen
    flip it, and sixteen spread past the window do not. Each page has a line
    held shared, whose INV shows the flip."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        under = Page(env, UNDER_PAGE)
        over = Page(env, OVER_PAGE)
        spread = Page(env, SPREAD_PAGE)
        agent = env.host[0]
        for page in (under, over, spread):
            await acquire(env, page, 0, [0], exclusive=False)
        before = len(agent.snoops)

        requests = [under.atomic(0, 1 + index) for index in range(THRESHOLD - 1)]
        await wait_answered(env, requests)
        await settle(env)
        if env.model.bias.count_of(under.dpa_page) != THRESHOLD - 1:
            env.error(f"the model counted {env.model.bias.count_of(under.dpa_page)} atomics on the page, expected 15")
        expect_byte(env, watch, under, 0)
        await expect_count(env, watch, 0, "after 15 atomics")
        if agent.state(under.line(0)) != "S" or snoops_of_page(agent, under.dpa_page, before):
            env.error("15 atomics in the window snooped the page's held line")

        requests = [over.atomic(0, 1 + index) for index in range(THRESHOLD)]
        await wait_answered(env, requests)
        await settle(env)
        expect_byte(env, watch, over, 1)
        await expect_count(env, watch, 1, "after 16 atomics")
        if agent.state(over.line(0)) != "I" or not snoops_of_page(agent, over.dpa_page, before):
            env.error("16 atomics in the window did not snoop the page's held line")

        gap = WINDOW // (THRESHOLD - 1) + 16
        requests = []
        for index in range(THRESHOLD):
            request = spread.atomic(0, 1 + index)
            requests.append(request)
            await wait_answered(env, [request])
            await ClockCycles(env.dut.clk, gap)
        await settle(env)
        first, last = requests[0].commit_cycle, requests[-1].commit_cycle
        if last - first < WINDOW:
            env.error(f"stimulus: the spread atomics were allocated {last - first} cycles apart, within the window")
        expect_byte(env, watch, spread, 0)
        await expect_count(env, watch, 1, "after 16 atomics spread past the window")
        if agent.state(spread.line(0)) != "S" or snoops_of_page(agent, spread.dpa_page, before):
            env.error("16 atomics spread past the window snooped the page's held line")
        expect_flips(env, watch, True, [over])

        # Programmed values: four atomics in 256 cycles flip, three do not, and a
        # threshold of 0 asks for no flip at all
        await watch.configure(threshold=SHORT_THRESHOLD, window=SHORT_WINDOW)
        short = [Page(env, SHORT_PAGE + index * PAGES_PER_TABLE_LINE) for index in range(3)]
        for page, count in zip(short, (SHORT_THRESHOLD - 1, SHORT_THRESHOLD, THRESHOLD + 4)):
            if page is short[2]:
                await watch.configure(threshold=0)
            await wait_answered(env, [page.atomic(0, 1 + index) for index in range(count)])
            await settle(env)
        expect_flips(env, watch, True, [over, short[1]])

        # A page past the table is host-biased and never counted
        await watch.configure(threshold=SHORT_THRESHOLD)
        await env.set_window(0, HOST_WINDOW_BASE[0], PRIVATE_WINDOW_MB, BEYOND_TABLE_MB)
        beyond = Page(env, 0)
        if watch.bias.in_table(beyond.dpa_page):
            env.error(f"stimulus: page {beyond.dpa_page:#x} lies inside the table")
        await wait_answered(env, [beyond.atomic(0, 1 + index) for index in range(THRESHOLD)])
        await settle(env)
        if watch.bias.table_line(beyond.dpa_page) in env.store.lines:
            env.error(f"the byte address of page {beyond.dpa_page:#x}, past the table, was written")
        await env.set_window(0, HOST_WINDOW_BASE[0], PRIVATE_WINDOW_MB, HOST_WINDOW_DPA[0])
        expect_flips(env, watch, True, [over, short[1]])
        await finish(env, watch, "threshold_and_window", flips=2)


@bias_test("review")
class test_detector_full(BiasTest):
    """While sixteen pages hold young counts, atomics to a new page are not
    counted, so sixteen of them do not flip it. Once those counts have aged
    past the window the page is counted and flips. Sixteen pages whose table
    lines miss the emptied cache fill the detector as well."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        crowd = [Page(env, CROWD_PAGE + index) for index in range(DETECTOR_PAGES)]
        late = Page(env, CROWD_PAGE + 2 * PAGES_PER_TABLE_LINE)
        await wait_answered(env, [page.atomic(0, 0) for page in crowd])
        requests = [late.atomic(0, 1 + index) for index in range(THRESHOLD)]
        await wait_answered(env, requests)
        await settle(env)
        if env.model.bias.count_of(late.dpa_page):
            env.error("stimulus: the model counted atomics of the new page while sixteen counts were young")
        expect_flips(env, watch, True, [])
        while env.cycle - requests[0].commit_cycle < WINDOW:
            await ClockCycles(env.dut.clk, 64)
        await wait_answered(env, [late.atomic(0, 1 + index) for index in range(THRESHOLD)])
        await settle(env)
        expect_flips(env, watch, True, [late])

        # Atomics whose table line misses the cache are counted as well
        while env.cycle - requests[0].commit_cycle < 2 * WINDOW:
            await ClockCycles(env.dut.clk, 64)
        await watch.empty_cache()
        spread = [Page(env, CROWD_PAGE + (3 + index) * PAGES_PER_TABLE_LINE) for index in range(DETECTOR_PAGES)]
        await wait_answered(env, [page.atomic(0, 0) for page in spread])
        other = Page(env, CROWD_PAGE + 2 * PAGES_PER_TABLE_LINE + 1)
        requests = [other.atomic(0, 1 + index) for index in range(THRESHOLD)]
        await wait_answered(env, requests)
        await settle(env)
        expect_flips(env, watch, True, [late])
        await finish(env, watch, "detector_full", flips=1)


# BIAS CACHE
@bias_test("cache")
class test_fill_buffers_busy(BiasTest):
    """Cacheable reads to 24 pages in 24 table lines miss the empty bias cache
    at once, with more requests to each page behind them and four of the pages
    device-biased, and then a random mix over a 64 MB window runs with the
    cache emptied between its parts."""

    watchdog_cycles = 600_000

    async def scenario(self, env):
        watch = await set_up(env)
        pages = [Page(env, index) for index in FILL_PAGES]
        device = pages[::4]
        for page in device:
            await make_device(env, watch, page)
        await watch.empty_cache()
        for channel in env.memory:
            channel.config.jitter = 24
        requests = []
        for position, page in enumerate(pages):
            opcode = page.read_exclusive if position % 2 else page.read_shared
            requests.append(opcode(0, 0))
        for page in pages:
            requests.append(page.atomic(0, 1))
            requests.append(page.write(0, 2))
            requests.append(page.read(0, 3))
        await wait_answered(env, requests)
        await settle(env)
        expect_flips(env, watch, False, device)

        agent = env.host[0]
        spread = sorted(env.rng.sample(range(WINDOW_PAGES), 512))
        lines = [(page << 6) + env.rng.randrange(64) for page in spread]
        hot = [Page(env, FILL_PAGES[-1] + 1 + index) for index in range(HOT_PAGES)]
        for part in range(2):
            await watch.empty_cache()
            # Whether a table change also drops the detector's counts is not
            # specified, so every count is left to age first
            await ClockCycles(env.dut.clk, WINDOW)
            senders = [cocotb.start_soon(traffic.CoherentTraffic(env, 0, lines).run(FILL_MIX_MESSAGES))]
            if part:
                senders.append(cocotb.start_soon(hot_traffic(env, 0, hot).run(HOT_MESSAGES)))
            for sender in senders:
                await sender
            await settle(env)
        for line in agent.cache.held():
            agent.evict(line)
        env.log.info(
            "fill buffers: %d flips to device and %d to host bias, %d snoops",
            len(watch.flips(True)), len(watch.flips(False)), len(agent.snoops),
        )  # fmt: skip
        await finish(env, watch, "fill_buffers_busy")


@bias_test("cache")
class test_poisoned_table_read(BiasTest):
    """Table fills that return poison, SLVERR and DECERR make their pages
    host-biased, log ElogBiasRead from source 3, and have their table lines
    written back as host bias: one full-line write of zeros without poison,
    with no read of the line before its response. A device-biased page read
    this way takes no flip, its held line is snooped by the next atomic, as on
    any host-biased page, and once the bias cache is emptied its table line
    reads host bias, so a cacheable read takes no flip either."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        clean, flipped, other = (Page(env, index) for index in POISON_PAGES)
        await make_device(env, watch, flipped)
        await watch.empty_cache()
        agent = env.host[0]
        for page, kind in ((clean, "poison"), (flipped, "slverr"), (other, "decerr")):
            watch.fail_next_fill(page.dpa_page, kind)
        requests = [clean.read_shared(0, 0), flipped.read_shared(0, 0), other.read_exclusive(0, 0)]
        await wait_answered(env, requests)
        await settle(env)
        expect_flips(env, watch, False, [])
        full = (1 << PAGES_PER_TABLE_LINE) - 1
        repaired = sorted(line for _, line, _ in watch.bias.repaired)
        want = sorted(watch.bias.table_line(page.dpa_page) for page in (clean, flipped, other))
        if repaired != want:
            env.error(f"table lines {[hex(line) for line in repaired]} written back as host bias, "
                      f"expected {[hex(line) for line in want]}")
        for cycle, line, strobe in watch.bias.repaired:
            if strobe != full:
                env.error(f"the write back of table line {line:#x} at cycle {cycle} has strobe {strobe:#x}, "
                          "not the full line")
        for page in (clean, flipped, other):
            expect_byte(env, watch, page, 0)
            if agent.state(page.line(0)) == "I":
                env.error(f"h0 was not granted line {page.line(0):#x} of a page whose table read failed")

        before = len(agent.snoops)
        requests = [flipped.atomic(0, 0), clean.atomic(0, 0), other.write(0, 0)]
        await wait_answered(env, requests)
        await settle(env)
        for page in (clean, flipped, other):
            if not snoops_of_page(agent, page.dpa_page, before):
                env.error(f"page {page.dpa_page:#x}: a write to a line the host held sent no INV")
        await watch.take_internal_entries()
        reads = [entry for entry in watch.internal_entries if entry.klass == spec.ELOG_BIAS_READ]
        if len(reads) != 3:
            env.error(f"{len(reads)} ElogBiasRead entries, expected one per failed fill (3)")

        # The table lines read again hold host bias: no flip for an RD_S to the
        # page that was device-biased
        await watch.empty_cache()
        await wait_answered(env, [flipped.read_shared(0, 2)])
        await settle(env)
        expect_flips(env, watch, False, [])
        if agent.state(flipped.line(2)) == "I":
            env.error(f"h0 was not granted line {flipped.line(2):#x} after the write back of its table line")

        # A flip whose table write fails is logged with the table line and still counted
        failed = Page(env, POISON_PAGES[-1] + PAGES_PER_TABLE_LINE)
        line = watch.bias.table_line(failed.dpa_page)
        watch.fail_next_write(line, "slverr", line << 6)
        await wait_answered(env, [failed.atomic(0, 1 + index) for index in range(THRESHOLD)])
        await settle(env)
        await finish(env, watch, "poisoned_table_read", flips=2)


@bias_test("clear")
class test_clear_under_traffic(BiasTest):
    """BIAS_CLEAR runs while the hosts send a mix, with a device-biased page
    among the targets. Afterwards every page is host-biased and the table is
    zero but for flips made after the clear."""

    watchdog_cycles = 600_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, CLEAR_PAGE)
        await make_device(env, watch, page)
        lines = [page.line_index(offset) for offset in range(16)] + list(range(0x40000, 0x40000 + 256, 7))
        hot = [Page(env, CLEAR_PAGE + 1 + index) for index in range(HOT_PAGES)]
        generators = [traffic.CoherentTraffic(env, 0, lines), hot_traffic(env, 0, hot)]
        if env.two_hosts:
            generators.append(traffic.CoherentTraffic(env, 1, range(0x100, 0x140)))
        senders = [cocotb.start_soon(generator.run(CLEAR_MIX_MESSAGES)) for generator in generators]
        await ClockCycles(env.dut.clk, 400)
        last = watch.bias.first_table_line() + watch.bias.table_lines() - 1
        watch.fail_next_write(last, "decerr", watch.bias.first_table_line() << 6)
        cycles = await watch.clear()
        env.log.info("clear under traffic took %d cycles, %d flips before it", cycles, watch.flip_writes)
        for sender in senders:
            await sender
        await settle(env)
        during = len(watch.clear_writes) - watch.bias.table_lines()
        if during < 0:
            env.error(f"the clear wrote {len(watch.clear_writes)} lines, the table has {watch.bias.table_lines()}")
        counted = await watch.flip_count()
        if counted != watch.flip_writes + max(during, 0):
            env.error(
                f"bias flip event counter reads {counted}, {watch.flip_writes} flips were seen outside the "
                f"clear and {during} extra writes during it"
            )
        env.log.info("clear under traffic: %d flips in all, %d extra writes during the clear", watch.flip_writes, during)
        for agent in env.host:
            for line in agent.cache.held():
                agent.evict(line)
        await settle(env)
        await watch.take_internal_entries()
        watch.compare_table()
        await env.finish("clear_under_traffic")


# REVIEW CASES
@bias_test("review")
class test_r1_atomic_on_held_line_of_flipping_page(BiasTest):
    """R1: a flip to device bias locks a page while the host holds one of its
    lines, and an atomic to that line arrives right behind the threshold. In
    2H the other host sends it, and also a device-to-host flip meets an atomic
    queued behind the RD_S that needs it."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, R1_PAGE, shared=env.two_hosts)
        await acquire(env, page, 0, [0, 1])
        requester = 1 if env.two_hosts else 0
        requests = [page.atomic(requester, 8 + index) for index in range(THRESHOLD)]
        requests += [page.atomic(requester, 0, operand=5), page.atomic(requester, 1, operand=9)]
        await wait_answered(env, requests)
        await settle(env)
        expect_flips(env, watch, True, [page])
        if held_lines_of_page(env.host[0], page.dpa_page):
            env.error("h0 still holds lines of the page after the flip")

        reader = page.read_shared(0, 0)
        behind = [page.atomic(requester, 0 if env.two_hosts else 4, operand=3)]
        await wait_answered(env, [reader] + behind)
        await settle(env)
        expect_flips(env, watch, False, [page])
        await finish(env, watch, "r1_atomic_on_held_line_of_flipping_page", flips=2)


@bias_test("review")
class test_s3_flip_while_read_waits_for_fill(BiasTest):
    """S3: an RD_S misses the bias cache and atomics to its page pile up
    behind the fill, enough to ask for a flip to device bias. Nothing hangs,
    the read is granted and the flip then takes the line back."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, S3_PAGE)
        await watch.empty_cache()
        for channel in env.memory:
            channel.config.stall_r_until = env.cycle + 200
        env.scoreboard.bound_extra = 200
        reader = page.read_shared(0, 0)
        requests = [page.atomic(0, 1 + index) for index in range(THRESHOLD + 2)]
        await wait_answered(env, [reader] + requests)
        env.scoreboard.bound_extra = 0
        late = [page.atomic(0, 1 + index) for index in range(2)]
        await wait_answered(env, late)
        await settle(env)
        env.log.info(
            "S3: RD_S allocated at cycle %d and answered at %d, atomics allocated from %d to %d, the last "
            "two at %s, model count %d",
            reader.commit_cycle, reader.response_cycle, requests[0].commit_cycle, requests[-1].commit_cycle,
            [request.commit_cycle for request in late], env.model.bias.count_of(page.dpa_page),
        )  # fmt: skip
        expect_flips(env, watch, True, [page])
        if env.host[0].state(page.line(0)) != "I":
            env.error("h0 still holds the line its RD_S read after the page flipped to device bias")
        await finish(env, watch, "s3_flip_while_read_waits_for_fill", flips=1)


@bias_test("review")
class test_s5_waiters_stay_ahead(BiasTest):
    """S5: forty atomics wait on a page lock behind an RD_E that flips the page
    back to host bias, and writes to their lines arrive while they are being
    linked. Every write takes effect after the older atomics of its line."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, S5_PAGE, shared=env.two_hosts)
        await make_device(env, watch, page)
        # The waiters count towards a flip back to device bias, which follows
        # only if some of them are allocated after the lock has gone. With
        # fewer tracker entries they are, so the detector is turned off to
        # keep the number of flips the same at every size.
        await watch.configure(threshold=0)
        writer = 1 if env.two_hosts else 0
        reader = page.read_exclusive(0, 0)
        waiters = [page.atomic(0, 1 + index % S5_LINES, operand=index + 1) for index in range(S5_WAITERS)]
        flips = len(watch.flips(False))
        while len(watch.flips(False)) == flips and reader.response_cycle < 0:
            await RisingEdge(env.dut.clk)
        writes = [page.write(writer, 1 + index) for index in range(S5_LINES)]
        await wait_answered(env, [reader] + waiters + writes)
        await settle(env)
        expect_flips(env, watch, False, [page])
        await finish(env, watch, "s5_waiters_stay_ahead", flips=2)


@bias_test("review")
class test_writeback_behind_own_waiters(BiasTest):
    """Host 0 evicts a modified line of a page that flips to device bias,
    while its own atomics to other lines of the page wait on the page lock
    and fill its lane's quota, and more of them hold every RwD request credit.
    The WR_EVICT must not wait behind those requests: it reaches the block ahead
    of the host's answer to the flip's INV of the line, no snoop times out,
    and memory keeps the written-back data."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, CREDIT_PAGE)
        agent = env.host[0]
        await acquire(env, page, 0, [0])
        line = page.line(0)
        timeouts = await env.registers.read(spec.event_reg(spec.EVENT_SNOOP_TIMEOUT))
        await env.registers.write(spec.REG_QUOTA_MAX_0, CREDIT_QUOTA)

        # Sixteen atomics ask for the flip, the rest wait on the lock or in
        # the RwD input queue, and the writeback queues behind them
        hot = [page.atomic(0, 8 + index) for index in range(THRESHOLD)]
        waiting = CREDIT_QUOTA + 2 * spec.INBOUND_CREDITS
        waiters = [page.atomic(0, 24 + index % 32) for index in range(waiting)]
        writeback = agent.evict(line)
        if writeback is None:
            env.error(f"h0 could not write back line {line:#x}")
        limit = 4 * env.model.snoop_timeout
        await wait_answered(env, hot + waiters + [writeback], limit)
        await settle(env)

        counted = await env.registers.read(spec.event_reg(spec.EVENT_SNOOP_TIMEOUT))
        if counted != timeouts:
            env.error(
                f"{counted - timeouts} snoops timed out while h0's writeback of line {line:#x} waited "
                f"behind its own atomics for an RwD credit"
            )
        expect_flips(env, watch, True, [page])
        await env.registers.write(spec.REG_QUOTA_MAX_0, env.trackers)
        await finish(env, watch, "writeback_behind_own_waiters", flips=1)


@bias_test("review", builds=("2h",))
class test_writeback_beside_read_for_ownership(BiasTest):
    """One host writes back a modified line while the other reads it for
    ownership, sent from three cycles before to three cycles after, either
    host first. A writeback allocated ahead of the read takes an entry and
    chains, and one allocated beside the read or after it merges into the
    read, which is decided in the link stage from the registered bias answer
    of the read. The scoreboard checks the data the reader gets. A merged
    writeback shows no commit, so its allocation cycle is not checked."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, PAIR_PAGE, shared=True)
        offset = 0
        for writer in (1, 0):
            reader = 1 - writer
            outcomes = []
            for delay in PAIR_DELAYS:
                await acquire(env, page, writer, [offset])
                await env.wait_quiet()
                line = page.line(offset)
                if delay < 0:
                    writeback = env.host[writer].evict(line)
                    await ClockCycles(env.dut.clk, -delay)
                read = page.read_exclusive(reader, offset)
                if delay > 0:
                    await ClockCycles(env.dut.clk, delay)
                if delay >= 0:
                    writeback = env.host[writer].evict(line)
                if read is None or writeback is None:
                    env.error(f"h{reader} read or h{writer} writeback of line {line:#x} not sent")
                else:
                    await wait_answered(env, [read, writeback])
                    if writeback.commit_cycle < 0:
                        outcomes.append("merged")
                    else:
                        outcomes.append(writeback.commit_cycle - read.commit_cycle)
                env.host[reader].evict(line)
                await env.wait_quiet()
                offset += 1
            env.log.info("h%d writebacks sent %s cycles after the h%d read: %s", writer, list(PAIR_DELAYS), reader, outcomes)
            if "merged" not in outcomes or not any(item != "merged" for item in outcomes):
                env.error(f"h{writer} writebacks did not both chain ahead of the read and merge into it ({outcomes})")
        await finish(env, watch, "writeback_beside_read_for_ownership", flips=0)


@bias_test("review")
class test_atomic_beside_poisoned_drs(BiasTest):
    """A same-line atomic follows an atomic whose memory read is poisoned, sent
    so that its allocation falls on either side of the first one's DRS. One
    allocated after that DRS has left reads memory itself and logs its own
    entry, and one allocated before may take the poisoned line. The scoreboard
    and the log check against the model tell the two apart."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        watch = await set_up(env)
        gaps = []
        for index, delay in enumerate(POISON_CHAIN_DELAYS):
            page = Page(env, POISON_CHAIN_PAGE + index)
            line = page.line(0)
            data, _ = env.store.read(line)
            env.store.write(line, data, True)
            env.model.set_poison(line)
            first = page.atomic(0, 0)
            await ClockCycles(env.dut.clk, delay)
            second = page.atomic(0, 0, operand=3)
            await wait_answered(env, [first, second])
            await env.wait_quiet()
            await env.drain_log()
            if first.response_cycle >= 0 and second.commit_cycle >= 0:
                gaps.append(second.commit_cycle - first.response_cycle)
        env.log.info("second atomic committed %s cycles after the first one's DRS", gaps)
        if not any(gap < 0 for gap in gaps) or not any(gap > 0 for gap in gaps) or min(abs(gap) for gap in gaps) > 2:
            env.error(f"the second atomics did not fall on both sides of the first one's DRS (gaps {gaps})")
        await finish(env, watch, "atomic_beside_poisoned_drs", flips=0)


# RATES
async def feed(env, host, make, stop):
    agent = env.host[host]
    while not stop["done"]:
        while len(agent.queues["req"]) + len(agent.queues["rwd"]) < 8 and len(agent.outstanding) < 900:
            env.send(make())
        await RisingEdge(env.dut.clk)


async def measure(env, hosts):
    await ClockCycles(env.dut.clk, RATE_WARMUP)
    start_count = [sum(env.host[host].accepted[ch] for ch in ("req", "rwd")) for host in hosts]
    await ClockCycles(env.dut.clk, RATE_WINDOW)
    return [
        (sum(env.host[host].accepted[ch] for ch in ("req", "rwd")) - first) / RATE_WINDOW
        for host, first in zip(hosts, start_count)
    ]


def spread_lines(env, count):
    """Distinct lines over every page of a 64 MB window."""
    return [(page << 6) + env.rng.randrange(64) for page in env.rng.sample(range(WINDOW_PAGES), count)]


async def run_rate(env, makers):
    stop = {"done": False}
    for host, make in makers.items():
        cocotb.start_soon(feed(env, host, make, stop))
    rates = await measure(env, list(makers))
    stop["done"] = True
    return rates


@bias_test("rate-mix")
class test_r11_read_write_mix_rate(BiasTest):
    """R11: the conflict-free read and write mix on every port reaches 0.9
    messages a cycle with the table in place and lines spread over 64 MB, so
    that the bias cache starts empty and sees many table lines."""

    watchdog_cycles = 80_000
    bench_options = {"coherent": False}

    async def scenario(self, env):
        watch = await set_up(env)
        pools = {host: spread_lines(env, 8192) for host in range(env.hosts)}
        cursor = {host: 0 for host in range(env.hosts)}

        def maker(host):
            def make():
                line = pools[host][cursor[host] % len(pools[host])]
                cursor[host] += 1
                if env.rng.random() < 0.5:
                    return traffic.read(env, host, line)
                return traffic.write(env, host, line, env.rng.getrandbits(spec.LINE_BITS))

            return make

        rates = await run_rate(env, {host: maker(host) for host in range(env.hosts)})
        for host, rate in enumerate(rates):
            env.log.info("read/write mix with the bias table: host %d accepted %.4f messages per cycle", host, rate)
            if rate < READ_WRITE_TARGET:
                env.error(f"host {host} read/write mix ran at {rate:.4f} messages per cycle, target {READ_WRITE_TARGET}")
        await finish(env, watch, "r11_read_write_mix_rate", flips=0)


@bias_test("rate-random", builds=("1h",))
class test_random_line_atomic_rate(BiasTest):
    """Random-line atomics over 64 MB with the table in place reach 0.98 a cycle."""

    watchdog_cycles = 80_000
    bench_options = {"coherent": False}

    async def scenario(self, env):
        watch = await set_up(env)
        lines = spread_lines(env, 8192)
        cursor = {"next": 0}

        def make():
            line = lines[cursor["next"] % len(lines)]
            cursor["next"] += 1
            return traffic.random_atomic(env, env.rng, 0, line)

        rates = await run_rate(env, {0: make})
        env.log.info("random-line atomics with the bias table: %.4f accepted per cycle", rates[0])
        if rates[0] < RANDOM_ATOMIC_LIMIT:
            env.error(f"random-line atomics ran at {rates[0]:.4f} per cycle, limit {RANDOM_ATOMIC_LIMIT}")
        await finish(env, watch, "random_line_atomic_rate")


@bias_test("rate-same", builds=("1h",))
class test_same_line_atomic_rate(BiasTest):
    """Same-line atomics with the table in place reach 0.49 a cycle. The page
    collects its sixteen atomics in the first cycles and flips to device bias
    during the warm-up."""

    watchdog_cycles = 80_000
    bench_options = {"coherent": False}

    async def scenario(self, env):
        watch = await set_up(env)
        page = Page(env, FLIP_PAGE)

        def make():
            return traffic.atomic(env, 0, page.line_index(7), spec.AMO_ADD, 1, 0, 1)

        rates = await run_rate(env, {0: make})
        env.log.info("same-line atomics with the bias table: %.4f accepted per cycle", rates[0])
        if rates[0] < SAME_LINE_ATOMIC_LIMIT:
            env.error(f"same-line atomics ran at {rates[0]:.4f} per cycle, limit {SAME_LINE_ATOMIC_LIMIT}")
        expect_flips(env, watch, True, [page])
        await finish(env, watch, "same_line_atomic_rate", flips=1)
