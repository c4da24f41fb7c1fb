import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.bias_watch import BiasWatch, wait_answered
from env.signals import bit, value_of
from env.uvm_env import DcohBaseTest
from model import spec
from model.bias import PAGES_PER_TABLE_LINE

# The engine's quarantine table holds 64 tags in the 1H build and 32 per
# host in the 2H build, and QUARANTINE is clamped to that depth.
QUARANTINE_DEPTH = {False: 64, True: 32}
QUARANTINE_MASK = 0xFF
QUARANTINE_TIMEOUT = 512
SILENT_SPACING = 40  # cycles between silent snoops, so the log drain keeps up
SILENT_BASE = 0x3000
LATE_MARGIN = 1_500

TABLE_BASE_MB = 0x800
TABLE_SIZE_MB = 1
EVENT_BASE = 0x5000
# Cycles from the request to the clear in each trial, wide enough to cross
# the clear
SWEEPS = {"read": range(7, 15), "table": range(0, 9), "write": range(7, 15)}
FLIP_SWEEP = range(-12, -3)  # offsets from the latency of a calibration flip
FLIP_LIMIT = 4_000
FLIP_THRESHOLD = 16
NEVER_EQUAL = 0xFFFF_FFFF_FFFF_FFFF


async def settle(env):
    await env.wait_quiet()
    await ClockCycles(env.dut.clk, 64)
    await env.wait_quiet()


# QUARANTINE
@pyuvm.test()
class test_quarantine_clamped_to_depth(DcohBaseTest):
    """QUARANTINE takes values up to the quarantine table's depth, and a
    larger write reads back as the depth."""

    watchdog_cycles = 20_000

    async def scenario(self, env):
        depth = QUARANTINE_DEPTH[env.two_hosts]
        for value in (1, depth - 1, depth, depth + 1, 2 * depth, QUARANTINE_MASK, 0x1FF):
            await env.registers.write(spec.REG_QUARANTINE, value)
            got = await env.registers.read(spec.REG_QUARANTINE)
            want = min(value & QUARANTINE_MASK, depth)
            if got != want:
                env.error(f"QUARANTINE reads {got} after a write of {value}, expected {want} (depth {depth})")
        await env.finish("quarantine_clamped_to_depth")


@pyuvm.test()
class test_quarantine_late_response_after_clamp(DcohBaseTest):
    """With QUARANTINE written above the depth, one silent snoop times out and
    the depth less one further snoops time out after it. The first one's late
    answer comes within the clamped window, so it is logged as late and not
    as an unknown tag."""

    watchdog_cycles = 60_000
    coherent = True

    async def scenario(self, env):
        env.require_commit_monitor()
        depth = QUARANTINE_DEPTH[env.two_hosts]
        await env.registers.write(spec.REG_QUARANTINE, QUARANTINE_MASK)
        env.model.quarantine_limit = depth
        await env.set_snoop_timeout(QUARANTINE_TIMEOUT)
        cocotb.start_soon(env.log_drainer(32))
        agent = env.host[0]

        # HOST 0 HOLDS ONE LINE PER SILENT SNOOP
        indices = [SILENT_BASE + index for index in range(depth)]
        addresses = [env.host_address(0, index) for index in indices]
        reads = [agent.read_exclusive(addr) for addr in addresses]
        await wait_answered(env, reads)
        lines = [agent.dpa_line(addr) for addr in addresses]
        for line in lines:
            if agent.state(line) != "E":
                env.error(f"h0 holds line {line:#x} in {agent.state(line)} after RD_E")

        # FIRST SNOOP ANSWERED LATE, THE REST NEVER
        late_after = (depth - 1) * SILENT_SPACING + QUARANTINE_TIMEOUT + spec.SNOOP_TIMEOUT_SCAN + LATE_MARGIN
        agent.silence(lines[0], late_after=late_after)
        for line in lines[1:]:
            agent.silence(line)
        writes = []
        for index in indices:
            request = traffic.write(env, 0, index, env.rng.getrandbits(spec.LINE_BITS))
            env.send(request)
            writes.append(request)
            await ClockCycles(env.dut.clk, SILENT_SPACING)
        await wait_answered(env, writes, late_after + 4 * QUARANTINE_TIMEOUT)
        first = next((snoop for snoop in agent.snoops if snoop.line == lines[0]), None)
        if first is None:
            env.error(f"h0 took no INV of line {lines[0]:#x}")
            env.check()
        while first.answered_cycle is None and env.cycle < first.cycle + late_after + QUARANTINE_TIMEOUT:
            await RisingEdge(env.dut.clk)
        if first.answered_cycle is None:
            env.error("the late answer was never taken")
        timed_out = sum(1 for snoop in agent.snoops if snoop.silent and snoop is not first
                        and snoop.slot_free is not None and snoop.slot_free < first.answered_cycle)
        env.log.info("late answer of tag %d at cycle %d, after %d further silent snoops could time out",
                     first.tag, first.answered_cycle, timed_out)
        await settle(env)
        await env.finish("quarantine_late_response_after_clamp")


# EVENT CLEAR
class EdgeMonitor:
    """Edge numbers of the EVENT_CLEAR write and of the first edge at which
    the watched line's AR or AW is valid, taken at the same edges."""

    def __init__(self, env):
        self.env = env
        self.edge = 0
        self.clears = []
        self.issued = []
        self.line = None
        self.channel = "ar"
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            if (bit(dut.apb_psel) and bit(dut.apb_penable) and bit(dut.apb_pready) and bit(dut.apb_pwrite)
                    and value_of(dut.apb_paddr) == spec.REG_EVENT_CLEAR):
                self.clears.append(self.edge)
            if self.line is not None and not self.issued:
                port = self.env.memory[spec.mem_channel(self.line)].port
                addr = value_of(port[f"{self.channel}addr"])
                if bit(port[f"{self.channel}valid"]) and addr is not None and addr >> 6 == self.line:
                    self.issued.append(self.edge)


@pyuvm.test()
class test_event_in_clear_cycle(DcohBaseTest):
    """Event 3 counts a memory read and the bias table read of an RD_S, and
    event 4 a memory write and the table write of a flip, when they are
    issued. Each is issued at a sweep of cycles around an EVENT_CLEAR write,
    timed by the first edge at which its AR or AW is valid. The clear applies
    first and an event of its own cycle is counted after it, so a table read
    or write must change from 0 to 1 at the same offset as a memory read or
    write."""

    watchdog_cycles = 80_000
    coherent = True
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        watch = BiasWatch(env)
        await watch.configure(TABLE_BASE_MB, TABLE_SIZE_MB)
        first = watch.bias.first_table_line()
        for line in range(first, first + watch.bias.table_lines()):
            env.store.write(line, 0, False)
        watch.bias.clear()
        await env.enable()
        self.env_ = env
        self.watch = watch
        self.monitor = EdgeMonitor(env)
        self.next_page = EVENT_BASE >> 6
        latency = await self.trial("flip", None)
        env.log.info("a flip's table write is issued %s edges after the atomic that makes it", latency)
        sweeps = dict(SWEEPS)
        if latency is not None:
            sweeps["flip"] = [max(latency + offset, 0) for offset in FLIP_SWEEP]
        steps = {}
        for kind, delays in sweeps.items():
            rows = [await self.trial(kind, delay) for delay in delays]
            rows = sorted(row for row in rows if row is not None)
            env.log.info("%s: (edges from clear to the AR or AW, count) %s", kind, rows)
            if len({count for _, count in rows}) != 2:
                env.error(f"{kind}: the sweep never crossed the clear, counts {rows}")
                continue
            for (offset, count), (next_offset, next_count) in zip(rows, rows[1:]):
                if count > next_count:
                    env.error(f"{kind}: count {count} at offset {offset} but {next_count} at {next_offset}")
            steps[kind] = min(offset for offset, count in rows if count)
        for table, memory in (("table", "read"), ("flip", "write")):
            if table in steps and memory in steps and steps[table] != steps[memory]:
                env.error(f"a {table} access is counted from {steps[table]} edges after the clear and a memory "
                          f"{memory} from {steps[memory]}, so a {table} access in the clear's cycle is "
                          f"{'lost' if steps[table] > steps[memory] else 'kept from before the clear'}")
        # The clears also zero the flip counter, so the table is checked without it
        await watch.take_internal_entries()
        for flip in watch.bias.missing_flips():
            env.error(f"no flip to host bias for page {flip.page:#x}")
        watch.compare_table()
        if len(watch.flips(True)) != len(sweeps.get("flip", ())) + 1:
            env.error(f"{len(watch.flips(True))} flips to device bias, one expected per flip trial")
        await env.finish("event_in_clear_cycle")

    def fresh_lines(self):
        """A page whose table line is not cached yet, and a line of it on the
        other memory channel than its table line."""
        env = self.env_
        agent = env.host[0]
        while True:
            page_index = self.next_page
            self.next_page += PAGES_PER_TABLE_LINE
            for offset in range(64):
                index = (page_index << 6) + offset
                line = agent.dpa_line(env.host_address(0, index))
                table_line = self.watch.bias.table_line(line >> 6)
                if spec.mem_channel(line) != spec.mem_channel(table_line):
                    return index, line, table_line

    async def trial(self, kind, delay):
        """One event with the clear `delay` cycles after its request, or with
        no clear when delay is None, which returns the edges from the request
        to the access."""
        env = self.env_
        agent = env.host[0]
        monitor = self.monitor
        index, line, table_line = self.fresh_lines()
        if kind in ("read", "write"):
            # Bias known beforehand, so the trial makes no table read
            warm = traffic.read(env, 0, index)
            env.send(warm)
            await wait_answered(env, [warm])
            await settle(env)
        elif kind == "flip":
            # Failing CASes write nothing, so the flip's is the only write
            first = [self.failing_cas(index + offset) for offset in range(1, FLIP_THRESHOLD)]
            await wait_answered(env, first)
            await settle(env)

        # REQUEST, THEN THE CLEAR
        monitor.clears = []
        monitor.issued = []
        monitor.line = table_line if kind in ("table", "flip") else line
        monitor.channel = "ar" if kind in ("read", "table") else "aw"
        event = spec.EVENT_MEMORY_READ if monitor.channel == "ar" else spec.EVENT_MEMORY_WRITE
        if kind == "table":
            # A cacheable read that misses the bias cache always reads the table
            request = agent.read_shared(env.host_address(0, index))
        elif kind == "flip":
            request = self.failing_cas(index)
        else:
            if kind == "read":
                request = traffic.read(env, 0, index)
            else:
                request = traffic.write(env, 0, index, env.rng.getrandbits(spec.LINE_BITS))
            env.send(request)
        sent = monitor.edge
        flips = len(self.watch.flips(True))
        if delay is not None:
            await ClockCycles(env.dut.clk, delay)
            await env.registers.write(spec.REG_EVENT_CLEAR, 1)
        await wait_answered(env, [request])
        if kind == "flip":
            for _ in range(FLIP_LIMIT):
                if len(self.watch.flips(True)) > flips:
                    break
                await RisingEdge(env.dut.clk)
            else:
                env.error(f"no flip to device bias within {FLIP_LIMIT} cycles of the 16th atomic")
        await settle(env)
        monitor.line = None
        count = await env.registers.read(spec.event_reg(event))

        if delay is None:
            return monitor.issued[0] - sent if monitor.issued else None

        # The RD_S reads its line after the table read returns, after the clear
        extra = int(kind == "table")
        if len(monitor.clears) != 1 or len(monitor.issued) != 1:
            env.error(f"{kind} trial {delay}: {len(monitor.clears)} clears and {len(monitor.issued)} "
                      "watched accesses seen, expected one each")
            return None
        return monitor.issued[0] - monitor.clears[0], count - extra

    def failing_cas(self, index):
        env = self.env_
        request = traffic.atomic(env, 0, index, spec.AMO_CAS, 1, 0, 1, compare=NEVER_EQUAL)
        env.send(request)
        return request
