import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec

MIX_LINES = 64
MIX_OPERATIONS = 20_000


@pyuvm.test()
class test_atomic_random_mix(DcohBaseTest):
    """Every op and size over 64 lines, checked in commit order."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(1024))
        lines = range(MIX_LINES)
        generator = traffic.RandomTraffic(env, 0, lines, mix=(0, 0, 1))
        await generator.run(MIX_OPERATIONS)
        await env.finish("atomic_random_mix")


@pyuvm.test()
class test_atomic_edge_values(DcohBaseTest):
    """Each op and size at the sign and carry edges, one line each."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        env.require_commit_monitor()
        line = 0
        for op in spec.AMO_OPS:
            sizes = (0, 1, 2) if op == spec.AMO_CAS else (0, 1)
            for size in sizes:
                width = spec.AMO_SIZE_BITS[size]
                top = 1 << (width - 1)
                edges = [(top - 1, 1), (top, top - 1), ((1 << width) - 1, 1), (0, (1 << width) - 1)]
                for old, operand in edges:
                    offset = (line * (width // 8)) % 64
                    data = old << (8 * offset)
                    env.send(traffic.write(env, 0, line, data))
                    compare = old if line % 2 else old ^ 1
                    env.send(traffic.atomic(env, 0, line, op, size, offset, operand, compare))
                    env.send(traffic.read(env, 0, line))
                    line += 1
            await env.wait_quiet()
        await env.finish("atomic_edge_values")


@pyuvm.test()
class test_cas128_fail_with_queued_adds(DcohBaseTest):
    """A failing 128-bit CAS while same-line adds wait behind it."""

    watchdog_cycles = 40_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for round_index in range(8):
            line = 3 + round_index
            env.send(traffic.write(env, 0, line, env.rng.getrandbits(spec.LINE_BITS)))
            await env.wait_quiet()
            env.send(traffic.atomic(env, 0, line, spec.AMO_CAS, 2, 16 * (round_index % 4), 0x55, compare=0x1))
            for offset in (0, 8, 16, 24, 32, 40):
                env.send(traffic.atomic(env, 0, line, spec.AMO_ADD, 1, offset, round_index + 1))
            env.send(traffic.read(env, 0, line))
            await env.wait_quiet()
        await env.finish("cas128_fail_with_queued_adds")


@pyuvm.test()
class test_same_line_atomic_chain(DcohBaseTest):
    """Long same-line chains that take the forwarding path, mixed ops and sizes."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for chain in range(16):
            line = 40 + chain % 4
            for _ in range(32):
                env.send(traffic.random_atomic(env, env.rng, 0, line))
            await ClockCycles(env.dut.clk, env.rng.randrange(1, 40))
        await env.finish("same_line_atomic_chain")
