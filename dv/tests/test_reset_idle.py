import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from env import traffic
from env.directed_host import find_handle
from env.env import hold_reset, start_clock
from env.signals import value_of
from env.uvm_env import BenchBaseTest, DcohBaseTest
from model import spec

RESET_CYCLES = 20

# Edges at the start of reset that are not checked. One edge lets the
# synchronous reset act and the second allows a registered copy of rst_n.
RESET_SETTLE_CYCLES = 2

# Longer than the snoop filter and bias cache clear at full size (512 cycles),
# so that a port opened by init done alone, without the enable bit, is seen.
IDLE_CYCLES = 1024

CREDIT_GRANTS = 8
ID_ADDRESS = 0x000
ID_VALUE = int.from_bytes(b"AKDC", "big")
APB_MAX_WAIT_STATES = 1
WATCHDOG_CYCLES = 20_000


# PORT LISTS

def host_prefixes(dut):
    return ["h0", "h1"] if dut._name == "ak_dcoh_2h" else ["h0"]


def has_accelerator(dut):
    return dut._name == "ak_dcoh_1h"


def closed_outputs(dut):
    """Outputs that must stay 0 in reset and until the block is enabled."""
    names = []
    for host in host_prefixes(dut):
        for channel in ("req", "rwd", "birsp"):
            names += [f"{host}_{channel}_ready", f"{host}_{channel}_credit"]
        for channel in ("req", "rwd"):
            names.append(f"{host}_{channel}_wb_credit")
        for channel in ("ndr", "drs", "bisnp"):
            names.append(f"{host}_{channel}_valid")
    for memory in ("m0", "m1"):
        names += [f"{memory}_awvalid", f"{memory}_wvalid", f"{memory}_arvalid"]
    if has_accelerator(dut):
        names += ["acc_awready", "acc_wready", "acc_arready"]
    return names


def drive_idle_inputs(dut):
    for host in host_prefixes(dut):
        for channel in ("req", "rwd", "birsp"):
            getattr(dut, f"{host}_{channel}_valid").value = 0
        for channel in ("ndr", "drs", "bisnp"):
            getattr(dut, f"{host}_{channel}_ready").value = 1
            getattr(dut, f"{host}_{channel}_credit").value = 0
    for memory in ("m0", "m1"):
        for name in ("awready", "wready", "arready"):
            getattr(dut, f"{memory}_{name}").value = 1
        for name in ("bvalid", "rvalid"):
            getattr(dut, f"{memory}_{name}").value = 0
    if has_accelerator(dut):
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, f"acc_{name}").value = 0
        for name in ("bready", "rready"):
            getattr(dut, f"acc_{name}").value = 1


# CHECKERS

def is_zero(handle):
    return set(str(handle.value)) == {"0"}


class QuietChecker:
    """Samples the closed outputs at every rising edge while armed."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = [(name, getattr(dut, name))
                        for name in closed_outputs(dut)]
        self.armed = False
        self.cycle = 0
        self.checked = 0
        self.violations = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if not self.armed:
                continue
            self.checked += 1
            for name, handle in self.handles:
                if not is_zero(handle):
                    self.violations.append(
                        (self.cycle, int(self.dut.rst_n.value), name,
                         str(handle.value)))

    def report(self):
        assert self.checked > 0, "no cycle was checked"
        if self.violations:
            lines = [f"cycle {cycle} rst_n={reset}: {name}={value}"
                     for cycle, reset, name, value in self.violations[:10]]
            raise AssertionError(
                f"{len(self.violations)} samples of closed outputs were not 0:"
                "\n" + "\n".join(lines))


class ApbTrace:
    """Records the APB signals at every rising edge for cycle-exact checks."""

    def __init__(self, dut):
        self.dut = dut
        self.samples = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.samples.append({
                "rst_n": str(self.dut.rst_n.value),
                "psel": str(self.dut.apb_psel.value),
                "penable": str(self.dut.apb_penable.value),
                "pwrite": str(self.dut.apb_pwrite.value),
                "paddr": self.dut.apb_paddr.value,
                "pready": str(self.dut.apb_pready.value),
                "prdata": self.dut.apb_prdata.value,
                "pslverr": str(self.dut.apb_pslverr.value),
            })

    def release_edge(self, start):
        """Return the first edge after start that samples rst_n high."""
        return next(index for index in range(start + 1, len(self.samples))
                    if self.samples[index - 1]["rst_n"] == "0"
                    and self.samples[index]["rst_n"] == "1")

    def first_access(self, start):
        """Return (setup edge, completing edge) of the first transfer."""
        setup = next(index for index in range(start, len(self.samples))
                     if self.samples[index]["psel"] == "1")
        for index in range(setup + 1, len(self.samples)):
            sample = self.samples[index]
            if sample["penable"] == "1" and sample["pready"] == "1":
                return setup, index
        raise AssertionError("the APB transfer never completed")


# SEQUENCES

async def reset_and_read_id(dut, apb, quiet, trace):
    """Hold reset, then read the identification register in the first cycle
    after it ends and check the transfer edge by edge."""
    dut.rst_n.value = 0
    quiet.armed = False
    reset_start = len(trace.samples)
    await ClockCycles(dut.clk, RESET_SETTLE_CYCLES)
    quiet.armed = True
    await ClockCycles(dut.clk, RESET_CYCLES - RESET_SETTLE_CYCLES - 1)

    # The read is queued before the last reset edge, so the master drives the
    # setup phase in the same cycle that rst_n rises.
    read = cocotb.start_soon(apb.read(ID_ADDRESS))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    value = await read
    await RisingEdge(dut.clk)

    release_edge = trace.release_edge(reset_start)
    setup, done = trace.first_access(release_edge)
    assert setup == release_edge, \
        f"setup phase sampled {setup - release_edge} edges after reset ended"
    assert trace.samples[setup]["rst_n"] == "1"
    assert trace.samples[setup]["pwrite"] == "0"
    waits = done - setup - 1
    assert waits <= APB_MAX_WAIT_STATES, f"{waits} wait states"
    completed = trace.samples[done]
    assert completed["pslverr"] == "0", "PSLVERR on the identification read"
    assert completed["prdata"].is_resolvable, \
        f"PRDATA not known: {completed['prdata']}"
    assert int(completed["prdata"]) == ID_VALUE, \
        f"identification 0x{int(completed['prdata']):08x}, " \
        f"expected 0x{ID_VALUE:08x}"
    assert int.from_bytes(value, "little") == ID_VALUE


async def grant_credits(dut):
    """Return outbound credits as the link does after reset."""
    for _ in range(CREDIT_GRANTS):
        for host in host_prefixes(dut):
            for channel in ("ndr", "drs", "bisnp"):
                getattr(dut, f"{host}_{channel}_credit").value = 1
        await RisingEdge(dut.clk)
    for host in host_prefixes(dut):
        for channel in ("ndr", "drs", "bisnp"):
            getattr(dut, f"{host}_{channel}_credit").value = 0


class ResetBench:
    """Idle inputs, clock, APB master and the two checkers, with reset held."""

    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        hold_reset(dut)
        self.watchdog_cycles = watchdog_cycles

    def launch(self):
        dut = self.dut
        drive_idle_inputs(dut)
        start_clock(dut)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk,
                             timeout_max=APB_MAX_WAIT_STATES + 1)
        self.quiet = QuietChecker(dut)
        self.trace = ApbTrace(dut)
        cocotb.start_soon(self.quiet.run())
        cocotb.start_soon(self.trace.run())
        cocotb.start_soon(self._watchdog())

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, self.watchdog_cycles)
        raise AssertionError(f"watchdog: test still running after {self.watchdog_cycles} cycles")


class ResetIdleTest(BenchBaseTest):
    watchdog_cycles = WATCHDOG_CYCLES
    bench_class = ResetBench
    start_options = None


# TESTS

@pyuvm.test()
class test_closed_until_enable(ResetIdleTest):
    """Ports stay closed in reset and after it while the enable bit is
    clear, and the identification register answers at once."""

    async def scenario(self, bench):
        dut, apb, quiet, trace = bench.dut, bench.apb, bench.quiet, bench.trace

        await reset_and_read_id(dut, apb, quiet, trace)
        await grant_credits(dut)
        await ClockCycles(dut.clk, IDLE_CYCLES)
        quiet.report()


@pyuvm.test()
class test_second_reset(ResetIdleTest):
    """A second reset closes the ports again and the first access after it
    is answered like the first."""

    async def scenario(self, bench):
        dut, apb, quiet, trace = bench.dut, bench.apb, bench.quiet, bench.trace

        await reset_and_read_id(dut, apb, quiet, trace)
        await grant_credits(dut)
        await ClockCycles(dut.clk, IDLE_CYCLES // 4)

        await reset_and_read_id(dut, apb, quiet, trace)
        await grant_credits(dut)
        await ClockCycles(dut.clk, IDLE_CYCLES)
        quiet.report()


# RANDOM START
# Every register starts from a value drawn from the seed (random_start in the
# test list), so these tests see the flops that no reset reaches.

EVENT_SLOTS = 32
FIRST_LINE = 5
CREDIT_WAIT_CYCLES = 200
# Edges from the end of the enable write until the readies must be high
ENABLE_SETTLE_CYCLES = 2

# Data registers that go without reset. A random start leaves them non-zero,
# which shows that the simulator did draw the start values.
UNRESET_DATA = ("u_core.u_amo_unit.exec_old_q", "u_core.u_amo_unit.merge_line_q")


def host_path(host, unit):
    return f"u_core.u_lanes.u_{unit}0" if host == 0 else f"u_core.u_lanes.g_host1.u_{unit}1"


def state_probes(dut):
    """(path, value, from init done only) for state registers that must be idle."""
    probes = [
        ("u_core.u_tracker.u_entries.valid", 0, False),
        ("u_core.u_tracker.u_coh_queues.filled_q", 0, False),
        ("u_core.u_tracker.u_output.u_queues.filled_q", 0, False),
        ("u_core.u_tracker.idle", 1, True),  # the free list loads during init
        ("u_core.u_snoop.slot_state_q", 0, False),
        ("u_core.u_snoop.setinv_active_q", 0, False),
        ("u_core.u_snoop.setinv_pending_q", 0, False),
        ("u_core.u_snoop.done_valid_q", 0, False),
        ("u_core.u_filter.u_lock.state_q", 0, False),
        ("u_core.u_bias.u_seq.state_q", 0, False),
        ("u_core.u_bias.u_fill.state_q", 0, False),
        ("u_core.u_bias.u_lock.state_q", 0, False),
    ]
    for name in ("skid_valid_q", "launch_valid_q", "read_valid_q", "exec_valid_q",
                 "merge_valid_q", "forward_valid_q", "slot_valid_q", "slots_used_q",
                 "done_valid_q"):
        probes.append((f"u_core.u_amo_unit.{name}", 0, False))
    for channel in (0, 1):
        memory = f"u_core.u_mem{channel}"
        for name in ("table_rd_valid_q", "read_count_q", "u_ar_fifo.count", "u_r_fifo.count",
                     "u_slot_fifo.count", "u_write_side.table_wr_valid_q",
                     "u_write_side.write_count_q", "u_write_side.u_aw_fifo.count",
                     "u_write_side.u_wcmd_fifo.count", "u_write_side.u_w_fifo.count"):
            probes.append((f"{memory}.{name}", 0, False))
    for host in range(len(host_prefixes(dut))):
        ingress = host_path(host, "ingress")
        for fifo in ("u_req_fifo", "u_rwd_fifo", "u_req_writeback_fifo", "u_rwd_writeback_fifo"):
            probes.append((f"{ingress}.{fifo}.count", 0, False))
        egress = host_path(host, "egress")
        for queue in ("u_ndr.u_queue", "u_drs.u_queue"):
            probes.append((f"{egress}.{queue}.count", 0, False))
    return probes


def outbound_valids(dut):
    names = []
    for host in host_prefixes(dut):
        names += [f"{host}_{channel}_valid" for channel in ("ndr", "drs", "bisnp")]
    for memory in ("m0", "m1"):
        names += [f"{memory}_awvalid", f"{memory}_wvalid", f"{memory}_arvalid"]
    if has_accelerator(dut):
        names += ["acc_rvalid", "acc_bvalid"]
    return names + ["irq"]


def inbound_openers(dut):
    """Readies and credit returns, which stay low until init done and enable."""
    names = []
    for host in host_prefixes(dut):
        for channel in ("req", "rwd", "birsp"):
            names += [f"{host}_{channel}_ready", f"{host}_{channel}_credit"]
        names += [f"{host}_{channel}_wb_credit" for channel in ("req", "rwd")]
    if has_accelerator(dut):
        names += ["acc_awready", "acc_wready", "acc_arready"]
    return names


def credit_returns(dut):
    return [f"{host}_{name}" for host in host_prefixes(dut)
            for name in ("req_credit", "req_wb_credit", "rwd_credit", "rwd_wb_credit",
                         "birsp_credit")]


class StartMonitor:
    """Samples the ports and the state registers at every rising edge, from
    the edges after the start of reset until the first request is sent."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut
        self.valids = [(name, getattr(dut, name)) for name in outbound_valids(dut)]
        self.openers = [(name, getattr(dut, name)) for name in inbound_openers(dut)]
        self.credits = {name: getattr(dut, name) for name in credit_returns(dut)}
        self.readies = [(name, getattr(dut, name)) for host in host_prefixes(dut)
                        for name in (f"{host}_req_ready", f"{host}_rwd_ready",
                                     f"{host}_birsp_ready")]
        self.probes = []
        for path, value, after_init in state_probes(dut):
            try:
                handle = find_handle(dut, path)
            except AttributeError as problem:
                raise AssertionError(f"state register {path} not found ({problem})")
            self.probes.append((path, handle, value, after_init))
        self.armed = False
        self.initialized = False
        self.enabling = False  # the enable write has started
        self.enabled = False
        self.checked = 0
        self.counted = {name: 0 for name in self.credits}
        self.ready_checked = 0

    def arm(self):
        self.armed = True

    def stop(self):
        self.armed = False

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.armed:
                self.sample()

    def sample(self):
        self.checked += 1
        cycle = self.env.cycle
        for name, handle in self.valids:
            if value_of(handle) != 0:
                self.env.error(f"cycle {cycle}: {name} is {handle.value} before the first request")
        if not self.enabling:
            for name, handle in self.openers:
                if value_of(handle) != 0:
                    self.env.error(f"cycle {cycle}: {name} is {handle.value} before enable")
        else:
            for name, handle in self.credits.items():
                self.counted[name] += value_of(handle) == 1
        if self.enabled:
            for name, handle in self.readies:
                self.ready_checked += 1
                if value_of(handle) != 1:
                    self.env.error(f"cycle {cycle}: {name} is {handle.value} while enabled and idle")
        for path, handle, value, after_init in self.probes:
            if after_init and not self.initialized:
                continue
            if value_of(handle) != value:
                self.env.error(f"cycle {cycle}: {path} is {handle.value}, idle is {value}")

    def report(self):
        assert self.checked > 0 and self.ready_checked > 0, "no cycle was checked"
        for name, count in self.counted.items():
            if count != spec.INBOUND_CREDITS:
                self.env.error(f"{name}: {count} credits returned after enable, "
                               f"expected {spec.INBOUND_CREDITS}")


async def check_registers_at_reset(env):
    """Every register with a reset value in the specification reads it."""
    values = spec.reset_values(env.trackers, env.two_hosts, env.has_accel)
    values[spec.REG_ELOG_CYCLE] = 0  # head registers read 0 while the log is empty
    values[spec.REG_BIAS_CLEAR] = 0
    for event in range(EVENT_SLOTS):
        values[spec.event_reg(event)] = 0
    for addr, want in sorted(values.items()):
        got = await env.registers.read(addr)
        if got != want:
            env.error(f"register {addr:#05x} reads {got:#x} after reset, expected {want:#x}")
    status = await env.registers.read(spec.REG_STATUS)
    want = spec.STATUS_INIT_DONE | spec.STATUS_IDLE
    if status != want:
        env.error(f"STATUS {status:#x} after init, expected {want:#x}")


class RandomStartTest(DcohBaseTest):
    watchdog_cycles = 40_000
    start_options = None

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        for path in UNRESET_DATA:
            if value_of(find_handle(dut, path)) == 0:
                env.error(f"{path} starts at 0, so the registers did not start from random values")

        monitor = StartMonitor(env)
        cocotb.start_soon(monitor.run())
        env.in_reset = True
        dut.rst_n.value = 0
        for agent in env.host:
            agent.drive_reset()
        for channel in env.memory:
            channel.drive_reset()
        await ClockCycles(dut.clk, RESET_SETTLE_CYCLES)
        monitor.arm()
        await env.reset(RESET_CYCLES - RESET_SETTLE_CYCLES)

        await env.wait_init_done()
        monitor.initialized = True
        await check_registers_at_reset(env)
        await env.set_default_windows()
        await ClockCycles(dut.clk, IDLE_CYCLES // 4)

        monitor.enabling = True
        await env.registers.write(spec.REG_CTRL, 1)
        await ClockCycles(dut.clk, ENABLE_SETTLE_CYCLES)
        monitor.enabled = True
        await ClockCycles(dut.clk, CREDIT_WAIT_CYCLES)
        for agent in env.host:
            agent.expect_ready = True
        status = await env.registers.read(spec.REG_STATUS)
        if status != spec.STATUS_INIT_DONE | spec.STATUS_ENABLED | spec.STATUS_IDLE:
            env.error(f"STATUS {status:#x} after enable")
        monitor.stop()
        monitor.report()
        env.check()

        await self.first_requests(env)
        await env.finish("random_start")

    async def first_requests(self, env):
        for host in range(env.hosts):
            first = traffic.read(env, host, FIRST_LINE)
            env.send(first)
            await wait_answered(env, first)
            store = traffic.write(env, host, FIRST_LINE, env.rng.getrandbits(spec.LINE_BITS))
            env.send(store)
            await wait_answered(env, store)
            again = traffic.read(env, host, FIRST_LINE)
            env.send(again)
            await wait_answered(env, again)


async def wait_answered(env, req, limit=4000):
    for _ in range(limit):
        if (req.host, req.tag) not in env.scoreboard.pending and req.accept_cycle >= 0:
            return
        await ClockCycles(env.dut.clk, 1)
    env.error(f"{req.describe()} got no response")
    env.check()


@pyuvm.test()
class test_random_start_idle(RandomStartTest):
    """From random register values, reset leaves every outbound valid low,
    keeps the inbound readies and credits closed until init done and enable,
    gives the specified reset value on every register, keeps the state
    registers idle until the first request, and the first read, write and
    read back of each host complete. Run with seeds 1 to 12."""
