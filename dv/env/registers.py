import logging

from cocotb.triggers import Lock, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from model import spec
from model.reference import LogEntry

APB_MAX_WAIT_STATES = 1


class Registers:
    """APB access to the register map through cocotbext-apb. The master
    compares PSLVERR with the expected value and raises inside its own task
    on a mismatch or on more than one wait state, which fails the test."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.lock = Lock()
        self.pop_lock = Lock()  # a background drain and the end of test may pop at once
        # The master reseeds the global random generator from seednum, so it
        # gets the test's seed to keep runs repeatable.
        self.apb = ApbMaster(
            ApbBus.from_prefix(self.dut, "apb"), self.dut.clk,
            timeout_max=APB_MAX_WAIT_STATES + 1, seednum=env.seed,
        )
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

    # The master reports a transfer done in its access phase and releases the
    # bus on the next edge, so each access waits for that edge before the
    # lock lets another one start.
    async def read(self, addr, error=False):
        async with self.lock:
            data = await self.apb.read(addr, error_expected=error)
            await RisingEdge(self.dut.clk)
        return data

    async def write(self, addr, value, error=False):
        async with self.lock:
            await self.apb.write(addr, value, error_expected=error)
            await RisingEdge(self.dut.clk)

    async def pop_log(self):
        """Oldest error log entry, popped, or None when the log is empty."""
        async with self.pop_lock:
            status = await self.read(spec.REG_ELOG_STATUS)
            if status & 0x3F == 0:
                return None
            head = await self.read(spec.REG_ELOG_HEAD0)
            low = await self.read(spec.REG_ELOG_ADDR_LO)
            high = await self.read(spec.REG_ELOG_ADDR_HI)
            await self.write(spec.REG_ELOG_POP, 0)
        return LogEntry(
            klass=head & 0x1F,
            source=(head >> 8) & 0x3,
            tag=(head >> 16) & 0x3FF,
            addr=((high & 0xFFFFF) << 32) | low,
        )
