import pyuvm
from cocotb.triggers import ClockCycles

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec


async def wait_answered(env, req, limit=4000):
    for _ in range(limit):
        if (req.host, req.tag) not in env.scoreboard.pending and req.accept_cycle >= 0:
            return
        await ClockCycles(env.dut.clk, 1)
    env.error(f"{req.describe()} got no response")
    env.check()


@pyuvm.test()
class test_registers_after_reset(DcohBaseTest):
    watchdog_cycles = 20_000
    start_options = {"enable": False, "windows": False, "check_reset": True}

    async def scenario(self, env):
        values = spec.reset_values(env.trackers, env.two_hosts, env.has_accel)
        for addr, want in sorted(values.items()):
            got = await env.registers.read(addr)
            if got != want:
                env.error(f"register {addr:#05x} reads {got:#x} after reset, expected {want:#x}")
        status = await env.registers.read(spec.REG_STATUS)
        if status & (spec.STATUS_INIT_DONE | spec.STATUS_IDLE) != spec.STATUS_INIT_DONE | spec.STATUS_IDLE:
            env.error(f"STATUS {status:#x} after initialization")
        await env.registers.read(0x002, error=True)
        await env.registers.read(0x3FC, error=True)
        await env.registers.write(0x0F0, 0x1234, error=True)
        await env.registers.write(spec.win_reg(0, 4), 0xFFFFFFFF)
        got = await env.registers.read(spec.win_reg(0, 4))
        if got != 0xFFFFF:
            env.error(f"WIN_SIZE_0 keeps {got:#x} of an all-ones write, expected 0xfffff")
        await env.registers.write(spec.REG_ID, 0)
        if await env.registers.read(spec.REG_ID) != spec.ID_VALUE:
            env.error("a write changed ID")
        env.check()


@pyuvm.test()
class test_smoke(DcohBaseTest):
    watchdog_cycles = 40_000

    async def scenario(self, env):
        env.require_commit_monitor()
        line = 5

        first = traffic.read(env, 0, line)
        env.send(first)
        await wait_answered(env, first)

        data = env.rng.getrandbits(spec.LINE_BITS)
        store = traffic.write(env, 0, line, data)
        env.send(store)
        await wait_answered(env, store)

        add = traffic.atomic(env, 0, line, spec.AMO_ADD, 1, 8, 0x1234)
        env.send(add)
        await wait_answered(env, add)

        check = traffic.read(env, 0, line)
        env.send(check)
        await wait_answered(env, check)
        await env.finish("smoke")
