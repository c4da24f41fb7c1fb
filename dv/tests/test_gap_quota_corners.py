import os
import random
from dataclasses import dataclass

import pyuvm

from env import DcohEnv, traffic
from env.accel_agent import ATOP_ADD, LINE_BYTES, LINES_PER_PAGE, AccelEnv
from env.uvm_env import DcohBaseTest
from model import spec
from test_gap_reserve import (
    BUILD,
    FLIP_ATOMICS,
    Page,
    PageReads,
    check_flip,
    place_table,
    response_bound,
    settle,
    take_held_line,
    wait_done,
)


# BUILD SIZES
def build_parameter(name, default):
    for word in os.environ.get("SIM_PARAMETERS", "").split():
        key, _, value = word.partition("=")
        if key == name:
            return int(value, 0)
    return default


TRACKERS = build_parameter("TRACKERS", 256)
HOSTS = 2 if BUILD == "2h" else 1
INTERNAL_POOL = spec.internal_pool(TRACKERS)
WRITEBACK_RESERVES = spec.writeback_reserves(TRACKERS, HOSTS)
SHARED_ENTRIES = TRACKERS - WRITEBACK_RESERVES  # left to the lanes and internal work
SMALL_LANE = TRACKERS // 4
REGISTER_MASK = 0x1FF
REGISTER_MAX = 511

QUOTA_MAX = (spec.REG_QUOTA_MAX_0, spec.REG_QUOTA_MAX_1)
QUOTA_MIN = (spec.REG_QUOTA_MIN_0, spec.REG_QUOTA_MIN_1)
REGISTER_NAMES = {
    spec.REG_QUOTA_MAX_0: "QUOTA_MAX_0",
    spec.REG_QUOTA_MAX_1: "QUOTA_MAX_1",
    spec.REG_QUOTA_MIN_0: "QUOTA_MIN_0",
    spec.REG_QUOTA_MIN_1: "QUOTA_MIN_1",
    spec.REG_INT_RESERVE: "INT_RESERVE",
}

CORNER_VALUES = sorted({
    0, 1, 2, INTERNAL_POOL, SMALL_LANE, TRACKERS - 1, TRACKERS, TRACKERS + 1, REGISTER_MAX,
    SHARED_ENTRIES - 1, SHARED_ENTRIES, SHARED_ENTRIES + 1,
})  # fmt: skip

# The sample is drawn from a seed of its own, so that every run and every
# build holds the same list of tests whatever the run's seed.
SAMPLE_SEED = 0x51A7
SAMPLE_COUNT = 24
SAMPLE_WORK = (None, None, None, None, "flip", "recall")

# Window pages, apart from one another and from the recall's filter set
HOST_PAGE = 0x800
HOST_LINES = 8
SHARED_PAGE = 0x020
SHARED_LINES = 2
ACCEL_ATOMIC_PAGE = 0x900
ACCEL_READ_BEATS = (4, 4)
ACCEL_WRITE_BEATS = (2, 2)
ACCEL_ATOMICS = 2
FLIP_PAGE = 0x060
FLIP_READS = range(2, 18)
ACCEL_LINES_MOST = sum(ACCEL_READ_BEATS) + sum(ACCEL_WRITE_BEATS) + ACCEL_ATOMICS + len(FLIP_READS)
RECALL_BASE = 0x100

# Two requests to each line, with at most one atomic to a page, so that the
# hot-page detector never flips a page beside the one a flip test targets.
OP_PAIRS = (
    ("rd", "wr"), ("wr", "amo"), ("amo", "rd"), ("rd", "amo"),
    ("wr", "rd"), ("amo", "wr"), ("rd", "rd"), ("wr", "wr"),
)  # fmt: skip
SHARED_PAIRS = (("rd", "amo"), ("wr", "rd"))  # host 0, host 1


# REGISTER RULES
def read_back(register, value):
    bits = value & REGISTER_MASK
    if register in QUOTA_MAX:
        return max(bits, 1)
    if register == spec.REG_INT_RESERVE:
        return spec.int_reserve_read_back(value, TRACKERS)
    return bits


@dataclass
class Corner:
    name: str
    quota_max: tuple
    quota_min: tuple
    reserve: int
    work: str = None  # "flip" or "recall" for internal entries under load

    def writes(self):
        return [
            (spec.REG_QUOTA_MAX_0, self.quota_max[0]),
            (spec.REG_QUOTA_MAX_1, self.quota_max[1]),
            (spec.REG_QUOTA_MIN_0, self.quota_min[0]),
            (spec.REG_QUOTA_MIN_1, self.quota_min[1]),
            (spec.REG_INT_RESERVE, self.reserve),
        ]

    def held(self):
        return {register: read_back(register, value) for register, value in self.writes()}

    def small_lanes(self):
        """Lanes that get the bound's 200 cycles per earlier unanswered request
        of their host: QUOTA_MAX below TRACKERS / 4, or fewer than that left
        beside the reserves and the other lane's QUOTA_MIN."""
        held = self.held()
        room = SHARED_ENTRIES - held[spec.REG_INT_RESERVE]
        lanes = set()
        for lane in (0, 1):
            other_minimum = held[QUOTA_MIN[1 - lane]]
            if held[QUOTA_MAX[lane]] < SMALL_LANE or room - other_minimum < SMALL_LANE:
                lanes.add(lane)
        return lanes

    def describe(self):
        text = (f"QUOTA_MAX {self.quota_max[0]}/{self.quota_max[1]}, QUOTA_MIN {self.quota_min[0]}/"
                f"{self.quota_min[1]}, INT_RESERVE {self.reserve}")
        return text + (f", {self.work}" if self.work else "")


# CORNERS
def minimum_sum(name, total, work=None):
    """Minimums and INT_RESERVE that add up to `total`, split over both lanes."""
    half = (total - INTERNAL_POOL) // 2
    return Corner(name, (TRACKERS, TRACKERS), (total - INTERNAL_POOL - half, half), INTERNAL_POOL, work)


def named_corners():
    full = (TRACKERS, TRACKERS)
    ones = (1, 1)
    top = (REGISTER_MAX, REGISTER_MAX)
    return [
        Corner("all_zero", (0, 0), (0, 0), 0),
        Corner("all_511", top, top, REGISTER_MAX),
        Corner("minimums_511", full, top, 8),
        Corner("maximums_1", ones, (0, 0), INTERNAL_POOL),
        Corner("maximums_1_minimums_511", ones, top, 1),
        Corner("maximums_0_minimums_511_reserve_511", (0, 0), top, REGISTER_MAX),
        Corner("lane_0_alone_511", (REGISTER_MAX, 1), (REGISTER_MAX, 0), 1),
        Corner("lane_1_alone_511", (1, REGISTER_MAX), (0, REGISTER_MAX), 1),
        Corner("reserve_pool", full, (0, 0), INTERNAL_POOL),
        Corner("reserve_pool_plus_1", full, (0, 0), INTERNAL_POOL + 1),
        Corner("reserve_below_writeback", full, (0, 0), SHARED_ENTRIES - 1),
        Corner("reserve_at_writeback", full, (0, 0), SHARED_ENTRIES),
        Corner("reserve_trackers", full, (0, 0), TRACKERS),
        Corner("reserve_511", full, (0, 0), REGISTER_MAX),
        minimum_sum("minimum_sum_below_shared", SHARED_ENTRIES - 2),
        minimum_sum("minimum_sum_one_short", SHARED_ENTRIES - 1),
        minimum_sum("minimum_sum_at_shared", SHARED_ENTRIES),
        minimum_sum("minimum_sum_over_shared", SHARED_ENTRIES + 1),
        Corner("minimum_0_fills_shared", full, (SHARED_ENTRIES - INTERNAL_POOL, 0), INTERNAL_POOL),
        Corner("minimum_1_over_shared", full, (0, SHARED_ENTRIES - INTERNAL_POOL + 1), INTERNAL_POOL),
        Corner("flip_minimums_511", full, top, 1, "flip"),
        Corner("flip_maximums_1_reserve_at_writeback", ones, (0, 0), SHARED_ENTRIES, "flip"),
        minimum_sum("flip_minimum_sum_over_shared", SHARED_ENTRIES + 1, "flip"),
        Corner("recall_maximums_1_minimums_511", ones, top, 0, "recall"),
        Corner("recall_reserve_511", full, (0, 0), REGISTER_MAX, "recall"),
        minimum_sum("recall_minimum_sum_at_shared", SHARED_ENTRIES, "recall"),
    ]


def sampled_corners():
    rng = random.Random(SAMPLE_SEED)
    corners = []
    for index in range(SAMPLE_COUNT):
        values = [rng.choice(CORNER_VALUES) for _ in range(5)]
        if index % 3 == 2:
            # Put the minimums and INT_RESERVE just across the shared entries
            reserve = read_back(spec.REG_INT_RESERVE, values[4])
            values[2] = max(0, SHARED_ENTRIES + rng.choice((-1, 0, 1)) - reserve - values[3])
        work = rng.choice(SAMPLE_WORK)
        corners.append(Corner(f"sample_{index:02d}", tuple(values[0:2]), tuple(values[2:4]), values[4], work))
    return corners


# BOUNDS
def count_queued(env, hosts):
    """Give each request of the listed hosts the bound's share for the
    requests of its host still unanswered at its handshake."""
    accept = env.scoreboard.accept
    bound = env.model.bound

    def accept_counted(host, request, cycle):
        if host in hosts:
            request.queued_ahead = sum(1 for owner, _ in env.scoreboard.pending if owner == host)
        accept(host, request, cycle)

    def queued_bound(request):
        return bound(request) + spec.BOUND_PER_QUEUED * getattr(request, "queued_ahead", 0)

    env.scoreboard.accept = accept_counted
    env.model.bound = queued_bound


def lane_hosts(env, lanes):
    hosts = {0} if 0 in lanes else set()
    if 1 in lanes and env.two_hosts:
        hosts.add(1)
    return hosts


# LANE LOAD
def covering(line, beats):
    """First line of a burst of `beats` lines that holds `line` and stays in its page."""
    offset = line % LINES_PER_PAGE
    return line - offset + min(offset, LINES_PER_PAGE - beats)


class LaneLoad:
    """Reads, writes and atomics of both lanes, all queued at once. Host 1
    shares two lines with host 0 in 2H, and the accelerator's bursts cover
    lines of host 0 in 1H."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.requests = []
        self.transfers = []
        host_lines = [(HOST_PAGE + page) * LINES_PER_PAGE + self.rng.randrange(LINES_PER_PAGE)
                      for page in range(HOST_LINES)]
        self.host_lines = host_lines
        for host in range(env.hosts):
            for index, pair in zip(host_lines, OP_PAIRS):
                for kind in pair:
                    self.send(host, kind, index, shared=False)
        if env.two_hosts:
            for page in range(SHARED_LINES):
                index = (SHARED_PAGE + page) * LINES_PER_PAGE + self.rng.randrange(LINES_PER_PAGE)
                for host, pair in enumerate(SHARED_PAIRS):
                    for kind in pair:
                        self.send(host, kind, index, shared=True)
        if env.has_accel:
            self.accelerator()

    def send(self, host, kind, index, shared):
        env = self.env
        if kind == "rd":
            request = traffic.read(env, host, index, shared=shared)
        elif kind == "wr":
            request = traffic.write(env, host, index, self.rng.getrandbits(spec.LINE_BITS), shared=shared)
        else:
            agent = env.host[host]

            def model_value(line_index):
                return env.model.read_line(agent.dpa_line(env.host_address(host, line_index, shared=shared)))[0]

            request = traffic.random_atomic(env, self.rng, host, index, shared=shared, read_back=model_value)
        env.send(request)
        self.requests.append(request)

    def accelerator(self):
        accel = self.env.accel
        rng = self.rng
        lines = iter(self.host_lines)
        for beats in ACCEL_READ_BEATS:
            self.transfers.append(accel.read(covering(next(lines), beats) * LINE_BYTES, beats))
        for beats in ACCEL_WRITE_BEATS:
            data = [rng.getrandbits(spec.LINE_BITS) for _ in range(beats)]
            self.transfers.append(accel.write(covering(next(lines), beats) * LINE_BYTES, data))
        load_line = ACCEL_ATOMIC_PAGE * LINES_PER_PAGE + rng.randrange(LINES_PER_PAGE)
        self.transfers.append(accel.atomic("load", load_line * LINE_BYTES + 8, rng.getrandbits(64), op=ATOP_ADD))
        compare_line = (ACCEL_ATOMIC_PAGE + 1) * LINES_PER_PAGE + rng.randrange(LINES_PER_PAGE)
        self.transfers.append(accel.atomic("compare", compare_line * LINE_BYTES, rng.getrandbits(64),
                                           rng.getrandbits(64)))

    def line_requests(self):
        return sum(transfer.beats for transfer in self.transfers)

    def done(self):
        return (all(request.response_cycle >= 0 for request in self.requests)
                and all(transfer.done for transfer in self.transfers))

    def count(self):
        return len(self.requests) + self.line_requests()


# TEST
class CornerTest(DcohBaseTest):
    corner = None
    start_options = {"enable": False}
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    watchdog_cycles = 200_000

    async def scenario(self, env):
        corner = self.corner
        env.log.info("corner %s: %s", corner.name, corner.describe())
        if env.trackers != TRACKERS:
            env.error(f"the bench has {env.trackers} trackers, the corners were drawn for {TRACKERS}")
            env.check()
        mismatches = await self.write_registers(env)

        small = corner.small_lanes()
        count_queued(env, lane_hosts(env, small))
        if env.has_accel and 1 in small:
            extra = spec.BOUND_PER_QUEUED * ACCEL_LINES_MOST
            env.accel.bound_extra = extra
            env.accel.progress_limit = max(env.accel.progress_limit, extra + spec.BOUND_BASE)

        if corner.work == "flip":
            answered = await self.flip(env, small)
        elif corner.work == "recall":
            answered = await self.recall(env, small)
        else:
            await env.enable()
            answered = await self.load(env, small)

        for text in mismatches:
            env.error(text)
        if not answered:
            env.check()
        await env.finish(f"corner {corner.name}")

    async def write_registers(self, env):
        """Reads back every register after the five writes. A mismatch is kept
        apart until the traffic has run, so that the traffic is still checked."""
        writes = self.corner.writes()
        for register, value in writes:
            await env.registers.write(register, value)
        mismatches = []
        for register, value in writes:
            got = await env.registers.read(register)
            want = read_back(register, value)
            if got != want:
                text = f"{REGISTER_NAMES[register]} reads {got} after a write of {value}, expected {want}"
                env.log.error(text)
                mismatches.append(text)
        return mismatches

    def limit(self, env, count, small):
        limit = response_bound(env, 2 * HOSTS) + 4 * count
        if small:
            limit += spec.BOUND_PER_QUEUED * count
        return limit

    async def load(self, env, small):
        load = LaneLoad(env)
        count = load.count()
        done = await wait_done(env, load.done, self.limit(env, count, small),
                               f"{len(load.requests)} host requests and {load.line_requests()} accelerator lines")
        env.log.info("corner %s: %d requests answered, small lanes %s", self.corner.name, count, sorted(small))
        return done

    async def flip(self, env, small):
        watch = await place_table(env, threshold=FLIP_ATOMICS)
        page = Page(env, FLIP_PAGE, shared=env.two_hosts)
        await take_held_line(env, page)
        mark = len(env.host[0].snoops)

        # ATOMICS, THEN BOTH LANES
        atomics = []
        for offset in range(FLIP_ATOMICS):
            request = traffic.atomic(env, 0, page.line_index(offset), spec.AMO_ADD, 1, 0, offset + 1,
                                     shared=page.shared)
            env.send(request)
            atomics.append(request)
        if not await wait_done(env, lambda: atomics[-1].commit_cycle >= 0, self.limit(env, 2, small), "the atomics"):
            return False
        reads = PageReads(env, page, FLIP_READS, lane=1)
        load = LaneLoad(env)
        count = load.count() + len(FLIP_READS) + FLIP_ATOMICS
        answered = await wait_done(
            env, lambda: reads.done() and load.done() and all(r.response_cycle >= 0 for r in atomics),
            self.limit(env, count, small), f"{count} requests beside a flip",
        )  # fmt: skip

        inv, flip = check_flip(env, watch, page, mark)
        env.log.info("corner %s: INV at cycle %s, table write at cycle %s", self.corner.name,
                     None if inv is None else inv.cycle, None if flip is None else flip.cycle)
        if not answered:
            return False
        await settle(env)
        await watch.check(flips=1)
        return True

    async def recall(self, env, small):
        env.require_commit_monitor()
        await env.enable()
        agent = env.host[0]
        indices = [RECALL_BASE + way * env.filter_sets for way in range(spec.FILTER_WAYS + 1)]
        fills = [agent.read_shared(env.host_address(0, index)) for index in indices[:-1]]
        if not await wait_done(env, lambda: all(r.response_cycle >= 0 for r in fills),
                               self.limit(env, len(fills), small), "the reads that fill the set"):
            return False
        await env.wait_quiet()
        held = {agent.dpa_line(env.host_address(0, index)) for index in indices[:-1]}

        # NEWCOMER BESIDE BOTH LANES
        mark = len(agent.snoops)
        load = LaneLoad(env)
        newcomer = agent.read_shared(env.host_address(0, indices[-1]))
        count = load.count() + 1
        answered = await wait_done(env, lambda: load.done() and newcomer.response_cycle >= 0,
                                   self.limit(env, count, small), "the read that needs a victim recall")
        recalls = [snoop for snoop in agent.snoops[mark:] if snoop.opcode == spec.SNP_INV and snoop.line in held]
        if not recalls:
            env.error("h0 took no INV of a line of the full set, so no victim recall ran")
        line = agent.dpa_line(newcomer.addr)
        if answered and agent.state(line) != "S":
            env.error(f"h0 holds line {line:#x} in {agent.state(line)} after its RD_S")
        env.log.info("corner %s: %d recall INV, %d requests answered", self.corner.name, len(recalls), count)
        return answered


def register(corner):
    attributes = {
        "corner": corner,
        "coherent": corner.work is not None,
        "__doc__": corner.describe(),
    }
    pyuvm.test()(type(f"test_corner_{corner.name}", (CornerTest,), attributes))


for _corner in named_corners() + sampled_corners():
    register(_corner)
