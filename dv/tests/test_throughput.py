import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec

WINDOW = 8192
WARMUP = 1024
READ_WRITE_TARGET = 0.9
RANDOM_ATOMIC_LIMIT = 0.98
SAME_LINE_ATOMIC_LIMIT = 0.49


async def feed(env, host, make, stop):
    """Keep the host's queues topped up so that it can send every cycle."""
    agent = env.host[host]
    while not stop():
        while len(agent.queues["req"]) + len(agent.queues["rwd"]) < 8 and len(agent.outstanding) < 900:
            env.send(make())
        await RisingEdge(env.dut.clk)


async def measure(env, hosts, count_drs=False):
    """Messages accepted per cycle on each host over the window."""
    await ClockCycles(env.dut.clk, WARMUP)
    start = [sum(env.host[h].accepted[ch] for ch in ("req", "rwd")) for h in hosts]
    responses = [env.host[h].received["drs"] for h in hosts]
    await ClockCycles(env.dut.clk, WINDOW)
    accepted = [sum(env.host[h].accepted[ch] for ch in ("req", "rwd")) - s for h, s in zip(hosts, start)]
    completed = [env.host[h].received["drs"] - r for h, r in zip(hosts, responses)]
    return [a / WINDOW for a in accepted], [c / WINDOW for c in completed]


def conflict_free_lines(env, host, count):
    """Distinct lines spread over both channels and many IDs."""
    return env.rng.sample(range(64 * 16384), count)


async def read_write_mix(env, hosts):
    stop = {"done": False}
    pools = {h: conflict_free_lines(env, h, 8192) for h in hosts}
    cursor = {h: 0 for h in hosts}

    def maker(h):
        def make():
            line = pools[h][cursor[h] % len(pools[h])]
            cursor[h] += 1
            if env.rng.random() < 0.5:
                return traffic.read(env, h, line)
            return traffic.write(env, h, line, env.rng.getrandbits(spec.LINE_BITS))

        return make

    for h in hosts:
        cocotb.start_soon(feed(env, h, maker(h), lambda: stop["done"]))
    rates, _ = await measure(env, hosts)
    stop["done"] = True
    return rates


@pyuvm.test()
class test_read_write_mix_rate(DcohBaseTest):

    watchdog_cycles = 60_000

    async def scenario(self, env):
        env.require_commit_monitor()
        hosts = list(range(env.hosts))
        rates = await read_write_mix(env, hosts)
        for h, rate in zip(hosts, rates):
            env.log.info("read/write mix: host %d accepted %.3f messages per cycle", h, rate)
            if rate < READ_WRITE_TARGET:
                env.error(f"host {h} read/write mix ran at {rate:.3f} messages per cycle, target {READ_WRITE_TARGET}")
        await env.finish("read_write_mix_rate")


@pyuvm.test()
class test_random_line_atomic_rate(DcohBaseTest):

    watchdog_cycles = 60_000

    async def scenario(self, env):
        env.require_commit_monitor()
        stop = {"done": False}
        lines = conflict_free_lines(env, 0, 8192)
        cursor = {"next": 0}

        def make():
            line = lines[cursor["next"] % len(lines)]
            cursor["next"] += 1
            return traffic.random_atomic(env, env.rng, 0, line)

        cocotb.start_soon(feed(env, 0, make, lambda: stop["done"]))
        rates, completed = await measure(env, [0])
        stop["done"] = True
        env.log.info("random-line atomics: %.3f accepted and %.3f completed per cycle", rates[0], completed[0])
        if rates[0] < RANDOM_ATOMIC_LIMIT:
            env.error(f"random-line atomics ran at {rates[0]:.3f} per cycle, limit {RANDOM_ATOMIC_LIMIT}")
        await env.finish("random_line_atomic_rate")


@pyuvm.test()
class test_same_line_atomic_rate(DcohBaseTest):

    watchdog_cycles = 60_000

    async def scenario(self, env):
        env.require_commit_monitor()
        stop = {"done": False}

        def make():
            return traffic.atomic(env, 0, 7, spec.AMO_ADD, 1, 0, 1)

        cocotb.start_soon(feed(env, 0, make, lambda: stop["done"]))
        rates, completed = await measure(env, [0])
        stop["done"] = True
        env.log.info("same-line atomics: %.3f accepted and %.3f completed per cycle", rates[0], completed[0])
        if rates[0] < SAME_LINE_ATOMIC_LIMIT:
            env.error(f"same-line atomics ran at {rates[0]:.3f} per cycle, limit {SAME_LINE_ATOMIC_LIMIT}")
        await env.finish("same_line_atomic_rate")
