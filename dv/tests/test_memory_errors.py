import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from env import traffic
from env.coverage import sample_memory_fault, sample_stress
from env.uvm_env import DcohBaseTest
from model import spec
from model.host_cache import STATE_I


def dpa_line(env, host, line):
    return env.model.windows.translate(host, env.host_address(host, line)) >> 6


def poison_in_memory(env, line_index):
    line = dpa_line(env, 0, line_index)
    data, _ = env.store.read(line)
    env.store.write(line, data, True)
    env.model.set_poison(line)
    return line


def arm_read(env, line, kind):
    env.memory[spec.mem_channel(line)].arm_read_fault(line, kind)
    env.model.arm_read_fault(line, kind)
    sample_memory_fault(kind)


def arm_write(env, line, kind):
    env.memory[spec.mem_channel(line)].arm_write_fault(line, kind)
    env.model.arm_write_fault(line, kind)
    sample_memory_fault(f"write_{kind}")


@pyuvm.test()
class test_read_poison(DcohBaseTest):
    """RUSER poison stored in memory reaches DRS and the log."""

    watchdog_cycles = 40_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for index in range(8):
            poison_in_memory(env, 100 + index)
            env.send(traffic.read(env, 0, 100 + index))
            await env.wait_quiet()
        await env.finish("read_poison")


@pyuvm.test()
class test_cacheable_read_of_poisoned_line(DcohBaseTest):
    """RD_S and RD_E of a line stored with poison get poisoned data with
    GrantI, so the host caches nothing."""

    coherent = True
    watchdog_cycles = 40_000

    async def scenario(self, env):
        env.require_commit_monitor()
        agent = env.host[0]
        for index, send in enumerate((agent.read_shared, agent.read_exclusive) * 4):
            line = poison_in_memory(env, 300 + index)
            request = send(env.host_address(0, 300 + index))
            if request is None:
                env.error(f"h0 could not send a cacheable read of line {line:#x}")
                continue
            await env.wait_quiet()
            if request.response_cycle < 0:
                env.error(f"{request.describe()} got no response")
            elif agent.state(line) != STATE_I:
                env.error(f"h0 holds line {line:#x} in {agent.state(line)} after a poisoned DRS, expected I")
        await env.finish("cacheable_read_of_poisoned_line")


@pyuvm.test()
class test_atomic_on_poisoned_line(DcohBaseTest):
    """An atomic whose read is poisoned returns poison and writes nothing."""

    watchdog_cycles = 40_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for index in range(8):
            line = poison_in_memory(env, 200 + index)
            writes_before = sum(channel.write_count for channel in env.memory)
            env.send(traffic.random_atomic(env, env.rng, 0, 200 + index))
            await env.wait_quiet()
            if sum(channel.write_count for channel in env.memory) != writes_before:
                env.error(f"atomic on poisoned line {line:#x} wrote memory")
        for index in range(4):
            line = dpa_line(env, 0, 220 + index)
            arm_read(env, line, "poison")
            writes_before = sum(channel.write_count for channel in env.memory)
            env.send(traffic.atomic(env, 0, 220 + index, spec.AMO_ADD, 1, 0, 1))
            await env.wait_quiet()
            if sum(channel.write_count for channel in env.memory) != writes_before:
                env.error(f"atomic on a poisoned read of line {line:#x} wrote memory")
        await env.finish("atomic_on_poisoned_line")


@pyuvm.test()
class test_write_poison_round_trip(DcohBaseTest):
    """Poisoned WR data is stored poisoned, read back poisoned and cleared by a good write."""

    watchdog_cycles = 40_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for index in range(4):
            line = 300 + index
            env.send(traffic.write(env, 0, line, env.rng.getrandbits(512), poison=True))
            await env.wait_quiet()
            env.send(traffic.read(env, 0, line))
            await env.wait_quiet()
            env.send(traffic.write(env, 0, line, env.rng.getrandbits(512)))
            await env.wait_quiet()
            env.send(traffic.read(env, 0, line))
            await env.wait_quiet()
        await env.finish("write_poison_round_trip")


@pyuvm.test()
class test_slverr_decerr(DcohBaseTest):
    """Read errors poison the DRS, write errors are logged and keep CMP."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        env.require_commit_monitor()
        for index, kind in enumerate(("slverr", "decerr", "slverr", "decerr")):
            line_index = 400 + index
            line = dpa_line(env, 0, line_index)
            arm_read(env, line, kind)
            env.send(traffic.read(env, 0, line_index))
            await env.wait_quiet()
            arm_read(env, line, kind)
            env.send(traffic.atomic(env, 0, line_index, spec.AMO_SWAP, 0, 4, 7))
            await env.wait_quiet()
            arm_write(env, line, kind)
            env.send(traffic.write(env, 0, line_index, env.rng.getrandbits(512)))
            await env.wait_quiet()
        await env.finish("slverr_decerr")


@pyuvm.test()
class test_memory_stalls(DcohBaseTest):
    """R and B held back for long stretches under random traffic."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        env.scoreboard.bound_extra = 20_000
        generator = traffic.RandomTraffic(env, 0, range(512), mix=(2, 2, 1))
        sender = cocotb.start_soon(generator.run(3000))
        for _ in range(6):
            await ClockCycles(dut.clk, 500)
            for channel in env.memory:
                stall = env.rng.randrange(500, 3000)
                if env.rng.random() < 0.5:
                    channel.config.stall_r_until = env.cycle + stall
                    sample_stress("r_stall")
                else:
                    channel.config.stall_b_until = env.cycle + stall
                    sample_stress("b_stall")
        await sender
        await env.finish("memory_stalls")
