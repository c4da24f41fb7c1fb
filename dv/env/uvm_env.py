import cocotb
from cocotb.triggers import Event
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

from .commit_monitor import CommitMonitor
from .env import DcohEnv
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
    """Builds the bench parts as components around one shared DcohEnv."""

    def build_phase(self):
        dut = ConfigDB().get(self, "", "DUT")
        self.start_options = ConfigDB().get(self, "", "start_options")
        self.bench = DcohEnv(
            dut,
            watchdog_cycles=ConfigDB().get(self, "", "watchdog_cycles"),
            build_parts=False,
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
        await self.bench.bring_up(**self.start_options)
        self.ready.set()


# BASE TEST
class DcohBaseTest(uvm_test):
    """Tests override the settings below and scenario(), which runs once the
    block is out of reset with its windows set and enabled."""

    watchdog_cycles = 200_000
    start_options = {}

    def build_phase(self):
        ConfigDB().set(None, "*", "DUT", cocotb.top)
        ConfigDB().set(None, "*", "watchdog_cycles", self.watchdog_cycles)
        ConfigDB().set(None, "*", "start_options", dict(self.start_options))
        self.env = DcohUvmEnv.create("env", self)

    async def run_phase(self):
        self.raise_objection()
        await self.env.ready.wait()
        await self.scenario(self.env.bench)
        self.drop_objection()

    async def scenario(self, env):
        raise NotImplementedError
