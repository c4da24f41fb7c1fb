"""APB access to the register map."""

from cocotb.triggers import Lock, ReadOnly, RisingEdge

from model import spec
from model.reference import LogEntry

from .signals import bit, value_of

APB_TIMEOUT = 64


class Registers:
    """APB master. cocotbext-apb raises PSLVERR inside its own task, which
    ends the driver, so a probe of an unexpected error needs this one."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.lock = Lock()
        self.pop_lock = Lock()  # a background drain and the end of test may pop at once
        self.max_wait_states = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(self.dut, f"apb_{name}").value = 0

    async def transfer(self, addr, write, value=0):
        """One APB transfer; returns (read data, pslverr)."""
        dut = self.dut
        async with self.lock:
            await RisingEdge(dut.clk)
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = int(write)
            dut.apb_paddr.value = addr
            dut.apb_pwdata.value = value
            dut.apb_pstrb.value = 0xF if write else 0
            await RisingEdge(dut.clk)
            dut.apb_penable.value = 1
            waits = 0
            while True:
                await RisingEdge(dut.clk)
                if bit(dut.apb_pready):
                    break
                waits += 1
                if waits > APB_TIMEOUT:
                    self.env.error(f"APB transfer to {addr:#x} never completed")
                    break
            self.max_wait_states = max(self.max_wait_states, waits)
            if waits > 1:
                self.env.error(f"APB transfer to {addr:#x} took {waits} wait states")
            data = value_of(dut.apb_prdata)
            error = bit(dut.apb_pslverr)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
        return (0 if data is None else data), error

    async def read(self, addr, error=False):
        data, got_error = await self.transfer(addr, False)
        if got_error != int(error):
            self.env.error(f"APB read of {addr:#05x}: PSLVERR {got_error}, expected {int(error)}")
        return data

    async def write(self, addr, value, error=False):
        _, got_error = await self.transfer(addr, True, value)
        if got_error != int(error):
            self.env.error(f"APB write of {addr:#05x}: PSLVERR {got_error}, expected {int(error)}")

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
