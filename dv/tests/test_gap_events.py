import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.accel_agent import (
    ATOP_ADD, ATOP_CLR, ATOP_EOR, ATOP_SET, ATOP_SMIN, ATOP_UMAX, LINE_BYTES, POISON_ALL, AccelEnv,
    AccelTraffic,
)  # fmt: skip
from env.env import DcohEnv
from env.uvm_env import DcohBaseTest
from model import spec

BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"

# Window line indices of host 0, which window 0 maps onto the same DPA lines
POISONED_LINES = range(0x100, 0x106)
CLEAN_BASE = 0x140
ACCEL_POISONED_LINES = range(0x1100, 0x1106)
ACCEL_CLEAN_BASE = 0x1140

MIX_LINES = range(0x180, 0x188)
MIX_REQUESTS = 480
MIX_OUTSTANDING = 8
# Poisoned writes and atomics on poisoned lines each log an entry, and the
# drain pops one in about 15 cycles, so the mix is paced to keep the log from
# filling.
MIX_GAP = range(4, 24)
MIX_BURST_CHANCE = 0.1
MIX_WEIGHTS = {"atomic": 8, "write": 2, "poisoned_write": 2, "read": 1, "poisoned_operand": 1}

NEVER_EQUAL = (1 << 128) - 1


# HELPERS
def for_builds(*builds):
    # Kept here rather than imported, because pyuvm adds the test to the
    # module that calls the decorator.
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


def dpa_line(env, host, index, shared=False):
    return env.model.windows.translate(host, env.host_address(host, index, shared=shared)) >> 6


def memory_writes(env):
    return sum(channel.write_count for channel in env.memory)


def record_responses(env):
    """Keeps the fields of every host response by host and tag."""
    seen = {}
    forward = env.on_response

    def on_response(host, channel, fields, cycle):
        seen[(host, fields["tag"])] = (channel, dict(fields))
        forward(host, channel, fields, cycle)

    env.on_response = on_response
    return seen


async def settle(env):
    await env.wait_quiet()
    await ClockCycles(env.dut.clk, 32)
    await env.wait_quiet()


async def clear_events(env):
    """Clears the counters while the block is quiet; returns the model's
    atomic counts at that point."""
    await settle(env)
    await env.registers.write(spec.REG_EVENT_CLEAR, 1)
    if isinstance(env, AccelEnv):
        # Event 1 restarts with the clear, and the agent compares it with its commits at the end
        env.accel.commits = 0
    return env.model.atomics_executed, env.model.atomics_poisoned


async def check_atomic_event(env, since, what, want=None):
    """Reads event 2 once traffic is quiet. It must equal `want` where the
    test knows the number, which the model must agree with, and otherwise
    the atomics that the model executed since the clear."""
    await settle(env)
    counted = await env.registers.read(spec.event_reg(spec.EVENT_ATOMIC))
    executed = env.model.atomics_executed - since[0]
    poisoned = env.model.atomics_poisoned - since[1]
    env.log.info("%s: EVENT_COUNT_2 reads %d, model executed %d and refused %d on poisoned lines",
                 what, counted, executed, poisoned)  # fmt: skip
    if want is not None and executed != want:
        env.error(f"{what}: the model executed {executed} atomics, the test expects {want}")
    expected = executed if want is None else want
    if counted != expected:
        env.error(f"{what}: EVENT_COUNT_2 reads {counted}, expected {expected} "
                  f"({poisoned} atomics met a poisoned line)")  # fmt: skip
    return counted, executed, poisoned


def check_poisoned_drs(env, responses, requests, what):
    for req in requests:
        if req.expect is None or not req.expect.poison:
            env.error(f"{what}: the model did not see {req.describe()} meet a poisoned line")
        answer = responses.get((req.host, req.tag))
        if answer is None:
            env.error(f"{what}: {req.describe()} got no response")
            continue
        channel, fields = answer
        if channel != "drs" or fields["poison"] != 1 or fields["data"] != 0:
            env.error(f"{what}: {req.describe()} answered {channel} {fields}, expected DRS with poison 1 and data 0")


def check_clean_drs(env, responses, requests, what):
    for req in requests:
        answer = responses.get((req.host, req.tag))
        if answer is None:
            env.error(f"{what}: {req.describe()} got no response")
            continue
        channel, fields = answer
        if channel != "drs" or fields["poison"] != 0:
            env.error(f"{what}: {req.describe()} answered {channel} {fields}, expected DRS without poison")


def send_clean_atomics(env, host, base):
    """Sends atomics of every op and of each size to clean lines from `base`,
    with failing CASes among them, and returns them. Every one executes."""
    line_value = {}

    def old(index, offset, width):
        if index not in line_value:
            line_value[index] = env.model.read_line(dpa_line(env, host, index))[0]
        return (line_value[index] >> (8 * offset)) & ((1 << width) - 1)

    plan = [
        (spec.AMO_ADD, 1, 0, 3),
        (spec.AMO_SWAP, 0, 4, 0x1234),
        (spec.AMO_AND, 1, 8, 0xFF00FF00FF00FF00),
        (spec.AMO_OR, 0, 12, 0x80000001),
        (spec.AMO_XOR, 1, 16, 0x5A5A),
        (spec.AMO_SMIN, 0, 20, 0x80000000),
        (spec.AMO_SMAX, 1, 24, 0x7FFFFFFFFFFFFFFF),
        (spec.AMO_UMIN, 0, 28, 0),
        (spec.AMO_UMAX, 1, 32, (1 << 64) - 1),
    ]
    requests = []

    def send(req):
        # Sent one by one, because a free tag is only taken once it is sent
        env.send(req)
        requests.append(req)

    for index, (op, size, offset, operand) in enumerate(plan):
        send(traffic.atomic(env, host, base + index, op, size, offset, operand))

    # CAS that match and CAS that fail, at each size
    cas = [(0, 8, True), (0, 12, False), (1, 16, True), (1, 24, False), (2, 32, True), (2, 48, False)]
    for index, (size, offset, match) in enumerate(cas):
        line = base + len(plan) + index
        width = spec.AMO_SIZE_BITS[size]
        value = old(line, offset, width)
        compare = value if match else value ^ 1
        send(traffic.atomic(env, host, line, spec.AMO_CAS, size, offset, 0x77, compare))

    # A same-line chain through the forwarding path
    chain = base + len(plan) + len(cas)
    compare = old(chain, 24, 64) ^ 1
    for offset in (0, 8, 0, 16):
        send(traffic.atomic(env, host, chain, spec.AMO_ADD, 1, offset, offset + 1))
    send(traffic.atomic(env, host, chain, spec.AMO_CAS, 1, 24, 5, compare))
    return requests


# HOST ATOMICS
@pyuvm.test()
class test_atomic_event_skips_poisoned_lines(DcohBaseTest):
    """Host atomics on lines written poisoned execute nothing and are not
    counted by event 2, and atomics on clean lines are counted exactly."""

    watchdog_cycles = 80_000

    async def scenario(self, env):
        env.require_commit_monitor()
        responses = record_responses(env)

        # LINES WRITTEN POISONED
        writes = []
        for index in POISONED_LINES:
            writes.append(traffic.write(env, 0, index, env.rng.getrandbits(spec.LINE_BITS), poison=True))
            env.send(writes[-1])
        await settle(env)
        await env.drain_log()
        for req in writes:
            channel, fields = responses.get((0, req.tag), (None, {}))
            if channel != "ndr" or fields.get("opcode") != spec.NDR_ERR or fields.get("err_code") != spec.ERR_POISON:
                env.error(f"{req.describe()} with poison answered {channel} {fields}, expected ERR(Poison)")
        for index in POISONED_LINES:
            line = dpa_line(env, 0, index)
            if not env.store.read(line)[1]:
                env.error(f"line {line:#x} is not stored poisoned after a poisoned WR")

        # ONE ADD ON EACH POISONED LINE
        since = await clear_events(env)
        before = memory_writes(env)
        atomics = []
        for index in POISONED_LINES:
            atomics.append(traffic.atomic(env, 0, index, spec.AMO_ADD, 1, 0, 1))
            env.send(atomics[-1])
        await check_atomic_event(env, since, "adds on poisoned lines", want=0)
        check_poisoned_drs(env, responses, atomics, "adds on poisoned lines")
        if memory_writes(env) != before:
            env.error(f"atomics on poisoned lines made {memory_writes(env) - before} memory writes")
        await env.drain_log()

        # SAME-LINE CHAINS ON POISONED LINES
        since = await clear_events(env)
        before = memory_writes(env)
        chained = []
        for index in POISONED_LINES[:2]:
            for op, size, offset in ((spec.AMO_ADD, 1, 8), (spec.AMO_SWAP, 0, 4), (spec.AMO_CAS, 2, 16), (spec.AMO_UMAX, 1, 0)):
                chained.append(traffic.atomic(env, 0, index, op, size, offset, 9, 0))
                env.send(chained[-1])
        await check_atomic_event(env, since, "chains on poisoned lines", want=0)
        check_poisoned_drs(env, responses, chained, "chains on poisoned lines")
        if memory_writes(env) != before:
            env.error(f"chains on poisoned lines made {memory_writes(env) - before} memory writes")
        await env.drain_log()

        # CLEAN LINES, TWO OF THEM ONCE POISONED
        rewritten = list(POISONED_LINES[-2:])
        for index in list(range(CLEAN_BASE, CLEAN_BASE + 16)) + rewritten:
            env.send(traffic.write(env, 0, index, env.rng.getrandbits(spec.LINE_BITS)))
        await settle(env)
        since = await clear_events(env)
        atomics = send_clean_atomics(env, 0, CLEAN_BASE)
        for index in rewritten:
            atomics.append(traffic.atomic(env, 0, index, spec.AMO_ADD, 1, 0, 1))
            env.send(atomics[-1])
        await check_atomic_event(env, since, "atomics on clean lines", want=len(atomics))
        check_clean_drs(env, responses, atomics, "atomics on clean lines")
        await env.finish("atomic_event_skips_poisoned_lines")


# ACCELERATOR ATOMICS
def accel_clean_atomics(env, base):
    """Accelerator atomics of each kind on clean lines from `base`, with
    failing compares among them. Every one of them executes."""
    agent = env.accel

    def old(line, offset, width):
        return (env.model.read_line(line)[0] >> (8 * offset)) & ((1 << width) - 1)

    def at(line, offset):
        return line * LINE_BYTES + offset

    sent = [
        agent.atomic("load", at(base, 8), 5, op=ATOP_ADD),
        agent.atomic("load", at(base + 1, 4), 0x80000000, op=ATOP_SMIN, size=2),
        agent.atomic("store", at(base + 2, 16), 0xF0F0, op=ATOP_EOR),
        agent.atomic("store", at(base + 3, 12), 0xFF, op=ATOP_CLR, size=2),
        agent.atomic("load", at(base + 4, 0), 1 << 40, op=ATOP_SET),
        agent.atomic("load", at(base + 5, 24), (1 << 64) - 1, op=ATOP_UMAX),
        agent.atomic("swap", at(base + 6, 4), 0x1234, size=2),
        agent.atomic("swap", at(base + 7, 32), 0x5678),
        agent.atomic("compare", at(base + 8, 8), 7, old(base + 8, 8, 32), size=3),
        agent.atomic("compare", at(base + 9, 16), 7, old(base + 9, 16, 64) ^ 1, size=4),
        agent.atomic("compare", at(base + 10, 32), 7, old(base + 10, 32, 128), size=5),
        agent.atomic("compare", at(base + 11, 0), 7, old(base + 11, 0, 128) ^ NEVER_EQUAL, size=5),
    ]
    return sent


@for_builds("1h")
class test_accelerator_atomic_event_skips_poisoned_lines(DcohBaseTest):
    """Accelerator atomics on lines written with WPOISON execute nothing and
    are not counted by event 2, and its atomics on clean lines are counted
    exactly."""

    bench_class = AccelEnv
    watchdog_cycles = 80_000

    async def scenario(self, env):
        env.require_commit_monitor()
        agent = env.accel

        # LINES WRITTEN POISONED
        writes = [
            agent.write(line * LINE_BYTES, [env.rng.getrandbits(spec.LINE_BITS)], poison=[POISON_ALL])
            for line in ACCEL_POISONED_LINES
        ]
        await agent.wait(writes)
        await settle(env)
        await env.drain_log()
        for line in ACCEL_POISONED_LINES:
            if not env.store.read(line)[1]:
                env.error(f"line {line:#x} is not stored poisoned after a write with WPOISON")

        # ONE ATOMIC OF EACH KIND ON EACH POISONED LINE
        since = await clear_events(env)
        before = memory_writes(env)
        lines = list(ACCEL_POISONED_LINES)
        atomics = [
            agent.atomic("load", lines[0] * LINE_BYTES, 1, op=ATOP_ADD),
            agent.atomic("store", lines[1] * LINE_BYTES + 8, 1, op=ATOP_ADD),
            agent.atomic("swap", lines[2] * LINE_BYTES + 4, 1, size=2),
            agent.atomic("compare", lines[3] * LINE_BYTES + 16, 1, 0, size=4),
            agent.atomic("load", lines[4] * LINE_BYTES + 32, 1, op=ATOP_UMAX),
            agent.atomic("store", lines[5] * LINE_BYTES + 4, 1, op=ATOP_SET, size=2),
        ]
        await agent.wait(atomics)
        await check_atomic_event(env, since, "accelerator atomics on poisoned lines", want=0)
        for transfer in atomics:
            req = transfer.lines[0].model if transfer.lines else None
            if req is None or req.expect is None or not req.expect.poison:
                env.error(f"the model did not see {transfer.describe()} meet a poisoned line")
        if memory_writes(env) != before:
            env.error(f"accelerator atomics on poisoned lines made {memory_writes(env) - before} memory writes")
        await env.drain_log()

        # CLEAN LINES, TWO OF THEM ONCE POISONED
        rewritten = lines[-2:]
        clean = [
            agent.write(ACCEL_CLEAN_BASE * LINE_BYTES, [env.rng.getrandbits(spec.LINE_BITS) for _ in range(12)]),
            agent.write(rewritten[0] * LINE_BYTES, [env.rng.getrandbits(spec.LINE_BITS) for _ in range(2)]),
        ]
        await agent.wait(clean)
        since = await clear_events(env)
        atomics = accel_clean_atomics(env, ACCEL_CLEAN_BASE)
        atomics += [
            agent.atomic("load", rewritten[0] * LINE_BYTES, 1, op=ATOP_ADD),
            agent.atomic("store", rewritten[1] * LINE_BYTES + 8, 1, op=ATOP_ADD),
        ]
        await agent.wait(atomics)
        await check_atomic_event(env, since, "accelerator atomics on clean lines", want=len(atomics))
        await env.finish("accelerator_atomic_event_skips_poisoned_lines")


# RANDOM MIX
class MixedSources:
    """Random atomics, clean and poisoned writes and reads from every source
    of the build over a few lines that all of them reach."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.shared = env.two_hosts
        self.sources = list(range(env.hosts)) + (["accel"] if isinstance(env, AccelEnv) else [])
        if isinstance(env, AccelEnv):
            self.accel_traffic = AccelTraffic(env, [dpa_line(env, 0, index) for index in MIX_LINES])
        self.sent = {kind: 0 for kind in MIX_WEIGHTS}

    def room(self, source):
        env = self.env
        if source == "accel":
            return env.accel.outstanding() < MIX_OUTSTANDING
        agent = env.host[source]
        return len(agent.outstanding) < MIX_OUTSTANDING and len(agent.queues["rwd"]) + len(agent.queues["req"]) < 4

    def send(self, source, kind):
        env = self.env
        rng = self.rng
        index = rng.choice(MIX_LINES)
        if source == "accel":
            return self.send_accel(kind, dpa_line(env, 0, index))
        data = rng.getrandbits(spec.LINE_BITS)
        if kind == "read":
            req = traffic.read(env, source, index, self.shared)
        elif kind in ("write", "poisoned_write"):
            req = traffic.write(env, source, index, data, poison=kind == "poisoned_write", shared=self.shared)
        else:
            req = traffic.random_atomic(env, rng, source, index, self.shared, read_back=self.model_value(source))
            req.poison = kind == "poisoned_operand"
        env.send(req)
        return True

    def send_accel(self, kind, line):
        agent = self.env.accel
        ident = agent.pick_id(atomic=kind in ("atomic", "poisoned_operand"))
        if ident is None:
            return False
        data = [self.rng.getrandbits(spec.LINE_BITS)]
        if kind == "read":
            agent.read(line * LINE_BYTES, 1, ident)
        elif kind in ("write", "poisoned_write"):
            agent.write(line * LINE_BYTES, data, ident, poison=[POISON_ALL if kind == "poisoned_write" else 0])
        elif kind == "atomic":
            self.accel_traffic.atomic(line, ident)
        else:
            agent.atomic("load", line * LINE_BYTES, 1, op=ATOP_ADD, ident=ident, poison=0x01)
        return True

    def model_value(self, host):
        env = self.env

        def value(index):
            return env.model.read_line(dpa_line(env, host, index, self.shared))[0]

        return value

    async def run(self, count):
        clock = self.env.dut.clk
        kinds = list(MIX_WEIGHTS)
        weights = [MIX_WEIGHTS[kind] for kind in kinds]
        sent = 0
        while sent < count:
            source = self.rng.choice(self.sources)
            kind = self.rng.choices(kinds, weights)[0]
            while not self.room(source):
                await RisingEdge(clock)
            if not self.send(source, kind):
                await RisingEdge(clock)
                continue
            self.sent[kind] += 1
            sent += 1
            if self.rng.random() >= MIX_BURST_CHANCE:
                await ClockCycles(clock, self.rng.choice(MIX_GAP))


@pyuvm.test()
class test_atomic_event_in_mixed_traffic(DcohBaseTest):
    """Random atomics of every source on eight lines that poisoned writes
    keep poisoning and clean writes keep clearing. Event 2 must equal the
    atomics that the model executed on clean lines."""

    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    watchdog_cycles = 120_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(16))
        since = await clear_events(env)
        mix = MixedSources(env)
        await mix.run(MIX_REQUESTS)
        _, executed, poisoned = await check_atomic_event(env, since, "mixed traffic")
        env.log.info("mixed traffic sent %s from sources %s", mix.sent, mix.sources)
        if executed == 0 or poisoned == 0:
            env.error(f"the mix executed {executed} atomics and refused {poisoned} on poisoned lines, "
                      "so it did not test both")  # fmt: skip
        await env.finish("atomic_event_in_mixed_traffic")
