import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.uvm_env import DcohBaseTest, ModelOnlyTest
from model import spec
from model.host_cache import STATE_E, STATE_I, STATE_M, STATE_S
from model.reference import DcohModel, Request, initial_line
from model.windows import Window

MIX_MESSAGES_1H = 2000
MIX_MESSAGES_2H = 1200
MIX_PRIVATE_LINES = 12
MIX_SHARED_LINES = 12
HELD_LINE_ROUNDS = 6
HELD_LINES_PER_ROUND = 8
CROSSING_LINES = 12
RECALL_SETS = 3
SHORT_TIMEOUT = 1000
LATE_MARGIN = 300
CORNER_LINES = 4
WAIT_LIMIT = 20_000

# Lines of the directed tests sit apart from each other's sets
HELD_BASE = 0x100
CROSS_BASE = 0x200
RECALL_BASE = 0x300
LATE_BASE = 0x400
SILENT_BASE = 0x500
POISON_BASE = 0x600
CAS_BASE = 0x700
READ_BASE = 0x800


# HELPERS
def roles(env):
    """(holder, requester): the requester snoops the holder, or itself in 1H."""
    return (1, 0) if env.two_hosts else (0, 0)


def address(env, host, index):
    """Lines both hosts can reach: the shared window in 2H, host 0's own in 1H."""
    return env.host_address(host, index, shared=env.two_hosts)


async def answered(env, requests, limit=WAIT_LIMIT):
    requests = [request for request in requests if request is not None]
    for _ in range(limit):
        if all(request.response_cycle >= 0 for request in requests):
            return True
        await RisingEdge(env.dut.clk)
    for request in requests:
        if request.response_cycle < 0:
            env.error(f"{request.describe()} got no response within {limit} cycles")
    return False


async def acquire(env, host, indices, exclusive=True, modify=True):
    """The host reads the lines for ownership and, when asked, writes each one
    silently. Returns the DPA lines."""
    agent = env.host[host]
    send = agent.read_exclusive if exclusive else agent.read_shared
    requests = [send(address(env, host, index)) for index in indices]
    for index, request in zip(indices, requests):
        if request is None:
            env.error(f"h{host} could not send a cacheable read of line {index:#x}")
    await answered(env, requests)
    lines = [agent.dpa_line(address(env, host, index)) for index in indices]
    wanted = STATE_E if exclusive else STATE_S
    for line in lines:
        if agent.state(line) != wanted:
            env.error(f"h{host} holds line {line:#x} in {agent.state(line)} after its read, expected {wanted}")
        elif modify and exclusive:
            agent.modify(line)
    return lines


async def settled(env):
    """Every response has arrived and no tracker entry is left, so the writes
    that follow a response (dirty lines, poison after a timeout) are done."""
    await env.wait_quiet()
    for _ in range(64):
        if await env.registers.read(spec.REG_STATUS) & spec.STATUS_IDLE:
            await env.wait_quiet()
            return
    env.error("STATUS.IDLE stayed low after every response arrived")


def memory_writes(env):
    return sum(channel.write_count for channel in env.memory)


async def check_irq_snoop_timeout(env):
    status = await env.registers.read(spec.REG_IRQ_STATUS)
    if not status & spec.IRQ_SNOOP_TIMEOUT:
        env.error(f"IRQ_STATUS {status:#x} after a snoop timeout, SNOOP_TIMEOUT not set")
    if not int(env.dut.irq.value):
        env.error("irq low with IRQ_STATUS.SNOOP_TIMEOUT set and enabled")
    await env.registers.write(spec.REG_IRQ_STATUS, spec.IRQ_SNOOP_TIMEOUT | spec.IRQ_ERROR_LOGGED)
    status = await env.registers.read(spec.REG_IRQ_STATUS)
    if status & spec.IRQ_SNOOP_TIMEOUT:
        env.error("IRQ_STATUS.SNOOP_TIMEOUT did not clear on a write of one")


class SnoopTest(DcohBaseTest):
    bench_options = {"coherent": True}


# MODEL
def _model():
    model = DcohModel(two_hosts=True, has_accel=False, coherent=True)
    model.windows.windows[0] = Window(True, 0x100, 64, 0x000)
    model.windows.windows[1] = Window(True, 0x200, 64, 0x040)
    model.windows.windows[2] = Window(True, 0x300, 16, 0x080)
    return model


class _Driver:
    """Feeds the model requests by hand, one tag each."""

    def __init__(self):
        self.model = _model()
        self.tags = [0, 0]
        self.cycle = 0

    def request(self, host, opcode, data=0, **fields):
        channel = "rwd" if opcode in spec.RWD_OPCODES else "req"
        self.tags[host] += 1
        req = Request(host, channel, opcode, self.tags[host], (0x300 << 20) + 0x40 * 5, data=data, **fields)
        self.cycle += 1
        self.model.accept(req, self.cycle)
        return req

    def commit(self, req):
        self.cycle += 1
        return self.model.commit(req.host, req.tag, req.line, self.cycle)


def check_model_rules():
    """The model against the filter table and the snoop rules, by hand."""
    problems = []

    def expect(condition, text):
        if not condition:
            problems.append(text)

    # A write from the other host waits for the holder's dirty data, then overwrites it
    drive = _Driver()
    grant = drive.commit(drive.request(0, spec.OP_RD_E))
    line = grant.line
    expect(grant.expect.state == spec.GRANT_E and grant.expect.data == initial_line(line), "RD_E grant")
    store = drive.commit(drive.request(1, spec.OP_WR, data=0x1234))
    expect(store.expect is None and store.waiting_on == (0,), "WR must wait for the exclusive holder")
    drive.model.host_release(0, line, "dirty", 0x77)
    expect(store.expect is not None and drive.model.read_line(line) == (0x1234, False), "WR after RspIDirty")

    # A writeback that crosses the snoop is merged, and may not take an entry after the reader
    drive = _Driver()
    drive.commit(drive.request(0, spec.OP_RD_E))
    reader = drive.commit(drive.request(1, spec.OP_RD_S))
    writeback = drive.request(0, spec.OP_WR_EVICT, data=0xABC)
    drive.model.host_release(0, reader.line, "writeback", 0xABC, writeback)
    expect(reader.expect.data == 0xABC and reader.expect.state == spec.GRANT_S, "RD_S takes the crossing writeback")
    drive.commit(writeback)
    expect(len(drive.model.problems) == 1, "a merged writeback allocated late must be reported")

    # A writeback allocated ahead of a reader is applied in its place in the order
    drive = _Driver()
    grant = drive.commit(drive.request(0, spec.OP_RD_E))
    writeback = drive.request(0, spec.OP_WR_EVICT, data=0xDEF)
    drive.model.host_release(0, grant.line, "writeback", 0xDEF, writeback)
    drive.commit(writeback)
    reader = drive.commit(drive.request(1, spec.OP_RD))
    expect(reader.expect.data == 0xDEF and not drive.model.problems, "RD after an allocated writeback")

    # A snoop that times out poisons its waiter and the line
    drive = _Driver()
    grant = drive.commit(drive.request(0, spec.OP_RD_E))
    amo = drive.commit(drive.request(1, spec.OP_ATOMIC, data=1, amo_op=spec.AMO_ADD, amo_size=1))
    drive.model.host_release(0, grant.line, "poison")
    expect(amo.expect.poison and amo.expect.data == 0, "atomic behind a timed-out snoop gets poison")
    expect(drive.model.read_line(grant.line)[1], "line poisoned by the timeout")

    # A write snoops every sharer, the requester included
    drive = _Driver()
    first = drive.commit(drive.request(0, spec.OP_RD_S))
    drive.commit(drive.request(1, spec.OP_RD_S))
    store = drive.commit(drive.request(0, spec.OP_WR, data=5))
    expect(store.waiting_on == (0, 1), "WR waits for both sharers")
    drive.model.host_release(1, first.line, "clean")
    expect(store.waiting_on == (0,), "WR still waits for its own host")
    drive.model.host_release(0, first.line, "clean")
    expect(store.expect is not None and drive.model.read_line(first.line)[0] == 5, "WR after both sharers")

    # The answer for an S copy that the host's own upgrade already replaced changes nothing
    drive = _Driver()
    shared = drive.commit(drive.request(0, spec.OP_RD_S))
    drive.commit(drive.request(0, spec.OP_RD_E))
    drive.model.host_release(0, shared.line, "clean", grant=shared)
    reader = drive.commit(drive.request(1, spec.OP_RD))
    expect(reader.waiting_on == (0,), "the upgraded owner must still be snooped")

    # A writeback from a host with a quarantined tag for the line is discarded
    drive = _Driver()
    grant = drive.commit(drive.request(0, spec.OP_RD_E))
    drive.model.snoop_timed_out(0, 9, line=grant.line)
    writeback = drive.request(0, spec.OP_WR_EVICT, data=0x55)
    drive.model.host_release(0, grant.line, "writeback", 0x55, writeback, grant)
    drive.commit(writeback)
    expect(drive.model.read_line(grant.line)[0] == initial_line(grant.line), "stale writeback discarded")
    expect(
        any(entry.klass == spec.ELOG_STALE_WRITEBACK for entry in drive.model.expected_log),
        "stale writeback logged",
    )

    # A writeback of a copy granted exclusive after the timeout is kept
    drive = _Driver()
    old = drive.commit(drive.request(0, spec.OP_RD_E))
    drive.commit(drive.request(1, spec.OP_WR, data=5))
    drive.model.snoop_timed_out(0, 9, line=old.line)
    drive.model.host_release(0, old.line, "poison", grant=old)
    drive.commit(drive.request(1, spec.OP_WR, data=6))
    again = drive.commit(drive.request(0, spec.OP_RD_E))
    expect(again.expect.state == spec.GRANT_E and again.expect.data == 6, "RD_E granted again after the timeout")
    writeback = drive.request(0, spec.OP_WR_EVICT, data=0x66)
    drive.model.host_release(0, old.line, "writeback", 0x66, writeback, again)
    drive.commit(writeback)
    expect(drive.model.read_line(old.line) == (0x66, False), "writeback of the new copy kept")
    expect(not drive.model.expected_log, "writeback of the new copy not logged")

    # The same after an INV_SET timeout, where the grant ends the match for the whole set
    drive = _Driver()
    grant = drive.request(0, spec.OP_RD_E)
    set_index = grant.line % drive.model.filter_sets
    drive.model.snoop_timed_out(0, 10, set_index=set_index)
    drive.commit(grant)
    writeback = drive.request(0, spec.OP_WR_EVICT, data=0x77)
    drive.model.host_release(0, grant.line, "writeback", 0x77, writeback, grant)
    drive.commit(writeback)
    expect(drive.model.read_line(grant.line) == (0x77, False), "writeback of a line granted after INV_SET kept")
    other = grant.line + drive.model.filter_sets
    expect(not drive.model.is_quarantined(0, other), "other lines of the set no longer covered after the grant")
    drive.model.snoop_timed_out(0, 11, set_index=set_index)
    expect(drive.model.is_quarantined(0, other), "a new timeout covers the set again")

    # An uncached read from the exclusive holder is not snooped and sees memory
    drive = _Driver()
    grant = drive.commit(drive.request(0, spec.OP_RD_E))
    own = drive.commit(drive.request(0, spec.OP_RD))
    expect(own.expect is not None and own.expect.data == initial_line(grant.line), "own RD is not snooped")

    # A failing CAS on a modified line returns the host's data and leaves it in memory
    drive = _Driver()
    grant = drive.commit(drive.request(0, spec.OP_RD_E))
    dirty = 0xFEED
    cas = drive.commit(
        drive.request(1, spec.OP_ATOMIC, data=(1 << 128) - 1, amo_op=spec.AMO_CAS, amo_size=2)
    )
    drive.model.host_release(0, grant.line, "dirty", dirty)
    expect(cas.expect.data == dirty, "failing CAS returns the old value from the dirty line")
    expect(drive.model.read_line(grant.line) == (dirty, False), "dirty line reaches memory under a failing CAS")
    return problems


@pyuvm.test()
class test_model_rules(ModelOnlyTest):
    """The reference model follows the filter table and snoop rules on hand-made cases."""

    async def scenario(self, env):
        problems = check_model_rules()
        assert not problems, "; ".join(problems)


# RANDOM MIX
@pyuvm.test()
class test_coherent_random_mix(SnoopTest):
    """Cacheable reads, writebacks, evictions and silent writes mixed with RD, WR and atomics."""

    watchdog_cycles = 600_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(256))
        for agent in env.host:
            agent.config.snoop_delay = 0
            agent.config.snoop_delay_max = 40
        if env.two_hosts:
            generators = [
                traffic.CoherentTraffic(env, host, range(MIX_PRIVATE_LINES), range(MIX_SHARED_LINES))
                for host in (0, 1)
            ]
            count = MIX_MESSAGES_2H
        else:
            generators = [traffic.CoherentTraffic(env, 0, range(MIX_PRIVATE_LINES + MIX_SHARED_LINES))]
            count = MIX_MESSAGES_1H
        senders = [cocotb.start_soon(generator.run(count)) for generator in generators]
        for sender in senders:
            await sender
        await env.finish("coherent_random_mix")

        snoops = [snoop for agent in env.host for snoop in agent.snoops]
        dirty = sum(1 for snoop in snoops if snoop.answer == spec.RSP_I_DIRTY)
        for generator in generators:
            env.log.info("h%d: %s, %d silent writes", generator.host, generator.counts, generator.modified)
        env.log.info("%d snoops taken, %d answered dirty", len(snoops), dirty)
        if not snoops or not dirty:
            env.error(f"the mix took {len(snoops)} snoops with {dirty} dirty answers, so coherence went untested")
        env.check()


# TARGET
@pyuvm.test()
class test_atomic_on_held_line_latency(SnoopTest):
    """An atomic to a held line, with the host answering 200 cycles after each
    snoop, completes within 240 cycles of its acceptance."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for agent in env.host:
            agent.config.snoop_delay = spec.HELD_LINE_SNOOP_DELAY
        holder, requester = roles(env)
        latencies = []
        for round_index in range(HELD_LINE_ROUNDS):
            first = HELD_BASE + round_index * HELD_LINES_PER_ROUND
            indices = list(range(first, first + HELD_LINES_PER_ROUND))
            lines = await acquire(env, holder, indices, modify=False)
            for line in lines[::2]:
                env.host[holder].modify(line)
            atomics = []
            for position, index in enumerate(indices):
                # In 2H every other atomic comes from the holder itself
                host = holder if env.two_hosts and position % 2 else requester
                request = traffic.random_atomic(env, env.rng, host, index, shared=env.two_hosts)
                env.send(request)
                atomics.append(request)
            await answered(env, atomics)
            await env.wait_quiet()
            for request in atomics:
                if request.response_cycle >= 0:
                    latencies.append((request.response_cycle - request.accept_cycle, request))
        await env.finish("atomic_on_held_line_latency")

        snooped = sum(len(agent.snoops) for agent in env.host)
        if snooped < len(latencies):
            env.error(f"{len(latencies)} atomics to held lines caused only {snooped} snoops")
        if not latencies:
            env.error("no atomic on a held line was answered")
        else:
            worst, request = max(latencies, key=lambda item: item[0])
            env.log.info(
                "atomic on a held line: worst %d cycles (%s), mean %.1f over %d atomics, limit %d",
                worst, request.describe(), sum(item[0] for item in latencies) / len(latencies),
                len(latencies), spec.HELD_LINE_ATOMIC_LIMIT,
            )  # fmt: skip
            for latency, request in latencies:
                if latency > spec.HELD_LINE_ATOMIC_LIMIT:
                    env.error(f"{request.describe()} took {latency} cycles on a held line, limit {spec.HELD_LINE_ATOMIC_LIMIT}")
        env.check()


# CORNER CASES
@pyuvm.test()
class test_dirty_eviction_crossing_snoop(SnoopTest):
    """A WR_EVICT of a modified line meets the snoop of that line: sent just
    ahead of the answer, or a few cycles after the request that snoops it, or
    racing a recall of the line from a full filter set."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        holder, requester = roles(env)
        agent = env.host[holder]
        agent.config.snoop_delay = 16

        if env.two_hosts:
            indices = list(range(CROSS_BASE, CROSS_BASE + CROSSING_LINES))
            lines = await acquire(env, holder, indices)
            requests = []
            for position, (index, line) in enumerate(zip(indices, lines)):
                if position % 2:
                    agent.cross_next_snoop(line)
                kind = position % 3
                if kind == 0:
                    request = traffic.read(env, requester, index, shared=True)
                elif kind == 1:
                    request = traffic.write(env, requester, index, env.rng.getrandbits(spec.LINE_BITS), shared=True)
                else:
                    request = traffic.random_atomic(env, env.rng, requester, index, shared=True)
                env.send(request)
                requests.append(request)
                if not position % 2:
                    await ClockCycles(dut.clk, position * 3)
                    requests.append(agent.evict(line))
            await answered(env, requests)
            await env.wait_quiet()

        # Recalls: one line more than the filter has ways, all in one set
        for set_round in range(RECALL_SETS):
            first = RECALL_BASE + set_round
            indices = [first + way * env.filter_sets for way in range(spec.FILTER_WAYS)]
            lines = await acquire(env, holder, indices)
            extra = first + spec.FILTER_WAYS * env.filter_sets
            for line in lines:
                agent.cross_next_snoop(line)
            request = agent.read_exclusive(address(env, holder, extra))
            if set_round:
                # Writebacks of the whole set race the recall
                await ClockCycles(dut.clk, 4 * set_round)
                for line in lines:
                    agent.evict(line)
            await answered(env, [request])
            await env.wait_quiet()
            for line in lines:
                agent.cross_plan.discard(line)
        crossed = sum(1 for snoop in agent.snoops if snoop.crossed)
        await env.finish("dirty_eviction_crossing_snoop")
        env.log.info("%d snoops answered behind a crossing writeback", crossed)
        if not crossed:
            env.error("no writeback crossed a snoop")
        env.check()


@pyuvm.test()
class test_late_snoop_response(SnoopTest):
    """An INV answered after its timeout: the waiter gets poison, the line is
    written poisoned, and the late answer is discarded and logged."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(SHORT_TIMEOUT)
        await env.registers.write(spec.REG_IRQ_ENABLE, spec.IRQ_SNOOP_TIMEOUT)
        holder, requester = roles(env)
        indices = list(range(LATE_BASE, LATE_BASE + CORNER_LINES))
        lines = await acquire(env, holder, indices)
        for line in lines:
            env.host[holder].silence(line, late_after=SHORT_TIMEOUT + LATE_MARGIN)
        waiters = []
        for position, index in enumerate(indices):
            if position % 2 and env.two_hosts:
                request = traffic.read(env, requester, index, shared=True)
            else:
                request = traffic.random_atomic(env, env.rng, requester, index, shared=env.two_hosts)
            env.send(request)
            waiters.append(request)
        await answered(env, waiters)
        await settled(env)
        for line in lines:
            if not env.store.read(line)[1]:
                env.error(f"line {line:#x} is not poisoned in memory after its snoop timed out")
        await check_irq_snoop_timeout(env)

        # A full-line write clears the poison, and the line is good again
        for index in indices:
            env.send(traffic.write(env, requester, index, env.rng.getrandbits(spec.LINE_BITS), shared=env.two_hosts))
        await env.wait_quiet()
        await acquire(env, holder, indices)
        for index in indices:
            env.send(traffic.read(env, requester, index, shared=env.two_hosts))
        await env.finish("late_snoop_response")


@pyuvm.test()
class test_silent_snoop_poisons_waiter(SnoopTest):
    """An INV never answered returns poison to its waiter, poisons the line in
    memory, logs the timeout and sets IRQ_STATUS.SNOOP_TIMEOUT."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(SHORT_TIMEOUT)
        await env.registers.write(spec.REG_IRQ_ENABLE, spec.IRQ_SNOOP_TIMEOUT)
        holder, requester = roles(env)
        indices = list(range(SILENT_BASE, SILENT_BASE + CORNER_LINES))
        lines = await acquire(env, holder, indices)
        for line in lines[1::2]:
            # Silent on a clean line too, because the block cannot tell
            env.host[holder].silence(line)
        for line in lines[::2]:
            env.host[holder].silence(line)
            env.host[holder].modify(line)
        waiters = []
        for position, index in enumerate(indices):
            if position % 2 and env.two_hosts:
                request = traffic.read(env, requester, index, shared=True)
            else:
                request = traffic.random_atomic(env, env.rng, requester, index, shared=env.two_hosts)
            env.send(request)
            waiters.append(request)
        await answered(env, waiters)
        for request in waiters:
            latency = request.response_cycle - request.accept_cycle
            if request.response_cycle >= 0 and latency < SHORT_TIMEOUT:
                env.error(f"{request.describe()} answered after {latency} cycles, before its snoop could time out")
        await settled(env)
        for line in lines:
            if not env.store.read(line)[1]:
                env.error(f"line {line:#x} is not poisoned in memory after its snoop timed out")
        await check_irq_snoop_timeout(env)

        # A read sees the poisoned line, and a write repairs it
        for index in indices:
            env.send(traffic.read(env, requester, index, shared=env.two_hosts))
        await env.wait_quiet()
        for index in indices:
            env.send(traffic.write(env, requester, index, env.rng.getrandbits(spec.LINE_BITS), shared=env.two_hosts))
        await env.wait_quiet()
        await acquire(env, holder, indices)
        await env.finish("silent_snoop_poisons_waiter")


@pyuvm.test()
class test_atomic_read_poison_on_held_line(SnoopTest):
    """An atomic that snoops a clean holder and then reads poison from memory
    returns poison with data 0 and writes nothing."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        env.require_commit_monitor()
        holder, requester = roles(env)
        for position in range(CORNER_LINES):
            index = POISON_BASE + position
            exclusive = position % 2 == 0
            (line,) = await acquire(env, holder, [index], exclusive=exclusive, modify=False)
            env.memory[spec.mem_channel(line)].arm_read_fault(line, "poison")
            env.model.arm_read_fault(line, "poison")
            before = memory_writes(env)
            request = traffic.random_atomic(env, env.rng, requester, index, shared=env.two_hosts)
            env.send(request)
            await answered(env, [request])
            await settled(env)
            if memory_writes(env) != before:
                env.error(f"{request.describe()} read poison and still wrote memory")
            if env.host[holder].state(line) != STATE_I:
                env.error(f"h{holder} still holds line {line:#x} after an atomic snooped it")
            env.send(traffic.read(env, requester, index, shared=env.two_hosts))
            await env.wait_quiet()
        await env.finish("atomic_read_poison_on_held_line")


@pyuvm.test()
class test_cas128_fail_on_modified_line(SnoopTest):
    """A failing 128-bit CAS on a line a host modified still leaves the host's
    line in memory, with a same-line add queued behind it in 2H."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        env.require_commit_monitor()
        holder, requester = roles(env)
        for position in range(CORNER_LINES):
            index = CAS_BASE + position
            (line,) = await acquire(env, holder, [index], modify=False)
            dirty = env.rng.getrandbits(spec.LINE_BITS)
            env.host[holder].modify(line, dirty)
            offset = 16 * (position % 4)
            current = (dirty >> (8 * offset)) & ((1 << 128) - 1)
            compare = current ^ (1 << env.rng.randrange(128))
            cas = traffic.atomic(env, requester, index, spec.AMO_CAS, 2, offset, env.rng.getrandbits(128), compare,
                                 shared=env.two_hosts)  # fmt: skip
            env.send(cas)
            requests = [cas]
            if env.two_hosts:
                add = traffic.atomic(env, holder, index, spec.AMO_ADD, 1, 8 * position, 1, shared=True)
                env.send(add)
                requests.append(add)
            await answered(env, requests)
            await settled(env)
            if env.store.read(line) != tuple(env.model.read_line(line)):
                env.error(f"line {line:#x} in memory differs from the model after a failing CAS on the modified line")
            if len(requests) == 1 and env.store.read(line) != (dirty, False):
                env.error(f"line {line:#x} lost the host's modified data under a failing CAS")
        await env.finish("cas128_fail_on_modified_line")


@pyuvm.test()
class test_uncached_read_of_modified_line(SnoopTest):
    """An RD of a line another host modified returns the host's data and writes
    it to memory. The holder's own RD is not snooped and returns memory."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        env.require_commit_monitor()
        holder, requester = roles(env)
        for position in range(CORNER_LINES):
            index = READ_BASE + position
            (line,) = await acquire(env, holder, [index], modify=False)
            old = env.store.read(line)
            dirty = env.rng.getrandbits(spec.LINE_BITS)
            env.host[holder].modify(line, dirty)
            snoops = len(env.host[holder].snoops)
            request = traffic.read(env, requester, index, shared=env.two_hosts)
            env.send(request)
            await answered(env, [request])
            await settled(env)
            if env.two_hosts:
                if env.store.read(line) != (dirty, False):
                    env.error(f"line {line:#x} in memory is not the modified line after an RD recalled it")
                if env.host[holder].state(line) != STATE_I:
                    env.error(f"h{holder} still holds line {line:#x} after another host's RD")
            else:
                if len(env.host[holder].snoops) != snoops:
                    env.error(f"the holder's own RD of line {line:#x} snooped it")
                if env.store.read(line) != old or env.host[holder].state(line) != STATE_M:
                    env.error(f"the holder's own RD of line {line:#x} changed memory or the host's copy")
        await env.finish("uncached_read_of_modified_line")
