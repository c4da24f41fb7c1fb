import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.coverage import sample_stress
from env.signals import value_of
from env.uvm_env import DcohBaseTest
from model import spec


@pyuvm.test()
class test_reset_in_mid_traffic(DcohBaseTest):
    """Reset with traffic in flight, then clean traffic after the block comes back."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        for round_index in range(3):
            generator = traffic.RandomTraffic(env, 0, range(128), mix=(2, 2, 1))
            sender = cocotb.start_soon(generator.run(100_000))
            await ClockCycles(dut.clk, env.rng.randrange(300, 1500))
            sender.cancel()
            sample_stress("reset_traffic")
            env.forget_in_flight()
            await env.reset(env.rng.randrange(1, 20), check=False)
            await env.wait_init_done()
            await env.set_default_windows()
            await env.enable()
            await env.drain_log()
            env.scoreboard.seen_log.clear()
            env.model.expected_log.clear()
            after = traffic.RandomTraffic(env, 0, range(128), mix=(2, 2, 1))
            await after.run(500)
            await env.wait_quiet()
        await env.finish("reset_in_mid_traffic")


@pyuvm.test()
class test_first_cycle_after_reset(DcohBaseTest):
    """Every port is driven in the first cycle after reset ends."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        dut = env.dut
        sample_stress("reset_first_cycle")

        # Inbound valid without a credit must not be taken.
        env.in_reset = True
        dut.rst_n.value = 0
        for agent in env.host:
            agent.drive_reset()
        for channel in env.memory:
            channel.drive_reset()
        await ClockCycles(dut.clk, 4)
        for host in range(env.hosts):
            for ch in ("req", "rwd", "birsp"):
                getattr(dut, f"h{host}_{ch}_valid").value = 1
            getattr(dut, f"h{host}_rwd_last").value = 1
        for channel in (0, 1):
            for name in ("awready", "wready", "arready"):
                getattr(dut, f"m{channel}_{name}").value = 1
        env.forget_in_flight()
        dut.rst_n.value = 1
        read_task = cocotb.start_soon(env.registers.read(spec.REG_ID))
        for _ in range(8):
            await RisingEdge(dut.clk)
            for host in range(env.hosts):
                for ch in ("req", "rwd", "birsp"):
                    if value_of(getattr(dut, f"h{host}_{ch}_ready")) or value_of(getattr(dut, f"h{host}_{ch}_credit")):
                        env.error(f"h{host} {ch} ready or credit high right after reset")
                for ch in ("req", "rwd"):
                    if value_of(getattr(dut, f"h{host}_{ch}_wb_credit")):
                        env.error(f"h{host} {ch} writeback credit high right after reset")
                for ch in ("ndr", "drs", "bisnp"):
                    if value_of(getattr(dut, f"h{host}_{ch}_valid")):
                        env.error(f"h{host} {ch} valid right after reset")
            for channel in (0, 1):
                for name in ("awvalid", "wvalid", "arvalid"):
                    if value_of(getattr(dut, f"m{channel}_{name}")):
                        env.error(f"m{channel} {name} right after reset")
            if env.has_accel:
                for name in ("acc_awready", "acc_wready", "acc_arready", "acc_bvalid", "acc_rvalid"):
                    if value_of(getattr(dut, name)):
                        env.error(f"{name} high right after reset")
        value = await read_task
        if value != spec.ID_VALUE:
            env.error(f"APB read in the first cycle after reset returned {value:#x}")
        for host in range(env.hosts):
            for ch in ("req", "rwd", "birsp"):
                getattr(dut, f"h{host}_{ch}_valid").value = 0
        for agent in env.host:
            agent.reset_state()
        for channel in env.memory:
            channel.reset_state()
        env.in_reset = False

        await env.wait_init_done()
        await env.set_default_windows()
        await env.enable()
        env.send(traffic.read(env, 0, 9))
        env.send(traffic.write(env, 0, 9, env.rng.getrandbits(spec.LINE_BITS)))
        await env.finish("first_cycle_after_reset")
