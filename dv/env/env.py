"""Top-level environment: clock, reset, agents, model and checks."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge

from model import spec
from model.reference import DcohModel
from model.windows import Window

from . import coverage
from .commit_monitor import CommitMonitor
from .host_agent import HostAgent
from .memory_agent import MemoryChannel, MemoryStore
from .registers import Registers
from .scoreboard import BOUND_CHECK_PERIOD, Scoreboard
from .signals import bit, value_of

MAX_ERRORS_SHOWN = 30
# A tag owed for this long with no response at all means the block has hung.
# The longest memory stall a test applies is far shorter.
PROGRESS_CHECK_CYCLES = 1_024
PROGRESS_LIMIT_CYCLES = 50_000

# Windows the tests use: private windows of 64 MB and a shared one of 16 MB.
HOST_WINDOW_BASE = [0x100, 0x200]
HOST_WINDOW_DPA = [0x000, 0x040]
SHARED_WINDOW_BASE = 0x300
SHARED_WINDOW_DPA = 0x080
PRIVATE_WINDOW_MB = 64
SHARED_WINDOW_MB = 16

# A recall frees its way in its own pass, before the holder has answered, and
# a grant of the freed way may reach the host ahead of that INV. A set may so
# look over-full from the host side, but only for this long.
CAPACITY_GRACE_CYCLES = 128


def idle_accelerator(dut):
    """Hold the accelerator slave idle in benches that do not drive it."""
    for name in ("acc_awvalid", "acc_wvalid", "acc_arvalid"):
        getattr(dut, name).value = 0
    for name in ("acc_bready", "acc_rready"):
        getattr(dut, name).value = 1


def hold_reset(dut):
    """Assert reset and hold the clock low from time zero."""
    # Written at once, not deposited, so both are set before the simulator's
    # first evaluation. Verilator starts each port copy of the clock from its
    # own random value, and a copy that starts low would otherwise see a
    # rising edge at time zero that reset never reached.
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)


def start_clock(dut, period_ps=spec.CLOCK_PERIOD_PS):
    """Start the clock low, so that its first rising edge comes half a period in."""
    return cocotb.start_soon(Clock(dut.clk, period_ps, unit="ps", impl="gpi").start(start_high=False))


def _parameter(name, default):
    """Top parameter as the runner passes it, or its default."""
    for word in os.environ.get("SIM_PARAMETERS", "").split():
        key, _, value = word.partition("=")
        if key == name:
            return int(value, 0)
    return default


class DcohEnv:
    drives_accelerator = False

    def __init__(self, dut, seed=None, watchdog_cycles=200_000, build_parts=True, coherent=False):
        self.dut = dut
        hold_reset(dut)
        self.log = logging.getLogger("cocotb.env")
        if seed is None:
            seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.seed = seed
        self.rng = random.Random(seed)
        self.two_hosts = hasattr(dut, "h1_req_valid")
        self.has_accel = hasattr(dut, "acc_awvalid")
        self.hosts = 2 if self.two_hosts else 1
        if self.has_accel and not self.drives_accelerator:
            idle_accelerator(dut)
        self.trackers = _parameter("TRACKERS", 256)
        self.filter_sets = _parameter("FILTER_SETS", spec.FILTER_SETS)
        self.coherent = coherent
        self.model = DcohModel(self.two_hosts, self.has_accel, coherent)
        self.model.filter_sets = self.filter_sets
        if self.log.isEnabledFor(logging.DEBUG):
            self.model.trace = self.log.debug
        self.errors = []
        self.model.on_problem = self.error
        self.model.on_tagless = self.on_tagless_timeout
        self.cycle = 0
        self.in_reset = True
        self.watchdog_cycles = watchdog_cycles
        self.store = MemoryStore()
        self.accepted_per_cycle = []
        self.timeouts_expected = 0
        self.recalls = 0  # snoops of lines no host had a request on
        self.held = {}  # DPA line -> hosts holding it
        self.held_in_set = {}  # filter set -> DPA lines held
        self.part_ways = {0: 0xFFFF, 1: 0xFFFF, 2: 0xFFFF}  # per window class
        self.most_held = 0
        self.over_capacity = {}  # (set, partition) -> first cycle the hosts held too many lines

        # The pyuvm environment builds the parts as components and attaches
        # them in its connect phase.
        self.scoreboard = None
        self.memory = []
        self.host = []
        self.registers = None
        self.commit_monitor = None
        if build_parts:
            self.attach(
                scoreboard=Scoreboard(self),
                memory=[MemoryChannel(self, channel, self.store) for channel in (0, 1)],
                host=[HostAgent(self, host) for host in range(self.hosts)],
                registers=Registers(self),
                commit_monitor=CommitMonitor(self),
            )

    def attach(self, scoreboard, memory, host, registers, commit_monitor):
        self.scoreboard = scoreboard
        self.memory = list(memory)
        self.host = list(host)
        self.registers = registers
        self.commit_monitor = commit_monitor

    # ERRORS
    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= MAX_ERRORS_SHOWN:
            self.log.error("cycle %d: %s", self.cycle, text)

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # START
    async def start(self, enable=True, windows=True, check_reset=False):
        self.launch()
        await self.bring_up(enable=enable, windows=windows, check_reset=check_reset)

    def launch(self):
        start_clock(self.dut)
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._watchdog())
        cocotb.start_soon(self._progress_watchdog())

    async def bring_up(self, enable=True, windows=True, check_reset=False):
        await self.reset(check=check_reset)
        await self.wait_init_done()
        if windows:
            await self.set_default_windows()
        if enable:
            await self.enable()

    async def reset(self, cycles=8, check=True):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for agent in self.host:
            agent.drive_reset()
        for channel in self.memory:
            channel.drive_reset()
        await ClockCycles(self.dut.clk, cycles)
        if check:
            self._check_reset_outputs()
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.in_reset = False

    def _check_reset_outputs(self):
        names = []
        for host in range(self.hosts):
            for ch in ("req", "rwd", "birsp"):
                names += [f"h{host}_{ch}_ready", f"h{host}_{ch}_credit"]
            names += [f"h{host}_{ch}_wb_credit" for ch in ("req", "rwd")]
            for ch in ("ndr", "drs", "bisnp"):
                names.append(f"h{host}_{ch}_valid")
        for channel in (0, 1):
            names += [f"m{channel}_{name}" for name in ("awvalid", "wvalid", "arvalid")]
        if self.has_accel:
            names += ["acc_awready", "acc_wready", "acc_arready", "acc_bvalid", "acc_rvalid"]
        names += ["apb_pready", "irq"]
        for name in names:
            if value_of(getattr(self.dut, name)) != 0:
                self.error(f"{name} is not low in reset")

    def forget_in_flight(self):
        """Reset in mid-traffic: the model drops what was in flight, and every
        line with a memory write still pending becomes undefined."""
        self.model.reset()
        for channel in self.memory:
            for line in channel.pending_write_lines():
                self.model.undefined.add(line)
        self.scoreboard.pending.clear()
        self.scoreboard.reuse_window.clear()
        self.scoreboard.maybe_new.clear()

    async def wait_init_done(self):
        for _ in range(spec.INIT_DONE_LIMIT // 4):
            status = await self.registers.read(spec.REG_STATUS)
            if status & spec.STATUS_INIT_DONE:
                return
        self.error("STATUS.INIT_DONE did not rise")
        self.check()

    async def set_window(self, window, host_base, size, dpa_base, valid=True):
        await self.registers.write(spec.win_reg(window, 0), host_base)
        await self.registers.write(spec.win_reg(window, 4), size)
        await self.registers.write(spec.win_reg(window, 8), dpa_base)
        await self.registers.write(spec.win_reg(window, 12), int(valid))
        self.model.windows.windows[window] = Window(valid, host_base, size, dpa_base)

    async def set_default_windows(self):
        for host in range(self.hosts):
            await self.set_window(
                host, HOST_WINDOW_BASE[host], PRIVATE_WINDOW_MB, HOST_WINDOW_DPA[host]
            )
        if self.two_hosts:
            await self.set_window(2, SHARED_WINDOW_BASE, SHARED_WINDOW_MB, SHARED_WINDOW_DPA)

    async def enable(self):
        await self.registers.write(spec.REG_CTRL, 1)
        await ClockCycles(self.dut.clk, spec.INBOUND_CREDITS + 4)
        for agent in self.host:
            agent.expect_ready = True

    # ADDRESSES
    def host_address(self, host, line, offset=0, shared=False):
        """Host address of window line index `line` in the host's private or shared window."""
        if shared:
            base = SHARED_WINDOW_BASE
        else:
            base = HOST_WINDOW_BASE[host]
        return (base << 20) + (line << 6) + offset

    # CYCLE LOOP
    async def _cycle_loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            for channel in self.memory:
                channel.clock(self.cycle)
            self.commit_monitor.clock(self.cycle)
            for agent in self.host:
                agent.clock(self.cycle)
            if self.cycle % BOUND_CHECK_PERIOD == 0:
                self.scoreboard.check_bounds(self.cycle)
                self.check_capacity()

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, self.watchdog_cycles)
        self.error(f"watchdog: test still running after {self.watchdog_cycles} cycles")
        raise AssertionError("watchdog expired")

    async def _progress_watchdog(self):
        """Ends the test when tags are owed and no response has come for a long time."""
        last_count = self.scoreboard.responses_seen
        quiet = 0
        while True:
            await ClockCycles(self.dut.clk, PROGRESS_CHECK_CYCLES)
            count = self.scoreboard.responses_seen
            if count != last_count or self.in_reset or not self.scoreboard.pending:
                quiet = 0
            else:
                quiet += PROGRESS_CHECK_CYCLES
            last_count = count
            if quiet >= PROGRESS_LIMIT_CYCLES:
                self.error(f"watchdog: {len(self.scoreboard.pending)} tags owed and no "
                           f"response for {quiet} cycles")
                raise AssertionError("progress watchdog expired")

    # CALLBACKS
    def on_request_accepted(self, host, req, cycle):
        self.scoreboard.accept(host, req, cycle)

    def on_commit(self, lane, source, tag, line, cycle):
        self.scoreboard.commit(lane, source, tag, line, cycle)

    def on_response(self, host, channel, fields, cycle):
        self.scoreboard.response(host, channel, fields, cycle)
        self.host[host].on_response(channel, fields, cycle)

    def on_birsp_accepted(self, host, item, cycle):
        if item.snoop is None:
            # Made up by the test, so no snoop of this host carries its tag
            self.model.log(spec.ELOG_SNOOP_TAG, host, item.tag, 0)
        elif item.snoop.late:
            self.model.log(spec.ELOG_SNOOP_LATE, host, item.tag, 0)

    def on_snoop(self, host, snoop):
        if not self.coherent:
            self.error(f"h{host}: snoop sent while no host can hold a line (tag {snoop.tag})")
            return
        total = sum(len(agent.live_snoops(self.cycle)) for agent in self.host) + 1
        if total > spec.SNOOPS_OUTSTANDING:
            self.error(f"{total} snoops outstanding, at most {spec.SNOOPS_OUTSTANDING} allowed")
        if snoop.opcode == spec.SNP_INV and snoop.line is not None:
            if not any(agent.busy.get(snoop.line) for agent in self.host):
                self.recalls += 1
            if snoop.line not in self.host[host].ever_held:
                self.error(f"h{host}: INV of line {snoop.line:#x}, which the host was never granted")

    def expect_snoop_timeout(self, host, snoop):
        self.timeouts_expected += 1
        self.model.log(spec.ELOG_SNOOP_TIMEOUT, host, snoop.tag, None)

    def on_tagless_timeout(self, host, line):
        """The host's snoop of the line timed out unsent, so the host no
        longer holds the line as far as the block is concerned."""
        self.timeouts_expected += 1
        self.host[host].lose_line(line, self.cycle)

    def on_memory_write(self, line, data, poison):
        channel = self.memory[spec.mem_channel(line)]
        cycle = getattr(channel, "last_aw_cycle", self.cycle)
        for agent in self.host:
            agent.check_device_write(line, data, poison, cycle)

    # FILTER CAPACITY
    def window_class(self, line):
        """Filter partition of a DPA line: 0 or 1 for a private window, 2 for the shared one."""
        dpa_mb = line >> 14
        if self.two_hosts and SHARED_WINDOW_DPA <= dpa_mb < SHARED_WINDOW_DPA + SHARED_WINDOW_MB:
            return 2
        if self.two_hosts and HOST_WINDOW_DPA[1] <= dpa_mb < HOST_WINDOW_DPA[1] + PRIVATE_WINDOW_MB:
            return 1
        return 0

    def on_hold(self, host, line):
        """The filter is inclusive, so the lines hosts hold in one set do not
        outnumber its ways, nor the ways of their partition."""
        self.held.setdefault(line, set()).add(host)
        index = line % self.filter_sets
        lines = self.held_in_set.setdefault(index, set())
        lines.add(line)
        self.most_held = max(self.most_held, len(lines))
        self._count_set(index, self.window_class(line))

    def on_drop(self, host, line):
        holders = self.held.get(line)
        if holders is None:
            return
        holders.discard(host)
        if not holders:
            del self.held[line]
            index = line % self.filter_sets
            self.held_in_set.get(index, set()).discard(line)
            self._count_set(index, self.window_class(line))

    def _count_set(self, index, klass):
        lines = self.held_in_set.get(index, set())
        limits = [((index, None), len(lines), spec.FILTER_WAYS)]
        ways = bin(self.part_ways[klass] & 0xFFFF).count("1")
        if ways < spec.FILTER_WAYS:
            same = sum(1 for other in lines if self.window_class(other) == klass)
            limits.append(((index, klass), same, ways))
        for key, count, ways in limits:
            if count > ways:
                self.over_capacity.setdefault(key, (self.cycle, count, ways))
            else:
                self.over_capacity.pop(key, None)

    def check_capacity(self):
        for (index, klass), (since, count, ways) in list(self.over_capacity.items()):
            if self.cycle - since > CAPACITY_GRACE_CYCLES:
                where = f"filter set {index:#x}" if klass is None else f"partition {klass} of set {index:#x}"
                self.error(
                    f"hosts held {count} lines of {where}, which has {ways} ways, "
                    f"for more than {CAPACITY_GRACE_CYCLES} cycles from cycle {since}"
                )
                del self.over_capacity[(index, klass)]

    def on_memory_write_response(self, line):
        self.model.write_response(line)

    # COHERENCE SET-UP
    async def set_snoop_timeout(self, cycles):
        await self.registers.write(spec.REG_SNOOP_TIMEOUT, cycles)
        self.model.snoop_timeout = cycles

    async def set_partition(self, klass, mask):
        register = (spec.REG_PART_WAYS_0, spec.REG_PART_WAYS_1, spec.REG_PART_WAYS_SHARED)[klass]
        await self.registers.write(register, mask)
        self.part_ways[klass] = mask

    async def flush_caches(self):
        """Every host writes back its modified lines and drops the rest."""
        tasks = [cocotb.start_soon(agent.flush()) for agent in self.host]
        for task in tasks:
            await task
        await self.wait_quiet()

    # STIMULUS
    def send(self, req):
        agent = self.host[req.host]
        if req.note != "reuse":
            agent.outstanding.add(req.tag)
        agent.send(req)

    def free_tag(self, host):
        """A tag the host is not waiting on, chosen at random."""
        agent = self.host[host]
        while True:
            tag = self.rng.randrange(spec.TAGS_PER_HOST)
            if tag not in agent.outstanding:
                return tag

    def quiet(self):
        return (
            all(agent.idle() for agent in self.host)
            and self.scoreboard.idle()
            and all(channel.outstanding() == 0 for channel in self.memory)
        )

    async def wait_quiet(self, limit=50_000):
        for _ in range(limit):
            if self.quiet():
                return True
            await RisingEdge(self.dut.clk)
        self.error(f"traffic did not drain within {limit} cycles")
        for req in list(self.scoreboard.pending.values())[:10]:
            self.error(f"still waiting: {req.describe()} accepted at {req.accept_cycle}")
        return False

    async def wait_outstanding_below(self, host, count):
        while len(self.host[host].outstanding) >= count:
            await RisingEdge(self.dut.clk)

    # ERROR LOG
    async def drain_log(self):
        while True:
            entry = await self.registers.pop_log()
            if entry is None:
                return
            self.scoreboard.log_entry(entry)

    async def log_drainer(self, period=64):
        """Background drain so that a long run never overflows the log."""
        while True:
            await ClockCycles(self.dut.clk, period)
            await self.drain_log()

    # END OF TEST
    async def finish(self, name, check_memory=True):
        if self.coherent:
            await self.flush_caches()
        await self.wait_quiet()
        await ClockCycles(self.dut.clk, 16)
        if self.coherent:
            await self.check_coherence_end()
        await self.drain_log()
        status = await self.registers.read(spec.REG_ELOG_STATUS)
        if (status >> 8) & 0xFF:
            self.error(f"error log lost {(status >> 8) & 0xFF} entries")
        self.scoreboard.check_log()
        for _ in range(64):
            status = await self.registers.read(spec.REG_STATUS)
            if status & spec.STATUS_IDLE:
                break
        else:
            self.error("STATUS.IDLE is low after every response arrived")
        if check_memory:
            self.compare_memory()
        coverage.export()
        self.log.info(
            "%s: %d responses, %d commits, longest latency %d cycles",
            name,
            self.scoreboard.responses,
            self.model.commits,
            self.scoreboard.max_latency,
        )
        self.check()

    async def check_coherence_end(self):
        for req in self.model.blocked()[:10]:
            self.error(f"{req.describe()} still waits in the model for host {req.waiting_on} to give up its line")
        self.model.settle_all()
        for agent in self.host:
            if agent.cache.lines:
                self.error(f"h{agent.host} still holds {len(agent.cache.lines)} lines after the flush")
        sent = sum(len(agent.snoops) for agent in self.host)
        counted = await self.registers.read(spec.event_reg(spec.EVENT_SNOOP_SENT))
        if counted != sent & 0xFFFFFFFF:
            self.error(f"snoop-sent event counter reads {counted}, the hosts took {sent} snoops")
        counted = await self.registers.read(spec.event_reg(spec.EVENT_SNOOP_TIMEOUT))
        if counted != self.timeouts_expected:
            self.error(f"snoop-timeout event counter reads {counted}, expected {self.timeouts_expected}")

    def compare_memory(self):
        mismatches = 0
        for line, (data, poison) in self.model.memory.items():
            if line in self.model.undefined:
                continue
            got_data, got_poison = self.store.read(line)
            if got_poison != poison or (not poison and got_data != data):
                mismatches += 1
                if mismatches <= 10:
                    self.error(
                        f"memory line {line:#x}: data {got_data:#x} poison {got_poison}, "
                        f"model {data:#x} poison {poison}"
                    )
        if mismatches > 10:
            self.error(f"{mismatches} memory lines differ from the model")

    def require_commit_monitor(self):
        if not self.commit_monitor.present:
            self.error(
                f"commit monitor {self.commit_monitor.path()} not found, "
                "requests cannot be checked in commit order"
            )
            self.check()
