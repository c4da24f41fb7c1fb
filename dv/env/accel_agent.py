"""Accelerator AXI5 master, the port's rules and the checks of its responses."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.axi.axi_channels import AxiARBus, AxiARSource, AxiARTransaction, AxiBBus, AxiBSink
from cocotbext.axi.stream import define_stream

from model import spec
from model.reference import Request, initial_line

from .env import DcohEnv
from .memory_agent import one_byte
from .signals import bit, value_of

# AXI ENCODINGS
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}

ATOP_STORE = 0x10
ATOP_LOAD = 0x20
ATOP_SWAP = 0x30
ATOP_COMPARE = 0x31
ATOP_BIG_ENDIAN = 0x08
ATOP_ADD = 0
ATOP_CLR = 1
ATOP_EOR = 2
ATOP_SET = 3
ATOP_SMAX = 4
ATOP_SMIN = 5
ATOP_UMAX = 6
ATOP_UMIN = 7
ATOP_OPS = range(8)
ATOP_OP_NAMES = ["ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"]
ATOP_TO_AMO = {
    ATOP_ADD: spec.AMO_ADD,
    ATOP_CLR: spec.AMO_AND,
    ATOP_EOR: spec.AMO_XOR,
    ATOP_SET: spec.AMO_OR,
    ATOP_SMAX: spec.AMO_SMAX,
    ATOP_SMIN: spec.AMO_SMIN,
    ATOP_UMAX: spec.AMO_UMAX,
    ATOP_UMIN: spec.AMO_UMIN,
}
AMO_SIZE_OF_BYTES = {4: 0, 8: 1, 16: 2}

# PORT
LINE_BYTES = 64
PAGE_BYTES = 4096
LINES_PER_PAGE = PAGE_BYTES // LINE_BYTES
STRB_ALL = (1 << LINE_BYTES) - 1
POISON_ALL = 0xFF
IDS = 256
READ_BURSTS = 256
READ_LINES = 256
WRITE_BURSTS = 256
TAG_WRITE = 1 << 9
TABLE_LIMIT_MB = 256

# CHECKS
ENABLE_SLACK = 4  # cycles from a CTRL write to the port's address ready
PROGRESS_LIMIT = 3_000
BOUND_CHECK_PERIOD = 64
MODEL_TAG_BASE = 1 << 16  # above every host tag

# CHANNELS
# The package's channel drivers carry no ATOP or poison, so these add them.
AccAWBus, AccAWTransaction, AccAWSource, _, _ = define_stream(
    "AccAW",
    signals=["awid", "awaddr", "awlen", "awsize", "awburst", "awatop", "awvalid", "awready"],
    signal_widths={"awlen": 8, "awsize": 3, "awburst": 2, "awatop": 6},
)
AccWBus, AccWTransaction, AccWSource, _, _ = define_stream(
    "AccW",
    signals=["wdata", "wstrb", "wlast", "wpoison", "wvalid", "wready"],
    signal_widths={"wlast": 1, "wpoison": 8},
)
AccRBus, _, _, AccRSink, _ = define_stream(
    "AccR",
    signals=["rid", "rdata", "rresp", "rlast", "rpoison", "rvalid", "rready"],
    signal_widths={"rresp": 2, "rlast": 1, "rpoison": 8},
)


def random_pattern(rng, probability):
    """Pause pattern: True (hold) with the given probability each cycle."""
    while True:
        yield rng.random() < probability


def byte_mask(count):
    return (1 << (8 * count)) - 1


def place(data, offset, count, value):
    """Put `count` bytes of value at byte `offset` of a 512-bit beat."""
    shift = 8 * offset
    mask = byte_mask(count) << shift
    return ((data & ~mask) | ((value << shift) & mask)) & spec.LINE_MASK


def lane_mask(offset, count):
    return (((1 << count) - 1) << offset) & STRB_ALL


def edge_value(rng, width):
    pick = rng.random()
    top = 1 << (width - 1)
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return (1 << width) - 1
    if pick < 0.3:
        return top
    if pick < 0.4:
        return top - 1
    if pick < 0.5:
        return rng.randrange(16)
    return rng.getrandbits(width)


# ATOMIC FORMS
def atomic_kind(atop):
    """Kind of an AWATOP value and whether it returns data (None when reserved)."""
    group = atop >> 4
    if group == 1:
        return "store", False
    if group == 2:
        return "load", True
    if atop == ATOP_SWAP:
        return "swap", True
    if atop == ATOP_COMPARE:
        return "compare", True
    return None, None


@dataclass
class AtomicForm:
    kind: str
    amo_op: int
    amo_size: int
    width: int  # bits
    offset: int  # AWADDR[5:0], where the operand or compare value sits
    swap_at: int = 0  # AtomicCompare: byte of the swap value
    lanes: int = 0  # strobe bits of the outbound data
    invert: bool = False
    returns_data: bool = False

    def operands(self, data):
        """Model operand (swap value for CAS) and compare value from a W beat."""
        mask = (1 << self.width) - 1
        value = (data >> (8 * self.offset)) & mask
        if self.kind == "compare":
            return (data >> (8 * self.swap_at)) & mask, value
        if self.invert:
            value = ~value & mask
        return value, 0


def atomic_form(atop, addr, length, size, burst):
    """Decoded atomic, or None when the transfer is not a supported form."""
    kind, returns_data = atomic_kind(atop)
    if kind is None or length != 0:
        return None
    if kind in ("store", "load") and atop & ATOP_BIG_ENDIAN:
        return None
    offset = addr % LINE_BYTES
    outbound = 1 << size
    if kind == "compare":
        if size not in (3, 4, 5) or burst not in (BURST_INCR, BURST_WRAP):
            return None
        width_bytes = outbound // 2
        if offset % width_bytes:
            return None
        base = offset - offset % outbound
        swap_at = base + width_bytes if offset == base else base
        return AtomicForm(
            kind, spec.AMO_CAS, AMO_SIZE_OF_BYTES[width_bytes], 8 * width_bytes, offset,
            swap_at=swap_at, lanes=lane_mask(base, outbound), returns_data=True,
        )  # fmt: skip
    if size not in (2, 3) or burst != BURST_INCR or offset % outbound:
        return None
    if kind == "swap":
        amo_op = spec.AMO_SWAP
    else:
        amo_op = ATOP_TO_AMO[atop & 0x7]
    return AtomicForm(
        kind, amo_op, AMO_SIZE_OF_BYTES[outbound], 8 * outbound, offset,
        lanes=lane_mask(offset, outbound), invert=kind != "swap" and (atop & 0x7) == ATOP_CLR,
        returns_data=returns_data,
    )  # fmt: skip


def refused_r_beats(atop, length):
    """R beats of a refused atomic: one per W beat, half for AtomicCompare, at
    least one, and none for AtomicStore or a reserved AWATOP."""
    kind, returns_data = atomic_kind(atop)
    if not returns_data:
        return 0
    if kind == "compare":
        return max(1, (length + 1) // 2)
    return length + 1


# TRANSFERS
@dataclass(eq=False)
class LineRequest:
    transfer: object
    beat: int
    line: int
    kind: str  # "read", "write" or "atomic"
    data: int = 0
    poison: bool = False
    optional: bool = False  # the port may answer it without a line request
    model: Request = None
    tag: int = None  # tag on the commit monitor


@dataclass(eq=False)
class Transfer:
    kind: str  # "read", "write" or "atomic"
    ident: int
    addr: int
    length: int  # AxLEN
    size: int = 6
    burst: int = BURST_INCR
    atop: int = 0
    data: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    poison: list = field(default_factory=list)
    last: list = field(default_factory=list)
    note: str = ""
    answer: int = RESP_OKAY  # refusal of the whole transfer
    klass: int = None  # class logged for it
    faulty: bool = False  # a beat fault makes the burst SLVERR
    form: AtomicForm = None
    r_beats: int = 0  # R beats owed
    lines: list = field(default_factory=list)
    queued_cycle: int = -1
    address_cycle: int = -1
    w_seen: int = 0
    r_seen: int = 0
    b_seen: bool = False
    r_done: bool = False
    done: bool = False
    late: bool = False  # reported once for its bound
    write_tag: int = None
    finished: Event = field(default_factory=Event)

    @property
    def beats(self):
        return self.length + 1

    @property
    def first_line(self):
        return self.addr // LINE_BYTES

    @property
    def writes(self):
        return self.kind in ("write", "atomic")

    def describe(self):
        what = self.kind
        if self.kind == "atomic":
            what = f"atomic {self.atop:#04x}"
        return f"acc {what} id {self.ident:#x} addr {self.addr:#x} len {self.length}" + (
            f" ({self.note})" if self.note else ""
        )


# AGENT
class AccelAgent:
    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.model = env.model
        self.rng = random.Random(env.seed * 47 + 5)
        clk = self.dut.clk
        rst = self.dut.rst_n
        self.aw_source = AccAWSource(AccAWBus.from_prefix(self.dut, "acc"), clk, rst, reset_active_level=False)
        self.w_source = AccWSource(AccWBus.from_prefix(self.dut, "acc"), clk, rst, reset_active_level=False)
        self.ar_source = AxiARSource(AxiARBus.from_prefix(self.dut, "acc"), clk, rst, reset_active_level=False)
        self.b_sink = AxiBSink(AxiBBus.from_prefix(self.dut, "acc"), clk, rst, reset_active_level=False)
        self.r_sink = AccRSink(AccRBus.from_prefix(self.dut, "acc"), clk, rst, reset_active_level=False)
        for channel in (self.aw_source, self.w_source, self.ar_source, self.b_sink, self.r_sink):
            channel.log.setLevel("WARNING")
        self.handles = {
            name: getattr(self.dut, f"acc_{name}")
            for name in ("awvalid", "awready", "awid", "awaddr", "wvalid", "wready", "arvalid", "arready", "arid", "araddr")
        }
        while len(self.model.in_flight) <= spec.SRC_ACCEL:
            self.model.in_flight.append({})
        self.enabled = False
        self.disabled_cycle = 0
        self.bias_base = 0
        self.bias_size = 0
        self.bound_extra = 0
        self.progress_limit = PROGRESS_LIMIT
        self.model_tags = {}  # model tag -> tag on the commit monitor
        self.serial = 0
        self.touched = set()  # lines any transfer addressed
        self.dropped = False  # transfers dropped for a reset that has not begun
        self.forget()

    def forget(self):
        """Drop every transfer, as a reset does."""
        for channel in (self.aw_source, self.w_source, self.ar_source):
            channel.clear()
        for sink in (self.b_sink, self.r_sink):
            sink.clear()
        self.live = []
        self.aw_pending = deque()
        self.ar_pending = deque()
        self.w_order = deque()
        self.r_owed = {}  # id -> deque of transfers owing R
        self.b_owed = {}  # id -> deque of transfers owing B
        self.r_open = None  # read burst whose beats are leaving
        self.read_waiting = {}  # line -> deque of LineRequests not yet allocated
        self.read_pool = {}  # line -> allocated LineRequests whose R has not come
        self.read_tags = {}  # tag -> LineRequest in read_pool
        self.write_waiting = {}  # line -> LineRequests not yet allocated, in W order
        self.write_tags = {}  # tag -> write burst that holds it
        self.id_users = {}
        self.atomic_ids = set()
        self.read_bursts = 0
        self.read_lines = 0
        self.write_bursts = 0
        self.commits = 0
        self.counts = {"aw": 0, "w": 0, "ar": 0, "r": 0, "b": 0}
        self.last_progress = self.env.cycle
        self.reported = set()

    # ERRORS
    def error(self, text):
        self.env.error(f"acc: {text}")

    def error_once(self, key, text):
        if key not in self.reported:
            self.reported.add(key)
            self.error(text)

    # CHANNEL PACING
    def set_gaps(self, probability):
        """Random valid gaps on AW, W and AR."""
        for index, channel in enumerate((self.aw_source, self.w_source, self.ar_source)):
            if probability:
                rng = random.Random(self.env.seed * 101 + index)
                channel.set_pause_generator(random_pattern(rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def set_response_stall(self, probability):
        """Random ready on B and R."""
        for index, sink in enumerate((self.b_sink, self.r_sink)):
            if probability:
                rng = random.Random(self.env.seed * 103 + index)
                sink.set_pause_generator(random_pattern(rng, probability))
            else:
                sink.clear_pause_generator()
                sink.pause = False

    def hold(self, channel, held=True):
        """Hold one channel: "aw", "w" or "ar" stop sending, "b" or "r" stop taking."""
        driver = {
            "aw": self.aw_source, "w": self.w_source, "ar": self.ar_source,
            "b": self.b_sink, "r": self.r_sink,
        }[channel]  # fmt: skip
        driver.clear_pause_generator()
        driver.pause = held

    # IDS
    def pick_id(self, ids=range(IDS), atomic=False):
        """A random ID of `ids` that AXI allows now, or None."""
        ids = list(ids)
        self.rng.shuffle(ids)
        for ident in ids:
            if atomic and not self.id_users.get(ident):
                return ident
            if not atomic and ident not in self.atomic_ids:
                return ident
        return None

    def _claim(self, transfer):
        ident = transfer.ident
        if transfer.kind == "atomic":
            if self.id_users.get(ident):
                raise ValueError(f"atomic on id {ident:#x}, which other transfers still use")
            self.atomic_ids.add(ident)
        elif ident in self.atomic_ids:
            raise ValueError(f"{transfer.kind} on id {ident:#x}, which an atomic still uses")
        self.id_users[ident] = self.id_users.get(ident, 0) + 1

    def _release(self, transfer):
        ident = transfer.ident
        left = self.id_users.get(ident, 0) - 1
        if left > 0:
            self.id_users[ident] = left
        else:
            self.id_users.pop(ident, None)
        if transfer.kind == "atomic":
            self.atomic_ids.discard(ident)

    # STIMULUS
    def read(self, addr, beats=1, ident=None, size=6, burst=BURST_INCR, length=None, note=""):
        length = beats - 1 if length is None else length
        if ident is None:
            ident = self.pick_id()
        transfer = Transfer("read", ident, addr, length, size, burst, note=note)
        self._claim(transfer)
        self._touch(transfer)
        transfer.queued_cycle = self.env.cycle
        self.live.append(transfer)
        self.ar_pending.append(transfer)
        self.ar_source.send_nowait(
            AxiARTransaction(arid=ident, araddr=addr, arlen=length, arsize=size, arburst=burst)
        )
        return transfer

    def write(self, addr, data, ident=None, strobes=None, poison=None, size=6, burst=BURST_INCR,
              last=None, length=None, note=""):  # fmt: skip
        """A write burst of len(data) beats; AWLEN can be given apart for refused forms."""
        length = len(data) - 1 if length is None else length
        beats = length + 1
        data = list(data) + [self.rng.getrandbits(spec.LINE_BITS) for _ in range(beats - len(data))]
        if ident is None:
            ident = self.pick_id()
        transfer = Transfer(
            "write", ident, addr, length, size, burst, data=data[:beats],
            strobes=list(strobes) if strobes is not None else [STRB_ALL] * beats,
            poison=list(poison) if poison is not None else [0] * beats,
            last=list(last) if last is not None else [int(beat == length) for beat in range(beats)],
            note=note,
        )  # fmt: skip
        self._queue_write(transfer)
        return transfer

    def atomic(self, kind, addr, operand, compare=0, op=ATOP_ADD, size=None, ident=None, poison=0,
               strobe=None, burst=BURST_INCR, atop=None, length=0, note=""):  # fmt: skip
        """An AtomicStore, AtomicLoad, AtomicSwap or AtomicCompare with its operands
        in the byte lanes the port reads them from."""
        if atop is None:
            atop = {"store": ATOP_STORE | op, "load": ATOP_LOAD | op, "swap": ATOP_SWAP, "compare": ATOP_COMPARE}[kind]
        if size is None:
            size = 4 if kind == "compare" else 3
        offset = addr % LINE_BYTES
        outbound = 1 << size
        data = self.rng.getrandbits(spec.LINE_BITS)
        if kind == "compare":
            half = outbound // 2
            base = offset - offset % outbound
            swap_at = base + half if offset == base else base
            data = place(data, offset, half, compare)
            data = place(data, swap_at, half, operand)
            lanes = lane_mask(base, outbound)
        else:
            data = place(data, offset, outbound, operand)
            lanes = lane_mask(offset, outbound)
        beats = length + 1
        if ident is None:
            ident = self.pick_id(atomic=True)
        transfer = Transfer(
            "atomic", ident, addr, length, size, burst, atop,
            data=[data] + [self.rng.getrandbits(spec.LINE_BITS) for _ in range(length)],
            strobes=[lanes if strobe is None else strobe] * beats,
            poison=[poison] * beats,
            last=[int(beat == length) for beat in range(beats)],
            note=note,
        )  # fmt: skip
        self._queue_write(transfer)
        return transfer

    def _queue_write(self, transfer):
        self._claim(transfer)
        self._touch(transfer)
        transfer.queued_cycle = self.env.cycle
        self.live.append(transfer)
        self.aw_pending.append(transfer)
        self.w_order.append(transfer)
        self.aw_source.send_nowait(
            AccAWTransaction(
                awid=transfer.ident, awaddr=transfer.addr, awlen=transfer.length,
                awsize=transfer.size, awburst=transfer.burst, awatop=transfer.atop,
            )  # fmt: skip
        )
        for beat in range(transfer.beats):
            self.w_source.send_nowait(
                AccWTransaction(
                    wdata=transfer.data[beat], wstrb=transfer.strobes[beat],
                    wlast=transfer.last[beat], wpoison=transfer.poison[beat],
                )  # fmt: skip
            )

    def _touch(self, transfer):
        first = transfer.first_line
        for beat in range(min(transfer.beats, 2 * LINES_PER_PAGE)):
            self.touched.add(first + beat)

    async def wait(self, transfers):
        """Wait until every given transfer has all its responses."""
        transfers = [transfer for transfer in transfers if transfer is not None]
        for transfer in transfers:
            await transfer.finished.wait()

    def outstanding(self):
        return sum(1 for transfer in self.live if not transfer.done)

    def idle(self):
        return all(transfer.done for transfer in self.live)

    # BIAS TABLE
    async def set_bias_table(self, base_mb, size_mb, preload_lines=None):
        """Place the bias table and fill it with zeros in the memory model.

        The table is preloaded rather than cleared by BIAS_CLEAR, because a
        clear of 1 MB takes 16,384 line writes. The block sees the same zeros.
        """
        table_line = (base_mb << 20) // LINE_BYTES
        count = min(size_mb, TABLE_LIMIT_MB) << 14
        if preload_lines is not None:
            count = min(count, preload_lines)
        for line in range(table_line, table_line + count):
            self.env.store.write(line, 0, False)
        table_end = table_line + (min(size_mb, TABLE_LIMIT_MB) << 14)
        for channel in self.env.memory:
            # A flip writes its page's byte of the table alone
            channel.byte_write_allowed = lambda line, strb: one_byte(strb) and table_line <= line < table_end
        await self.env.registers.write(spec.REG_BIAS_BASE, base_mb)
        await self.env.registers.write(spec.REG_BIAS_SIZE, size_mb)
        self.bias_base = base_mb
        self.bias_size = size_mb

    def in_table(self, addr):
        if not self.bias_size:
            return False
        base = self.bias_base << 20
        return base <= addr < base + (min(self.bias_size, TABLE_LIMIT_MB) << 20)

    # CYCLE
    async def run(self):
        clock = self.dut.clk
        while True:
            # The channel drivers change AW, W and AR right after the rising
            # edge, in tasks of their own, so a read at that edge may already
            # see the next beat. They are sampled at the falling edge instead,
            # for the handshake of the rising edge that follows.
            await FallingEdge(clock)
            if not self.env.in_reset and not self.dropped:
                self.sample(self.env.cycle + 1)
            await RisingEdge(clock)
            if self.env.in_reset or self.dropped:
                self.last_progress = self.env.cycle
                continue
            self.clock(self.env.cycle)

    def sample(self, cycle):
        handles = self.handles
        if bit(handles["awvalid"]) and bit(handles["awready"]):
            self._take_aw(cycle)
        if bit(handles["wvalid"]) and bit(handles["wready"]):
            self._take_w(cycle)
        if bit(handles["arvalid"]) and bit(handles["arready"]):
            self._take_ar(cycle)
        if not self.enabled and cycle > self.disabled_cycle + ENABLE_SLACK:
            if bit(handles["awready"]) or bit(handles["arready"]):
                self.error_once(("ready", self.disabled_cycle), "AWREADY or ARREADY high while the block is not enabled")

    def clock(self, cycle):
        while not self.b_sink.empty():
            self._take_b(self.b_sink.recv_nowait(), cycle)
        while not self.r_sink.empty():
            self._take_r(self.r_sink.recv_nowait(), cycle)

        if cycle % BOUND_CHECK_PERIOD == 0:
            self._check_bounds(cycle)
        owed = any(not transfer.done for transfer in self.live)
        if not owed:
            self.last_progress = cycle
        elif cycle - self.last_progress > self.progress_limit:
            waiting = [transfer.describe() for transfer in self.live if not transfer.done][:4]
            self.error(f"no handshake or response for {self.progress_limit} cycles, waiting on {waiting}")
            raise AssertionError("accelerator port made no progress")

    def _check_bounds(self, cycle):
        snoop_extra = 0
        if self.env.coherent:
            snoop_extra = spec.BOUND_SNOOP_TIMEOUTS * self.model.snoop_timeout + spec.BOUND_SNOOP_EXTRA
        for transfer in self.live:
            if transfer.done or transfer.late or transfer.address_cycle < 0:
                continue
            limit = spec.BOUND_BASE + spec.BOUND_PER_PREDECESSOR * transfer.beats + snoop_extra + self.bound_extra
            if cycle - transfer.address_cycle > limit:
                transfer.late = True
                self.error(f"{transfer.describe()} not answered within {limit} cycles of its address")

    # ADDRESS CHANNELS
    def _take_aw(self, cycle):
        self.counts["aw"] += 1
        self.last_progress = cycle
        if not self.aw_pending:
            self.error("AW handshake with no write queued")
            return
        transfer = self.aw_pending.popleft()
        self._check_address("AW", transfer, "awid", "awaddr")
        transfer.address_cycle = cycle
        self._refuse_or_accept(transfer)
        if transfer.kind == "atomic":
            if transfer.answer != RESP_OKAY:
                transfer.r_beats = refused_r_beats(transfer.atop, transfer.length)
            else:
                transfer.form = atomic_form(transfer.atop, transfer.addr, transfer.length, transfer.size, transfer.burst)
                transfer.r_beats = 1 if transfer.form.returns_data else 0
            if transfer.r_beats != 0:
                self.r_owed.setdefault(transfer.ident, deque()).append(transfer)
            else:
                transfer.r_done = True
        else:
            transfer.r_done = True
        self.b_owed.setdefault(transfer.ident, deque()).append(transfer)
        if transfer.answer == RESP_OKAY:
            self.write_bursts += 1
            if self.write_bursts > WRITE_BURSTS:
                self.error(f"{self.write_bursts} write bursts outstanding, the port holds {WRITE_BURSTS}")

    def _take_ar(self, cycle):
        self.counts["ar"] += 1
        self.last_progress = cycle
        if not self.ar_pending:
            self.error("AR handshake with no read queued")
            return
        transfer = self.ar_pending.popleft()
        self._check_address("AR", transfer, "arid", "araddr")
        transfer.address_cycle = cycle
        self._refuse_or_accept(transfer)
        transfer.r_beats = transfer.beats
        self.r_owed.setdefault(transfer.ident, deque()).append(transfer)
        if transfer.answer != RESP_OKAY:
            return
        for beat in range(transfer.beats):
            request = LineRequest(transfer, beat, transfer.first_line + beat, "read")
            transfer.lines.append(request)
            self.read_waiting.setdefault(request.line, deque()).append(request)
        self.read_bursts += 1
        self.read_lines += transfer.beats
        if self.read_bursts > READ_BURSTS or self.read_lines > READ_LINES:
            self.error(
                f"{self.read_bursts} read bursts and {self.read_lines} read lines outstanding, "
                f"the port holds {READ_BURSTS} and {READ_LINES}"
            )

    def _check_address(self, channel, transfer, id_name, addr_name):
        ident = value_of(self.handles[id_name])
        addr = value_of(self.handles[addr_name])
        if (ident, addr) != (transfer.ident, transfer.addr):
            self.error(f"{channel} handshake shows id {ident} addr {addr}, expected {transfer.describe()}")

    def _refuse_or_accept(self, transfer):
        """The port's checks, in their order; the first failing one decides."""
        if self.model.contained[spec.SRC_ACCEL]:
            answer, klass = RESP_SLVERR, spec.ELOG_CONTAINED
        elif not self._well_formed(transfer):
            answer, klass = RESP_SLVERR, spec.ELOG_ACC_SLVERR
        elif self.in_table(transfer.addr):
            answer, klass = RESP_DECERR, spec.ELOG_ACC_DECERR
        else:
            return
        transfer.answer = answer
        self._log(transfer, klass)

    def _log(self, transfer, klass):
        if transfer.klass is None:
            transfer.klass = klass
            self.model.log(klass, spec.SRC_ACCEL, transfer.ident, transfer.addr)

    @staticmethod
    def _well_formed(transfer):
        if transfer.kind == "atomic":
            return atomic_form(transfer.atop, transfer.addr, transfer.length, transfer.size, transfer.burst) is not None
        if transfer.size != spec.AXI_SIZE_LINE or transfer.burst != BURST_INCR:
            return False
        if transfer.addr % LINE_BYTES:
            return False
        return transfer.addr % PAGE_BYTES + transfer.beats * LINE_BYTES <= PAGE_BYTES

    # WRITE DATA
    def _take_w(self, cycle):
        self.counts["w"] += 1
        self.last_progress = cycle
        if not self.w_order:
            self.error("W handshake with no write data queued")
            return
        transfer = self.w_order[0]
        if transfer.address_cycle < 0:
            self.error_once(("w", id(transfer)), f"W beat of {transfer.describe()} taken before its address")
        beat = transfer.w_seen
        transfer.w_seen += 1
        if transfer.w_seen == transfer.beats:
            self.w_order.popleft()
        if transfer.answer != RESP_OKAY or transfer.address_cycle < 0:
            return
        data = transfer.data[beat]
        strobe = transfer.strobes[beat]
        poison = transfer.poison[beat]
        line = transfer.first_line + beat
        if transfer.kind == "write":
            if strobe != STRB_ALL:
                # The beat is dropped, so no line request comes for it
                transfer.faulty = True
                self._log(transfer, spec.ELOG_ACC_SLVERR)
                return
            request = LineRequest(transfer, beat, line, "write", data, bool(poison))
            if poison:
                transfer.faulty = True
                self._log(transfer, spec.ELOG_WRITE_POISON)
        else:
            form = transfer.form
            request = LineRequest(transfer, beat, line, "atomic", data)
            if strobe & form.lanes != form.lanes:
                transfer.faulty = True
                self._log(transfer, spec.ELOG_ACC_SLVERR)
            elif poison:
                transfer.faulty = True
                self._log(transfer, spec.ELOG_WRITE_POISON)
            if transfer.faulty:
                # It executes nothing, and the port may or may not pass it on
                request.optional = True
                request.poison = True
        transfer.lines.append(request)
        self.write_waiting.setdefault(line, []).append(request)

    # COMMITS
    def commit(self, lane, tag, line, cycle):
        """A line request of the port was allocated on the tracker."""
        self.commits += 1
        if lane != 1:
            self.error(f"line request tag {tag:#x} line {line:#x} allocated on lane {lane}, expected lane 1")
        if tag & TAG_WRITE:
            request = self._match_write(tag, line)
        else:
            request = self._match_read(tag, line)
        if request is not None:
            self._to_model(request, tag, line, cycle)

    def _match_read(self, tag, line):
        if tag in self.read_tags:
            held = self.read_tags[tag]
            self.error(f"read tag {tag:#x} allocated for line {line:#x} while it still names line {held.line:#x}")
        waiting = self.read_waiting.get(line)
        if not waiting:
            self.error(f"read line request for line {line:#x} (tag {tag:#x}) that no accepted read asked for")
            return None
        request = waiting.popleft()
        if not waiting:
            del self.read_waiting[line]
        self.read_tags[tag] = request
        self.read_pool.setdefault(line, []).append(request)
        return request

    def _match_write(self, tag, line):
        waiting = self.write_waiting.get(line, [])
        owner = self.write_tags.get(tag)
        if owner is not None:
            request = next((item for item in waiting if item.transfer is owner), None)
            if request is None:
                self.error(f"write tag {tag:#x} allocated for line {line:#x}, which its burst {owner.describe()} has no beat for")
                return None
        else:
            # A new tag goes to the oldest burst of the line that has none yet,
            # which takes the port's line requests of one line in W order.
            request = next((item for item in waiting if item.transfer.write_tag is None), None)
            if request is None:
                known = next((item for item in waiting), None)
                if known is not None:
                    self.error(
                        f"line {line:#x} of {known.transfer.describe()} allocated with tag {tag:#x}, "
                        f"its earlier lines with tag {known.transfer.write_tag:#x}"
                    )
                else:
                    self.error(f"write line request for line {line:#x} (tag {tag:#x}) with no write beat waiting for it")
                return None
            request.transfer.write_tag = tag
            self.write_tags[tag] = request.transfer
        waiting.remove(request)
        if not waiting:
            self.write_waiting.pop(line, None)
        return request

    def _to_model(self, request, tag, line, cycle):
        transfer = request.transfer
        self.serial += 1
        model_tag = MODEL_TAG_BASE + self.serial
        if request.kind == "read":
            req = Request(spec.SRC_ACCEL, "req", spec.OP_RD, model_tag, line * LINE_BYTES)
        elif request.kind == "write":
            req = Request(spec.SRC_ACCEL, "rwd", spec.OP_WR, model_tag, line * LINE_BYTES,
                          data=request.data, poison=request.poison)  # fmt: skip
        else:
            form = transfer.form
            operand, compare = form.operands(request.data)
            mask = (1 << form.width) - 1
            req = Request(
                spec.SRC_ACCEL, "rwd", spec.OP_ATOMIC, model_tag, line * LINE_BYTES + form.offset,
                data=(operand & mask) | ((compare & mask) << (8 * spec.CAS_COMPARE_BYTE)),
                poison=request.poison, amo_op=form.amo_op, amo_size=form.amo_size,
            )  # fmt: skip
        req.outcome = "alloc"
        req.line = line
        req.accept_cycle = transfer.address_cycle
        req.note = transfer.describe()
        self.model.in_flight[spec.SRC_ACCEL][model_tag] = req
        self.model.awaiting_commit[(spec.SRC_ACCEL, model_tag)] = req
        self.model_tags[model_tag] = tag
        request.model = req
        request.tag = tag
        try:
            self.model.commit(spec.SRC_ACCEL, model_tag, line, cycle)
        except (LookupError, ValueError) as problem:
            self.error(str(problem))

    def fix_log_tags(self):
        """Memory errors of line requests are logged with the tag the port gave them."""
        for entry in self.model.expected_log:
            if entry.source == spec.SRC_ACCEL and entry.tag in self.model_tags:
                entry.tag = self.model_tags[entry.tag]

    def _respond(self, request):
        if request.model is not None and request.model.response_cycle < 0:
            request.model.response_cycle = self.env.cycle
            self.model.respond(spec.SRC_ACCEL, request.model.tag)

    # RESPONSES
    @staticmethod
    def _fields(item, names):
        fields = {}
        for name in names:
            try:
                fields[name] = int(getattr(item, name))
            except ValueError:
                fields[name] = None
        return fields

    def _take_b(self, item, cycle):
        self.counts["b"] += 1
        self.last_progress = cycle
        fields = self._fields(item, ("bid", "bresp"))
        ident = fields["bid"]
        queue = self.b_owed.get(ident)
        if not queue:
            self.error(f"B with id {ident} that no write owes")
            return
        transfer = queue.popleft()
        transfer.b_seen = True
        what = transfer.describe()
        if transfer.w_seen < transfer.beats:
            self.error(f"{what}: B after {transfer.w_seen} of its {transfer.beats} W beats")
        want = self._write_answer(transfer)
        if want is not None and fields["bresp"] != want:
            self.error(f"{what}: BRESP {RESP_NAMES.get(fields['bresp'])}, expected {RESP_NAMES[want]}")
        if transfer.answer == RESP_OKAY:
            self.write_bursts -= 1
        for request in transfer.lines:
            if request.model is None and not request.optional:
                self.error(f"{what}: B before line {request.line:#x} (beat {request.beat}) was allocated")
            if request.model is None:
                waiting = self.write_waiting.get(request.line, [])
                if request in waiting:
                    waiting.remove(request)
                    if not waiting:
                        self.write_waiting.pop(request.line, None)
            self._respond(request)
        if transfer.write_tag is not None and self.write_tags.get(transfer.write_tag) is transfer:
            del self.write_tags[transfer.write_tag]
        self._maybe_done(transfer, cycle)

    def _write_answer(self, transfer):
        """BRESP the transfer must get, or None when it cannot be known yet."""
        if transfer.answer != RESP_OKAY:
            return transfer.answer
        if transfer.faulty:
            return RESP_SLVERR
        if transfer.kind == "atomic":
            req = transfer.lines[0].model if transfer.lines else None
            if req is None or req.expect is None:
                self.error(f"{transfer.describe()}: answered before the atomic took effect")
                return None
            expect = req.expect
            if not expect.poison_known:
                return None
            return RESP_SLVERR if expect.poison else RESP_OKAY
        return RESP_OKAY

    def _take_r(self, item, cycle):
        self.counts["r"] += 1
        self.last_progress = cycle
        fields = self._fields(item, ("rid", "rdata", "rresp", "rlast", "rpoison"))
        ident = fields["rid"]
        queue = self.r_owed.get(ident)
        if not queue:
            self.error(f"R with id {ident} that nothing owes")
            return
        transfer = queue[0]
        if self.r_open is not None and self.r_open is not transfer:
            self.error(f"R beat of {transfer.describe()} inside the burst of {self.r_open.describe()}")
        beat = transfer.r_seen
        transfer.r_seen += 1
        what = f"{transfer.describe()} R beat {beat}"
        count = transfer.r_beats
        if beat >= count:
            self.error(f"{what}: more than {count} beats")
        elif fields["rlast"] != int(beat == count - 1):
            self.error(f"{what}: RLAST {fields['rlast']}, the burst has {count} beats")
        finished = fields["rlast"] == 1 or transfer.r_seen >= count
        self.r_open = None if finished else transfer

        if beat < count:
            if transfer.answer != RESP_OKAY:
                self._check_zero_beat(what, fields, transfer.answer)
            elif transfer.kind == "read":
                self._read_beat(transfer, beat, fields, what)
            else:
                self._atomic_beat(transfer, fields, what)

        if finished:
            queue.popleft()
            transfer.r_done = True
            if transfer.kind == "read":
                if transfer.answer == RESP_OKAY:
                    self.read_bursts -= 1
                transfer.b_seen = True
            self._maybe_done(transfer, cycle)

    def _check_zero_beat(self, what, fields, want):
        if fields["rresp"] != want:
            self.error(f"{what}: RRESP {RESP_NAMES.get(fields['rresp'])}, expected {RESP_NAMES[want]}")
        if fields["rdata"] != 0:
            self.error(f"{what}: a beat that is not OKAY carries data {fields['rdata']}, expected 0")

    def _read_beat(self, transfer, beat, fields, what):
        # A line is counted against the port's limit up to its own beat, the
        # shorter of the two readings of when the port lets it go.
        self.read_lines -= 1
        line = transfer.first_line + beat
        pool = self.read_pool.get(line)
        if not pool:
            self.error(f"{what}: R for line {line:#x} before a read of it was allocated")
            return
        # Same-line reads of different bursts may take their commits in
        # either order, so any allocated read of the line whose value matches
        # is taken.
        own = transfer.lines[beat]
        ordered = ([own] if own in pool else []) + [request for request in pool if request is not own]
        chosen = next((request for request in ordered if self._read_problem(request, fields) is None), None)
        if chosen is None:
            chosen = ordered[0]
            self.error(f"{what} (line {line:#x}): {self._read_problem(chosen, fields)}")
        pool.remove(chosen)
        if not pool:
            del self.read_pool[line]
        if self.read_tags.get(chosen.tag) is chosen:
            del self.read_tags[chosen.tag]
        self._respond(chosen)

    @staticmethod
    def _read_problem(request, fields):
        expect = request.model.expect
        if expect is None:
            return "R before the read took effect, which waits on a host to give up the line"
        if fields["rresp"] != RESP_OKAY:
            return f"RRESP {RESP_NAMES.get(fields['rresp'])}, expected OKAY"
        if expect.poison_known:
            want = POISON_ALL if expect.poison else 0
            if fields["rpoison"] != want:
                return f"RPOISON {fields['rpoison']}, expected {want:#x}"
        if expect.data_known and not expect.poison and fields["rdata"] != expect.data:
            got = "X" if fields["rdata"] is None else f"{fields['rdata']:#x}"
            return f"data {got}, expected {expect.data:#x}"
        return None

    def _atomic_beat(self, transfer, fields, what):
        if transfer.faulty:
            self._check_zero_beat(what, fields, RESP_SLVERR)
            return
        req = transfer.lines[0].model if transfer.lines else None
        if req is None or req.expect is None:
            self.error(f"{what}: R before the atomic took effect")
            return
        expect = req.expect
        if not expect.poison_known:
            return
        if expect.poison:
            self._check_zero_beat(what, fields, RESP_SLVERR)
            if fields["rpoison"] != POISON_ALL:
                self.error(f"{what}: RPOISON {fields['rpoison']} for a poisoned line, expected {POISON_ALL:#x}")
            return
        if fields["rresp"] != RESP_OKAY or fields["rpoison"] != 0:
            self.error(f"{what}: RRESP {RESP_NAMES.get(fields['rresp'])} RPOISON {fields['rpoison']}, expected OKAY and 0")
        if expect.data_known:
            want = expect.data << (8 * transfer.form.offset)
            if fields["rdata"] != want:
                got = "X" if fields["rdata"] is None else f"{fields['rdata']:#x}"
                self.error(f"{what}: data {got}, expected {want:#x}")

    def _maybe_done(self, transfer, cycle):
        if transfer.done or not transfer.b_seen or not transfer.r_done:
            return
        transfer.done = True
        self.live.remove(transfer)
        self._release(transfer)
        transfer.finished.set()

    # END OF TEST
    async def check_end(self):
        for transfer in self.live:
            if not transfer.done:
                self.error(f"{transfer.describe()} still owes a response at the end")
        for line, waiting in self.read_waiting.items():
            self.error(f"{len(waiting)} read line requests of line {line:#x} were never allocated")
        for line, pool in self.read_pool.items():
            self.error(f"{len(pool)} read line requests of line {line:#x} were allocated and never answered")
        for line, waiting in self.write_waiting.items():
            for request in waiting:
                if not request.optional:
                    self.error(f"beat {request.beat} of {request.transfer.describe()} was never allocated")
        counted = await self.env.registers.read(spec.event_reg(spec.EVENT_LANE1_REQUEST))
        if counted != self.commits & 0xFFFFFFFF:
            self.error(f"event 1 counts {counted} line requests, the commit monitor showed {self.commits}")

    def check_touched_lines(self):
        """Lines the model never wrote must still hold what memory held."""
        model = self.model
        for line in sorted(self.touched):
            if line in model.memory or line in model.undefined or self.in_table(line * LINE_BYTES):
                continue
            got = self.env.store.read(line)
            if got != (initial_line(line), False):
                self.error(f"line {line:#x} changed in memory although no allocated request wrote it")


class AccelEnv(DcohEnv):
    """The top-level environment with the accelerator agent on lane 1."""

    drives_accelerator = True

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        if not self.has_accel:
            raise AttributeError("this build has no accelerator port")
        self.accel = AccelAgent(self)

    def launch(self):
        super().launch()
        cocotb.start_soon(self.accel.run())

    def on_commit(self, lane, source, tag, line, cycle):
        if source == spec.SRC_ACCEL:
            self.accel.commit(lane, tag, line, cycle)
        else:
            super().on_commit(lane, source, tag, line, cycle)

    def quiet(self):
        return super().quiet() and self.accel.idle()

    def forget_in_flight(self):
        """Drops every transfer ahead of a reset that starts in the same step.
        Until the reset ends the port's handshakes belong to dropped
        transfers, so they are not sampled."""
        super().forget_in_flight()
        self.accel.forget()
        self.accel.dropped = True

    async def reset(self, cycles=8, check=True):
        self.accel.enabled = False
        self.accel.disabled_cycle = self.cycle
        await super().reset(cycles, check)
        # Beats taken by the sinks up to the edge that started the reset
        # are still queued. No transfer owes them.
        for sink in (self.accel.b_sink, self.accel.r_sink):
            sink.clear()
        self.accel.dropped = False

    async def enable(self):
        self.accel.enabled = True
        await super().enable()

    async def disable(self):
        await self.registers.write(spec.REG_CTRL, 0)
        self.accel.disabled_cycle = self.cycle
        self.accel.enabled = False

    async def drain_log(self):
        await super().drain_log()
        self.accel.fix_log_tags()

    def compare_memory(self):
        super().compare_memory()
        self.accel.check_touched_lines()

    async def finish(self, name, check_memory=True):
        if self.coherent:
            await self.flush_caches()
        await self.wait_quiet()
        await ClockCycles(self.dut.clk, 16)
        await self.accel.check_end()
        await super().finish(name, check_memory)


class AccelTraffic:
    """Random reads, writes and atomics of the accelerator over a set of lines."""

    def __init__(self, env, lines, mix=(1, 1, 1), max_beats=8, ids=range(IDS), max_outstanding=24):
        self.env = env
        self.agent = env.accel
        self.rng = random.Random(env.seed * 53 + 11)
        self.lines = list(lines)
        self.mix = mix
        self.max_beats = max_beats
        self.ids = list(ids)
        self.max_outstanding = max_outstanding
        self.sent = []

    def _burst(self):
        line = self.rng.choice(self.lines)
        room = LINES_PER_PAGE - line % LINES_PER_PAGE
        beats = self.rng.randint(1, min(self.max_beats, room))
        return line, beats

    def atomic(self, line, ident):
        rng = self.rng
        kind = rng.choice(("store", "load", "swap", "compare", "load", "compare"))
        op = rng.choice(ATOP_OPS)
        if kind == "compare":
            size = rng.choice((3, 4, 5))
            width_bytes = (1 << size) // 2
        else:
            size = rng.choice((2, 3))
            width_bytes = 1 << size
        offset = rng.randrange(LINE_BYTES // width_bytes) * width_bytes
        width = 8 * width_bytes
        operand = edge_value(rng, width)
        compare = edge_value(rng, width)
        if kind == "compare" and rng.random() < 0.5:
            data, _ = self.env.model.read_line(line)
            compare = (data >> (8 * offset)) & ((1 << width) - 1)
        return self.agent.atomic(
            kind, line * LINE_BYTES + offset, operand, compare, op=op, size=size, ident=ident,
            burst=BURST_WRAP if kind == "compare" and rng.random() < 0.3 else BURST_INCR,
        )  # fmt: skip

    def step(self):
        """Queue one transfer; False when no ID is free for it."""
        kind = self.rng.choices(("read", "write", "atomic"), weights=self.mix)[0]
        ident = self.agent.pick_id(self.ids, atomic=kind == "atomic")
        if ident is None:
            return False
        line, beats = self._burst()
        if kind == "read":
            transfer = self.agent.read(line * LINE_BYTES, beats, ident)
        elif kind == "write":
            data = [self.rng.getrandbits(spec.LINE_BITS) for _ in range(beats)]
            transfer = self.agent.write(line * LINE_BYTES, data, ident)
        else:
            transfer = self.atomic(line, ident)
        self.sent.append(transfer)
        return True

    async def run(self, count):
        clock = self.env.dut.clk
        sent = 0
        while sent < count:
            if self.agent.outstanding() >= self.max_outstanding or not self.step():
                await RisingEdge(clock)
                continue
            sent += 1
