"""Bias table set-up and the checks of every table write against the model."""

from dataclasses import dataclass

from cocotb.triggers import ClockCycles, RisingEdge

from model import spec
from model.bias import PAGES_PER_TABLE_LINE, lines_of_page, page_of_line

from .memory_agent import STRB_ALL, one_byte
from .signals import value_of

# Table placed above every window of the environment
TABLE_BASE_MB = 0x100
TABLE_SIZE_MB = 1
CLEAR_POLL_CYCLES = 32
# The clear writes one line per channel and cycle at best, so four times the
# line count leaves room for a clear at an eighth of that rate.
CLEAR_CYCLES_PER_LINE = 4
# Idle flag of the bias unit's flip sequencer, below the top of both builds
FLIP_IDLE_PATH = ("u_core", "u_bias", "seq_idle")


@dataclass
class TableWrite:
    cycle: int
    line: int
    data: int
    poison: bool
    flip: object = None  # the flip it was taken as, or None for a clear write
    strobe: int = STRB_ALL


class BiasWatch:
    """Sits between the memory agents and the environment. Every write to a
    table line is matched to a flip the model allows, or to a clear, and a
    flip to device bias is checked to come after every host let go of the
    page's lines. A table line whose read failed is to be written back as
    host bias, and is not to be read again before that write's response."""

    def __init__(self, env):
        self.env = env
        self.bias = env.model.bias
        self.writes = []  # TableWrite
        self.clearing = False
        self.clear_writes = []
        self.flip_writes = 0
        self.internal_entries = []  # log entries of table faults taken from the log
        self.internal_expected = []  # (class, address) of table faults still to be logged
        self.armed_fills = set()  # table lines whose next read is to fail
        self.repair_writes = {}  # table line -> cycle of its write back, until its response
        self._strobes = {}  # table line -> strobe of the write being taken
        self._pass_write = env.on_memory_write
        env.on_memory_write = self.on_memory_write
        self._pass_response = env.on_memory_write_response
        env.on_memory_write_response = self.on_memory_write_response
        for channel in env.memory:
            channel.byte_write_allowed = self._byte_write_allowed
            channel.on_write_strobe = self._on_write_strobe
            channel.on_read = self._on_read

    def _is_table_write(self, line):
        """A line of the table, or one whose write back is due from a table
        that has moved since its read."""
        if line in self.bias.repairs_due:
            return True
        return bool(self.bias.size_mb) and self.bias.is_table_line(line)

    def _byte_write_allowed(self, line, strb):
        """A flip writes its page's byte alone, and the write back of a failed
        read leaves out only the bytes of pages that flipped meanwhile."""
        if not self._is_table_write(line):
            return False
        return one_byte(strb) or self.bias.repair_strobe_allowed(line, strb)

    def _on_write_strobe(self, line, strb):
        if self._is_table_write(line):
            self._strobes[line] = strb

    # MEMORY READS
    def _on_read(self, line, cycle, fault):
        if line not in self.repair_writes and not self._is_table_write(line):
            return
        if fault is not None and line in self.armed_fills:
            self.armed_fills.discard(line)
            return
        if line in self.bias.repairs_due:
            self.env.error(
                f"cycle {cycle}: table line {line:#x} read again before its write back as host bias"
            )
        elif line in self.repair_writes:
            self.env.error(
                f"cycle {cycle}: table line {line:#x} read again before the response of its write back "
                f"as host bias, written at cycle {self.repair_writes[line]}"
            )

    def on_memory_write_response(self, line):
        self.repair_writes.pop(line, None)
        self._pass_response(line)

    # MEMORY WRITES
    def on_memory_write(self, line, data, poison):
        if not self._is_table_write(line):
            self._pass_write(line, data, poison)
            return
        cycle = self.env.cycle
        strobe = self._strobes.pop(line, STRB_ALL)
        record = TableWrite(cycle, line, data, bool(poison), strobe=strobe)
        self.writes.append(record)
        if line in self.bias.repairs_due and not one_byte(strobe):
            # A write of the line that is not a flip's can only be its write back
            problem = self.bias.repair_problem(line, data, poison, strobe)
            if problem is not None:
                # Reported once, and memory taken as written so that later
                # checks go by what the table holds
                self.env.error(f"cycle {cycle}: {problem}")
                self.env.model.write_line(line, data, poison)
                return
            self.bias.take_repair(line, data, poison, cycle, strobe)
            self.repair_writes[line] = cycle
            self.env.log.debug("cycle %d: table line %#x written back as host bias", cycle, line)
            return
        if self.clearing and data == 0 and not poison:
            self.clear_writes.append(record)
            return
        # Only flips write the table outside a clear
        self.flip_writes += 1
        flip, problem = self.bias.classify_write(line, data, poison)
        if problem is not None:
            self.env.error(problem)
            # Keep the model in step with memory so that one fault is reported once
            self.env.model.write_line(line, data, poison)
            return
        problem = self.bias.flip_problem(flip)
        if problem is not None:
            # Reported, then taken as done so that what follows is checked against it
            self.env.error(problem)
        record.flip = flip
        if flip.to_device:
            self._check_page_released(flip.page, cycle)
        self.bias.apply_flip(flip, cycle)
        self.env.log.debug(
            "cycle %d: page %#x flipped to %s bias", cycle, flip.page, "device" if flip.to_device else "host"
        )

    def _check_page_released(self, page, cycle):
        lines = set(lines_of_page(page))
        for agent in self.env.host:
            held = sorted(line for line in agent.cache.lines if line in lines)
            if held:
                self.env.error(
                    f"h{agent.host}: page {page:#x} flipped to device bias at cycle {cycle} while the "
                    f"host holds line {held[0]:#x}"
                )
            for snoop in agent.live_snoops(cycle):
                if snoop.line in lines:
                    self.env.error(
                        f"h{agent.host}: page {page:#x} flipped to device bias at cycle {cycle} before "
                        f"the host answered the INV of line {snoop.line:#x}"
                    )

    def flips(self, to_device=None):
        return [
            write.flip
            for write in self.writes
            if write.flip is not None and (to_device is None or write.flip.to_device == to_device)
        ]

    def flipped_pages(self, to_device):
        return [flip.page for flip in self.flips(to_device)]

    # REGISTERS
    async def configure(self, base_mb=None, size_mb=None, threshold=None, window=None):
        """Write the given bias registers, and only those."""
        registers = self.env.registers
        for register, value in (
            (spec.REG_BIAS_BASE, base_mb),
            (spec.REG_BIAS_SIZE, size_mb),
            (spec.REG_FLIP_THRESHOLD, threshold),
            (spec.REG_FLIP_WINDOW, window),
        ):
            if value is not None:
                await registers.write(register, value)
        self.bias.configure(base_mb, size_mb, threshold, window)

    async def clear(self):
        """Start the clear and wait for it to read 0; returns the cycles it took."""
        registers = self.env.registers
        self.clearing = True
        self.clear_writes = []
        start = self.env.cycle
        limit = CLEAR_CYCLES_PER_LINE * self.bias.table_lines() + 1000
        await registers.write(spec.REG_BIAS_CLEAR, 1)
        while await registers.read(spec.REG_BIAS_CLEAR) & 1:
            if self.env.cycle - start > limit:
                self.env.error(f"BIAS_CLEAR still reads 1 after {limit} cycles")
                break
            await ClockCycles(self.env.dut.clk, CLEAR_POLL_CYCLES)
        self.clearing = False
        written = {write.line for write in self.clear_writes}
        if len(written) < self.bias.table_lines():
            self.env.error(f"the clear wrote {len(written)} of {self.bias.table_lines()} table lines")
        self.bias.clear()
        return self.env.cycle - start

    async def set_up(self, threshold=None, window=None, size_mb=TABLE_SIZE_MB, clear=True):
        """Place and clear the table, then enable the block. Without clear the
        memory model is loaded with the zeros a clear would write, which
        saves the clear's run time and leaves the same table."""
        await self.configure(TABLE_BASE_MB, size_mb, threshold, window)
        if clear:
            await self.clear()
        else:
            first = self.bias.first_table_line()
            for line in range(first, first + self.bias.table_lines()):
                self.env.store.write(line, 0, False)
            self.bias.clear()
        await self.env.enable()

    async def empty_cache(self):
        """A change of BIAS_SIZE empties the bias cache, and changing it back
        leaves every page where it was. Only used while no request is in flight."""
        size = self.bias.size_mb
        await self.env.registers.write(spec.REG_BIAS_SIZE, size + 1)
        self.bias.configure(size_mb=size + 1)
        await self.env.registers.write(spec.REG_BIAS_SIZE, size)
        self.bias.configure(size_mb=size)

    async def flip_count(self):
        return await self.env.registers.read(spec.event_reg(spec.EVENT_BIAS_FLIP))

    # FAULTS
    def fail_next_fill(self, page, kind):
        """The next read of the page's table line returns poison, SLVERR or DECERR."""
        line = self.bias.table_line(page)
        self.env.memory[spec.mem_channel(line)].arm_read_fault(line, kind)
        self.armed_fills.add(line)
        self.bias.read_failed(line)
        self.internal_expected.append((spec.ELOG_BIAS_READ, line << 6))

    def fail_next_write(self, line, kind, logged_addr):
        """The next write of a table line gets SLVERR or DECERR, which leaves
        the line undefined and logs the given address."""
        self.env.memory[spec.mem_channel(line)].arm_write_fault(line, kind)
        self.env.model.undefined.add(line)
        self.internal_expected.append((spec.ELOG_MEM_WRITE_ERR, logged_addr))

    # END OF TEST
    async def take_internal_entries(self):
        """Move the log entries of table faults out of the scoreboard's log
        and check them here. The specification gives their class, source and
        address but not their tag."""
        await self.env.drain_log()
        classes = {spec.ELOG_BIAS_READ} | {klass for klass, _ in self.internal_expected}
        seen = self.env.scoreboard.seen_log
        taken = [entry for entry in seen if entry.klass in classes and entry.source == spec.SRC_INTERNAL]
        taken += [entry for entry in seen if entry.klass == spec.ELOG_BIAS_READ and entry not in taken]
        self.env.scoreboard.seen_log = [entry for entry in seen if entry not in taken]
        self.internal_entries += taken
        for entry in taken:
            key = (entry.klass, entry.addr)
            if entry.source != spec.SRC_INTERNAL or key not in self.internal_expected:
                self.env.error(
                    f"error log entry of class {entry.klass} from source {entry.source} for address "
                    f"{entry.addr:#x}, expected one of {[(k, hex(a)) for k, a in self.internal_expected]} "
                    f"from source {spec.SRC_INTERNAL}"
                )
            else:
                self.internal_expected.remove(key)

    async def check(self, flips=None):
        """Table contents, flip count and the flips the model still waits for."""
        await self.take_internal_entries()
        for klass, addr in self.internal_expected:
            self.env.error(f"no error log entry of class {klass} for address {addr:#x}")
        for line in sorted(self.armed_fills):
            self.env.error(f"table line {line:#x} armed to fail its next read was never read")
        for line in sorted(self.bias.repairs_due - self.armed_fills):
            self.env.error(f"table line {line:#x} whose read failed was not written back as host bias")
        for line, cycle in sorted(self.repair_writes.items()):
            self.env.error(f"the write back of table line {line:#x} at cycle {cycle} got no response")
        for flip in self.bias.missing_flips():
            self.env.error(
                f"{flip.cause.describe()} met device-biased page {flip.page:#x} and no flip to host bias followed"
            )
        counted = await self.flip_count()
        expected = self.flip_writes if flips is None else flips
        if counted != expected:
            self.env.error(f"bias flip event counter reads {counted}, expected {expected}")
        if flips is not None and self.flip_writes != flips:
            self.env.error(f"{self.flip_writes} flips written to the table, expected {flips}")
        self.compare_table()

    def compare_table(self):
        bias = self.bias
        lines = set(bias.cleared) | {line for line in self.env.model.memory if bias.is_table_line(line)}
        wrong = 0
        for line in sorted(lines - self.env.model.undefined):
            want = self.env.model.read_line(line)
            got = self.env.store.read(line)
            if (got[0], bool(got[1])) != (want[0], bool(want[1])):
                wrong += 1
                if wrong <= 4:
                    self.env.error(
                        f"table line {line:#x} holds {got[0]:#x} poison {int(got[1])}, "
                        f"model {want[0]:#x} poison {int(want[1])}"
                    )
        if wrong > 4:
            self.env.error(f"{wrong} table lines differ from the model")

    def table_byte(self, page):
        data, _ = self.env.store.read(self.bias.table_line(page))
        return (data >> (8 * (page % PAGES_PER_TABLE_LINE))) & 0xFF


def find_flip_idle(dut):
    handle = dut
    try:
        for name in FLIP_IDLE_PATH:
            handle = getattr(handle, name)
        return handle
    except AttributeError:
        return None


async def wait_flip_idle(env):
    """Wait for a flip that runs after the last response to finish. Its
    probes and recalls take internal tracker entries, whose pool shrinks
    with the tracker, so a flip runs longer at the reduced size and no fixed
    wait suits both sizes. The wait is only a point to check from; every
    result is still checked against the model."""
    handle = find_flip_idle(env.dut)
    if handle is None:
        env.error(f"flip sequencer flag {'.'.join(FLIP_IDLE_PATH)} not found, a running flip cannot be awaited")
        return False
    # A flip whose recalls time out ends after two snoop timeouts at most
    limit = 2 * env.model.snoop_timeout + 4096
    for _ in range(limit):
        if value_of(handle) == 1:
            return True
        await RisingEdge(env.dut.clk)
    env.error(f"a flip still ran {limit} cycles after the last response")
    return False


async def wait_answered(env, requests, limit=20_000):
    """Wait for the responses of the requests; False and an error when one is missing."""
    requests = [request for request in requests if request is not None]
    for _ in range(limit):
        if all(request.response_cycle >= 0 for request in requests):
            return True
        await RisingEdge(env.dut.clk)
    for request in requests:
        if request.response_cycle < 0:
            env.error(f"{request.describe()} got no response within {limit} cycles")
    return False


def held_lines_of_page(agent, page):
    lines = set(lines_of_page(page))
    return sorted(line for line in agent.cache.lines if line in lines)


def snoops_of_page(agent, page, since=0):
    return [snoop for snoop in agent.snoops[since:] if snoop.line is not None and page_of_line(snoop.line) == page]
