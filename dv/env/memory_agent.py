"""AXI4 memory slave for one channel, with poison per line and reordering across IDs."""

import random
from collections import deque

from model import spec
from model.reference import initial_line

from .signals import Port, bit, value_of

AXI_NAMES = [
    "awid", "awaddr", "awlen", "awsize", "awburst", "awvalid", "awready",
    "wdata", "wstrb", "wlast", "wuser", "wvalid", "wready",
    "bid", "bresp", "bvalid", "bready",
    "arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
    "rid", "rdata", "rresp", "rlast", "ruser", "rvalid", "rready",
]  # fmt: skip

STRB_ALL = (1 << spec.LINE_BYTES) - 1


def one_byte(strb):
    """The strobe of a flip's table write: a single byte."""
    return strb != 0 and strb & (strb - 1) == 0


class MemoryConfig:
    def __init__(self):
        self.read_latency = spec.MEMORY_LATENCY
        self.write_latency = spec.MEMORY_LATENCY
        self.jitter = 0  # extra random latency per transaction, reorders across IDs
        self.ready_probability = {"aw": 1.0, "w": 1.0, "ar": 1.0}
        self.stall_r_until = 0
        self.stall_b_until = 0


class MemoryStore:
    """Line contents and poison flags shared by both channels."""

    def __init__(self):
        self.lines = {}

    def read(self, line):
        return self.lines.get(line, (initial_line(line), False))

    def write(self, line, data, poison):
        self.lines[line] = (data, bool(poison))


class MemoryChannel:
    def __init__(self, env, channel, store):
        self.env = env
        self.channel = channel
        self.store = store
        self.rng = random.Random(env.seed * 17 + channel)
        self.config = MemoryConfig()
        self.port = Port(env.dut, f"m{channel}_", AXI_NAMES)
        self.read_faults = {}
        self.write_faults = {}
        self.byte_write_allowed = lambda line, strb: False  # partial writes allowed besides full lines
        self.on_write_strobe = lambda line, strb: None  # sees the strobe of every write before its data
        self.on_read = lambda line, cycle, fault: None  # sees every AR, with the fault armed for it
        self.on_read_data = lambda line, cycle: None  # sees every R handshake
        self.reset_state()

    def reset_state(self):
        self.aw_queue = deque()
        self.w_queue = deque()
        self.reads = {}  # id -> deque of [due, data, poison, resp, line]
        self.writes = {}  # id -> deque of [due, line, data, poison, resp]
        self.r_busy = None
        self.r_line = None
        self.b_busy = None
        self.last_aw_cycle = 0
        self.ready = {"aw": 0, "w": 0, "ar": 0}
        self.aw_count = 0
        self.w_count = 0
        self.read_count = 0
        self.write_count = 0
        self.port.forget()

    def outstanding(self):
        return (
            sum(len(q) for q in self.reads.values())
            + sum(len(q) for q in self.writes.values())
            + len(self.aw_queue)
            + (self.r_busy is not None)
            + (self.b_busy is not None)
        )

    def pending_write_lines(self):
        lines = {line for _, line, _ in self.aw_queue if line is not None}
        for queue in self.writes.values():
            lines.update(entry[1] for entry in queue)
        return lines

    # FAULTS
    def arm_read_fault(self, line, kind):
        self.read_faults.setdefault(line, []).append(kind)

    def arm_write_fault(self, line, kind):
        self.write_faults.setdefault(line, []).append(kind)

    # CYCLE
    def clock(self, cycle):
        port = self.port
        if self.ready["aw"] and bit(port["awvalid"]):
            self._take_aw(cycle)
        if self.ready["w"] and bit(port["wvalid"]):
            self._take_w()
        self._pair_writes(cycle)
        if self.ready["ar"] and bit(port["arvalid"]):
            self._take_ar(cycle)
        if self.r_busy is not None and bit(port["rready"]):
            self.r_busy = None
            self.on_read_data(self.r_line, cycle)
        if self.b_busy is not None and bit(port["bready"]):
            self.b_busy = None

        for name in ("aw", "w", "ar"):
            ready = int(self.rng.random() < self.config.ready_probability[name])
            self.ready[name] = ready
            port.drive(f"{name}ready", ready)
        self._drive_r(cycle)
        self._drive_b(cycle)

    def _check_command(self, kind, ident, addr, length, size, burst):
        where = f"m{self.channel} {kind}"
        if None in (ident, addr, length, size, burst):
            self.env.error(f"{where}: X on the command")
            return None
        if addr & 0x3F:
            self.env.error(f"{where}: address {addr:#x} not line aligned")
        if length != 0 or size != spec.AXI_SIZE_LINE or burst != spec.AXI_BURST_INCR:
            self.env.error(f"{where}: len {length} size {size} burst {burst}")
        line = addr >> 6
        if spec.mem_channel(line) != self.channel:
            self.env.error(f"{where}: line {line:#x} on the wrong channel")
        if ident != spec.mem_id(line):
            self.env.error(f"{where}: id {ident:#x} for line {line:#x}, expected {spec.mem_id(line):#x}")
        return line

    def _take_aw(self, cycle):
        port = self.port
        ident = value_of(port["awid"])
        line = self._check_command(
            "AW",
            ident,
            value_of(port["awaddr"]),
            value_of(port["awlen"]),
            value_of(port["awsize"]),
            value_of(port["awburst"]),
        )
        self.aw_count += 1
        self.aw_queue.append((ident, line, cycle))

    def _take_w(self):
        port = self.port
        if self.w_count >= self.aw_count:
            self.env.error(f"m{self.channel}: W before its AW")
        self.w_count += 1
        strb = value_of(port["wstrb"])
        last = value_of(port["wlast"])
        if strb is None or last != 1:
            self.env.error(f"m{self.channel} W: strobe {strb} last {last}")
        data = value_of(port["wdata"])
        poison = value_of(port["wuser"])
        if data is None or poison is None:
            self.env.error(f"m{self.channel} W: X on data or poison")
            data, poison = 0, 1
        self.w_queue.append((data, poison, STRB_ALL if strb is None else strb))

    def _pair_writes(self, cycle):
        while self.aw_queue and self.w_queue:
            ident, line, aw_cycle = self.aw_queue.popleft()
            data, poison, strb = self.w_queue.popleft()
            if line is None:
                continue
            if strb != STRB_ALL:
                # Only table writes may be partial (a flip's single byte, or a
                # write back that leaves out the bytes of flipped pages). Any
                # other partial write is flagged and merged as memory would, so
                # that later checks see real contents.
                if not self.byte_write_allowed(line, strb):
                    self.env.error(f"m{self.channel} W: strobe {strb:#x} for line {line:#x}")
                data = self._merge(line, data, strb)
            resp = spec.AXI_OKAY
            faults = self.write_faults.get(line)
            if faults:
                resp = spec.AXI_SLVERR if faults.pop(0) == "slverr" else spec.AXI_DECERR
            due = cycle + self.config.write_latency + self._jitter()
            self.writes.setdefault(ident, deque()).append([due, line, data, poison, resp])
            self.write_count += 1
            # The write was decided when its AW went, which the host checks go by
            self.last_aw_cycle = aw_cycle
            self.on_write_strobe(line, strb)
            self.env.on_memory_write(line, data, poison)

    def _merge(self, line, data, strb):
        old = self.store.read(line)[0]
        for queue in self.writes.values():
            for entry in queue:
                if entry[1] == line:
                    old = entry[2]
        for byte in range(spec.LINE_BYTES):
            if not strb >> byte & 1:
                mask = 0xFF << (8 * byte)
                data = (data & ~mask) | (old & mask)
        return data

    def _take_ar(self, cycle):
        port = self.port
        ident = value_of(port["arid"])
        line = self._check_command(
            "AR",
            ident,
            value_of(port["araddr"]),
            value_of(port["arlen"]),
            value_of(port["arsize"]),
            value_of(port["arburst"]),
        )
        if line is None:
            return
        data, poison = self.store.read(line)
        resp = spec.AXI_OKAY
        faults = self.read_faults.get(line)
        kind = faults.pop(0) if faults else None
        self.on_read(line, cycle, kind)
        if kind is not None:
            if kind == "poison":
                poison = True
            else:
                resp = spec.AXI_SLVERR if kind == "slverr" else spec.AXI_DECERR
        due = cycle + self.config.read_latency + self._jitter()
        self.reads.setdefault(ident, deque()).append([due, data, poison, resp, line])
        self.read_count += 1

    def _jitter(self):
        if self.config.jitter:
            return self.rng.randrange(self.config.jitter + 1)
        return 0

    def _pick(self, queues, cycle):
        due = [ident for ident, queue in queues.items() if queue and queue[0][0] <= cycle]
        if not due:
            return None
        return self.rng.choice(due)

    def _drive_r(self, cycle):
        port = self.port
        if self.r_busy is None and cycle >= self.config.stall_r_until:
            ident = self._pick(self.reads, cycle)
            if ident is not None:
                _, data, poison, resp, line = self.reads[ident].popleft()
                self.r_busy = ident
                self.r_line = line
                port.drive("rid", ident)
                port.drive("rdata", data)
                port.drive("ruser", int(poison))
                port.drive("rresp", resp)
                port.drive("rlast", 1)
        port.drive("rvalid", int(self.r_busy is not None))

    def _drive_b(self, cycle):
        port = self.port
        if self.b_busy is None and cycle >= self.config.stall_b_until:
            ident = self._pick(self.writes, cycle)
            if ident is not None:
                _, line, data, poison, resp = self.writes[ident].popleft()
                # The write becomes visible when its B starts, so a read issued
                # before the B arrives returns the old line.
                self.store.write(line, data, poison)
                self.env.on_memory_write_response(line)
                self.b_busy = ident
                port.drive("bid", ident)
                port.drive("bresp", resp)
        port.drive("bvalid", int(self.b_busy is not None))

    def drive_reset(self):
        for name in ("awready", "wready", "arready", "rvalid", "bvalid"):
            self.port.drive(name, 0)
        self.reset_state()
