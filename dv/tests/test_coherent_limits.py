import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec
from model.host_cache import STATE_E

# Each test ends within these many cycles, so a block that stops making
# progress fails here long before the run's wall-clock limit.
WATCHDOG_CYCLES = 12_000
ANSWER_LIMIT = 2_500
QUIET_LIMIT = 4_000

# Line indices in host 0's private window
QUEUE_BASE = 0x1000
RACE_BASE = 0x2000
STREAM_BASE = 0x2400
RESERVE_BASE = 0x3000
RESERVE_READ_BASE = 0x3400

# SNOOP QUEUE
QUEUE_LINES = 8
QUEUE_IDLE_CYCLES = 200
QUEUE_CREDITS = 2  # BISnp credits the host grants
# (ready, credit) chances of the host's BISnp controls, one pair a round
QUEUE_THROTTLE = [(1.0, 1.0), (0.2, 0.5), (0.6, 0.05)]

# READ AND SNOOP RACE
RACE_LINES = 4
SLOW_SNOOP_DELAY = 300
SLOW_READ_LATENCY = 400
FAST_READ_LATENCY = 8
STREAM_LINES = 48
STREAM_GAP = 2

# WRITEBACK RESERVE
# A host's writeback reserve is 32 entries at full size (Microarchitecture,
# Reserves), so 48 writebacks sent at once run into it.
RESERVE_LINES = 48
# Memory write latency of each round. Slow writes hold the writebacks'
# entries, so the reserve fills and the rest of the burst waits.
RESERVE_WRITE_LATENCY = [spec.MEMORY_LATENCY, 300]


# HELPERS
def address(env, index):
    return env.host_address(0, index)


def line_of(env, index):
    return env.host[0].dpa_line(address(env, index))


def indices_on_channel(env, channel, first, count):
    """Window line indices from `first` up whose DPA lines sit on one memory channel."""
    found = []
    index = first
    while len(found) < count:
        if spec.mem_channel(line_of(env, index)) == channel:
            found.append(index)
        index += 1
    return found


class LimitsTest(DcohBaseTest):
    watchdog_cycles = WATCHDOG_CYCLES
    bench_options = {"coherent": True}


async def answered(env, requests, what):
    """Waits for every request's response. A request left unanswered after
    ANSWER_LIMIT cycles ends the test at once."""
    requests = [request for request in requests if request is not None]
    for _ in range(ANSWER_LIMIT):
        if all(request.response_cycle >= 0 for request in requests):
            return
        await RisingEdge(env.dut.clk)
    missing = [request for request in requests if request.response_cycle < 0]
    for request in missing[:8]:
        env.error(
            f"{what}: {request.describe()} (accepted at cycle {request.accept_cycle}, allocated at "
            f"{request.commit_cycle}) got no response within {ANSWER_LIMIT} cycles"
        )
    env.error(f"{what}: {len(missing)} of {len(requests)} requests unanswered")
    env.check()


async def quiet(env):
    if not await env.wait_quiet(QUIET_LIMIT):
        env.check()


async def acquire(env, indices, modify_every=0):
    """Host 0 reads the lines for ownership and writes every `modify_every`-th
    one silently. Returns the DPA lines."""
    agent = env.host[0]
    requests = []
    for index in indices:
        request = agent.read_exclusive(address(env, index))
        if request is None:
            env.error(f"h0 could not send RD_E of line index {index:#x}")
        requests.append(request)
    await answered(env, requests, "RD_E")
    lines = [line_of(env, index) for index in indices]
    for position, line in enumerate(lines):
        if agent.state(line) != STATE_E:
            env.error(f"h0 holds line {line:#x} in {agent.state(line)} after RD_E, expected {STATE_E}")
        elif modify_every and position % modify_every == 0:
            agent.modify(line)
    env.check()
    return lines


def check_snoops(env, snoops, lines, what):
    """Every line in `lines` was invalidated exactly once, and no other snoop came."""
    taken = {}
    for snoop in snoops:
        if snoop.opcode != spec.SNP_INV:
            env.error(f"{what}: snoop opcode {snoop.opcode}, only INV expected")
            continue
        taken[snoop.line] = taken.get(snoop.line, 0) + 1
    for line in lines:
        count = taken.pop(line, 0)
        if count != 1:
            env.error(f"{what}: line {line:#x} snooped {count} times, expected once")
    for line, count in taken.items():
        text = "X" if line is None else f"{line:#x}"
        env.error(f"{what}: {count} snoops of line {text}, which no request needed")


# SNOOP QUEUE
@pyuvm.test()
class test_snoop_queue_backpressure(LimitsTest):
    """WR and atomics to lines the host holds, each snooped exactly once: first
    with BISnp ready held high while no snoop is queued, then with the host
    throttling BISnp by ready and by a two-credit buffer."""

    def configure(self, env):
        env.host[0].config.buffer_depth["bisnp"] = QUEUE_CREDITS

    async def scenario(self, env):
        dut = env.dut
        agent = env.host[0]
        env.require_commit_monitor()

        for round_index, (ready, credit) in enumerate(QUEUE_THROTTLE):
            first = QUEUE_BASE + round_index * QUEUE_LINES
            indices = list(range(first, first + QUEUE_LINES))
            lines = await acquire(env, indices, modify_every=2)
            agent.config.ready_probability["bisnp"] = ready
            agent.config.credit_probability["bisnp"] = credit
            await ClockCycles(dut.clk, QUEUE_IDLE_CYCLES)

            before = len(agent.snoops)
            requests = []
            for position, index in enumerate(indices):
                if position % 2:
                    request = traffic.random_atomic(env, env.rng, 0, index)
                else:
                    request = traffic.write(env, 0, index, env.rng.getrandbits(spec.LINE_BITS))
                env.send(request)
                requests.append(request)
            what = f"round {round_index} (ready {ready}, credit {credit})"
            await answered(env, requests, what)
            await quiet(env)
            check_snoops(env, agent.snoops[before:], lines, what)
            env.check()

        agent.config.ready_probability["bisnp"] = 1.0
        agent.config.credit_probability["bisnp"] = 1.0
        await env.finish("snoop_queue_backpressure")


# READ AND SNOOP RACE
async def read_stream(env, indices, running):
    """Uncached reads of lines nobody holds, one every STREAM_GAP cycles, with
    one read per line in flight."""
    agent = env.host[0]
    position = 0
    while running[0]:
        index = indices[position % len(indices)]
        position += 1
        if not agent.busy.get(line_of(env, index)):
            env.send(traffic.read(env, 0, index))
        await ClockCycles(env.dut.clk, STREAM_GAP)


@pyuvm.test()
class test_atomic_read_against_snoop(LimitsTest):
    """Atomics to held lines, whose memory read runs beside the snoop. First
    the read returns long before a slow snoop answer with no other read in
    flight, then a fast answer meets a slow read on one channel while reads
    on the other channel complete around it."""

    async def scenario(self, env):
        dut = env.dut
        agent = env.host[0]
        env.require_commit_monitor()

        # Read first, answer late
        agent.config.snoop_delay = SLOW_SNOOP_DELAY
        indices = list(range(RACE_BASE, RACE_BASE + RACE_LINES))
        lines = await acquire(env, indices, modify_every=2)
        for index, line in zip(indices, lines):
            before = len(agent.snoops)
            request = traffic.random_atomic(env, env.rng, 0, index)
            env.send(request)
            await answered(env, [request], "atomic behind a slow answer")
            await quiet(env)
            check_snoops(env, agent.snoops[before:], [line], "atomic behind a slow answer")
            latency = request.response_cycle - request.accept_cycle
            if latency < SLOW_SNOOP_DELAY:
                env.error(f"{request.describe()} answered after {latency} cycles, before its snoop answer")
        env.check()

        # Answer first, read late, other reads completing meanwhile
        agent.config.snoop_delay = 1
        slow_channel = 0
        held = indices_on_channel(env, slow_channel, RACE_BASE + 0x100, 2 * RACE_LINES)
        others = indices_on_channel(env, 1 - slow_channel, STREAM_BASE, STREAM_LINES)
        lines = await acquire(env, held, modify_every=4)
        clean = {line for position, line in enumerate(lines) if position % 4}
        env.memory[slow_channel].config.read_latency = SLOW_READ_LATENCY
        env.memory[1 - slow_channel].config.read_latency = FAST_READ_LATENCY
        running = [True]
        stream = cocotb.start_soon(read_stream(env, others, running))
        await ClockCycles(dut.clk, 4 * FAST_READ_LATENCY)
        before = len(agent.snoops)
        requests = []
        for index in held:
            request = traffic.random_atomic(env, env.rng, 0, index)
            env.send(request)
            requests.append(request)
            await ClockCycles(dut.clk, 16)
        await answered(env, requests, "atomic beside a slow read")
        running[0] = False
        await stream
        await quiet(env)
        check_snoops(env, agent.snoops[before:], lines, "atomic beside a slow read")
        for request, line in zip(requests, lines):
            latency = request.response_cycle - request.accept_cycle
            if line in clean and latency < SLOW_READ_LATENCY:
                env.error(f"{request.describe()} answered after {latency} cycles, before its memory read returned")
        for channel in env.memory:
            channel.config.read_latency = spec.MEMORY_LATENCY
        await env.finish("atomic_read_against_snoop")


# WRITEBACK RESERVE
@pyuvm.test()
class test_writeback_reserve(LimitsTest):
    """48 WR_EVICT and EVICT sent at once, more than the host's writeback
    reserve holds, interleaved with reads, in two rounds, the second with slow
    memory writes. Every writeback is answered and every written-back line
    reads back."""

    async def scenario(self, env):
        agent = env.host[0]
        env.require_commit_monitor()
        indices = list(range(RESERVE_BASE, RESERVE_BASE + RESERVE_LINES))
        read_indices = list(range(RESERVE_READ_BASE, RESERVE_READ_BASE + RESERVE_LINES))

        for round_index, latency in enumerate(RESERVE_WRITE_LATENCY):
            lines = await acquire(env, indices)
            for channel in env.memory:
                channel.config.write_latency = latency
            dirty = 0
            for position, line in enumerate(lines):
                if position % 3 != 2:
                    agent.modify(line)
                    dirty += 1
            requests = []
            for position, line in enumerate(lines):
                writeback = agent.evict(line)
                if writeback is None:
                    env.error(f"h0 could not evict line {line:#x}")
                requests.append(writeback)
                if position % 2:
                    requests.append(traffic.read(env, 0, read_indices[position]))
                    env.send(requests[-1])
            what = f"round {round_index}: {dirty} WR_EVICT and {len(lines) - dirty} EVICT"
            await answered(env, requests, what)
            await quiet(env)

            # The written-back lines read back from memory
            reads = []
            for index in indices:
                reads.append(traffic.read(env, 0, index))
                env.send(reads[-1])
            await answered(env, reads, f"round {round_index}: read back")
            await quiet(env)
            env.check()
        await env.finish("writeback_reserve")
