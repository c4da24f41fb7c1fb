import cocotb
from cocotb.triggers import Event
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

from .commit_monitor import CommitMonitor
from .env import DcohEnv, hold_reset
from .host_agent import HostAgent
from .memory_agent import MemoryChannel
from .registers import Registers
from .scoreboard import Scoreboard


# COMPONENTS
class HostAgentComponent(uvm_component):
    def build_phase(self):
        bench = ConfigDB().get(self, "", "bench")
        self.agent = HostAgent(bench, ConfigDB().get(self, "", "index"))


class MemoryChannelComponent(uvm_component):
    def build_phase(self):
        bench = ConfigDB().get(self, "", "bench")
        self.channel = MemoryChannel(bench, ConfigDB().get(self, "", "index"), bench.store)


class RegistersComponent(uvm_component):
    def build_phase(self):
        self.registers = Registers(ConfigDB().get(self, "", "bench"))


class CommitMonitorComponent(uvm_component):
    def build_phase(self):
        self.monitor = CommitMonitor(ConfigDB().get(self, "", "bench"))


class ScoreboardComponent(uvm_component):
    def build_phase(self):
        self.scoreboard = Scoreboard(ConfigDB().get(self, "", "bench"))


# ENVIRONMENT
class DcohUvmEnv(uvm_env):
    """Builds the bench parts as components around one shared DcohEnv, or
    around the subclass of it that the test names as its bench class."""

    def build_phase(self):
        dut = ConfigDB().get(self, "", "DUT")
        self.start_options = ConfigDB().get(self, "", "start_options")
        bench_class = ConfigDB().get(self, "", "bench_class", DcohEnv)
        self.bench = bench_class(
            dut,
            watchdog_cycles=ConfigDB().get(self, "", "watchdog_cycles"),
            build_parts=False,
            **ConfigDB().get(self, "", "bench_options", {}),
        )
        self.ready = Event()
        ConfigDB().set(self, "*", "bench", self.bench)

        self.scoreboard = ScoreboardComponent.create("scoreboard", self)
        self.memory = []
        for channel in (0, 1):
            name = f"memory{channel}"
            ConfigDB().set(self, name, "index", channel)
            self.memory.append(MemoryChannelComponent.create(name, self))
        self.host = []
        for host in range(self.bench.hosts):
            name = f"host{host}"
            ConfigDB().set(self, name, "index", host)
            self.host.append(HostAgentComponent.create(name, self))
        self.registers = RegistersComponent.create("registers", self)
        self.commit_monitor = CommitMonitorComponent.create("commit_monitor", self)

    def connect_phase(self):
        self.bench.attach(
            scoreboard=self.scoreboard.scoreboard,
            memory=[component.channel for component in self.memory],
            host=[component.agent for component in self.host],
            registers=self.registers.registers,
            commit_monitor=self.commit_monitor.monitor,
        )

    async def run_phase(self):
        self.bench.launch()
        if self.start_options is not None:
            await self.bench.bring_up(**self.start_options)
        self.ready.set()


class BenchUvmEnv(uvm_env):
    """Holds a bench that builds its own parts, for tests that drive the block
    without the agents (directed hosts, the register probe, the reset checks).
    The bench class takes the watchdog length, starts its clock and watchdog
    in launch() and, unless start options are None, brings the block up in
    start_up(**options)."""

    def build_phase(self):
        dut = ConfigDB().get(self, "", "DUT")
        self.start_options = ConfigDB().get(self, "", "start_options")
        bench_class = ConfigDB().get(self, "", "bench_class")
        self.bench = bench_class(
            dut,
            watchdog_cycles=ConfigDB().get(self, "", "watchdog_cycles"),
            **ConfigDB().get(self, "", "bench_options", {}),
        )
        self.ready = Event()

    async def run_phase(self):
        self.bench.launch()
        if self.start_options is not None:
            await self.bench.start_up(**self.start_options)
        self.ready.set()


# BASE TEST
class DcohBaseTest(uvm_test):
    """Tests override the settings below and scenario(), which runs once the
    block is out of reset with its windows set and enabled. With start options
    of None the scenario brings the block up itself."""

    watchdog_cycles = 200_000
    start_options = {}
    bench_class = DcohEnv
    bench_options = {}
    coherent = False  # hosts cache lines and take snoops
    env_class = DcohUvmEnv

    def build_phase(self):
        hold_reset(cocotb.top)
        ConfigDB().set(None, "*", "DUT", cocotb.top)
        ConfigDB().set(None, "*", "watchdog_cycles", self.watchdog_cycles)
        start_options = None if self.start_options is None else dict(self.start_options)
        ConfigDB().set(None, "*", "start_options", start_options)
        ConfigDB().set(None, "*", "bench_class", self.bench_class)
        bench_options = dict(self.bench_options)
        if self.coherent:
            bench_options["coherent"] = True
        ConfigDB().set(None, "*", "bench_options", bench_options)
        self.env = self.env_class.create("env", self)

    def connect_phase(self):
        self.configure(self.env.bench)

    def configure(self, env):
        """Settings of the parts that must be in place before the clock starts."""

    async def run_phase(self):
        self.raise_objection()
        await self.env.ready.wait()
        await self.scenario(self.env.bench)
        self.drop_objection()

    async def scenario(self, env):
        raise NotImplementedError


class BenchBaseTest(DcohBaseTest):
    """A test on a bench of its own class, built by BenchUvmEnv."""

    env_class = BenchUvmEnv
    bench_class = None


class ModelOnlyTest(DcohBaseTest):
    """A test of the testbench's own files and models, with no bench and no
    clock. scenario() gets None."""

    env_class = None

    def build_phase(self):
        # A test without a bench that runs first ends before the first
        # evaluation, so reset and the clock are held here as well.
        hold_reset(cocotb.top)
        self.env = None

    def connect_phase(self):
        pass

    async def run_phase(self):
        self.raise_objection()
        await self.scenario(None)
        self.drop_objection()
