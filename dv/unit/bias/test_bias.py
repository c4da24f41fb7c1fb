import random
import zlib
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import bias_model as model
from bias_model import DEVICE, HOST, LOCKED, MISS

CLOCK_NS = 2.5
LANES = 2
TRACKERS = 256
NEVER = 1 << 60
INPUTS = ("clear_start", "lookup_valid", "lookup_cacheable", "lookup_atomic", "lookup_page0",
          "lookup_page1", "resolve_valid", "resolve_on_lock", "resolve_fill", "resolve_lock",
          "resolve_page", "resolve_cacheable", "drain_ready", "drain_done", "probe_ready",
          "probe_done_valid", "probe_done_line", "probe_done_held", "inv_ready",
          "inv_done_valid", "inv_done_line", "rd_ready", "rsp_valid", "rsp_id", "rsp_data",
          "rsp_poison", "rsp_error", "wr_ready", "wr_done_valid", "wr_done_error", "elog_ready")


def seed_of(name):
    """Per-test seed from the run seed (COCOTB_RANDOM_SEED repeats a run)."""
    return cocotb.RANDOM_SEED ^ zlib.crc32(name.encode())


class Stall:
    """Ready or refusal pattern with bursts, so that queues really fill."""

    def __init__(self, rng, rate, burst=6):
        self.rng = rng
        self.rate = rate
        self.burst = burst
        self.left = 0

    def blocked(self):
        if self.rate >= 1.0:
            return True
        if self.rate <= 0.0:
            return False
        if self.left > 0:
            self.left -= 1
            return True
        if self.rng.random() < self.rate:
            self.left = self.rng.randrange(self.burst)
            return True
        return False


@dataclass(eq=False)
class Request:
    seq: int
    page: int
    cacheable: bool
    atomic: bool
    not_before: int = 0
    lane: int = 0
    cycle: int = -1
    where: str = "queued"
    answer: int = -1
    retire_at: int = 0
    met_lock: bool = False


@dataclass
class FillView:
    line: int
    pages: set = field(default_factory=set)
    waiters: deque = field(default_factory=deque)
    released: bool = False


@dataclass
class LockView:
    page: int | None
    waiters: deque = field(default_factory=deque)
    released: bool = False


@dataclass
class Flip:
    page: int | None
    to_device: bool
    start: int = 0
    snapshot: list = field(default_factory=list)
    drain_answered: bool = False
    probes: set = field(default_factory=set)
    answered: set = field(default_factory=set)
    held: set = field(default_factory=set)
    recalls: set = field(default_factory=set)
    recalled: set = field(default_factory=set)
    most_recalls: int = 0
    write_at: int | None = None
    write_done_at: int | None = None
    unlocked_at: int | None = None
    dropped: bool = False


@dataclass
class Read:
    address: int
    line: int
    ident: int
    accepted: int
    due: int
    data: bytes
    poison: bool
    error: bool


class BiasBench:
    """The testbench stands in for the tracker and the memory."""

    def __init__(self, dut, seed, base_mb=0x40, size_mb=2, threshold=16, window=4096,
                 device_pages=(), poison_lines=(), error_lines=(), read_latency=(8, 40),
                 read_stall=0.1, write_stall=0.1, elog_stall=0.1, drain_stall=0.2,
                 probe_stall=0.2, recall_stall=0.2, probe_latency=(2, 12),
                 recall_latency=(4, 60), life=(2, 40), resolve_rate=0.7, pipeline_rate=0.5,
                 held_rate=0.3, exact=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.base_mb = base_mb
        self.size_mb = size_mb
        self.threshold = threshold
        self.window = window
        self.exact = exact
        self.device_pages = set(device_pages)
        self.memory = model.Memory(fill=self.initial_line)
        self.table = model.Table(self.memory, base_mb, size_mb)
        for line in poison_lines:
            self.memory.poison.add(model.table_address(base_mb, line))
        for line in error_lines:
            self.memory.errors.add(model.table_address(base_mb, line))
        self.hot = model.HotPages(threshold, window)
        self.held = {}
        self.held_rate = held_rate

        self.read_latency = read_latency
        self.read_stall = Stall(self.rng, read_stall)
        self.write_stall = Stall(self.rng, write_stall)
        self.elog_stall = Stall(self.rng, elog_stall)
        self.drain_stall = Stall(self.rng, drain_stall)
        self.probe_stall = Stall(self.rng, probe_stall)
        self.recall_stall = Stall(self.rng, recall_stall)
        self.probe_latency = probe_latency
        self.recall_latency = recall_latency
        self.life = life
        self.resolve_rate = resolve_rate
        self.pipeline_rate = pipeline_rate
        self.hold_lines = set()
        self.release_with_write = None  # held line answered with the flip's write response
        self.new_size = None
        self.new_base = None

        self.cycle = 0
        self.seq = 0
        self.lanes = [deque(), deque()]
        self.stage = []            # presented last cycle, decided in this one
        self.answering = []        # decided last cycle, answer registered now
        self.known_due = []        # cache knowledge that the decisions of this cycle lack
        self.presented = [None, None]
        self.unlinked = {}
        self.linked = []
        self.done = []
        self.in_flight = 0         # requests allocated and not retired

        self.fills = {}
        self.locks = {}
        self.page_lock = {}
        self.to_host = deque()     # pages of queued device-to-host flips, in lock order
        self.hot_locked = {}       # hot pages seen locked before their drain
        self.flips = []
        self.flip = None
        self.flip_pages = set()
        self.known = {}
        self.set_lines = {}
        self.line_flips = {}
        self.most_fills = 0
        self.most_locks = 0

        self.resolving = deque()
        self.resolve_sent = None
        self.stopped = False
        self.stayed = False        # the release answered last cycle kept its waiter

        self.reads = []
        self.read_queue = []
        self.response = None
        self.writes = []
        self.write_done_due = []
        self.write_done_now = False
        self.clearing = False
        self.clear_seen = False
        self.clear_pulse = False
        self.clear_writes = []
        self.drain_due = None
        self.drain_done_now = False
        self.probe_due = []
        self.probe_answer = None
        self.recall_due = []
        self.recall_answer = None
        self.elog = []
        self.expected_logs = []
        self.rewrites = {}         # table address of a bad read: (sure, cycle its write is done)
        self.maybe_rewrites = set()  # bad reads overlapped by a flip, read again or written back
        self.rewrite_waits = {}    # owed write-back: table writes issued since its read returned
        self.events = {"flip": 0, "read": 0, "write": 0}
        self.lost = 0

    # TABLE CONTENT
    def initial_line(self, address):
        line = address - (self.base_mb << model.LINES_PER_MB_SHIFT)
        data = bytearray(64)
        if 0 <= line < model.table_lines(self.size_mb):
            for index in range(64):
                if (line << 6) + index in self.device_pages:
                    data[index] = 1
        return bytes(data)

    # STIMULUS
    def request(self, page, kind, lane=None, at=0):
        lane = self.rng.randrange(LANES) if lane is None else lane
        request = Request(seq=0, page=page, cacheable=kind == "cacheable",
                          atomic=kind == "atomic", not_before=at, lane=lane)
        self.lanes[lane].append(request)
        return request

    def start_clear(self):
        self.clear_pulse = True
        self.clearing = True
        self.clear_seen = False
        self.clear_writes = []

    def resize(self, size_mb):
        """Change BIAS_SIZE at the next cycle, which empties the bias cache."""
        self.size_mb = size_mb
        self.table.size_mb = size_mb
        self.new_size = size_mb
        for line in self.known:
            self.known[line] = False

    def move(self, base_mb):
        """Change BIAS_BASE at the next cycle, which empties the bias cache."""
        self.base_mb = base_mb
        self.table.base_mb = base_mb
        self.new_base = base_mb
        for line in self.known:
            self.known[line] = False

    def release_line(self, line):
        self.hold_lines.discard(line)
        for read in self.read_queue:
            if read.line == line:
                read.due = self.cycle + self.rng.randint(1, 4)

    # RESET
    async def start(self):
        """Reset is driven before the first clock edge, so that no checker
        sees an edge with the random start state out of reset."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.clk.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        await self.reset()

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.flip_threshold.value = self.threshold
        dut.flip_window.value = self.window
        dut.bias_base.value = self.base_mb
        dut.bias_size.value = self.size_mb
        for name in INPUTS:
            getattr(dut, name).value = 0
        for _ in range(6):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.stayed = False
        await ReadOnly()
        self.check_resolver_stop()
        await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.init_done.value) == 1, "init_done low after reset"
        assert int(dut.clear_busy.value) == 0, "clear busy after reset"

    # DRIVE
    def drive(self):
        dut = self.dut
        now = self.cycle

        # Lookups, one a lane when the unit is ready for it
        ready = int(dut.lookup_ready.value)
        cacheable_ready = int(dut.cacheable_ready.value)
        valid = cacheable = atomic = 0
        pages = [0, 0]
        self.presented = [None, None]
        for lane in range(LANES):
            queue = self.lanes[lane]
            if not queue or queue[0].not_before > now:
                continue
            # Like the tracker, hold requests while every entry is in use
            if self.in_flight >= TRACKERS:
                continue
            self.in_flight += 1
            head = queue[0]
            if not (ready >> lane) & 1 or (head.cacheable and not (cacheable_ready >> lane) & 1):
                self.in_flight -= 1
                continue
            queue.popleft()
            self.presented[lane] = head
            valid |= 1 << lane
            cacheable |= int(head.cacheable) << lane
            atomic |= int(head.atomic) << lane
            pages[lane] = head.page
        dut.lookup_valid.value = valid
        dut.lookup_cacheable.value = cacheable
        dut.lookup_atomic.value = atomic
        dut.lookup_page0.value = pages[0]
        dut.lookup_page1.value = pages[1]

        # Waiter release
        self.resolve_sent = self.choose_resolve()
        if self.resolve_sent is None:
            dut.resolve_valid.value = 0
        else:
            kind, index, request, _ = self.resolve_sent
            dut.resolve_valid.value = 1
            dut.resolve_on_lock.value = int(kind == "lock")
            dut.resolve_fill.value = index if kind == "fill" else 0
            dut.resolve_lock.value = index if kind == "lock" else 0
            dut.resolve_page.value = request.page
            dut.resolve_cacheable.value = int(request.cacheable)

        # Memory answers, one read and one write response a cycle
        self.write_done_now = False
        due = [item for item in self.write_done_due if item[0] <= now]
        if due:
            item = min(due)
            self.write_done_due.remove(item)
            dut.wr_done_valid.value = 1
            dut.wr_done_error.value = int(item[1])
            self.write_done_now = True
            if self.release_with_write is not None and self.flip is not None:
                for read in self.read_queue:
                    if read.line == self.release_with_write:
                        read.due = now
                self.hold_lines.discard(self.release_with_write)
                self.release_with_write = None
        else:
            dut.wr_done_valid.value = 0
            dut.wr_done_error.value = 0
        self.response = None
        for read in sorted(self.read_queue, key=lambda item: item.due):
            if read.due <= now:
                self.response = read
                break
        if self.response is not None:
            read = self.response
            self.read_queue.remove(read)
            dut.rsp_valid.value = 1
            dut.rsp_id.value = read.ident
            dut.rsp_data.value = int.from_bytes(read.data, "little")
            dut.rsp_poison.value = int(read.poison)
            dut.rsp_error.value = int(read.error)
        else:
            dut.rsp_valid.value = 0
            dut.rsp_data.value = self.rng.getrandbits(512)
        dut.rd_ready.value = int(not self.read_stall.blocked())
        dut.wr_ready.value = int(not self.write_stall.blocked())
        dut.elog_ready.value = int(not self.elog_stall.blocked())
        dut.clear_start.value = int(self.clear_pulse)
        self.clear_pulse = False
        if self.new_size is not None:
            dut.bias_size.value = self.new_size
            self.new_size = None
        if self.new_base is not None:
            dut.bias_base.value = self.new_base
            self.new_base = None

        # Flip handshakes
        dut.drain_ready.value = int(not self.drain_stall.blocked())
        self.drain_done_now = (self.drain_due is not None and self.drain_due <= now and all(
            request.where != "linked" for request in self.flip.snapshot))
        dut.drain_done.value = int(self.drain_done_now)
        if self.drain_done_now:
            self.drain_due = None
        dut.probe_ready.value = int(not self.probe_stall.blocked())
        dut.inv_ready.value = int(not self.recall_stall.blocked())
        self.probe_answer = self.pop_due(self.probe_due)
        if self.probe_answer is not None:
            line, held = self.probe_answer
            dut.probe_done_valid.value = 1
            dut.probe_done_line.value = line
            dut.probe_done_held.value = int(held)
        else:
            dut.probe_done_valid.value = 0
        self.recall_answer = self.pop_due(self.recall_due)
        if self.recall_answer is not None:
            dut.inv_done_valid.value = 1
            dut.inv_done_line.value = self.recall_answer
        else:
            dut.inv_done_valid.value = 0

    def pop_due(self, queue):
        due = [item for item in queue if item[0] <= self.cycle]
        if not due:
            return None
        item = min(due, key=lambda entry: entry[0])
        queue.remove(item)
        return item[1]

    def choose_resolve(self):
        """Head of a released list, or the waiter behind the one sent last
        cycle on the same list."""
        if self.rng.random() >= self.resolve_rate:
            return None
        lists = [("fill", index, view) for index, view in self.fills.items()
                 if view.released and view.waiters]
        lists += [("lock", index, view) for index, view in self.locks.items()
                  if view.released and view.waiters]
        if not lists:
            return None
        if self.resolving:
            kind, index, _, position = self.resolving[-1]
            same = [entry for entry in lists if entry[0] == kind and entry[1] == index]
            if same and position == 0 and len(same[0][2].waiters) > 1 and \
                    self.rng.random() < self.pipeline_rate:
                return (kind, index, same[0][2].waiters[1], 1)
            lists = [entry for entry in lists if not (entry[0] == kind and entry[1] == index)]
            if not lists:
                return None
        kind, index, view = self.rng.choice(lists)
        return (kind, index, view.waiters[0], 0)

    # ONE CYCLE
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    def sample(self):
        dut = self.dut
        now = self.cycle

        # The answers decided last cycle come first, as they did in that cycle,
        # and the table data that landed then is known only after them.
        self.check_results()
        self.apply_known()

        self.update_fills(int(dut.fill_release.value))
        self.update_locks(int(dut.lock_release.value))
        self.retire_linked()

        # Released waiters are older than the lookups decided in this cycle
        self.check_resolver_stop()
        self.check_verdict()

        self.answering = self.stage
        self.stage = []
        for lane in range(LANES):
            request = self.presented[lane]
            if request is not None:
                self.seq += 1
                request.seq = self.seq
                request.cycle = now
                request.where = "stage"
                self.unlinked.setdefault(request.page, set()).add(request.seq)
                self.stage.append(request)
        if self.resolve_sent is not None:
            self.resolving.append(self.resolve_sent)

        self.sample_memory()
        self.sample_flip()
        self.sample_log()
        self.most_fills = max(self.most_fills, len(self.fills))
        self.most_locks = max(self.most_locks, len(self.locks))

    # LIST STATE
    def update_fills(self, released):
        for index in list(self.fills):
            view = self.fills[index]
            if (released >> index) & 1:
                view.released = True
            elif view.released and not view.waiters:
                del self.fills[index]

    def update_locks(self, released):
        for index in range(model.LOCKS):
            high = (released >> index) & 1
            view = self.locks.get(index)
            if view is None and high:
                # A hot page lock that no lookup met
                page = self.flip.page if self.flip is not None else None
                view = LockView(page=page)
                self.locks[index] = view
                if page is not None:
                    self.page_lock[page] = index
            if view is None:
                continue
            if high and not view.released:
                view.released = True
                self.unlocked(index, view)
            elif not high and view.released and not view.waiters:
                del self.locks[index]
                if view.page is not None and self.page_lock.get(view.page) == index:
                    del self.page_lock[view.page]

    def unlocked(self, index, view):
        flip = self.flip
        now = self.cycle
        if flip is not None and flip.page == view.page:
            assert flip.write_done_at is not None, (
                f"cycle {now}: page {flip.page:#x} unlocked before its table write returned")
            flip.unlocked_at = now
            self.flip = None
            self.flip_pages.discard(flip.page)
            for entry in self.line_flips.get(model.table_line(flip.page), []):
                if entry[1] is None:
                    entry[1] = now
            self.flips.append(flip)
            return
        # Unlocked with no drain: a hot page found device-biased already
        page = view.page
        if page is not None:
            assert self.table.bias(page) == 1, (
                f"cycle {now}: lock {index} of host page {page:#x} released with no flip")
            if page in self.to_host and page not in self.hot_locked:
                self.to_host.remove(page)
            self.hot_locked.pop(page, None)
        self.flips.append(Flip(page=page, to_device=True, start=now, unlocked_at=now,
                               dropped=True))

    def retire_linked(self):
        alive = []
        for request in self.linked:
            if request.retire_at <= self.cycle:
                request.where = "retired"
                self.in_flight -= 1
            else:
                alive.append(request)
        self.linked = alive

    def link(self, request, answer):
        waiting = self.unlinked[request.page]
        assert min(waiting) == request.seq, (
            f"cycle {self.cycle}: request {request.seq} to page {request.page:#x} linked "
            f"ahead of older request {min(waiting)}")
        assert request.page not in self.flip_pages, (
            f"cycle {self.cycle}: request {request.seq} linked on page {request.page:#x} "
            "during its flip")
        waiting.discard(request.seq)
        request.where = "linked"
        request.answer = answer
        request.retire_at = self.cycle + self.rng.randint(*self.life)
        self.linked.append(request)
        self.done.append(request)

    # LOOKUP RESULTS
    def line_known(self, line):
        state = self.known.get(line, False)
        if not self.exact and state is True:
            return None
        return state

    def apply_known(self):
        for line, state in self.known_due:
            if line is None:
                for other in self.known:
                    self.known[other] = state
            else:
                self.known[line] = state
        self.known_due = []

    def check_results(self):
        dut = self.dut
        for request in self.answering:
            lane = request.lane
            self.check_result(request, int(getattr(dut, f"result{lane}").value),
                              int(getattr(dut, f"result_fill{lane}").value),
                              int(getattr(dut, f"result_lock{lane}").value))

    def check_result(self, request, answer, fill, lock):
        page = request.page
        line = model.table_line(page)
        where = (f"cycle {self.cycle}: lookup {request.seq} of page {page:#x} "
                 f"({request_kind(request)})")
        in_table = model.in_table(self.size_mb, page)

        waited = [index for index, view in self.fills.items()
                  if view.line == line and page in view.pages]
        if in_table and waited:
            assert answer == MISS and fill == waited[0], (
                f"{where}: waits on fill {waited[0]}, got {model.ANSWER_NAMES[answer]} "
                f"fill {fill}")
            self.count_atomic(request)
            self.wait_on_fill(request, fill)
            return
        if in_table and page in self.page_lock:
            expected = self.page_lock[page]
            assert answer == LOCKED and (expected is None or lock == expected), (
                f"{where}: page locked by {expected}, got {model.ANSWER_NAMES[answer]} "
                f"lock {lock}")
            self.count_atomic(request)
            self.wait_on_lock(request, lock)
            return

        bias = self.table.bias(page)
        if in_table and answer == LOCKED and not (request.cacheable and bias):
            # Not this lookup's lock: a hot page flip has just locked the page
            assert lock not in self.locks, f"{where}: hot page lock {lock} is in use"
            self.hot_flip_seen(page, lock)
            self.count_atomic(request)
            self.wait_on_lock(request, lock)
            return

        allowed = model.lookup_answers(bias, request.cacheable, self.line_known(line), in_table,
                                       locks_full=len(self.locks) >= model.LOCKS - 1)
        if answer == MISS:
            assert (MISS, "fill") in allowed, f"{where}: miss not allowed ({bias=})"
            reading = [index for index, view in self.fills.items() if view.line == line]
            if reading:
                assert fill == reading[0], f"{where}: line read by fill {reading[0]}, got {fill}"
            else:
                assert fill not in self.fills, f"{where}: new fill {fill} is in use"
                self.fills[fill] = FillView(line=line)
            self.wait_on_fill(request, fill)
        elif answer == LOCKED:
            assert (LOCKED, "lock") in allowed, f"{where}: device-to-host lock not allowed"
            assert lock not in self.locks, f"{where}: new lock {lock} is in use"
            self.to_host.append(page)
            self.wait_on_lock(request, lock)
        else:
            assert (answer, None) in allowed, (
                f"{where}: got {model.ANSWER_NAMES[answer]}, allowed "
                f"{sorted(model.ANSWER_NAMES[item[0]] for item in allowed)} ({bias=})")
            self.link(request, answer)
            if request.atomic and answer == HOST and in_table:
                self.hot.atomic(page, request.cycle)

    def count_atomic(self, request):
        """A waiting atomic was not found device-biased, so it counts."""
        if request.atomic:
            self.hot.atomic(request.page, request.cycle)

    def wait_on_fill(self, request, fill):
        view = self.fills[fill]
        view.pages.add(request.page)
        view.waiters.append(request)
        request.where = "fill"

    def wait_on_lock(self, request, lock):
        view = self.locks.get(lock)
        if view is None:
            view = LockView(page=request.page)
            self.locks[lock] = view
        if view.page is None:
            view.page = request.page
        assert view.page == request.page, (
            f"cycle {self.cycle}: lock {lock} holds page {view.page:#x}, not "
            f"{request.page:#x}")
        self.page_lock[request.page] = lock
        view.waiters.append(request)
        request.where = "lock"
        request.met_lock = True

    def hot_flip_seen(self, page, lock):
        """First sight of a host-to-device flip, by a lookup or by its drain."""
        assert self.hot.may_flip(page), (
            f"cycle {self.cycle}: page {page:#x} locked for a flip the hot-page count "
            f"did not ask for ({self.hot.counts.get(page)})")
        self.hot.flip_started(page, self.cycle)
        self.hot_locked[page] = lock
        self.page_lock[page] = lock

    # VERDICTS
    def check_resolver_stop(self):
        """The resolver keeps for one cycle the fact that the waiter it released
        stayed at the head of its list, so that the waiter sent behind it stays
        too. Nothing is kept through reset or after a waiter that left."""
        kept = int(self.dut.u_bias.u_decide.stop_valid_q.value)
        assert kept == int(self.stayed), (
            f"cycle {self.cycle}: resolver {'keeps' if kept else 'dropped'} a stop, but the "
            f"release of the previous cycle {'stayed' if self.stayed else 'did not stay'}")

    def check_verdict(self):
        if not self.resolving:
            self.stayed = False
            return
        kind, index, request, position = self.resolving.popleft()
        dut = self.dut
        verdict = int(dut.verdict.value)
        verdict_lock = int(dut.verdict_lock.value)
        where = (f"cycle {self.cycle}: release of {request.seq} page {request.page:#x} "
                 f"({request_kind(request)}) from {kind} {index}")
        stays = MISS if kind == "fill" else LOCKED
        self.stayed = verdict == stays
        if position == 1 and self.stopped:
            assert verdict == stays and (kind == "fill" or verdict_lock == index), (
                f"{where}: sent behind a waiter that stayed, got {model.ANSWER_NAMES[verdict]}")
            return
        view = self.fills.get(index) if kind == "fill" else self.locks.get(index)
        assert view is not None and view.waiters and view.waiters[0] is request, (
            f"{where}: not at the head of its list")
        self.stopped = False
        bias = self.table.bias(request.page)

        if kind == "lock":
            allowed = model.unlock_answers(bias, request.cacheable)
            if (LOCKED, "stay") in allowed:
                assert verdict == LOCKED and verdict_lock == index, (
                    f"{where}: a read of a device page must lock it again, got "
                    f"{model.ANSWER_NAMES[verdict]}")
                view.released = False
                self.stopped = True
                self.to_host.append(request.page)
                return
            assert (verdict, None) in allowed, (
                f"{where}: got {model.ANSWER_NAMES[verdict]} ({bias=})")
            view.waiters.popleft()
            self.link(request, verdict)
            return

        locked = request.page in self.page_lock
        allowed = model.release_answers(bias, request.cacheable, locked)
        if verdict == MISS:
            assert (MISS, None) in allowed and len(self.locks) >= model.LOCKS - 1, (
                f"{where}: retried with {len(self.locks)} locks taken")
            self.stopped = True
            return
        view.waiters.popleft()
        if verdict == LOCKED:
            if locked:
                expected = self.page_lock[request.page]
                assert expected is None or verdict_lock == expected, (
                    f"{where}: page locked by {expected}, moved to {verdict_lock}")
            else:
                assert (LOCKED, "lock") in allowed, f"{where}: lock not allowed ({bias=})"
                assert verdict_lock not in self.locks, (
                    f"{where}: new lock {verdict_lock} is in use")
                self.to_host.append(request.page)
            self.wait_on_lock(request, verdict_lock)
            return
        assert (verdict, None) in allowed, f"{where}: got {model.ANSWER_NAMES[verdict]} ({bias=})"
        self.link(request, verdict)

    # MEMORY
    def sample_memory(self):
        dut = self.dut
        now = self.cycle
        if self.response is not None:
            self.line_answered(self.response)
        if int(dut.rd_valid.value) and int(dut.rd_ready.value):
            address = int(dut.rd_line.value)
            ident = int(dut.rd_id.value)
            sure, done = self.rewrites.get(address, (False, 0))
            assert not sure and done < now, (
                f"cycle {now}: table line {address:#x} read again before its write back is done")
            line = address - (self.base_mb << model.LINES_PER_MB_SHIFT)
            assert 0 <= line < model.table_lines(self.size_mb), (
                f"cycle {now}: read of {address:#x} outside the table")
            view = self.fills.get(ident)
            if view is not None:
                assert view.line == line, (
                    f"cycle {now}: fill {ident} of line {view.line:#x} read line {line:#x}")
            else:
                self.fills[ident] = FillView(line=line)
            data, poisoned = self.memory.read(address)
            latency = self.rng.randint(*self.read_latency)
            read = Read(address=address, line=line, ident=ident, accepted=now,
                        due=NEVER if line in self.hold_lines else now + latency, data=data,
                        poison=poisoned, error=address in self.memory.errors)
            self.reads.append(read)
            self.read_queue.append(read)
            lines = self.set_lines.setdefault(model.cache_set(line), set())
            lines.add(line)
            if len(lines) > model.CACHE_WAYS:
                for other in lines:
                    self.known_due.append((other, None))
        if int(dut.wr_valid.value) and int(dut.wr_ready.value):
            address = int(dut.wr_line.value)
            strobe = int(dut.wr_strobe.value)
            value = int(dut.wr_byte.value)
            self.writes.append((now, address, strobe, value))
            done = now + self.rng.randint(2, 30)
            if self.clearing:
                assert strobe == (1 << 64) - 1 and value == 0, (
                    f"cycle {now}: clear write with strobe {strobe:#x} byte {value}")
                self.clear_writes.append(address)
            elif (address in self.rewrites or address in self.maybe_rewrites) and \
                    bin(strobe).count("1") > 1:
                # write back of a bad read, every byte not flipped since
                assert value == 0, f"cycle {now}: write back of {address:#x} wrote byte {value}"
                waited = self.rewrite_waits.pop(address, 0)
                assert waited <= model.REWRITE_WAIT_WRITES, (
                    f"cycle {now}: write back of {address:#x} waited for {waited} table writes")
                self.rewrites[address] = (False, done)
                self.maybe_rewrites.discard(address)
                self.count_rewrite_wait()
            else:
                self.flip_write(address, strobe, value)
                self.count_rewrite_wait()
            self.memory.write(address, strobe, value)
            self.write_done_due.append((done, address in self.memory.errors))
        if self.write_done_now and self.flip is not None and self.flip.write_at is not None:
            self.flip.write_done_at = now
        if int(dut.evt_table_read.value):
            self.events["read"] += 1
        if int(dut.evt_table_write.value):
            self.events["write"] += 1
        busy = int(dut.clear_busy.value)
        if self.clearing and busy:
            self.clear_seen = True
        elif self.clearing and self.clear_seen and not self.write_done_due:
            self.clearing = False
            self.known_due.append((None, None))

    def count_rewrite_wait(self):
        for address in self.rewrite_waits:
            self.rewrite_waits[address] += 1

    def line_answered(self, read):
        """Data of a read lands this cycle. The line is sure only when no flip
        of one of its pages could make the unit read it again."""
        line = read.line
        address = read.address
        overlapped = any(write <= self.cycle and (unlock is None or unlock >= read.accepted)
                         for write, unlock in self.line_flips.get(line, []))
        if read.poison or read.error:
            self.expected_logs.append((address, not overlapped))
            self.rewrite_waits[address] = 0
            if not overlapped:
                self.rewrites[address] = (True, NEVER)
            else:
                self.maybe_rewrites.add(address)
        crowded = len(self.set_lines.get(model.cache_set(line), ())) > model.CACHE_WAYS
        self.known_due.append((line, None if overlapped or crowded else True))

    # FLIPS
    def flip_write(self, address, strobe, value):
        flip = self.flip
        now = self.cycle
        assert flip is not None and flip.drain_answered, (
            f"cycle {now}: table write of {address:#x} outside a drained flip")
        assert address == self.table.address(flip.page), (
            f"cycle {now}: flip of page {flip.page:#x} wrote line {address:#x}")
        assert strobe == 1 << model.page_index(flip.page), (
            f"cycle {now}: flip write strobe {strobe:#x}")
        assert value == int(flip.to_device), f"cycle {now}: flip wrote byte {value}"
        assert flip.write_at is None, f"cycle {now}: second table write of one flip"
        if flip.to_device:
            assert len(flip.answered) == model.LINES_PER_PAGE, (
                f"cycle {now}: table written after {len(flip.answered)} probe answers")
            assert flip.recalled == flip.held, (
                f"cycle {now}: table written with recalls of "
                f"{sorted(flip.held - flip.recalled)} not done")
        flip.write_at = now
        self.line_flips.setdefault(model.table_line(flip.page), []).append([now, None])

    def sample_flip(self):
        dut = self.dut
        now = self.cycle
        if int(dut.drain_valid.value) and int(dut.drain_ready.value):
            self.drain_started(int(dut.drain_page.value))
        if self.drain_done_now:
            self.flip.drain_answered = True
        if int(dut.probe_valid.value) and int(dut.probe_ready.value):
            line = int(dut.probe_line.value)
            flip = self.flip
            assert flip is not None and flip.to_device and flip.drain_answered, (
                f"cycle {now}: probe of {line:#x} outside a drained host-to-device flip")
            assert line >> 6 == flip.page and line not in flip.probes, (
                f"cycle {now}: probe of {line:#x} for page {flip.page:#x}")
            flip.probes.add(line)
            self.probe_due.append((now + self.rng.randint(*self.probe_latency),
                                   (line, self.line_held(flip.page, line & 63))))
        if self.probe_answer is not None:
            line, held = self.probe_answer
            self.flip.answered.add(line)
            if held:
                self.flip.held.add(line)
        if int(dut.inv_valid.value) and int(dut.inv_ready.value):
            line = int(dut.inv_line.value)
            flip = self.flip
            assert flip is not None and line in flip.held and line not in flip.recalls, (
                f"cycle {now}: recall of {line:#x} that is not held or already recalled")
            flip.recalls.add(line)
            outstanding = len(flip.recalls) - len(flip.recalled)
            flip.most_recalls = max(flip.most_recalls, outstanding)
            assert outstanding <= model.FLIP_SNOOPS_MAX, (
                f"cycle {now}: {outstanding} recalls outstanding")
            self.recall_due.append((now + self.rng.randint(*self.recall_latency), line))
        if self.recall_answer is not None:
            self.flip.recalled.add(self.recall_answer)
        if int(dut.evt_flip.value):
            self.events["flip"] += 1

    def drain_started(self, page):
        now = self.cycle
        assert self.flip is None, f"cycle {now}: drain of {page:#x} during another flip"
        if self.to_host and self.to_host[0] == page:
            self.to_host.popleft()
            assert self.table.bias(page) == 1, (
                f"cycle {now}: device-to-host flip of host page {page:#x}")
            to_device = False
        else:
            assert page not in self.to_host, (
                f"cycle {now}: flip of {page:#x} ahead of the locks taken before it")
            if page not in self.hot_locked:
                self.hot_flip_seen(page, None)
            self.hot_locked.pop(page)
            to_device = True
        assert page in self.page_lock, f"cycle {now}: drain of unlocked page {page:#x}"
        flip = Flip(page=page, to_device=to_device, start=now)
        flip.snapshot = [request for request in self.linked if request.page == page]
        self.flip = flip
        self.flip_pages.add(page)
        self.drain_due = now + self.rng.randint(1, 8)

    def line_held(self, page, index):
        if page not in self.held:
            self.held[page] = {line for line in range(64) if self.rng.random() < self.held_rate}
        return index in self.held[page]

    # ERROR LOG
    def sample_log(self):
        dut = self.dut
        if int(dut.elog_valid.value) and int(dut.elog_ready.value):
            self.elog.append((self.cycle, int(dut.elog_class.value), int(dut.elog_source.value),
                              int(dut.elog_addr.value)))
        if int(dut.elog_lost.value):
            self.lost += 1

    # RUNNING
    def busy(self):
        return bool(any(self.lanes) or self.stage or self.answering or self.resolving or self.linked
                    or any(view.waiters for view in self.fills.values())
                    or any(view.waiters for view in self.locks.values())
                    or self.flip is not None or self.to_host or self.read_queue
                    or self.write_done_due or self.probe_due or self.recall_due
                    or self.clearing)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await self.step()
            assert self.cycle - start < limit, f"cycle {self.cycle}: {what} did not happen"

    async def drain(self, limit=30000):
        """Run until the testbench has had nothing to do for 60 cycles. A hot
        page flip shows only at its drain, some cycles after its last atomic."""
        start = self.cycle
        quiet = 0
        while quiet < 60:
            await self.step()
            quiet = 0 if self.busy() else quiet + 1
            assert self.cycle - start < limit, (
                f"cycle {self.cycle}: bias unit did not drain: lanes "
                f"{[len(lane) for lane in self.lanes]}, fills "
                f"{[(index, len(view.waiters), view.released) for index, view in self.fills.items()]}, "
                f"locks {[(index, view.page, len(view.waiters), view.released) for index, view in self.locks.items()]}, "
                f"flip {self.flip}, reads {len(self.read_queue)}")
        self.finish()

    def finish(self):
        """Checks once everything has drained."""
        assert not self.busy(), (
            f"testbench still busy: lanes {[len(lane) for lane in self.lanes]}, flip {self.flip}, "
            f"to host {list(self.to_host)}, reads {len(self.read_queue)}, linked {len(self.linked)}")
        for page, waiting in self.unlinked.items():
            assert not waiting, f"requests {sorted(waiting)} to page {page:#x} never linked"
        assert not self.locks and not self.fills, (
            f"lists left: fills {sorted(self.fills)}, locks {sorted(self.locks)}")
        flips = [flip for flip in self.flips if not flip.dropped]
        assert self.events["flip"] == len(flips), (
            f"{self.events['flip']} flip events for {len(flips)} flips")
        assert self.events["read"] == len(self.reads), "table read events miscounted"
        assert self.events["write"] == len(self.writes), "table write events miscounted"
        logged = [entry for entry in self.elog if entry[1] == model.ELOG_BIAS_READ]
        for entry in self.elog:
            assert entry[2] == model.SOURCE_INTERNAL, f"log entry {entry} not internal"
            assert entry[3] & 63 == 0, f"log entry {entry} not at a line address"
        certain = [address for address, sure in self.expected_logs if sure]
        maybe = [address for address, sure in self.expected_logs if not sure]
        seen = [entry[3] >> 6 for entry in logged]
        for address in set(certain + maybe + seen):
            count = seen.count(address)
            low = certain.count(address)
            high = low + maybe.count(address)
            assert low <= count <= high or self.lost, (
                f"table line {address:#x} logged {count} times, expected {low} to {high}")
        missing = [address for address, (sure, _) in self.rewrites.items() if sure]
        assert not missing, f"bad table lines never written back: {[hex(a) for a in missing]}"
        failed = [address for _, address, _, _ in self.writes if address in self.memory.errors]
        written = [entry for entry in self.elog if entry[1] == model.ELOG_MEM_WRITE_ERR]
        assert len(written) == len(failed) or self.lost, (
            f"{len(written)} write errors logged for {len(failed)} failed writes")


def request_kind(request):
    return "cacheable" if request.cacheable else ("atomic" if request.atomic else "other")


def page_of(line, index):
    """Page whose byte is byte index of table line number line."""
    return (line << 6) | index


# LOOKUPS AND FILLS
@cocotb.test()
async def lookup_hit_miss(dut):
    """Misses wait or go on by kind, fills answer them in order, and later lookups hit."""
    device = {page_of(3, 5), page_of(3, 9), page_of(70, 1)}
    bench = BiasBench(dut, seed_of("lookup_hit_miss"), device_pages=device)
    await bench.start()

    # Cacheable misses wait, later requests to their pages wait behind them
    first = bench.request(page_of(3, 1), "cacheable", lane=0)
    behind = bench.request(page_of(3, 1), "atomic", lane=1)
    other = bench.request(page_of(3, 2), "other", lane=1, at=2)
    await bench.drain()
    assert first.answer == HOST and behind.answer == HOST and other.answer == HOST
    assert bench.done.index(first) < bench.done.index(behind)
    reads = len(bench.reads)
    assert reads == 1, f"{reads} table reads for one line"

    # The line is cached now: device pages answer at once and nothing is read
    hits = [bench.request(page_of(3, index), kind)
            for index in (5, 9, 1, 2, 5) for kind in ("atomic", "other")]
    await bench.drain()
    assert len(bench.reads) == reads, "cached line read again"
    for request in hits:
        expected = DEVICE if request.page in device else HOST
        assert request.answer == expected, f"page {request.page:#x} answered {request.answer}"

    # Other misses go on at once and read the line ahead, pages past the table read nothing
    ahead = bench.request(page_of(70, 1), "atomic", lane=0)
    outside = bench.request(3 << 20, "cacheable", lane=1)
    await bench.drain()
    assert ahead.answer == HOST and outside.answer == HOST
    assert [read.line for read in bench.reads[reads:]] == [70], "prefetch read missing"
    later = bench.request(page_of(70, 1), "other", at=bench.cycle + 2)
    await bench.drain()
    assert later.answer == DEVICE, "prefetched line did not answer"
    dut._log.info("lookup_hit_miss: %d requests, %d table reads", bench.seq, len(bench.reads))


@cocotb.test()
async def fill_buffers_all_busy(dut):
    """Twelve cacheable misses with the memory refusing reads: eight fills open,
    RD_S and RD_E stall, other lookups go on."""
    bench = BiasBench(dut, seed_of("fill_buffers_all_busy"), read_stall=1.0)
    await bench.start()
    lines = [16 * index + 1 for index in range(12)]
    waiting = [bench.request(page_of(line, 7), "cacheable", lane=0) for line in lines]
    await bench.run(60)
    assert len(bench.fills) == model.FILL_BUFFERS, f"{len(bench.fills)} fills open"
    assert len(bench.lanes[0]) == 4, "cacheable lookups were not held back"
    assert int(dut.cacheable_ready.value) == 0, "cacheable lookups still ready"
    assert int(dut.lookup_ready.value) == 3, "other lookups held back"
    others = [bench.request(page_of(500 + index, 3), "atomic", lane=1) for index in range(6)]
    await bench.run(30)
    assert all(request.answer == HOST for request in others), "other lookups stalled"
    assert not bench.reads, "table read with the memory refusing reads"
    bench.read_stall.rate = 0.1
    await bench.drain()
    assert all(request.answer == HOST for request in waiting)
    assert bench.most_fills == model.FILL_BUFFERS


@cocotb.test()
async def poisoned_table_read(dut):
    """Poisoned and failed table reads leave their pages host-biased and are logged."""
    device = {page_of(5, index) for index in range(64)}
    device |= {page_of(6, index) for index in range(64)}
    bench = BiasBench(dut, seed_of("poisoned_table_read"), device_pages=device,
                      poison_lines={5}, error_lines={6})
    await bench.start()
    reads = [bench.request(page_of(5, 3), "cacheable", lane=0),
             bench.request(page_of(6, 4), "cacheable", lane=1)]
    await bench.drain()
    assert all(request.answer == HOST for request in reads), "poisoned line not host-biased"
    address = model.table_address(bench.base_mb, 5)
    assert address not in bench.memory.poison and bench.memory.lines[address] == bytes(64), (
        "poisoned table line not written back as host bias")
    later = [bench.request(page_of(line, index), kind, at=bench.cycle + 4)
             for line in (5, 6) for index in (3, 10) for kind in ("other", "cacheable")]
    await bench.drain()
    assert all(request.answer == HOST for request in later)
    # the write back of the failed line fails as well
    logged = sorted((entry[1], entry[3]) for entry in bench.elog)
    expected = sorted([(model.ELOG_BIAS_READ, model.table_address(bench.base_mb, line) << 6)
                       for line in (5, 6)] +
                      [(model.ELOG_MEM_WRITE_ERR, model.table_address(bench.base_mb, 6) << 6)])
    assert logged == expected, f"log {logged}, expected {expected}"


@cocotb.test()
async def rewrite_after_table_move(dut):
    """A write-back still waiting when BIAS_BASE moves writes the table it was
    read from, and reads of the new table do not wait for it."""
    device = {page_of(5, index) for index in range(64)}
    bench = BiasBench(dut, seed_of("rewrite_after_table_move"), device_pages=device,
                      poison_lines={5})
    await bench.start()
    old = model.table_address(bench.base_mb, 5)
    bench.write_stall.rate = 1.0
    first = bench.request(page_of(5, 3), "cacheable")
    await bench.run_until(lambda: first.answer >= 0 and old in bench.rewrite_waits, 400,
                          "bad read of the table line")
    await bench.run(40)
    assert first.answer == HOST and not bench.writes

    bench.move(0x80)
    new = model.table_address(bench.base_mb, 5)
    await bench.run(4)
    moved = [bench.request(page_of(5, 3), "other", at=bench.cycle + 2),
             bench.request(page_of(5, 4), "other", at=bench.cycle + 200)]
    await bench.run_until(lambda: any(read.address == new for read in bench.reads), 400,
                          "read of the moved table line")
    assert not bench.writes, "a table write went through while the memory refused writes"
    bench.write_stall.rate = 0.1
    await bench.drain()
    rewrites = [(address, strobe, value) for _, address, strobe, value in bench.writes]
    assert rewrites == [(old, (1 << 64) - 1, 0)], (
        f"table writes {[(hex(address), hex(strobe), value) for address, strobe, value in rewrites]}, "
        f"expected one write-back of {old:#x}")
    assert [request.answer for request in moved] == [HOST, DEVICE], (
        f"answers {[request.answer for request in moved]} in the moved table")
    assert bench.memory.lines[new][3] == 1, "the moved table was written"
    assert old not in bench.memory.poison and bench.memory.lines[old] == bytes(64)

    bench.move(0x40)
    back = bench.request(page_of(5, 3), "other", at=bench.cycle + 4)
    later = bench.request(page_of(5, 3), "other", at=bench.cycle + 200)
    await bench.drain()
    assert (back.answer, later.answer) == (HOST, HOST), "written-back line not host-biased"


@cocotb.test()
async def read_held_behind_rewrite(dut):
    """A read of a table line whose write-back waits is held until the
    write's response has returned, and then finds host bias."""
    device = {page_of(5, index) for index in range(64)}
    bench = BiasBench(dut, seed_of("read_held_behind_rewrite"), device_pages=device,
                      poison_lines={5})
    await bench.start()
    address = model.table_address(bench.base_mb, 5)
    bench.write_stall.rate = 1.0
    first = bench.request(page_of(5, 3), "cacheable")
    await bench.run_until(lambda: first.answer >= 0 and address in bench.rewrite_waits, 400,
                          "bad read of the table line")
    await bench.run(40)

    # A size change empties the cache, so the line must be read again
    bench.resize(3)
    await bench.run(4)
    bench.resize(2)
    await bench.run(4)
    held = bench.request(page_of(5, 9), "cacheable")
    await bench.run(300)
    assert held.where == "fill", f"read of the line not waiting on a fill buffer: {held.where}"
    assert len([read for read in bench.reads if read.address == address]) == 1, (
        "table line read again while its write-back waits")
    bench.write_stall.rate = 0.0
    await bench.drain()
    reads = [read for read in bench.reads if read.address == address]
    rewrite = [cycle for cycle, line, _, _ in bench.writes if line == address]
    assert len(reads) == 2 and len(rewrite) == 1 and reads[1].accepted > rewrite[0], (
        "held read not issued after the write-back")
    assert not reads[1].poison and held.answer == HOST


@cocotb.test()
async def rewrite_during_flip_drain(dut):
    """A write-back does not wait for a flip that is draining: it goes out
    ahead of the flip's table write."""
    device = {page_of(20, 7)} | {page_of(5, index) for index in range(64)}
    bench = BiasBench(dut, seed_of("rewrite_during_flip_drain"), device_pages=device,
                      poison_lines={5})
    await bench.start()
    address = model.table_address(bench.base_mb, 5)
    flipping = bench.request(page_of(20, 7), "cacheable")
    bench.drain_stall.rate = 1.0
    await bench.run_until(lambda: int(dut.drain_valid.value) == 1, 400, "drain of the flip")
    bad = bench.request(page_of(5, 3), "cacheable")
    await bench.run_until(lambda: any(line == address for _, line, _, _ in bench.writes), 400,
                          "write-back during the drain")
    # The testbench takes the flip up when its drain is accepted
    assert int(dut.drain_valid.value) == 1 and bench.flip is None, (
        "write-back waited for the flip")
    bench.drain_stall.rate = 0.2
    await bench.drain()
    order = [line for _, line, _, _ in bench.writes]
    assert order == [address, bench.table.address(page_of(20, 7))], f"table writes {order}"
    assert (flipping.answer, bad.answer) == (HOST, HOST)


@cocotb.test()
async def rewrite_after_flip_of_its_line(dut):
    """A bad read that lands with the write response of a flip of one of its
    pages is written back after the flip, leaving the flip's byte out."""
    bench = BiasBench(dut, seed_of("rewrite_after_flip_of_its_line"), threshold=6, window=2000,
                      read_latency=(4, 10), write_stall=0.0, poison_lines={52})
    await bench.start()
    line = 52
    hot = page_of(line, 20)
    address = model.table_address(bench.base_mb, line)
    bench.hold_lines.add(line)
    atomics = [bench.request(hot, "atomic", lane=0) for _ in range(6)]
    await bench.run_until(lambda: bench.flip is not None, 400, "hot page flip")
    bench.release_with_write = line
    await bench.run_until(lambda: bench.flips and bench.flips[0].unlocked_at is not None, 3000,
                          "flip of a page under a poisoned fill")
    assert all(request.answer == HOST for request in atomics)
    await bench.drain()
    writes = [(line, strobe, value) for _, line, strobe, value in bench.writes]
    flip_write = (address, 1 << (hot & 63), 1)
    rewrite = (address, ((1 << 64) - 1) & ~(1 << (hot & 63)), 0)
    assert writes == [flip_write, rewrite], (
        f"table writes {[(hex(a), hex(strobe), value) for a, strobe, value in writes]}")
    data = bench.memory.lines[address]
    assert data[hot & 63] == 1 and not any(data[:hot & 63] + data[(hot & 63) + 1:])
    assert address not in bench.memory.poison
    later = [bench.request(hot, "other"), bench.request(page_of(line, 21), "other")]
    await bench.drain()
    assert [request.answer for request in later] == [DEVICE, HOST], (
        f"answers {[request.answer for request in later]}")


@cocotb.test()
async def flip_after_rewrite_of_its_line(dut):
    """A flip of a page whose line waits for its write-back writes its byte
    after the write-back, which covers the whole line."""
    bench = BiasBench(dut, seed_of("flip_after_rewrite_of_its_line"), threshold=6, window=2000,
                      poison_lines={52})
    await bench.start()
    line = 52
    hot = page_of(line, 20)
    address = model.table_address(bench.base_mb, line)
    bench.write_stall.rate = 1.0
    atomics = [bench.request(hot, "atomic", lane=0) for _ in range(6)]
    await bench.run_until(lambda: bench.flip is not None, 2000, "hot page flip")
    await bench.run(400)
    assert not bench.writes
    bench.write_stall.rate = 0.1
    await bench.drain()
    assert all(request.answer == HOST for request in atomics)
    writes = [(line, strobe, value) for _, line, strobe, value in bench.writes]
    assert writes == [(address, (1 << 64) - 1, 0), (address, 1 << (hot & 63), 1)], (
        f"table writes {[(hex(a), hex(strobe), value) for a, strobe, value in writes]}")
    data = bench.memory.lines[address]
    assert data[hot & 63] == 1 and not any(data[:hot & 63] + data[(hot & 63) + 1:])
    later = bench.request(hot, "other")
    await bench.drain()
    assert later.answer == DEVICE


@cocotb.test()
async def table_clear(dut):
    """BIAS_CLEAR writes every line of a 1 MB table once, reads 1 until done and
    empties the cache."""
    device = {page_of(9, 2), page_of(9, 3)}
    bench = BiasBench(dut, seed_of("table_clear"), size_mb=1, device_pages=device,
                      write_stall=0.05)
    await bench.start()
    warm = bench.request(page_of(9, 2), "other")
    before = bench.request(page_of(9, 3), "other", at=80)
    await bench.drain()
    assert warm.answer == HOST and before.answer == DEVICE
    bench.start_clear()
    await bench.step()
    await bench.step()
    assert int(dut.clear_busy.value) == 1, "BIAS_CLEAR does not read 1 while running"
    await bench.run_until(lambda: not bench.clearing, 40000, "table clear")
    first = bench.base_mb << model.LINES_PER_MB_SHIFT
    expected = list(range(first, first + model.table_lines(1)))
    assert sorted(bench.clear_writes) == expected, (
        f"{len(bench.clear_writes)} clear writes, expected {len(expected)} lines once each")
    reads = len(bench.reads)
    after = [bench.request(page_of(9, 2), "other", at=bench.cycle + 2),
             bench.request(page_of(9, 3), "other", at=bench.cycle + 80)]
    await bench.drain()
    assert len(bench.reads) == reads + 1, "cleared line not read again"
    assert [request.answer for request in after] == [HOST, HOST], \
        "cleared page still device-biased"

    # An empty table clears at once
    bench.resize(0)
    await bench.run(2)
    bench.start_clear()
    await bench.run_until(lambda: not bench.clearing, 20, "empty clear")
    assert not bench.clear_writes


# HOT PAGES
@cocotb.test()
async def hot_page_threshold(dut):
    """Fifteen atomics within the window do not flip, the sixteenth does, and
    sixteen spread past the window do not."""
    bench = BiasBench(dut, seed_of("hot_page_threshold"), held_rate=0.2)
    await bench.start()
    page = page_of(12, 4)
    spread = page_of(13, 4)
    warm = [bench.request(page, "cacheable"), bench.request(spread, "cacheable")]
    await bench.drain()
    assert all(request.answer == HOST for request in warm)

    start = bench.cycle
    for index in range(15):
        bench.request(page, "atomic", lane=index % 2, at=start + 5 * index)
    await bench.run(400)
    assert not bench.flips and bench.flip is None and page not in bench.page_lock, \
        "fifteen atomics flipped the page"
    last = bench.request(page, "atomic", lane=0)
    await bench.drain()
    assert [(flip.page, flip.to_device) for flip in bench.flips] == [(page, True)], \
        f"flips {[(flip.page, flip.to_device) for flip in bench.flips]}"
    assert last.answer == HOST
    assert bench.memory.read(bench.table.address(page))[0][page & 63] == 1

    start = bench.cycle
    for index in range(16):
        bench.request(spread, "atomic", lane=index % 2, at=start + 300 * index)
    await bench.drain()
    assert len(bench.flips) == 1, "atomics spread past the window flipped the page"
    after = bench.request(page, "atomic")
    await bench.drain()
    assert after.answer == DEVICE, "flipped page not answered device-biased"


@cocotb.test()
async def hot_page_window_edge(dut):
    """With a threshold of 2, a second atomic FLIP_WINDOW - 1 cycles after the
    first flips the page and one FLIP_WINDOW cycles after does not."""
    bench = BiasBench(dut, seed_of("hot_page_window_edge"), threshold=2, window=100,
                      held_rate=0.1)
    await bench.start()
    inside = page_of(80, 5)
    outside = page_of(81, 5)
    warm = [bench.request(inside, "cacheable"), bench.request(outside, "cacheable")]
    await bench.drain()
    assert all(request.answer == HOST for request in warm)
    start = bench.cycle + 5
    pair = [bench.request(outside, "atomic", lane=0, at=start),
            bench.request(outside, "atomic", lane=0, at=start + 100),
            bench.request(inside, "atomic", lane=1, at=start + 150),
            bench.request(inside, "atomic", lane=1, at=start + 249)]
    await bench.drain()
    assert pair[1].cycle - pair[0].cycle == 100 and pair[3].cycle - pair[2].cycle == 99
    assert [(flip.page, flip.to_device) for flip in bench.flips] == [(inside, True)], \
        f"flips {[(flip.page, flip.to_device) for flip in bench.flips]}"


@cocotb.test()
async def hot_page_capacity(dut):
    """Sixteen pages with live counts leave no entry for a seventeenth, whose
    atomics count again once the others are older than the window."""
    bench = BiasBench(dut, seed_of("hot_page_capacity"), threshold=4, window=600,
                      held_rate=0.1)
    await bench.start()
    pages = [page_of(60 + index, 1) for index in range(17)]
    warm = [bench.request(page, "cacheable") for page in pages]
    await bench.drain()
    assert all(request.answer == HOST for request in warm)

    start = bench.cycle
    for index, page in enumerate(pages[:16]):
        bench.request(page, "atomic", lane=0, at=start + index)
    for index in range(4):
        bench.request(pages[16], "atomic", lane=1, at=start + 30 + index)
    await bench.run(300)
    assert not bench.flips and bench.flip is None, "uncounted page flipped"

    await bench.run(400)
    start = bench.cycle
    for index in range(4):
        bench.request(pages[16], "atomic", lane=1, at=start + index)
    await bench.drain()
    assert [(flip.page, flip.to_device) for flip in bench.flips] == [(pages[16], True)], \
        f"flips {[(flip.page, flip.to_device) for flip in bench.flips]}"


@cocotb.test()
async def hot_page_waited_on_fill(dut):
    """A flip request for a page that an RD_S waits on in a fill buffer is
    dropped. The page keeps its count and flips at its next atomic."""
    bench = BiasBench(dut, seed_of("hot_page_waited_on_fill"), threshold=4, window=2000,
                      held_rate=0.1)
    await bench.start()
    line = 90
    page = page_of(line, 8)
    bench.hold_lines.add(line)
    start = bench.cycle + 5
    atomics = [bench.request(page, "atomic", lane=0, at=start + index) for index in range(4)]
    reader = bench.request(page, "cacheable", lane=1, at=start + 4)
    await bench.run(200)
    assert all(request.answer == HOST for request in atomics)
    assert reader.cycle == atomics[-1].cycle + 1 and reader.where == "fill"
    assert not bench.flips and bench.flip is None, "page waited on in a fill buffer flipped"
    bench.release_line(line)
    await bench.drain()
    assert reader.answer == HOST and not bench.flips
    last = bench.request(page, "atomic", lane=0)
    await bench.drain()
    assert last.answer == HOST
    assert [(flip.page, flip.to_device) for flip in bench.flips] == [(page, True)], \
        f"flips {[(flip.page, flip.to_device) for flip in bench.flips]}"


@cocotb.test()
async def hot_page_other_line_waited(dut):
    """An RD_S that waits in a fill buffer blocks the flip of its own page only.
    A hot page at the same byte of another table line flips at its threshold."""
    bench = BiasBench(dut, seed_of("hot_page_other_line_waited"), threshold=4, window=2000,
                      held_rate=0.1)
    await bench.start()
    index = 8
    page = page_of(100, index)
    waited_line = 101
    warm = bench.request(page, "cacheable")
    await bench.drain()
    assert warm.answer == HOST

    bench.hold_lines.add(waited_line)
    reader = bench.request(page_of(waited_line, index), "cacheable", lane=1)
    await bench.run_until(lambda: reader.where == "fill", 50, "wait on the held fill")
    start = bench.cycle + 5
    atomics = [bench.request(page, "atomic", lane=0, at=start + offset) for offset in range(4)]
    await bench.run_until(lambda: bench.flip is not None, 400,
                          "flip of a page whose byte is waited on only in another line")
    assert reader.where == "fill", "waiter of the held line left its fill buffer"
    bench.release_line(waited_line)
    await bench.drain()
    assert all(request.answer == HOST for request in atomics) and reader.answer == HOST
    assert [(flip.page, flip.to_device) for flip in bench.flips] == [(page, True)], \
        f"flips {[(flip.page, flip.to_device) for flip in bench.flips]}"


@cocotb.test()
async def hot_page_found_device_under_arrivals(dut):
    """A hot page that the cache already shows device-biased is unlocked with no
    flip while requests of the page arrive on both lanes every cycle. Those
    answered in the cycles around the lock take and the unlock, which the
    tracker lists one cycle after the unit counts them, keep the lock until
    each one is released, and all of them link in allocation order."""
    line = 110
    device = page_of(line, 9)
    other = page_of(line, 8)
    bench = BiasBench(dut, seed_of("hot_page_found_device_under_arrivals"), threshold=4,
                      window=2000, device_pages={device}, held_rate=0.1, life=(4, 30))
    await bench.start()

    # The atomics count while the table line is being read, and the line is
    # cached by the time the lock is taken.
    bench.hold_lines.add(line)
    reader = bench.request(other, "cacheable", lane=1)
    await bench.run_until(lambda: reader.where == "fill", 50, "wait on the held fill")
    start = bench.cycle + 5
    atomics = [bench.request(device, "atomic", lane=0, at=start + offset) for offset in range(4)]
    arrivals = []
    for offset in range(4, 40):
        for lane in range(LANES):
            kind = "atomic" if (offset + lane) % 3 == 0 else "other"
            arrivals.append(bench.request(device, kind, lane=lane, at=start + offset))
    await bench.run_until(lambda: atomics[-1].cycle >= 0, 50, "the fourth atomic")
    bench.hold_lines.discard(line)
    for read in bench.read_queue:
        if read.line == line:
            read.due = atomics[-1].cycle + 1
    await bench.drain()

    assert all(request.answer == HOST for request in atomics), (
        f"atomics answered {[request.answer for request in atomics]}")
    assert reader.answer == HOST
    assert all(request.answer == DEVICE for request in arrivals), (
        f"arrivals answered {[request.answer for request in arrivals]}")
    dropped = [flip for flip in bench.flips if flip.dropped and flip.page == device]
    assert len(dropped) == 1 and len(bench.flips) == 1, (
        f"flips {[(flip.page, flip.to_device, flip.dropped) for flip in bench.flips]}")
    met = [request for request in arrivals if request.met_lock]
    assert len(met) >= 4, f"only {len(met)} arrivals met the lock"
    order = [request.seq for request in bench.done if request.page == device]
    assert order == sorted(order), "requests linked out of allocation order"


# FLIPS
@cocotb.test()
async def flip_host_to_device(dut):
    """A hot page flips after its drain, probes and recalls. A read queued on the
    lock flips it back when its turn comes, and the waiters link in order."""
    bench = BiasBench(dut, seed_of("flip_host_to_device"), threshold=4, window=1000,
                      recall_latency=(100, 200), life=(30, 200))
    await bench.start()
    page = page_of(20, 33)
    bench.held[page] = set(range(0, 64, 2)) | {1, 3, 5, 7, 9}
    warm = bench.request(page, "cacheable")
    await bench.drain()
    assert warm.answer == HOST

    # Linked requests on the page, then atomics that trigger the flip
    for index in range(6):
        bench.request(page, "other", lane=index % 2)
    for index in range(4):
        bench.request(page, "atomic", lane=0)
    await bench.run_until(lambda: bench.flip is not None, 400, "host-to-device flip")
    waiters = [bench.request(page, kind, lane=index % 2)
               for index, kind in enumerate(["atomic", "other", "cacheable", "atomic", "other"])]
    await bench.drain()
    kinds = [(flip.page, flip.to_device) for flip in bench.flips if not flip.dropped]
    assert kinds == [(page, True), (page, False)], f"flips {kinds}"
    first = bench.flips[0]
    assert first.held == {(page << 6) | line for line in bench.held[page]}
    assert first.recalled == first.held and len(first.probes) == 64
    assert first.most_recalls == model.FLIP_SNOOPS_MAX, (
        f"at most {first.most_recalls} recalls outstanding")
    assert [request.answer for request in waiters] == [DEVICE, DEVICE, HOST, HOST, HOST], \
        f"waiters answered {[request.answer for request in waiters]}"
    order = [request.seq for request in bench.done if request.page == page]
    assert order == sorted(order), "waiters linked out of allocation order"
    assert bench.memory.read(bench.table.address(page))[0][page & 63] == 0


@cocotb.test()
async def flip_device_to_host(dut):
    """An RD_S on a device page locks it before it is linked and becomes the first
    waiter. An atomic and an RD_S to one line in one cycle queue in lane order."""
    device = {page_of(30, index) for index in range(8)}
    bench = BiasBench(dut, seed_of("flip_device_to_host"), device_pages=device,
                      life=(20, 150))
    await bench.start()
    page = page_of(30, 2)
    other = page_of(30, 3)
    warm = bench.request(page_of(30, 20), "cacheable")
    await bench.drain()
    assert warm.answer == HOST

    linked = [bench.request(page, "atomic", lane=index % 2) for index in range(4)]
    reader = bench.request(page, "cacheable", lane=0)
    queued = [bench.request(page, "atomic", lane=1), bench.request(page, "other", lane=0)]
    await bench.run_until(lambda: not any(bench.lanes), 200, "first requests")
    at = bench.cycle + 10
    same_cycle = [bench.request(other, "cacheable", lane=0, at=at),
                  bench.request(other, "atomic", lane=1, at=at)]
    await bench.drain()
    assert all(request.answer == DEVICE for request in linked)
    assert reader.answer == HOST and [request.answer for request in queued] == [HOST, HOST]
    assert same_cycle[0].answer == HOST and same_cycle[1].answer == HOST
    assert same_cycle[0].cycle == same_cycle[1].cycle, "same-cycle pair not presented together"
    assert bench.done.index(same_cycle[0]) < bench.done.index(same_cycle[1])
    kinds = [(flip.page, flip.to_device) for flip in bench.flips]
    assert kinds == [(page, False), (other, False)], f"flips {kinds}"
    assert not bench.flips[0].probes, "device-to-host flip probed"
    for flipped in (page, other):
        assert bench.memory.read(bench.table.address(flipped))[0][flipped & 63] == 0


@cocotb.test()
async def lock_table_full(dut):
    """Four device-to-host locks fill the lock table. A fifth RD_S to a device page
    parks on a fill buffer, and a request behind it on its page waits behind it,
    until a lock frees. Other lookups go on."""
    device = {page_of(40, index) for index in range(8)}
    bench = BiasBench(dut, seed_of("lock_table_full"), device_pages=device, drain_stall=1.0)
    await bench.start()
    warm = bench.request(page_of(40, 0), "other")
    await bench.drain()
    assert warm.answer == HOST
    pages = [page_of(40, index) for index in range(1, 6)]
    reads = [bench.request(page, "cacheable", lane=0) for page in pages]
    behind = bench.request(pages[4], "atomic", lane=1, at=bench.cycle + 12)
    await bench.run(60)
    assert len(bench.locks) == model.LOCKS, f"{len(bench.locks)} locks taken"
    assert all(request.where == "lock" for request in reads[:4])
    assert reads[4].where == "fill" and behind.where == "fill", (
        f"fifth read {reads[4].where}, request behind it {behind.where}")
    others = [bench.request(page_of(40, 7), "atomic", lane=1),
              bench.request(page_of(40, 6), "other", lane=1)]
    await bench.run(20)
    assert all(request.answer == DEVICE for request in others), "other lookups stalled"
    bench.drain_stall.rate = 0.2
    await bench.drain()
    assert all(request.answer == HOST for request in reads) and behind.answer == HOST
    assert bench.done.index(reads[4]) < bench.done.index(behind)
    assert bench.most_locks == model.LOCKS
    assert len([flip for flip in bench.flips if not flip.dropped]) == 5


@cocotb.test()
async def fill_overlaps_flip(dut):
    """A table read outstanding across a flip of one of its pages is discarded and
    read again, and its waiters see the new bias."""
    bench = BiasBench(dut, seed_of("fill_overlaps_flip"), threshold=6, window=2000,
                      read_latency=(4, 10))
    await bench.start()
    line = 50
    hot = page_of(line, 10)
    cold = page_of(line, 11)
    bench.hold_lines.add(line)
    atomics = [bench.request(hot, "atomic", lane=0) for _ in range(6)]
    await bench.run_until(lambda: bench.flip is not None, 400, "hot page flip")
    waiter = bench.request(cold, "cacheable", lane=1)
    await bench.run_until(lambda: bench.flips, 3000, "flip of a page under fill")
    assert all(request.answer == HOST for request in atomics)
    assert waiter.where == "fill", "waiter did not wait on the held fill"
    bench.release_line(line)
    await bench.drain()
    reads = [read for read in bench.reads if read.line == line]
    assert len(reads) == 2 and reads[0].ident == reads[1].ident, (
        f"{len(reads)} reads of the line: the stale one was not read again")
    assert reads[1].data[hot & 63] == 1
    probe = [bench.request(hot, "other"), bench.request(cold, "other")]
    await bench.drain()
    assert waiter.answer == HOST
    assert [request.answer for request in probe] == [DEVICE, HOST], (
        f"answers {[request.answer for request in probe]}")


@cocotb.test()
async def fill_lands_during_flip_update(dut):
    """Table data that arrives with the flip's write response was read before
    the write. It reaches the cache while the flip updates the line, and the
    page must still read as flipped afterwards."""
    bench = BiasBench(dut, seed_of("fill_lands_during_flip_update"), threshold=6, window=2000,
                      read_latency=(4, 10), write_stall=0.0)
    await bench.start()
    line = 52
    hot = page_of(line, 20)
    bench.hold_lines.add(line)
    atomics = [bench.request(hot, "atomic", lane=0) for _ in range(6)]
    await bench.run_until(lambda: bench.flip is not None, 400, "hot page flip")
    bench.release_with_write = line
    await bench.run_until(lambda: bench.flips, 3000, "flip of a page under fill")
    assert all(request.answer == HOST for request in atomics)
    await bench.drain()
    reads = [read for read in bench.reads if read.line == line]
    assert len(reads) == 1 and reads[0].data[hot & 63] == 0, "line read again"
    later = [bench.request(hot, "other"), bench.request(page_of(line, 21), "other")]
    await bench.drain()
    assert len([read for read in bench.reads if read.line == line]) == 1, "line not cached"
    assert [request.answer for request in later] == [DEVICE, HOST], (
        f"answers {[request.answer for request in later]}")


# RANDOM
def random_pages(rng, lines, per_line):
    pages = []
    for line in lines:
        pages += [page_of(line, index) for index in rng.sample(range(64), per_line)]
    return pages


async def random_run(dut, name, exact, count, lines):
    rng = random.Random(seed_of(name))
    pages = random_pages(rng, lines, 6)
    device = {page for page in pages if rng.random() < 0.3}
    hot = rng.sample(pages, 8)
    bench = BiasBench(dut, seed_of(name + "bench"), device_pages=device, threshold=5,
                      window=300, exact=exact, read_latency=(4, 80), recall_latency=(4, 80),
                      life=(2, 120), held_rate=0.15)
    await bench.start()
    # Atomics go to at most 12 pages, so that the detector never runs out of entries
    atomic_pages = hot + rng.sample([page for page in pages if page not in hot], 4)
    for _ in range(count):
        roll = rng.random()
        kind = "cacheable" if roll < 0.3 else ("atomic" if roll < 0.7 else "other")
        if rng.random() < 0.03:
            page = rng.randrange(4, 16) << 20
        elif kind == "atomic" or rng.random() < 0.5:
            page = rng.choice(atomic_pages if kind == "atomic" else hot)
        else:
            page = rng.choice(pages)
        bench.request(page, kind, at=bench.cycle + rng.randrange(count // 2))
    for lane in bench.lanes:
        ordered = sorted(lane, key=lambda request: request.not_before)
        lane.clear()
        lane.extend(ordered)
    await bench.drain(limit=60000)
    flips = [flip for flip in bench.flips if not flip.dropped]
    dut._log.info("%s: %d requests, %d table reads, %d flips (%d to device), most fills %d, "
                  "most locks %d", name, bench.seq, len(bench.reads), len(flips),
                  sum(flip.to_device for flip in flips), bench.most_fills, bench.most_locks)
    return bench


@cocotb.test()
async def random_exact(dut):
    """Random mix over 24 table lines that never leave the cache, checked exactly."""
    lines = [set_index + 256 * way for set_index in range(3, 9) for way in range(4)]
    bench = await random_run(dut, "random_exact", True, 2500, lines)
    assert any(not flip.dropped for flip in bench.flips), "random mix flipped nothing"


@cocotb.test()
async def random_evicting(dut):
    """Random mix over lines that crowd their sets, so lines leave the cache."""
    lines = [set_index + 256 * way for set_index in range(2) for way in range(7)]
    await random_run(dut, "random_evicting", False, 2500, lines)
