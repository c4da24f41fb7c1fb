import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.coverage import sample_stress
from env.env import PRIVATE_WINDOW_MB
from env.host_agent import TIMEOUT_SLACK
from env.uvm_env import DcohBaseTest
from model import spec
from model.host_cache import STATE_E, STATE_M

FULL_TRACKERS = 256
PARTITION_SETS = 64
PRIVATE_WINDOW_LINES = PRIVATE_WINDOW_MB << 14
NEVER = 1 << 40

QUOTA_MAX = (spec.REG_QUOTA_MAX_0, spec.REG_QUOTA_MAX_1)
QUOTA_MIN = (spec.REG_QUOTA_MIN_0, spec.REG_QUOTA_MIN_1)

# Allocation is one a cycle per lane, so this long without one means the lane is held
SETTLE_CYCLES = 200
SETTLE_LIMIT = 20_000
QUEUE_DEPTH = 8
SWEEP_OUTSTANDING = 32
ANSWER_LIMIT = 20_000

# Shared-window lines of the tests, apart from each other's sets
PING_PONG_BASE = 0x40
SILENT_BASE = 0x80
CAP_SILENT_BASE = 0x400
CAP_ANSWERED_BASE = 0x500

PING_PONG_LINES = 8
PING_PONG_ROUNDS = 16
PING_PONG_SIDE_DELAY = 12
PING_PONG_OWN_ATOMIC = 0.25
SIDE_ACTIONS = ("atomic", "write", "read", "exclusive", None)

SILENT_LINES = 4
SILENT_TIMEOUT = 9_600
WARMUP = 1_024
WINDOW = 8_192
READ_WRITE_TARGET = 0.9
MIX_POOL = 16_384
FEED_OUTSTANDING = 900

CAP_TIMEOUT = 3_000
CAP_HELD_BACK = 12
CAP_ANSWERED_LINES = 8
CAP_SETTLE = 200

# Four of each host's 32 snoop places are kept for INV_SET
INV_SET_PLACES = 4
INV_PLACES = spec.SNOOPS_PER_HOST_2H - INV_SET_PLACES

# Disjoint partitions: 8 ways for host 0's window, 4 for host 1's, 4 shared
PARTITIONS = {0: 0x00FF, 1: 0x0F00, 2: 0xF000}
HOST1_PRIVATE_PER_SET = 4
HOST1_SHARED_PER_SET = 2
HOST0_PRIVATE_PER_SET = 12
CONTENTION_SETS = 16
HOST0_SHARED_PER_SET = 4


# BUILDS
def build_parameter(name, default):
    for word in os.environ.get("SIM_PARAMETERS", "").split():
        key, _, value = word.partition("=")
        if key == name:
            return int(value, 0)
    return default


TRACKERS = build_parameter("TRACKERS", FULL_TRACKERS)
INT_RESERVE_RESET = spec.int_reserve_reset(TRACKERS)
FILTER_SETS = build_parameter("FILTER_SETS", spec.FILTER_SETS)
FULL_SIZE = FILTER_SETS == spec.FILTER_SETS and TRACKERS == FULL_TRACKERS
PARTITION_BUILD = FILTER_SETS == PARTITION_SETS

# Entries the two lanes share with every reserve unused
WRITEBACK_RESERVE = TRACKERS // 8
LANE_ROOM = TRACKERS - 2 * WRITEBACK_RESERVE - INT_RESERVE_RESET

# Host 0's silent lines fill its INV places and more, and with host 1's
# answered lines they must fit the lanes at once, so that the requests of
# host 0 never wait for an entry behind snoops that can only time out.
CAP_SILENT_LINES = INV_PLACES + min(CAP_HELD_BACK, LANE_ROOM - CAP_ANSWERED_LINES - INV_PLACES)


def for_build(matches):
    """Each job runs the tests written for its parameters. The 64-set job
    runs the partition test alone, and the silent holder's rate needs the
    full size. The rest hold at any other size."""
    if matches:
        return pyuvm.test()
    return lambda test: test


# HELPERS
class IsolationTest(DcohBaseTest):
    bench_options = {"coherent": True}


def queued(agent):
    return len(agent.queues["req"]) + len(agent.queues["rwd"])


def accepted(agent):
    return agent.accepted["req"] + agent.accepted["rwd"]


async def answered(env, requests, limit=ANSWER_LIMIT):
    requests = [request for request in requests if request is not None]
    for _ in range(limit):
        if all(request.response_cycle >= 0 for request in requests):
            return True
        await RisingEdge(env.dut.clk)
    for request in requests:
        if request.response_cycle < 0:
            env.error(f"{request.describe()} got no response within {limit} cycles")
    return False


async def settled(env):
    """Every response has arrived and STATUS.IDLE is set, so the writes that
    follow a response are done too."""
    await env.wait_quiet()
    for _ in range(64):
        if await env.registers.read(spec.REG_STATUS) & spec.STATUS_IDLE:
            await env.wait_quiet()
            return
    env.error("STATUS.IDLE stayed low after every response arrived")


async def hold_lines(env, host, indices, modify_share=0.5):
    """The host takes shared-window lines with RD_E and writes some of them
    silently. Returns the DPA lines."""
    agent = env.host[host]
    requests = [agent.read_exclusive(env.host_address(host, index, shared=True)) for index in indices]
    for index, request in zip(indices, requests):
        if request is None:
            env.error(f"h{host} could not send RD_E of shared line {index:#x}")
    await answered(env, requests)
    await env.wait_quiet()
    lines = [agent.dpa_line(env.host_address(host, index, shared=True)) for index in indices]
    for line in lines:
        if agent.state(line) != STATE_E:
            env.error(f"h{host} holds line {line:#x} in {agent.state(line)} after RD_E")
        elif env.rng.random() < modify_share:
            agent.modify(line)
    return lines


def snoop_mark(env):
    return [len(agent.snoops) for agent in env.host]


def snoops_since(env, mark):
    return [agent.snoops[start:] for agent, start in zip(env.host, mark)]


def count_memory_writes(env):
    """Memory writes per DPA line, counted beside the environment's own checks."""
    counts = {}
    forward = env.on_memory_write

    def on_memory_write(line, data, poison):
        counts[line] = counts.get(line, 0) + 1
        forward(line, data, poison)

    env.on_memory_write = on_memory_write
    return counts


async def check_irq_snoop_timeout(env):
    status = await env.registers.read(spec.REG_IRQ_STATUS)
    if not status & spec.IRQ_SNOOP_TIMEOUT:
        env.error(f"IRQ_STATUS {status:#x} after a snoop timeout, SNOOP_TIMEOUT not set")
    if not int(env.dut.irq.value):
        env.error("irq low with IRQ_STATUS.SNOOP_TIMEOUT set and enabled")
    await env.registers.write(spec.REG_IRQ_STATUS, spec.IRQ_SNOOP_TIMEOUT | spec.IRQ_ERROR_LOGGED)


# TRACKER OCCUPANCY
# With R and B held on both memory channels no read or write to a line of its
# own can finish, so every allocated entry stays valid. The entries a lane
# holds are then its requests that the commit monitor has shown allocated.
class MemoryStall:
    def __init__(self, env, channels=(0, 1)):
        self.env = env
        self.channels = channels
        self.began = None

    def hold(self):
        self.began = self.env.cycle
        for channel in self.channels:
            config = self.env.memory[channel].config
            config.stall_r_until = NEVER
            config.stall_b_until = NEVER
        self.env.scoreboard.bound_extra = NEVER

    def release(self):
        for channel in self.channels:
            memory = self.env.memory[channel]
            if held_due(memory.reads, self.env.cycle):
                sample_stress("r_stall")
            if held_due(memory.writes, self.env.cycle):
                sample_stress("b_stall")
            config = memory.config
            config.stall_r_until = 0
            config.stall_b_until = 0
        # The bound stretches by the cycles the stalled channels held back
        self.env.scoreboard.bound_extra = self.env.cycle - self.began


def held_due(responses, cycle):
    return any(queue and queue[0][0] <= cycle for queue in responses.values())


class LinePool:
    """Private-window lines of one host, each handed out once."""

    def __init__(self, env, host):
        self.env = env
        self.host = host
        self.used = set()

    def take(self, count, channel=None):
        agent = self.env.host[self.host]
        taken = []
        while len(taken) < count:
            index = self.env.rng.randrange(PRIVATE_WINDOW_LINES)
            if index in self.used:
                continue
            line = agent.dpa_line(self.env.host_address(self.host, index))
            if channel is not None and spec.mem_channel(line) != channel:
                continue
            self.used.add(index)
            taken.append(index)
        return taken


def flood(env, pool, count, channel=None):
    """RD and WR to lines nobody else touches, all queued at once."""
    requests = []
    for index in pool.take(count, channel):
        if env.rng.random() < 0.5:
            request = traffic.read(env, pool.host, index)
        else:
            request = traffic.write(env, pool.host, index, env.rng.getrandbits(spec.LINE_BITS))
        env.send(request)
        requests.append(request)
    return requests


def allocated(requests):
    return sum(1 for request in requests if request.commit_cycle >= 0)


async def allocation_settles(env, groups, what):
    """Allocated counts of each group once no allocation has happened for a while."""
    last = None
    still = 0
    for _ in range(SETTLE_LIMIT):
        counts = [allocated(group) for group in groups]
        if counts == last:
            still += 1
            if still >= SETTLE_CYCLES:
                return counts
        else:
            still = 0
            last = counts
        await RisingEdge(env.dut.clk)
    env.error(f"{what}: allocation still moving after {SETTLE_LIMIT} cycles")
    return last


def check_held_back(env, groups, what):
    for group in groups:
        for request in group:
            if request.response_cycle >= 0:
                env.error(f"{what}: {request.describe()} was answered while memory held every response")
                return


def check_saturated(env, requests, count, what):
    """The lane stopped with requests still waiting, so its limit was reached."""
    if count >= len(requests):
        env.error(f"{what}: all {len(requests)} requests were allocated, so no limit was reached")


async def drain(env, stall):
    stall.release()
    await env.wait_quiet()


# PING-PONG
class Tally:
    def __init__(self):
        self.taken = [0, 0]  # RD_E granted with the line then modified
        self.side = 0


async def ping_pong(env, index, first, tally):
    """The line passes between the hosts by RD_E, and each holder writes it as
    soon as its grant arrives. The other host's atomic, write or read races
    each take."""
    rng = env.rng
    address = env.host_address(0, index, shared=True)
    line = env.host[0].dpa_line(address)
    taker = first
    for _ in range(PING_PONG_ROUNDS):
        agent = env.host[taker]
        take = None
        if agent.state(line) not in (STATE_E, STATE_M):
            take = agent.read_exclusive(address)
            if take is None:
                env.error(f"h{taker} could not send RD_E of line {line:#x}")
        racer = cocotb.start_soon(race(env, 1 - taker, index, line, tally))
        if take is not None:
            await answered(env, [take])
        if agent.state(line) in (STATE_E, STATE_M):
            agent.modify(line)
            tally.taken[taker] += 1
        await racer
        if agent.state(line) in (STATE_E, STATE_M) and rng.random() < PING_PONG_OWN_ATOMIC:
            # The holder's own atomic snoops the holder itself
            own = traffic.random_atomic(env, rng, taker, index, shared=True)
            env.send(own)
            await answered(env, [own])
        taker = 1 - taker


async def race(env, host, index, line, tally):
    delay = env.rng.randrange(PING_PONG_SIDE_DELAY)
    if delay:
        await ClockCycles(env.dut.clk, delay)
    kind = env.rng.choice(SIDE_ACTIONS)
    if kind is None or env.host[host].busy.get(line):
        return
    tally.side += 1
    await answered(env, [side_request(env, host, index, kind, line)])


def side_request(env, host, index, kind, line):
    rng = env.rng
    if kind == "exclusive":
        return env.host[host].read_exclusive(env.host_address(host, index, shared=True))
    if kind == "atomic":
        request = traffic.random_atomic(
            env, rng, host, index, shared=True, read_back=lambda _: env.model.read_line(line)[0]
        )
    elif kind == "write":
        request = traffic.write(env, host, index, rng.getrandbits(spec.LINE_BITS), shared=True)
    else:
        request = traffic.read(env, host, index, shared=True)
    env.send(request)
    return request


@for_build(not PARTITION_BUILD)
class test_ping_pong(IsolationTest):
    """Shared lines move between the hosts by RD_E and silent writes, raced by
    atomics, writes and reads of both hosts."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(512))
        for agent in env.host:
            agent.config.snoop_delay_max = 40
        writes = count_memory_writes(env)

        # Two of the lines share a filter set
        indices = [PING_PONG_BASE + offset for offset in range(PING_PONG_LINES - 1)]
        indices.append(PING_PONG_BASE + env.filter_sets)
        tally = Tally()
        tasks = [
            cocotb.start_soon(ping_pong(env, index, position % 2, tally))
            for position, index in enumerate(indices)
        ]
        for task in tasks:
            await task
        lines = {env.host[0].dpa_line(env.host_address(0, index, shared=True)) for index in indices}
        await env.finish("ping_pong")

        dirty = [
            sum(1 for snoop in agent.snoops if snoop.line in lines and snoop.answer == spec.RSP_I_DIRTY)
            for agent in env.host
        ]
        written = sum(writes.get(line, 0) for line in lines)
        env.log.info(
            "ping-pong: takes %s, %d side requests, dirty answers %s, %d memory writes of the lines",
            tally.taken, tally.side, dirty, written,
        )  # fmt: skip
        least = PING_PONG_LINES * PING_PONG_ROUNDS // 8
        for host in (0, 1):
            if tally.taken[host] < least:
                env.error(f"h{host} took and wrote a line {tally.taken[host]} times, fewer than {least}")
            if dirty[host] < least:
                env.error(f"h{host} gave up a modified line {dirty[host]} times, fewer than {least}")
        if not written:
            env.error("no memory write of a ping-pong line, so no write was checked against the snoops")
        env.check()


# SILENT HOLDER
class ReadWriteMix:
    """Half RD, half WR to private lines with no conflict, kept queued so that
    the host can send every cycle."""

    def __init__(self, env, host):
        self.env = env
        self.host = host
        self.lines = env.rng.sample(range(PRIVATE_WINDOW_LINES), MIX_POOL)
        self.sent = []

    def make(self):
        env = self.env
        index = self.lines[len(self.sent) % len(self.lines)]
        if env.rng.random() < 0.5:
            return traffic.read(env, self.host, index)
        return traffic.write(env, self.host, index, env.rng.getrandbits(spec.LINE_BITS))

    async def feed(self, running):
        agent = self.env.host[self.host]
        while running():
            while queued(agent) < QUEUE_DEPTH and len(agent.outstanding) < FEED_OUTSTANDING:
                request = self.make()
                self.env.send(request)
                self.sent.append(request)
            await RisingEdge(self.env.dut.clk)

    def check_latency(self, first, last):
        """Private requests taken in the window never wait on the silent host."""
        worst = 0
        for request in self.sent:
            if not first <= request.accept_cycle <= last:
                continue
            if request.response_cycle < 0:
                self.env.error(f"{request.describe()} accepted at {request.accept_cycle} was never answered")
                continue
            latency = request.response_cycle - request.accept_cycle
            worst = max(worst, latency)
            if latency > spec.BOUND_BASE:
                self.env.error(
                    f"{request.describe()} took {latency} cycles while the other host was silent, "
                    f"bound {spec.BOUND_BASE}"
                )
        return worst


@for_build(FULL_SIZE)
class test_silent_holder_isolated(IsolationTest):
    """Host 0 holds shared lines and never answers their snoops. Host 1's
    requests to them wait for the timeout and get poison, while both hosts'
    private read and write mixes keep their rate."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        await env.set_snoop_timeout(SILENT_TIMEOUT)
        await env.registers.write(spec.REG_IRQ_ENABLE, spec.IRQ_SNOOP_TIMEOUT)
        cocotb.start_soon(env.log_drainer(512))
        silent, other = env.host
        indices = [SILENT_BASE + offset for offset in range(SILENT_LINES)]
        lines = await hold_lines(env, 0, indices)
        for line in lines:
            silent.silence(line)

        running = {"on": True}
        mixes = [ReadWriteMix(env, host) for host in (0, 1)]
        for mix in mixes:
            cocotb.start_soon(mix.feed(lambda: running["on"]))
        await ClockCycles(dut.clk, WARMUP)

        # HOST 1 MEETS THE SILENT LINES
        rng = env.rng
        waiters = [
            traffic.read(env, 1, indices[0], shared=True),
            traffic.random_atomic(env, rng, 1, indices[1], shared=True),
            None,
            traffic.write(env, 1, indices[3], rng.getrandbits(spec.LINE_BITS), shared=True),
        ]
        for request in waiters:
            if request is not None:
                env.send(request)
        waiters[2] = other.read_exclusive(env.host_address(1, indices[2], shared=True))
        snooped = {}

        def all_snooped():
            for snoop in silent.snoops:
                if snoop.line in lines:
                    snooped.setdefault(snoop.line, snoop.cycle)
            return len(snooped) == len(lines)

        for _ in range(spec.BOUND_BASE):
            if all_snooped():
                break
            await RisingEdge(dut.clk)
        else:
            env.error(f"h0 took snoops of {len(snooped)} of its {len(lines)} held lines")
            env.check()

        # RATE OVER THE SILENT PERIOD
        first_timeout = min(snooped.values()) + SILENT_TIMEOUT - TIMEOUT_SLACK
        window_start = env.cycle
        counts = [accepted(agent) for agent in env.host]
        await ClockCycles(dut.clk, WINDOW)
        window_end = env.cycle
        rates = [(accepted(agent) - count) / WINDOW for agent, count in zip(env.host, counts)]
        if window_end > first_timeout:
            env.error(f"the window ended at {window_end}, after the silent period ended at {first_timeout}")
        for request in waiters:
            if request is not None and 0 <= request.response_cycle <= window_end:
                env.error(f"{request.describe()} was answered at {request.response_cycle}, before its snoop could time out")
        running["on"] = False

        # TIMEOUT AND POISON
        await answered(env, waiters, SILENT_TIMEOUT + spec.BOUND_BASE)
        for request, line in zip(waiters, lines):
            if request is None or request.response_cycle < 0:
                continue
            waited = request.response_cycle - snooped[line]
            if waited < SILENT_TIMEOUT - TIMEOUT_SLACK:
                env.error(f"{request.describe()} answered {waited} cycles after the snoop, timeout {SILENT_TIMEOUT}")
        await settled(env)
        for line in lines[:3]:
            if not env.store.read(line)[1]:
                env.error(f"line {line:#x} is not poisoned in memory after its snoop timed out")
        await check_irq_snoop_timeout(env)
        worst = [mix.check_latency(window_start, window_end) for mix in mixes]

        # THE SILENT HOST IS OUT OF THE FILTER
        # The write's line is left out, because its content after the timeout is
        # not defined.
        mark = snoop_mark(env)
        reads = [traffic.read(env, 1, index, shared=True) for index in indices[:3]]
        for request in reads:
            env.send(request)
        await answered(env, reads)
        late = snoops_since(env, mark)
        if late[0] or late[1]:
            env.error(f"reads of the timed-out lines snooped again ({len(late[0])} to h0, {len(late[1])} to h1)")

        env.log.info(
            "silent holder: %.3f and %.3f messages per cycle on h0 and h1, worst private latency %s",
            rates[0], rates[1], worst,
        )  # fmt: skip
        for host, rate in enumerate(rates):
            if rate < READ_WRITE_TARGET:
                env.error(f"h{host} ran at {rate:.3f} messages per cycle during the silent period, target {READ_WRITE_TARGET}")
        await env.finish("silent_holder_isolated")


# SNOOP CAP PER HOST
def most_outstanding(env, agent, timeout):
    """Most INV to the host at any handshake, counting a silent snoop only
    until the block may time it out."""
    limit = INV_PLACES
    most = 0
    for snoop in agent.snoops:
        cycle = snoop.cycle
        live = sum(
            1
            for other in agent.snoops
            if other.cycle <= cycle
            and (other.answered_cycle is None or other.answered_cycle > cycle)
            and cycle < other.cycle + timeout - TIMEOUT_SLACK
        )
        most = max(most, live)
        if live > limit:
            env.error(f"h{agent.host} took snoop tag {snoop.tag} at cycle {cycle} with {live} outstanding, at most {limit}")
    return most


@for_build(not PARTITION_BUILD)
class test_snoop_cap_per_host(IsolationTest):
    """Host 0 is silent on more lines than it may have snoops outstanding.
    Host 1's lines still get their snoops and complete before any of host 0's
    snoops time out."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        if CAP_SILENT_LINES <= INV_PLACES:
            env.error(f"{env.trackers} trackers hold {CAP_SILENT_LINES} silent lines, no more than the {INV_PLACES} INV places")
            env.check()
        await env.set_snoop_timeout(CAP_TIMEOUT)
        cocotb.start_soon(env.log_drainer(256))
        silent, answering = env.host
        answering.config.snoop_delay_max = 20
        rng = env.rng
        silent_indices = [CAP_SILENT_BASE + offset for offset in range(CAP_SILENT_LINES)]
        answered_indices = [CAP_ANSWERED_BASE + offset for offset in range(CAP_ANSWERED_LINES)]
        silent_lines = await hold_lines(env, 0, silent_indices)
        answered_lines = await hold_lines(env, 1, answered_indices)
        for line in silent_lines:
            silent.silence(line)

        # HOST 0 FILLS ITS SHARE OF SNOOPS
        makers = (
            lambda index: traffic.read(env, 1, index, shared=True),
            lambda index: traffic.random_atomic(env, rng, 1, index, shared=True),
            lambda index: traffic.write(env, 1, index, rng.getrandbits(spec.LINE_BITS), shared=True),
        )
        waiters = []
        for position, index in enumerate(silent_indices):
            if position % 4 == 3:
                waiters.append(answering.read_exclusive(env.host_address(1, index, shared=True)))
            else:
                request = makers[position % 4](index)
                env.send(request)
                waiters.append(request)
        # Wait for the snoops to stop coming, well inside the timeout
        give_up = env.cycle + CAP_TIMEOUT // 2
        still = 0
        last = 0
        while still < CAP_SETTLE and env.cycle < give_up:
            await RisingEdge(dut.clk)
            count = len(silent.snoops)
            still = still + 1 if count == last else 0
            last = count
        held_back = CAP_SILENT_LINES - len(silent.snoops)
        if not silent.snoops:
            env.error("h0 took no snoop of its silent lines")
            env.check()
        if held_back <= 0:
            env.error(f"h0 took all {CAP_SILENT_LINES} snoops at once, so none waited for the cap")
        first_timeout = min(snoop.cycle for snoop in silent.snoops) + CAP_TIMEOUT - TIMEOUT_SLACK

        # HOST 1'S LINES ARE SNOOPED MEANWHILE
        mark = snoop_mark(env)
        requests = []
        for position, index in enumerate(answered_indices):
            kind = position % 4
            if kind == 0:
                requests.append(silent.read_exclusive(env.host_address(0, index, shared=True)))
                continue
            if kind == 1:
                request = traffic.random_atomic(env, rng, 0, index, shared=True)
            elif kind == 2:
                request = traffic.write(env, 0, index, rng.getrandbits(spec.LINE_BITS), shared=True)
            else:
                request = traffic.read(env, 0, index, shared=True)
            env.send(request)
            requests.append(request)
        await answered(env, requests, max(first_timeout - env.cycle, 1))
        for request in requests:
            if request is None or 0 <= request.response_cycle < first_timeout:
                continue
            env.error(f"{request.describe()} was not answered before h0's first snoop could time out at {first_timeout}")
        taken = {snoop.line for snoop in snoops_since(env, mark)[1]}
        for line in answered_lines:
            if line not in taken:
                env.error(f"h1 took no INV of line {line:#x}, which h0 requested")
        latencies = [
            request.response_cycle - request.accept_cycle
            for request in requests
            if request is not None and request.response_cycle >= 0
        ]

        # THE HELD-BACK SNOOPS GO ONCE SLOTS FREE
        await answered(env, waiters, 3 * CAP_TIMEOUT + spec.BOUND_BASE)
        peak = [most_outstanding(env, agent, CAP_TIMEOUT) for agent in env.host]
        if peak[0] != INV_PLACES:
            env.error(f"h0 peaked at {peak[0]} outstanding INV with more waiting, where it has {INV_PLACES} places")
        snooped = {snoop.line for snoop in silent.snoops}
        for line in silent_lines:
            if line not in snooped:
                env.error(f"h0 never took an INV of its silent line {line:#x}")
        env.log.info(
            "snoop cap: %d of %d snoops to h0 went first, %d waited, peaks %s, h1 requests answered after %s cycles",
            CAP_SILENT_LINES - held_back, CAP_SILENT_LINES, held_back, peak, latencies,
        )  # fmt: skip
        await env.finish("snoop_cap_per_host")


# QUOTAS
@for_build(not PARTITION_BUILD)
class test_quota_max(IsolationTest):
    """A lane holds at most QUOTA_MAX entries and stalls only itself, and
    raising the quota lets it go on to the new limit."""

    watchdog_cycles = 200_000
    bench_options = {"coherent": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        trackers = env.trackers
        limit = trackers // 4
        raised = limit + trackers // 16
        others = trackers // 8
        pools = [LinePool(env, host) for host in (0, 1)]
        stall = MemoryStall(env)
        for limited in (0, 1):
            other = 1 - limited
            what = f"QUOTA_MAX_{limited} = {limit}"
            await env.registers.write(QUOTA_MAX[limited], limit)
            stall.hold()
            mine = flood(env, pools[limited], raised + spec.INBOUND_CREDITS)
            (count,) = await allocation_settles(env, [mine], what)
            if count != limit:
                env.error(f"{what}: lane {limited} allocated {count} entries")

            theirs = flood(env, pools[other], others)
            count, their_count = await allocation_settles(env, [mine, theirs], what)
            if their_count != others:
                env.error(f"{what}: lane {other} allocated {their_count} of {others} requests beside a lane at its quota")
            if count != limit:
                env.error(f"{what}: lane {limited} holds {count} entries after the other lane allocated")

            await env.registers.write(QUOTA_MAX[limited], raised)
            count, their_count = await allocation_settles(env, [mine, theirs], f"QUOTA_MAX_{limited} = {raised}")
            if count != raised:
                env.error(f"QUOTA_MAX_{limited} raised to {raised}: lane {limited} holds {count} entries")
            check_saturated(env, mine, count, what)
            check_held_back(env, [mine, theirs], what)
            env.log.info("%s: lane %d held %d, then %d once raised, lane %d took %d", what, limited, limit, count, other, their_count)
            await drain(env, stall)
            await env.registers.write(QUOTA_MAX[limited], trackers)
        await env.finish("quota_max")


async def fill_phase(env, stall, pools, kept, early, late, what):
    """Lane `kept` takes `early` entries, the other lane takes all it can, then
    lane `kept` asks for `late` more. Returns (kept lane total, other lane)."""
    other = 1 - kept
    stall.hold()
    first = flood(env, pools[kept], early)
    (count,) = await allocation_settles(env, [first], what)
    if count != early:
        env.error(f"{what}: lane {kept} allocated {count} of its first {early} requests")
    bulk = flood(env, pools[other], env.trackers)
    count, filled = await allocation_settles(env, [first, bulk], what)
    check_saturated(env, bulk, filled, what)
    second = flood(env, pools[kept], late)
    count, more, after = await allocation_settles(env, [first, second, bulk], what)
    if after != filled:
        env.error(f"{what}: lane {other} went on from {filled} to {after} entries")
    check_held_back(env, [first, bulk, second], what)
    await drain(env, stall)
    return count + more, filled


@for_build(not PARTITION_BUILD)
class test_quota_min(IsolationTest):
    """QUOTA_MIN keeps entries for its lane that the other lane cannot take.
    Entries the lane already holds count against what is kept."""

    watchdog_cycles = 300_000
    bench_options = {"coherent": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        trackers = env.trackers
        kept_entries = trackers // 8
        early = kept_entries // 2
        extra = 4
        pools = [LinePool(env, host) for host in (0, 1)]
        stall = MemoryStall(env)
        for kept in (0, 1):
            other = 1 - kept
            what = f"lane {kept} with QUOTA_MIN 0"
            held, base = await fill_phase(env, stall, pools, kept, early, extra, what)
            if held != early:
                env.error(
                    f"{what}: lane {kept} reached {held} entries after lane {other} had stopped, "
                    f"with no entry freed since, expected {early}"
                )

            await env.registers.write(QUOTA_MIN[kept], kept_entries)
            what = f"QUOTA_MIN_{kept} = {kept_entries}"
            held, filled = await fill_phase(env, stall, pools, kept, early, kept_entries - early + extra, what)
            if base - filled != kept_entries - early:
                env.error(
                    f"{what}: lane {other} took {filled} entries, {base} without the quota, "
                    f"so {base - filled} were kept where {kept_entries - early} are due"
                )
            if held != kept_entries:
                env.error(f"{what}: lane {kept} reached {held} entries beside a full lane {other}, expected {kept_entries}")
            env.log.info("%s: lane %d took %d (%d without it), lane %d reached %d", what, other, filled, base, kept, held)
            await env.registers.write(QUOTA_MIN[kept], 0)
        await env.finish("quota_min")


@for_build(not PARTITION_BUILD)
class test_int_reserve(IsolationTest):
    """The lanes leave INT_RESERVE entries free: lane 1 takes fewer entries
    with INT_RESERVE at the internal pool than at 1, by exactly the
    difference. A filter recall still runs while the lanes hold every other
    entry."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        env.require_commit_monitor()
        trackers = env.trackers
        pools = [LinePool(env, host) for host in (0, 1)]
        stall = MemoryStall(env)
        reserves = (spec.INT_RESERVE_MIN, spec.internal_pool(trackers))
        filled = []
        for reserve in reserves:
            what = f"INT_RESERVE = {reserve}"
            await env.registers.write(spec.REG_INT_RESERVE, reserve)
            held, count = await fill_phase(env, stall, pools, 0, 0, 4, what)
            if held:
                env.error(f"{what}: lane 0 allocated {held} entries after lane 1 had stopped, with no entry freed since")
            if count > trackers - reserve:
                env.error(f"{what}: lane 1 took {count} of {trackers} entries")
            filled.append(count)
        if filled[0] - filled[1] != reserves[1] - reserves[0]:
            env.error(
                f"lane 1 took {filled[0]} entries with INT_RESERVE {reserves[0]} and {filled[1]} with "
                f"{reserves[1]}, a difference of {filled[0] - filled[1]}"
            )

        # A RECALL NEEDS AN INTERNAL ENTRY
        # Host 0 fills one filter set with lines of memory channel 1, and lane 1
        # leaves one entry above the reserve with reads held on channel 0.
        holder = env.host[0]
        first = next(index for index in range(env.filter_sets) if spec.mem_channel(index) == 1)
        indices = [first + way * env.filter_sets for way in range(spec.FILTER_WAYS + 1)]
        requests = [holder.read_exclusive(env.host_address(0, index)) for index in indices[:-1]]
        await answered(env, requests)
        await env.wait_quiet()
        for index in indices[:-1]:
            line = holder.dpa_line(env.host_address(0, index))
            if holder.state(line) == STATE_E and env.rng.random() < 0.5:
                holder.modify(line)
        held_lines = {holder.dpa_line(env.host_address(0, index)) for index in indices[:-1]}

        channel = MemoryStall(env, channels=(0,))
        channel.hold()
        bulk = flood(env, pools[1], filled[1] - 1, channel=0)
        (count,) = await allocation_settles(env, [bulk], "lane 1 below the reserve")
        if count != filled[1] - 1:
            env.error(f"lane 1 allocated {count} of {filled[1] - 1} requests")
        mark = snoop_mark(env)
        request = holder.read_exclusive(env.host_address(0, indices[-1]))
        await answered(env, [request], ANSWER_LIMIT // 4)
        recalls = [snoop for snoop in snoops_since(env, mark)[0] if snoop.line in held_lines]
        if not recalls:
            env.error("no recall snoop for the full set while the lanes held the tracker")
        if request is not None and request.response_cycle >= 0 and holder.state(holder.dpa_line(request.addr)) != STATE_E:
            env.error(f"{request.describe()} answered without GrantE")
        check_held_back(env, [bulk], "lane 1 on the held channel")
        env.log.info("INT_RESERVE: lane 1 took %s, the recall went with %d snoops", filled, len(recalls))
        await drain(env, channel)
        await env.registers.write(spec.REG_INT_RESERVE, INT_RESERVE_RESET)
        await env.finish("int_reserve")


# PARTITIONS
async def sweep(env, host, targets, exclusive_share=0.6, modify_share=0.3):
    """Cacheable reads of new lines, with some held lines written as the grants come."""
    agent = env.host[host]
    rng = env.rng
    requests = []
    for index, shared in targets:
        while len(agent.outstanding) >= SWEEP_OUTSTANDING or queued(agent) > QUEUE_DEPTH:
            await RisingEdge(env.dut.clk)
        address = env.host_address(host, index, shared=shared)
        if rng.random() < exclusive_share:
            request = agent.read_exclusive(address)
        else:
            request = agent.read_shared(address)
        if request is None:
            env.error(f"h{host} could not send a cacheable read of {address:#x}")
            continue
        requests.append(request)
        if rng.random() < modify_share:
            exclusive = [line for line in agent.cache.held() if agent.state(line) == STATE_E]
            if exclusive:
                agent.modify(rng.choice(exclusive))
    await answered(env, requests)
    await env.wait_quiet()


def held_per_set(env, host, klass):
    counts = {}
    for line in env.host[host].cache.held():
        if env.window_class(line) == klass:
            index = line % env.filter_sets
            counts[index] = counts.get(index, 0) + 1
    return counts


def ways(mask):
    return bin(mask).count("1")


def check_snoop_classes(env, snoops, allowed, what):
    for host, taken in enumerate(snoops):
        for snoop in taken:
            klass = None if snoop.line is None else env.window_class(snoop.line)
            if snoop.opcode != spec.SNP_INV or (host, klass) not in allowed:
                line = "none" if snoop.line is None else f"{snoop.line:#x}"
                env.error(f"{what}: h{host} took opcode {snoop.opcode} for line {line} of partition {klass}")


@for_build(PARTITION_BUILD)
class test_partitions(IsolationTest):
    """With disjoint way masks, host 0's cacheable footprint recalls only its
    own lines, and shared-window lines contend only among themselves."""

    watchdog_cycles = 1_000_000

    async def scenario(self, env):
        env.require_commit_monitor()
        if env.filter_sets != PARTITION_SETS:
            env.error(f"the partition test needs FILTER_SETS = {PARTITION_SETS}, the build has {env.filter_sets}")
            env.check()
        for klass, mask in PARTITIONS.items():
            await env.set_partition(klass, mask)
        cocotb.start_soon(env.log_drainer(512))
        for agent in env.host:
            agent.config.snoop_delay_max = 20
        sets = env.filter_sets

        # HOST 1 FILLS ITS PARTITION AND HALF THE SHARED ONE
        own = [(index + sets * way, False) for way in range(HOST1_PRIVATE_PER_SET) for index in range(sets)]
        shared = [(index + sets * way, True) for way in range(HOST1_SHARED_PER_SET) for index in range(sets)]
        mark = snoop_mark(env)
        await sweep(env, 1, own + shared)
        first = snoops_since(env, mark)
        if first[0] or first[1]:
            env.error(f"{len(first[0]) + len(first[1])} snoops while every line had a free way of its partition")
        kept = set(env.host[1].cache.held())
        if len(kept) != len(own) + len(shared):
            env.error(f"h1 holds {len(kept)} of the {len(own) + len(shared)} lines it read")

        # HOST 0 OVERFLOWS ITS OWN WAYS
        footprint = [(index + sets * way, False) for way in range(HOST0_PRIVATE_PER_SET) for index in range(sets)]
        mark = snoop_mark(env)
        await sweep(env, 0, footprint)
        recalls = snoops_since(env, mark)
        check_snoop_classes(env, recalls, {(0, 0)}, "host 0's footprint")
        per_set = held_per_set(env, 0, 0)
        for index in range(sets):
            if per_set.get(index, 0) != ways(PARTITIONS[0]):
                env.error(f"h0 holds {per_set.get(index, 0)} lines of set {index:#x}, its partition has {ways(PARTITIONS[0])} ways")
        still = sum(per_set.values())
        if len(recalls[0]) != len(footprint) - still:
            env.error(f"h0 took {len(recalls[0])} recall snoops for {len(footprint)} lines, of which it still holds {still}")
        lost = kept - set(env.host[1].cache.held())
        if lost:
            env.error(f"h1 lost {len(lost)} lines while h0 overflowed its partition, such as {min(lost):#x}")

        # SHARED LINES CONTEND IN THEIR OWN WAYS
        private_held = [set(agent.cache.held()) for agent in env.host]
        contention = [
            (index + sets * way, True)
            for way in range(HOST1_SHARED_PER_SET, HOST1_SHARED_PER_SET + HOST0_SHARED_PER_SET)
            for index in range(CONTENTION_SETS)
        ]
        mark = snoop_mark(env)
        await sweep(env, 0, contention)
        recalls = snoops_since(env, mark)
        check_snoop_classes(env, recalls, {(0, 2), (1, 2)}, "shared contention")
        shared_held = {}
        for host in (0, 1):
            for index, count in held_per_set(env, host, 2).items():
                shared_held[index] = shared_held.get(index, 0) + count
        for index in range(CONTENTION_SETS):
            if shared_held.get(index, 0) != ways(PARTITIONS[2]):
                env.error(f"set {index:#x} holds {shared_held.get(index, 0)} shared lines, the partition has {ways(PARTITIONS[2])} ways")
        wanted = CONTENTION_SETS * (HOST1_SHARED_PER_SET + HOST0_SHARED_PER_SET)
        holding = sum(shared_held.get(index, 0) for index in range(CONTENTION_SETS))
        if len(recalls[0]) + len(recalls[1]) != wanted - holding:
            env.error(f"{len(recalls[0]) + len(recalls[1])} recall snoops for {wanted} shared lines, of which {holding} are held")
        for host, before in enumerate(private_held):
            gone = {line for line in before if env.window_class(line) != 2} - set(env.host[host].cache.held())
            if gone:
                env.error(f"h{host} lost {len(gone)} private lines to shared contention, such as {min(gone):#x}")

        env.log.info(
            "partitions: h0 footprint %d lines, %d held after, shared contention %d snoops",
            len(footprint), still, len(recalls[0]) + len(recalls[1]),
        )  # fmt: skip
        await env.finish("partitions")
