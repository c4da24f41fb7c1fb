import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from env.env import hold_reset, start_clock
from env.uvm_env import BenchBaseTest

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
