import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from env import traffic
from env.coverage import sample_stress
from env.uvm_env import DcohBaseTest

OPERATIONS = 3000
STALL_BOUND = 30_000


async def random_run(env, operations=OPERATIONS):
    generator = traffic.RandomTraffic(env, 0, range(256), mix=(2, 2, 1))
    await generator.run(operations)


@pyuvm.test()
class test_outbound_backpressure(DcohBaseTest):
    """Random ready on NDR, DRS and BISnp."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        env.require_commit_monitor()
        env.scoreboard.bound_extra = STALL_BOUND
        for ch in ("ndr", "drs", "bisnp"):
            env.host[0].config.ready_probability[ch] = 0.3
            sample_stress(f"{ch}_ready")
        await random_run(env)
        await env.finish("outbound_backpressure")


@pyuvm.test()
class test_outbound_credit_starvation(DcohBaseTest):
    """The host stops returning credits on each outbound channel in turn."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        env.scoreboard.bound_extra = STALL_BOUND
        agent = env.host[0]
        sender = cocotb.start_soon(random_run(env))
        for round_index in range(6):
            ch = ("ndr", "drs", "bisnp")[round_index % 3]
            sample_stress(f"{ch}_credit")
            agent.config.credit_probability[ch] = 0.0
            await ClockCycles(dut.clk, env.rng.randrange(500, 2000))
            agent.config.credit_probability[ch] = 0.05
            await ClockCycles(dut.clk, 500)
            agent.config.credit_probability[ch] = 1.0
        await sender
        await env.finish("outbound_credit_starvation")


@pyuvm.test()
class test_inbound_gaps(DcohBaseTest):
    """The host sends in bursts and gaps on Req and RwD."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        env.require_commit_monitor()
        env.host[0].config.send_probability = 0.2
        sample_stress("req_send")
        sample_stress("rwd_send")
        await random_run(env)
        await env.finish("inbound_gaps")


@pyuvm.test()
class test_memory_backpressure(DcohBaseTest):
    """Random ready on AW, W and AR with reordering across IDs."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        env.require_commit_monitor()
        env.scoreboard.bound_extra = STALL_BOUND
        for channel in env.memory:
            channel.config.jitter = 64
            for name in ("aw", "w", "ar"):
                channel.config.ready_probability[name] = 0.25
                sample_stress(f"{name}_ready")
        await random_run(env)
        await env.finish("memory_backpressure")
