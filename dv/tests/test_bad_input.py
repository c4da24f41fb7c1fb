import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec
from model.reference import Request

FAULT_RUN_MESSAGES = 10_000
FAULT_RATE = 0.01

# REUSE HELD IN INGRESS
# With lane 0 at a quota of two entries and reads held in memory, the
# allocation queue fills and the requests behind it wait in the Req FIFO,
# the reuse among them.
REUSE_QUOTA = 2
REUSE_QUEUED = 4  # ingress allocation queue
REUSE_AHEAD = 3  # requests in the Req FIFO ahead of the reuse
REUSE_HELD = 4 * spec.REUSE_AMBIGUITY  # cycles the reuse waits before the first is answered
REUSE_LINE = 0x200


@pyuvm.test()
class test_each_fault_alone(DcohBaseTest):
    """One faulty message at a time, with a good read of the same line behind it."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        for round_index in range(4):
            for kind in traffic.FAULTS:
                line = env.rng.randrange(4096)
                if kind == "tag_reuse":
                    slow = traffic.write(env, 0, line, env.rng.getrandbits(spec.LINE_BITS))
                    env.send(slow)
                    await ClockCycles(dut.clk, 12)
                req = traffic.faulty(env, env.rng, 0, line, kind)
                if req is None:
                    env.error(f"could not build a {kind} fault")
                    continue
                env.send(req)
                env.send(traffic.read(env, 0, line))
                await env.wait_quiet()
            await env.drain_log()
        await env.finish("each_fault_alone")


@pyuvm.test()
class test_malformed_writeback(DcohBaseTest):
    """A WR_EVICT whose first beat has last low is answered ERR(BeatCount), and
    all its beats, discarded ones included, use and return writeback credits.
    The longest one has more beats than the class has credits."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        env.require_commit_monitor()
        agent = env.host[0]
        for extra_beats in (1, 3, 2 * spec.INBOUND_CREDITS):
            line = env.rng.randrange(4096)
            req = traffic.faulty(env, env.rng, 0, line, "beat_count")
            req.opcode = spec.OP_WR_EVICT
            req.extra_beats = extra_beats
            env.send(req)
            env.send(traffic.read(env, 0, line))
            await env.wait_quiet()
            for pool in ("rwd", "rwd_wb"):
                if agent.credits[pool] != spec.INBOUND_CREDITS:
                    env.error(f"h0 holds {agent.credits[pool]} {pool} credits after a WR_EVICT "
                              f"of {1 + extra_beats} beats")
        await env.drain_log()
        await env.finish("malformed_writeback")


@pyuvm.test()
class test_unexpected_snoop_response(DcohBaseTest):
    """A BIRsp while no snoop is outstanding is dropped, logged and its credit returned."""

    watchdog_cycles = 40_000

    async def scenario(self, env):
        dut = env.dut
        agent = env.host[0]
        for index in range(2 * spec.INBOUND_CREDITS):
            agent.send_birsp(index, env.rng.randrange(4), env.rng.getrandbits(spec.LINE_BITS))
        for _ in range(4000):
            if not agent.queues["birsp"] and agent.driving["birsp"] is None:
                break
            await ClockCycles(dut.clk, 1)
        else:
            env.error("BIRsp credits did not come back")
        await ClockCycles(dut.clk, 64)
        await env.finish("unexpected_snoop_response")


@pyuvm.test()
class test_containment(DcohBaseTest):
    """A class in CONTAIN_MASK contains its source, whose later requests get ERR(Contained)."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        await env.registers.write(spec.REG_CONTAIN_MASK, 1 << spec.ELOG_WINDOW)
        await env.registers.write(spec.REG_IRQ_ENABLE, spec.IRQ_CONTAINED)
        env.model.contain_mask = 1 << spec.ELOG_WINDOW
        env.send(traffic.faulty(env, env.rng, 0, 1, "window"))
        await env.wait_quiet()
        for line in range(8):
            env.send(traffic.read(env, 0, line))
        await env.wait_quiet()
        if await env.registers.read(spec.REG_CONTAIN) & 1 != 1:
            env.error("CONTAIN bit of host 0 not set by a masked class")
        irq_status = await env.registers.read(spec.REG_IRQ_STATUS)
        if not irq_status & spec.IRQ_CONTAINED or not int(dut.irq.value):
            env.error(f"IRQ_STATUS {irq_status:#x}, irq {dut.irq.value} after containment")
        await env.registers.write(spec.REG_CONTAIN, 0)
        await env.registers.write(spec.REG_IRQ_STATUS, spec.IRQ_CONTAINED | spec.IRQ_ERROR_LOGGED)
        env.model.contained[0] = False
        env.model.contain_mask = 0
        await env.registers.write(spec.REG_CONTAIN_MASK, 0)
        for line in range(8):
            env.send(traffic.read(env, 0, line))
        await env.finish("containment")


@pyuvm.test()
class test_faults_mixed_in_random_traffic(DcohBaseTest):
    """1% bad messages in a random mix, with every bad message found in the log."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(128))
        generator = traffic.RandomTraffic(env, 0, range(256), mix=(2, 2, 1), fault_rate=FAULT_RATE)
        await generator.run(FAULT_RUN_MESSAGES)
        env.log.info("sent %d messages with %d faults", generator.sent, generator.faults)
        await env.finish("faults_mixed_in_random_traffic")


@pyuvm.test()
class test_error_log_overflow(DcohBaseTest):
    """More errors than the log holds: the lost count and ELOG_OVERFLOW move."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        dut = env.dut
        extra = 5
        for _ in range(spec.ELOG_DEPTH + extra):
            env.send(traffic.faulty(env, env.rng, 0, 0, "window"))
        await env.wait_quiet()
        await ClockCycles(dut.clk, 32)
        status = await env.registers.read(spec.REG_ELOG_STATUS)
        if status & 0x3F != spec.ELOG_DEPTH or (status >> 8) & 0xFF != extra:
            env.error(f"ELOG_STATUS {status:#x}, expected {spec.ELOG_DEPTH} held and {extra} lost")
        if not await env.registers.read(spec.REG_IRQ_STATUS) & spec.IRQ_ELOG_OVERFLOW:
            env.error("ELOG_OVERFLOW not set")
        sticky = await env.registers.read(spec.REG_ELOG_STICKY)
        if sticky != 1 << spec.ELOG_WINDOW:
            env.error(f"ELOG_STICKY {sticky:#x}")
        entries = []
        while True:
            entry = await env.registers.pop_log()
            if entry is None:
                break
            entries.append(entry)
        if len(entries) != spec.ELOG_DEPTH:
            env.error(f"popped {len(entries)} entries")
        # The oldest 32 errors are held, in order.
        for entry, want in zip(entries, env.model.expected_log):
            if (entry.klass, entry.tag, entry.addr) != (want.klass, want.tag, want.addr):
                env.error(f"log entry {entry}, expected {want}")
        env.model.expected_log.clear()
        env.check()


@pyuvm.test()
class test_error_log_sticky(DcohBaseTest):
    """ELOG_STICKY holds one bit per logged class until written with 1."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        dut = env.dut
        reset_values = spec.reset_values(env.trackers, env.two_hosts, env.has_accel)

        async def expect_sticky(want, when):
            sticky = await env.registers.read(spec.REG_ELOG_STICKY)
            if sticky != want:
                env.error(f"ELOG_STICKY {sticky:#x} {when}, expected {want:#x}")

        await expect_sticky(0, "after reset")

        # LOG TWO CLASSES
        env.send(traffic.faulty(env, env.rng, 0, env.rng.randrange(4096), "opcode"))
        env.send(traffic.faulty(env, env.rng, 0, env.rng.randrange(4096), "window"))
        await env.wait_quiet()
        await ClockCycles(dut.clk, 32)
        logged = 0
        for want in env.model.expected_log:
            logged |= 1 << want.klass
        if logged != (1 << spec.ELOG_OPCODE) | (1 << spec.ELOG_WINDOW):
            env.error(f"model logged classes {logged:#x}, the faults sent were not the ones intended")
        await expect_sticky(logged, "after the faults")

        # OTHER WRITES
        # All-ones values so that a write decoded onto the sticky register would
        # clear every bit it holds.
        others = (
            spec.REG_IRQ_ENABLE,
            spec.REG_CONTAIN_MASK,
            spec.REG_QUOTA_MAX_0,
            spec.REG_QUOTA_MAX_1,
            spec.REG_QUOTA_MIN_0,
            spec.REG_QUOTA_MIN_1,
            spec.REG_INT_RESERVE,
        )
        for addr in others:
            await env.registers.write(addr, 0xFFFF_FFFF)
            await expect_sticky(logged, f"after a write of {addr:#05x}")
        for addr in others:
            await env.registers.write(addr, reset_values[addr])
        await env.registers.write(spec.REG_IRQ_STATUS, 0xFFFF_FFFF)
        await expect_sticky(logged, "after IRQ_STATUS was cleared")

        # Zeros and ones in bits that are already clear change nothing.
        await env.registers.write(spec.REG_ELOG_STICKY, 0)
        await expect_sticky(logged, "after a write of 0")
        unset = ((1 << spec.ELOG_CLASSES) - 1) & ~logged
        await env.registers.write(spec.REG_ELOG_STICKY, unset)
        await expect_sticky(logged, f"after a write of {unset:#x}")

        # CLEAR ONE BIT, THEN THE OTHER
        first = 1 << spec.ELOG_WINDOW
        await env.registers.write(spec.REG_ELOG_STICKY, first)
        await expect_sticky(logged & ~first, f"after a write of {first:#x}")
        await env.registers.write(spec.REG_ELOG_STICKY, logged & ~first)
        await expect_sticky(0, "after both bits were written")

        await env.finish("error_log_sticky")


@pyuvm.test()
class test_reuse_waiting_in_ingress(DcohBaseTest):
    """A reuse that waits in its FIFO, behind requests held at the lane's
    quota, stays a reuse when the request holding its tag is answered long
    before the reuse reaches the checks."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        await env.registers.write(spec.REG_QUOTA_MAX_0, REUSE_QUOTA)
        for channel in env.memory:
            channel.config.stall_r_until = 1 << 62

        first = traffic.read(env, 0, REUSE_LINE)
        env.send(first)
        others = [traffic.read(env, 0, REUSE_LINE + 1 + index)
                  for index in range(REUSE_QUOTA - 1 + REUSE_QUEUED + REUSE_AHEAD)]
        for request in others:
            env.send(request)
        while first.commit_cycle < 0:
            await RisingEdge(dut.clk)
        reuse_address = env.host_address(0, REUSE_LINE + len(others) + 1)
        reuse = Request(0, "req", spec.OP_RD, first.tag, reuse_address, note="reuse")
        env.send(reuse)
        while reuse.accept_cycle < 0:
            await RisingEdge(dut.clk)
        if reuse.outcome != "drop":
            env.error(f"the model took {reuse.describe()} as {reuse.outcome}, so no reuse was made")
        await ClockCycles(dut.clk, REUSE_HELD)
        allocated = 1 + sum(1 for request in others if request.commit_cycle >= 0)
        if allocated != REUSE_QUOTA:
            env.error(f"{allocated} requests allocated at a quota of {REUSE_QUOTA}, so the reuse did not wait in ingress")

        for channel in env.memory:
            channel.config.stall_r_until = 0
        await env.wait_quiet()
        held = first.response_cycle - reuse.accept_cycle
        if held < spec.REUSE_AMBIGUITY:
            env.error(f"{first.describe()} answered {held} cycles after the reuse's handshake, inside the window")
        await env.registers.write(spec.REG_QUOTA_MAX_0, env.trackers)
        await env.finish("reuse_waiting_in_ingress")
