import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec


def lines_sharing_an_id(env, count):
    """Window line indices whose DPA lines use one AXI ID on one channel."""
    first = env.model.windows.translate(0, env.host_address(0, 0)) >> 6
    target = (spec.mem_id(first), spec.mem_channel(first))
    found = []
    index = 0
    while len(found) < count:
        line = env.model.windows.translate(0, env.host_address(0, index)) >> 6
        if (spec.mem_id(line), spec.mem_channel(line)) == target:
            found.append(index)
        index += 1
    return found


@pyuvm.test()
class test_b_ahead_of_r_on_shared_ids(DcohBaseTest):
    """Reads and writes on one AXI ID with B returning well before R."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for channel in env.memory:
            channel.config.write_latency = 4
            channel.config.read_latency = 60
            channel.config.jitter = 16
        lines = lines_sharing_an_id(env, 16)
        generator = traffic.RandomTraffic(env, 0, lines, mix=(1, 1, 1))
        await generator.run(3000)
        await env.finish("b_ahead_of_r_on_shared_ids")


@pyuvm.test()
class test_same_line_against_retirement(DcohBaseTest):
    """Back-to-back same-line requests timed to meet the retirement of the only entry on the line."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        for gap in range(0, 120, 1):
            line = 500 + gap
            env.send(traffic.read(env, 0, line))
            await ClockCycles(dut.clk, gap)
            env.send(traffic.write(env, 0, line, env.rng.getrandbits(spec.LINE_BITS)))
            env.send(traffic.read(env, 0, line))
            if gap % 16 == 15:
                await env.wait_quiet()
        await env.finish("same_line_against_retirement")


@pyuvm.test()
class test_read_after_write_with_b_outstanding(DcohBaseTest):
    """A read allocated after an atomic answered, while the atomic's write response is held."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        env.scoreboard.bound_extra = 4000
        for index in range(8):
            line = 700 + index
            for channel in env.memory:
                channel.config.stall_b_until = env.cycle + 1500
            add = traffic.atomic(env, 0, line, spec.AMO_ADD, 1, 0, index + 1)
            env.send(add)
            while (0, add.tag) in env.scoreboard.pending or add.accept_cycle < 0:
                await RisingEdge(dut.clk)
            env.send(traffic.read(env, 0, line))
            await env.wait_quiet()
        await env.finish("read_after_write_with_b_outstanding")
