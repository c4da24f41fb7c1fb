import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import _GPISetAction
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_LANES = 2
NUM_CHANNELS = 2
NUM_HOSTS = 2
NUM_BANKS = 8
RESULT_PORTS = 2
FILTER_WAYS = 16
QUARANTINE_SLOTS = 8
ENTRY_W = 8
TAG_W = 10
LINE_W = 34
SET_W = 12
WAY_W = 4

OP_RD = 0
OP_RD_S = 1
OP_RD_E = 2
OP_EVICT = 3
OP_WR = 4
OP_WR_EVICT = 5
OP_ATOMIC = 6
OP_INT_EVICT = 8

HOST_READS = (OP_RD, OP_RD_S, OP_RD_E)
WRITEBACKS = (OP_EVICT, OP_WR_EVICT)

PASS_DONE = 0
PASS_VICTIM = 1
PASS_FULL = 2
PASS_LOCKED = 3
PASS_SET_ERR = 4
PASS_LOCKED_WB = 5

GRANT_I = 0
GRANT_S = 1
GRANT_E = 2

RSP_CMP = 0
RSP_ERR = 1
RSP_DRS = 2
ERR_NONE = 0
ERR_POISON = 5

ELOG_MEM_POISON = 7
ELOG_MEM_READ_ERR = 8
ELOG_MEM_WRITE_ERR = 9
ELOG_STALE_WRITEBACK = 15

SRC_HOST0 = 0
SRC_HOST1 = 1
SRC_ACCEL = 2
SRC_INTERNAL = 3

DEPOSIT = _GPISetAction.DEPOSIT.value

RESULT_WIDTHS = {"valid": 1, "entry": ENTRY_W, "status": 3, "snoop_hosts": 2, "snoop_excl": 2,
                 "grant": 2, "holds_way": 1, "set": SET_W, "way": WAY_W, "requester_excl": 1,
                 "victim_line": LINE_W, "victim_way": WAY_W}


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def channel_of(line):
    return (line >> 2) & 1


def bank_of(line):
    return line & (NUM_BANKS - 1)


class Request:
    def __init__(self, lane, source, tag, op, line, poison):
        self.lane = lane
        self.source = source
        self.tag = tag
        self.op = op
        self.line = line
        self.poison = poison
        self.shared = 0
        self.offset = random.randrange(0, 64, 8)
        self.amo_op = random.randrange(0, 10)
        self.amo_size = random.randrange(0, 2)
        self.value = None          # data of a write or writeback
        self.stale_expected = False
        self.seq = None
        self.entry = None
        self.alloc_cycle = None
        self.fill_cycle = None
        self.filled = False
        self.rd_issued = False
        self.rd_done = False
        self.mem_poison = False
        self.wr_issued = False
        self.wr_done = False
        self.wr_value = None
        self.amo_issue_cycle = None
        self.amo_forward = False
        self.amo_line_poison = False
        self.amo_done = False
        self.amo_wrote = False
        self.amo_result = None
        self.needs_write = False
        self.responded = False
        # coherence
        self.passes = 0
        self.pass_done = False
        self.pass_cycle = None
        self.grant = GRANT_I
        self.hold = None
        self.snoop = None          # (hosts, excl) the pass asked for
        self.snoop_sent = False
        self.snoop_done = False
        self.timed_out = False
        self.landed = False
        self.merged_from = None    # writeback whose data lands in this slot
        self.landed_from_merge = False
        self.skip_counted = False
        self.transparent = False   # answered without joining the chain
        self.merge_done = True
        self.routed_slot = None
        self.waiter = None         # recall: refused requester
        self.recall = None         # requester: recall it waits for
        self.victim_pending = False
        self.slot = (0, False)     # line data buffer model: value, poison

    @property
    def needs_fill(self):
        return self.op in (OP_WR, OP_WR_EVICT, OP_ATOMIC)

    @property
    def internal(self):
        return self.op == OP_INT_EVICT

    @property
    def solo(self):
        return self.transparent

    @property
    def slot_dirty(self):
        return self.landed or (self.timed_out and self.op not in (OP_WR, OP_WR_EVICT))

    @property
    def complete(self):
        if self.op == OP_ATOMIC and not self.poison:
            return self.amo_done and (self.wr_done or not self.needs_write)
        if self.op == OP_INT_EVICT:
            return (self.pass_done and (self.snoop is None or self.snoop_done)
                    and (self.wr_done or not self.slot_dirty))
        return self.responded

    def __repr__(self):
        return (f"Request(seq={self.seq}, lane={self.lane}, src={self.source}, tag={self.tag}, "
                f"op={self.op}, line={self.line:#x}, entry={self.entry}, poison={self.poison})")


class Knobs:
    """Traffic, backpressure and coherence settings of one test phase."""

    def __init__(self, **settings):
        self.valid_prob = [0.7, 0.7]
        self.op_weights = {OP_RD: 1, OP_WR: 1, OP_ATOMIC: 1}
        self.lines = [0x100 + index for index in range(8)]
        self.write_poison_prob = 0.03
        self.operand_poison_prob = 0.03
        self.lane1_sources = (1, 2)
        self.fill_delay = (1, 4)
        self.rd_ready_prob = 0.8
        self.wr_ready_prob = 0.8
        self.mem_latency = (2, 20)
        self.read_poison_prob = 0.03
        self.read_error_prob = 0.02
        self.write_error_prob = 0.03
        self.amo_ready_prob = 0.8
        self.amo_latency = 3
        self.amo_nowrite_prob = 0.1
        self.rsp_ready_prob = 0.8
        self.elog_ready_prob = 0.9
        self.hold_all_memory = False
        self.hold_lines = set()
        # filter
        self.pass_ready_prob = 0.8
        self.filter_latency = (3, 6)
        self.filter_sets = 4096
        self.filter_ways = FILTER_WAYS
        self.refuse_prob = 0.05
        # snoop engine and hosts
        self.coherent = False
        self.check_data = False
        self.snoop_ready_prob = 0.8
        self.inv_delay = (2, 12)
        self.host_answer = (1, 6)
        self.timeout_prob = 0.0
        self.timeout_delay = (30, 60)
        self.store_prob = 0.05
        self.bogus_writeback_prob = 0.0
        self.route_fill_delay = (1, 4)
        for name, value in settings.items():
            if not hasattr(self, name):
                raise AttributeError(name)
            setattr(self, name, value)


class FilterModel:
    """Inclusive snoop filter with the pass decisions of the coherence flow."""

    def __init__(self, sets, ways):
        self.sets = sets
        self.ways = ways
        self.table = {}

    def set_of(self, line):
        return line & (self.sets - 1)

    def find(self, line):
        ways = self.table.setdefault(self.set_of(line), [None] * self.ways)
        for way, slot in enumerate(ways):
            if slot is not None and slot["line"] == line:
                return ways, way, slot
        return ways, None, None

    def holders(self, line):
        _, _, slot = self.find(line)
        return set(slot["present"]) if slot else set()

    def exclusive(self, line):
        _, _, slot = self.find(line)
        return slot["excl"] if slot else None

    def decide(self, request, busy, refuse):
        """Final state of the line for this pass, or a refusal."""
        result = dict(status=PASS_DONE, snoop=set(), excl=set(), grant=GRANT_I, holds=False,
                      set=self.set_of(request.line), way=0, requester_excl=False,
                      victim_line=0, victim_way=0)
        op = request.op
        host = request.source if request.source in (SRC_HOST0, SRC_HOST1) else None
        if refuse:
            status = random.choice((PASS_FULL, PASS_LOCKED, PASS_SET_ERR))
            if op in WRITEBACKS and status == PASS_LOCKED:
                status = PASS_LOCKED_WB
            result["status"] = status
            return result
        ways, way, slot = self.find(request.line)
        if slot is not None:
            result["way"] = way
        owner = slot["excl"] if slot else None
        present = set(slot["present"]) if slot else set()

        if op in (OP_RD_S, OP_RD_E):
            if slot is None:
                free = [index for index, entry in enumerate(ways) if entry is None]
                if not free:
                    candidates = [index for index in range(self.ways) if not busy >> index & 1]
                    if not candidates:
                        result["status"] = PASS_FULL
                        return result
                    victim = random.choice(candidates)
                    result["status"] = PASS_VICTIM
                    result["victim_line"] = ways[victim]["line"]
                    result["victim_way"] = victim
                    return result
                way = free[0]
                slot = dict(line=request.line, present=set(), excl=None)
                ways[way] = slot
                result["way"] = way
            if op == OP_RD_S:
                snooped = {owner} if owner is not None and owner != host else set()
            else:
                snooped = present - {host}
            result["snoop"] = snooped
            result["excl"] = snooped & ({owner} if owner is not None else set())
            slot["present"] = (slot["present"] - snooped) | {host}
            slot["excl"] = host if op == OP_RD_E else None
            result["grant"] = GRANT_E if op == OP_RD_E else GRANT_S
            result["holds"] = True
        elif op == OP_RD:
            if owner is not None and owner != host:
                result["snoop"] = {owner}
                result["excl"] = {owner}
                slot["present"].discard(owner)
                slot["excl"] = None
            if slot is not None:
                result["holds"] = True
                if not slot["present"]:
                    ways[way] = None
                    result["holds"] = False
        elif op in (OP_WR, OP_ATOMIC, OP_INT_EVICT):
            result["snoop"] = present
            result["excl"] = {owner} if owner is not None else set()
            if slot is not None:
                ways[way] = None
        elif op in WRITEBACKS:
            if slot is not None:
                result["requester_excl"] = owner == host
                slot["present"].discard(host)
                if owner == host:
                    slot["excl"] = None
                if not slot["present"]:
                    ways[way] = None
        return result


class TrackerBench:
    """Drives every tracker port each cycle and checks it against ordering, coherence and data models."""

    @staticmethod
    def read_size(dut):
        """Entry count of the wrapper, from its parameter or the environment."""
        try:
            return int(dut.TRACKERS.value)
        except (AttributeError, TypeError, ValueError):
            return int(os.environ.get("TRACKERS", "256"))

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.trackers = self.read_size(dut)
        self.writeback_reserve = self.trackers // 8
        self.knobs = Knobs()
        self.filter = FilterModel(4096, FILTER_WAYS)
        self.cycle = 0
        self.requests = []
        self.by_entry = {}
        self.line_order = {}
        self.driven = {}
        self.ports = {}
        self.widths = {}
        self.sampled = {}
        self.open_lines = set()    # lines whose order holds a request
        self.first_open = 0        # requests before this index are retired
        self.line_history = {}
        self.in_flight_tags = set()
        self.next_tag = {}
        self.generate = [False, False]
        self.scripted = [[], []]
        self.presented = [None, None]
        self.fills = [[], []]
        self.pending_rd = [[], []]
        self.pending_wr = [[], []]
        self.amo_pipe = []
        self.expected_elog = []
        self.received_elog = []
        self.lost_pulses = 0
        self.commit_seen = []
        self.alloc_log = []
        self.amo_ready_history = {}
        self.counts = {"alloc": 0, "amo_issue": 0, "forward": 0, "rd": 0, "wr": 0, "pass": 0,
                       "snoop": 0, "land": 0, "merge": 0, "recall": 0, "stale": 0, "skip": 0,
                       "timeout": 0, "evict": 0, "writeback": 0, "bias_wait": 0}
        self.rsp_ready_override = None
        self.errors = []
        # filter stand-in
        self.pass_ready = 0
        self.deciding = []
        self.decisions = deque()
        self.results = deque()
        self.victims = deque()
        self.hold_log = []
        # snoop engine stand-in
        self.snoops = []
        self.inv_arrivals = []
        self.birsp = [deque() for _ in range(NUM_HOSTS)]
        self.landing = None
        self.landings = deque()
        self.dones = deque()
        self.quarantine = [set() for _ in range(NUM_HOSTS)]
        # hosts and data
        self.host_state = [{} for _ in range(NUM_HOSTS)]
        self.host_busy = [set() for _ in range(NUM_HOSTS)]
        self.host_writebacks = [[] for _ in range(NUM_HOSTS)]
        self.orphans = [{} for _ in range(NUM_HOSTS)]
        self.memory = {}
        self.golden = {}
        self.next_value = 1
        self.deferred = {}
        self.solo_peeks = deque()

    # CHECKS
    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.log.error("cycle %d: %s", self.cycle, message)
        assert len(self.errors) < 20, "too many errors"

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    def earlier_same_line(self, request):
        order = self.line_order[request.line]
        return order[: order.index(request)]

    def earlier_blocking(self, request, what):
        """Earlier same-line requests that must be complete; an unrouted writeback is checked at its route."""
        blocking = []
        for earlier in self.earlier_same_line(request):
            if earlier.op == OP_EVICT or earlier.solo:
                continue
            if earlier.op == OP_WR_EVICT and earlier.routed_slot is None and not earlier.complete:
                self.deferred.setdefault(earlier, []).append((request, what))
                continue
            blocking.append(earlier)
        return blocking

    def check_in_order(self, request, what):
        for earlier in self.earlier_blocking(request, what):
            self.check(earlier.complete, f"{what} of {request} before earlier {earlier} completed")

    def new_value(self):
        self.next_value += 1
        return self.next_value

    def golden_of(self, line):
        return self.golden.setdefault(line, (0, False))

    # PORT ACCESS
    # The bench reads and writes its ports through their simulator objects,
    # which skips cocotb's value conversion on the forty or so accesses of a
    # cycle. Writes land at once, so only the inputs that the wrapper
    # registers are driven this way, and only away from the rising edge.
    def port(self, path):
        handle = self.ports.get(path)
        if handle is None:
            handle = self.dut
            for name in path.split("."):
                handle = getattr(handle, name)
            self.widths[path] = len(handle)
            handle = self.ports[path] = handle._handle
        return handle

    def put(self, name, value):
        # A port keeps its value between writes, so an unchanged value is not written
        if self.driven.get(name) != value:
            handle = self.port(name)
            width = self.widths[name]
            if width <= 32:
                handle.set_signal_val_int(DEPOSIT, value)
            else:
                handle.set_signal_val_binstr(DEPOSIT, format(value, f"0{width}b"))
            self.driven[name] = value

    def bits(self, path):
        # Each port is read once per sampling step
        value = self.sampled.get(path)
        if value is None:
            value = self.sampled[path] = self.port(path).get_signal_val_binstr()
        return value

    def read(self, path):
        return int(self.bits(path), 2)

    def lane_value(self, path, width, index):
        bits = self.bits(path)
        end = len(bits) - index * width
        return int(bits[end - width:end], 2)

    # START
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        dut.quota_max0.value = self.trackers
        dut.quota_max1.value = self.trackers
        dut.internal_reserve.value = 0
        self.filter = FilterModel(self.knobs.filter_sets, self.knobs.filter_ways)
        self.drive_idle()
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.check(int(dut.init_done.value) == 1, "init_done not raised a cycle after reset")
        self.check(int(dut.idle.value) == 1, "idle low after reset")
        cocotb.start_soon(self.run())

    def drive_idle(self):
        for name in ("alloc_valid", "alloc_source", "alloc_tag", "alloc_op", "alloc_line",
                     "alloc_offset", "alloc_amo_op", "alloc_amo_size", "alloc_poison",
                     "alloc_shared", "fill_valid", "fill_entry", "cpl_rd_valid", "cpl_rd_entry",
                     "cpl_rd_poison", "cpl_rd_error", "cpl_wr_valid", "cpl_wr_entry",
                     "cpl_wr_error", "pass_ready", "result_valid", "result_entry",
                     "result_status", "result_snoop_hosts", "result_snoop_excl", "result_grant",
                     "result_holds_way", "result_set", "result_way", "result_requester_excl",
                     "result_victim_line", "result_victim_way", "busy_query_set", "snoop_ready",
                     "done_valid", "done_entry", "done_dirty", "done_poison", "done_timed_out",
                     "land_valid", "land_entry", "quarantine_valid", "quarantine_line"):
            self.put(name, 0)
        self.put("filter_init_done", 1)
        self.put("rd_ready", 0)
        self.put("wr_ready", 0)
        self.put("amo_issue_ready", 0)
        self.put("amo_done_valid", 0)
        self.put("amo_done_entry", 0)
        self.put("amo_done_wrote", 0)
        self.put("amo_done_poison", 0)
        self.put("rsp_ready", 0)
        self.put("elog_ready", 0)

    # REQUEST SOURCES
    def new_tag(self, source):
        tag = self.next_tag.get(source, 0)
        for _ in range(1 << TAG_W):
            if (source, tag) not in self.in_flight_tags:
                break
            tag = (tag + 1) % (1 << TAG_W)
        self.next_tag[source] = (tag + 1) % (1 << TAG_W)
        self.in_flight_tags.add((source, tag))
        return tag

    def make_request(self, lane, op=None, line=None, poison=None, source=None):
        knobs = self.knobs
        if source is None:
            source = SRC_HOST0 if lane == 0 else random.choice(knobs.lane1_sources)
        if op is None:
            ops = list(knobs.op_weights)
            op = random.choices(ops, weights=[knobs.op_weights[o] for o in ops])[0]
        if line is None:
            line = random.choice(knobs.lines)
        if poison is None:
            probability = {OP_WR: knobs.write_poison_prob,
                           OP_ATOMIC: knobs.operand_poison_prob}.get(op, 0.0)
            poison = random.random() < probability
        request = Request(lane, source, self.new_tag(source), op, line, poison)
        if op in (OP_WR, OP_WR_EVICT):
            request.value = self.new_value()
        return request

    def host_request(self, lane):
        """A request a caching host may send from its state of a random line."""
        knobs = self.knobs
        host = lane
        for _ in range(4):
            line = random.choice(knobs.lines)
            if line in self.host_busy[host] or line in self.orphans[host]:
                continue
            state, value = self.host_state[host].get(line, ("I", 0))
            if state == "M":
                choices = {OP_WR_EVICT: 6, OP_WR: 1, OP_ATOMIC: 1}
            elif state == "E":
                choices = {OP_EVICT: 3, OP_WR: 1, OP_ATOMIC: 1}
            elif state == "S":
                choices = {OP_EVICT: 3, OP_RD: 1, OP_WR: 1, OP_ATOMIC: 1}
            else:
                choices = {op: weight for op, weight in knobs.op_weights.items()
                           if op not in WRITEBACKS}
                if (random.random() < knobs.bogus_writeback_prob
                        and self.filter.exclusive(line) is None
                        and not any(line in self.host_busy[other] for other in range(NUM_HOSTS))):
                    choices = {OP_WR_EVICT: 1}
            ops = list(choices)
            op = random.choices(ops, weights=[choices[o] for o in ops])[0]
            request = self.make_request(lane, op=op, line=line, source=host)
            if op == OP_WR_EVICT:
                if state == "M":
                    request.value = value
                else:
                    request.value = self.new_value()
                    request.stale_expected = True
            if op in WRITEBACKS:
                self.host_state[host][line] = ("I", 0)
                self.host_writebacks[host].append(request)
            self.host_busy[host].add(line)
            return request
        return None

    def script(self, lane, request):
        self.scripted[lane].append(request)

    # CYCLE LOOP
    # The inputs of a cycle are written at the falling edge before it and
    # registered by the wrapper at the rising edge, so the tracker sees them
    # change together with its own registers and settles once per cycle. A
    # request that a test scripts after a rising edge is therefore offered
    # from the next rising edge on.
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.sampled.clear()
            self.sample()

    def drive(self):
        knobs = self.knobs
        now = self.cycle

        # host stores on exclusive lines
        if knobs.coherent and random.random() < knobs.store_prob:
            host = random.randrange(NUM_HOSTS)
            owned = [line for line, (state, _) in self.host_state[host].items()
                     if state in ("E", "M")]
            if owned:
                line = random.choice(owned)
                value = self.new_value()
                self.host_state[host][line] = ("M", value)
                self.golden[line] = (value, False)

        # stale writebacks of hosts whose snoop timed out
        for host in range(NUM_HOSTS):
            for line, value in list(self.orphans[host].items()):
                if value is None or line in self.host_busy[host]:
                    continue
                request = self.make_request(host, op=OP_WR_EVICT, line=line, source=host)
                request.value = value
                request.stale_expected = True
                self.orphans[host][line] = None
                self.host_busy[host].add(line)
                self.host_writebacks[host].append(request)
                self.script(host, request)

        # lanes
        valid = source = tag = op = line = offset = amo_op = amo_size = poison = shared = 0
        for lane in range(NUM_LANES):
            if self.presented[lane] is None:
                if self.scripted[lane]:
                    self.presented[lane] = self.scripted[lane].pop(0)
                elif self.generate[lane] and random.random() < knobs.valid_prob[lane]:
                    if knobs.coherent:
                        self.presented[lane] = self.host_request(lane)
                    else:
                        self.presented[lane] = self.make_request(lane)
            request = self.presented[lane]
            if request is not None:
                valid |= 1 << lane
                source |= request.source << 2 * lane
                tag |= request.tag << TAG_W * lane
                op |= request.op << 4 * lane
                line |= request.line << LINE_W * lane
                offset |= request.offset << 6 * lane
                amo_op |= request.amo_op << 4 * lane
                amo_size |= request.amo_size << 2 * lane
                poison |= int(request.poison) << lane
                shared |= request.shared << lane
        self.put("alloc_valid", valid)
        self.put("alloc_source", source)
        self.put("alloc_tag", tag)
        self.put("alloc_op", op)
        self.put("alloc_line", line)
        self.put("alloc_offset", offset)
        self.put("alloc_amo_op", amo_op)
        self.put("alloc_amo_size", amo_size)
        self.put("alloc_poison", poison)
        self.put("alloc_shared", shared)

        # slot fills, in order per lane; a writeback fills after its route
        fill_valid = fill_entry = 0
        for lane in range(NUM_LANES):
            if self.fills[lane] and self.fills[lane][0][0] <= now:
                _, request, slot_owner = self.fills[lane].pop(0)
                request.filled = True
                fill_valid |= 1 << lane
                fill_entry |= request.entry << ENTRY_W * lane
                if request.op == OP_WR:
                    request.slot = (request.value, request.poison)
                elif request.op == OP_WR_EVICT and slot_owner is not None:
                    slot_owner.slot = (request.value, request.poison)
                    if slot_owner is not request:
                        slot_owner.merge_done = True
        self.put("fill_valid", fill_valid)
        self.put("fill_entry", fill_entry)

        self.drive_memory()
        self.drive_atomic()
        self.drive_filter()
        self.drive_engine()

        # backpressure
        self.put("rd_ready", pack([random.random() < knobs.rd_ready_prob for _ in range(2)], 1))
        self.put("wr_ready", pack([random.random() < knobs.wr_ready_prob for _ in range(2)], 1))
        amo_ready = random.random() < knobs.amo_ready_prob
        self.amo_ready_history[now] = amo_ready
        self.put("amo_issue_ready", int(amo_ready))
        if self.rsp_ready_override is not None:
            rsp_ready = self.rsp_ready_override
        else:
            rsp_ready = [random.random() < knobs.rsp_ready_prob for _ in range(2)]
        self.put("rsp_ready", pack(rsp_ready, 1))
        self.put("elog_ready", int(random.random() < knobs.elog_ready_prob))

    def drive_memory(self):
        knobs = self.knobs
        now = self.cycle
        values = dict.fromkeys(("rd_valid", "rd_entry", "rd_poison", "rd_error", "wr_valid",
                                "wr_entry", "wr_error"), 0)
        if knobs.hold_all_memory:
            held_lines = None
        else:
            held_lines = knobs.hold_lines
        for channel in range(NUM_CHANNELS):
            ready = [item for item in self.pending_rd[channel]
                     if item[0] <= now and held_lines is not None
                     and item[1].line not in held_lines]
            if ready:
                item = random.choice(ready)
                self.pending_rd[channel].remove(item)
                request = item[1]
                error = random.random() < knobs.read_error_prob
                poison = error or random.random() < knobs.read_poison_prob
                request.rd_done = True
                request.mem_poison = poison
                value, stored_poison = self.memory.get(request.line, (0, False))
                poison = poison or stored_poison
                request.mem_poison = poison
                request.slot = (value, poison)
                values["rd_valid"] |= 1 << channel
                values["rd_entry"] |= request.entry << ENTRY_W * channel
                values["rd_poison"] |= int(poison) << channel
                values["rd_error"] |= int(error) << channel
                if poison:
                    self.expected_elog.append(
                        (ELOG_MEM_READ_ERR if error else ELOG_MEM_POISON, request.source,
                         request.tag, request.line << 6))
            oldest = {}
            for item in self.pending_wr[channel]:
                oldest.setdefault(item[1].line, item)
            ready = [item for item in oldest.values()
                     if item[0] <= now and held_lines is not None
                     and item[1].line not in held_lines]
            if ready:
                item = random.choice(ready)
                self.pending_wr[channel].remove(item)
                request = item[1]
                error = random.random() < knobs.write_error_prob
                request.wr_done = True
                self.memory[request.line] = request.wr_value
                values["wr_valid"] |= 1 << channel
                values["wr_entry"] |= request.entry << ENTRY_W * channel
                values["wr_error"] |= int(error) << channel
                if error:
                    self.expected_elog.append(
                        (ELOG_MEM_WRITE_ERR, request.source, request.tag, request.line << 6))
        for name, value in values.items():
            self.put("cpl_" + name, value)

    def drive_atomic(self):
        # The stand-in's stages advance only in cycles its issue port is
        # ready, as the atomic unit's do, so an operation never completes
        # while a claimed successor still waits to go in behind it.
        done = None
        if self.amo_ready_history.get(self.cycle - 1):
            for item in self.amo_pipe:
                item[0] -= 1
        if self.amo_pipe and self.amo_pipe[0][0] <= 0:
            done = self.amo_pipe.pop(0)[1]
        if done is not None:
            done.amo_done = True
            if done.amo_wrote:
                done.slot = (done.amo_result, False)
            done.needs_write = done.amo_wrote or done.slot_dirty
            self.release_host(done)
            self.put("amo_done_valid", 1)
            self.put("amo_done_entry", done.entry)
            self.put("amo_done_wrote", int(done.amo_wrote))
            self.put("amo_done_poison", int(done.amo_line_poison))
        else:
            self.put("amo_done_valid", 0)

    def latency(self):
        low, high = self.knobs.mem_latency
        return self.cycle + random.randint(low, high)

    # FILTER STAND-IN
    def drive_filter(self):
        knobs = self.knobs
        now = self.cycle
        self.pass_ready = pack([int(random.random() < knobs.pass_ready_prob)
                                for _ in range(NUM_BANKS)], 1)
        self.put("pass_ready", self.pass_ready)

        # up to two decisions a cycle, with the busy ways of their sets
        self.deciding = []
        while self.decisions and len(self.deciding) < RESULT_PORTS and self.decisions[0][0] <= now:
            self.deciding.append(self.decisions.popleft()[1])
        query = [0, 0]
        for port, request in enumerate(self.deciding):
            query[port] = self.filter.set_of(request.line)
        self.put("busy_query_set", pack(query, SET_W))

        # no answers, ports already idle
        if not self.results and not self.driven["result_valid"]:
            return
        fields = {name: [0, 0] for name in RESULT_WIDTHS}
        for port in range(RESULT_PORTS):
            if not self.results:
                break
            request, result = self.results.popleft()
            fields["valid"][port] = 1
            fields["entry"][port] = request.entry
            fields["status"][port] = result["status"]
            fields["snoop_hosts"][port] = pack([int(h in result["snoop"]) for h in range(2)], 1)
            fields["snoop_excl"][port] = pack([int(h in result["excl"]) for h in range(2)], 1)
            fields["grant"][port] = result["grant"]
            fields["holds_way"][port] = int(result["holds"])
            fields["set"][port] = result["set"]
            fields["way"][port] = result["way"]
            fields["requester_excl"][port] = int(result["requester_excl"])
            fields["victim_line"][port] = result["victim_line"]
            fields["victim_way"][port] = result["victim_way"]
            self.on_result(request, result)
        for name, pair in fields.items():
            self.put("result_" + name, pack(pair, RESULT_WIDTHS[name]))

    def on_pass(self, bank, entry, source, op, line, shared):
        request = self.request_at(entry, "filter pass")
        if request is None:
            return
        self.counts["pass"] += 1
        self.check(bank == bank_of(line), f"pass of {line:#x} in bank {bank}")
        self.check((source, op, line, shared) == (request.source, request.op, request.line,
                                                  request.shared),
                   f"pass fields {(source, op, line, shared)} for {request}")
        self.check(not request.pass_done, f"second completed pass for {request}")
        self.check(request.amo_issue_cycle is None and not request.rd_issued,
                   f"pass after issue for {request}")
        self.check(not request.solo, f"pass for merged writeback {request}")
        self.check(request.passes == 0 or request.pass_cycle is not None,
                   f"pass of {request} while its last one is outstanding")
        self.check(not request.victim_pending,
                   f"{request} passes again while its victim waits for a recall")
        if request.recall is not None:
            self.check(request.recall.complete,
                       f"{request} passes again before its recall {request.recall} retired")
        self.check_in_order(request, "filter pass")
        request.pass_cycle = None
        request.passes += 1
        low, high = self.knobs.filter_latency
        self.decisions.append((self.cycle + random.randint(low, high), request))

    def decide(self, busy):
        for port, request in enumerate(self.deciding):
            answer = busy[port]
            self.check_busy(self.filter.set_of(request.line), answer)
            refuse = random.random() < self.knobs.refuse_prob
            # A set under invalidation has a live INV_SET to every host, and a
            # writeback to it is written whatever its host held, so a host
            # that sends one for a line it never owned is kept out of it.
            if request.op == OP_WR_EVICT and request.stale_expected:
                refuse = False
            if len(self.victims) >= 2:
                answer = (1 << FILTER_WAYS) - 1
            result = self.filter.decide(request, answer, refuse)
            self.results.append((request, result))

    def on_result(self, request, result):
        """The result is on the port this cycle."""
        request.pass_cycle = self.cycle
        status = result["status"]
        if status == PASS_VICTIM:
            self.victims.append((request, result["victim_line"], result["set"],
                                 result["victim_way"], self.cycle))
            request.victim_pending = True
            return
        if status not in (PASS_DONE, PASS_LOCKED_WB):
            return
        request.pass_done = True
        request.grant = result["grant"]
        if result["holds"]:
            request.hold = (result["set"], result["way"], self.cycle, None)
        if result["snoop"]:
            request.snoop = (frozenset(result["snoop"]), frozenset(result["excl"]))
        if request.op == OP_WR_EVICT and status == PASS_DONE and not result["requester_excl"]:
            self.check(request.stale_expected, f"legitimate writeback {request} not exclusive")
        merged = request.merged_from
        if merged is not None and status == PASS_DONE:
            kept = merged.source in result["excl"]
            self.check(kept != merged.stale_expected,
                       f"merge of {merged} into {request} judged {'kept' if kept else 'stale'}")
            if not kept and request.landed_from_merge:
                request.landed = False
                request.landed_from_merge = False

    def check_busy(self, set_index, answer):
        """Ways held by entries past their pass must be busy, and only recent holders may be."""
        must = 0
        may = 0
        for request in self.by_entry.values():
            if request.hold is not None and request.hold[0] == set_index:
                bit = 1 << request.hold[1]
                may |= bit
                if request.hold[2] <= self.cycle - 3 and not request.complete:
                    must |= bit
        for _, line, set_index_victim, way, cycle in self.victims:
            if set_index_victim == set_index:
                may |= 1 << way
                if cycle <= self.cycle - 3:
                    must |= 1 << way
        for set_index_held, way, until in self.hold_log:
            if set_index_held == set_index and until >= self.cycle - 8:
                may |= 1 << way
        self.check(answer & must == must, f"busy ways {answer:#06x} of set {set_index} miss "
                   f"{must & ~answer:#06x}")
        self.check(answer & ~may == 0, f"busy ways {answer:#06x} of set {set_index} name "
                   f"{answer & ~may:#06x} that nothing holds")

    # SNOOP ENGINE STAND-IN
    def drive_engine(self):
        knobs = self.knobs
        now = self.cycle
        self.put("snoop_ready", int(random.random() < knobs.snoop_ready_prob))

        # snoops reaching their hosts
        for item in list(self.inv_arrivals):
            arrival, snoop, host = item
            if arrival > now:
                continue
            self.inv_arrivals.remove(item)
            line = snoop["line"]
            state, value = self.host_state[host].get(line, ("I", 0))
            if random.random() < knobs.timeout_prob:
                low, high = knobs.timeout_delay
                snoop["answers"][host] = ("timeout", now + random.randint(low, high))
                if state == "M":
                    self.orphans[host][line] = value
                    self.quarantine[host].add(line)
                self.host_state[host][line] = ("I", 0)
                continue
            dirty = state == "M"
            self.host_state[host][line] = ("I", 0)
            waits = [w for w in self.host_writebacks[host] if not self.writeback_passed(w)]
            low, high = knobs.host_answer
            self.birsp[host].append((now + random.randint(low, high), snoop, dirty, value, waits))

        # responses, each behind the writebacks its host sent before it
        for host in range(NUM_HOSTS):
            while self.birsp[host]:
                due, snoop, dirty, value, waits = self.birsp[host][0]
                if due > now or not all(self.writeback_passed(w) for w in waits):
                    break
                self.birsp[host].popleft()
                snoop["answers"][host] = ("dirty", value) if dirty else ("clean", None)

        for snoop in self.snoops:
            for host, answer in list(snoop["answers"].items()):
                if answer[0] == "timeout" and answer[1] <= now:
                    snoop["answers"][host] = ("timed_out", None)
                    self.counts["timeout"] += 1
            if snoop["finished"] or len(snoop["answers"]) < len(snoop["hosts"]):
                continue
            if any(answer[0] == "timeout" for answer in snoop["answers"].values()):
                continue
            snoop["finished"] = True
            dirty = [answer[1] for answer in snoop["answers"].values() if answer[0] == "dirty"]
            timed_out = any(answer[0] == "timed_out" for answer in snoop["answers"].values())
            if dirty and snoop["land_dirty"]:
                self.landings.append((snoop, dirty[0], timed_out))
            else:
                self.dones.append((snoop, False, timed_out))
        # A finished snoop has every answer in and none of them changes again
        self.snoops = [snoop for snoop in self.snoops if not snoop["finished"]]

        if self.landing is None and self.landings:
            self.landing = self.landings.popleft()
        self.put("land_valid", int(self.landing is not None))
        self.put("land_entry", self.landing[0]["entry"] if self.landing else 0)

        if self.dones:
            snoop, dirty, timed_out = self.dones.popleft()
            request = snoop["request"]
            request.snoop_done = True
            if timed_out:
                request.timed_out = True
                value, _ = self.golden_of(request.line)
                self.golden[request.line] = (value, True)
            self.put("done_valid", 1)
            self.put("done_entry", snoop["entry"])
            self.put("done_dirty", int(dirty))
            self.put("done_poison", 0)
            self.put("done_timed_out", int(timed_out))
        else:
            self.put("done_valid", 0)

        # quarantined lines
        if any(self.quarantine) or self.driven["quarantine_valid"]:
            valid = [[0] * QUARANTINE_SLOTS for _ in range(NUM_HOSTS)]
            lines = [[0] * QUARANTINE_SLOTS for _ in range(NUM_HOSTS)]
            for host in range(NUM_HOSTS):
                for slot, line in enumerate(sorted(self.quarantine[host])[:QUARANTINE_SLOTS]):
                    valid[host][slot] = 1
                    lines[host][slot] = line
            self.put("quarantine_valid", pack([pack(row, 1) for row in valid], QUARANTINE_SLOTS))
            self.put("quarantine_line", pack([pack(row, LINE_W) for row in lines],
                                             QUARANTINE_SLOTS * LINE_W))

    def writeback_passed(self, writeback):
        """A snoop response may go once this earlier writeback is allocated and routed."""
        if writeback.entry is None:
            return False
        return writeback.op == OP_EVICT or writeback.routed_slot is not None

    def on_snoop(self, entry, hosts, excl, land_dirty, line):
        request = self.request_at(entry, "snoop")
        if request is None:
            return
        self.counts["snoop"] += 1
        self.check(request.pass_done and request.snoop is not None,
                   f"snoop for {request} without a pass that asked for one")
        self.check(not request.snoop_sent, f"second snoop for {request}")
        if request.snoop is not None:
            want_hosts, want_excl = request.snoop
            self.check(hosts == pack([int(h in want_hosts) for h in range(2)], 1)
                       and excl == pack([int(h in want_excl) for h in range(2)], 1),
                       f"snoop targets {hosts:#x}/{excl:#x} for {request}")
        self.check(land_dirty == int(request.op not in (OP_WR, OP_WR_EVICT)),
                   f"land_dirty {land_dirty} for {request}")
        self.check(line == request.line, f"snoop line {line:#x} for {request}")
        request.snoop_sent = True
        snoop = dict(entry=entry, request=request, line=line, land_dirty=land_dirty,
                     hosts=[h for h in range(NUM_HOSTS) if hosts >> h & 1], answers={},
                     finished=False)
        self.snoops.append(snoop)
        low, high = self.knobs.inv_delay
        for host in snoop["hosts"]:
            self.inv_arrivals.append((self.cycle + random.randint(low, high), snoop, host))

    def on_land(self):
        snoop, value, timed_out = self.landing
        request = snoop["request"]
        self.counts["land"] += 1
        self.check(not self.read_in_flight(request),
                   f"landing granted while the memory read of {request} can still write its slot")
        request.landed = True
        request.landed_from_merge = False
        request.slot = (value, False)
        self.landing = None
        self.dones.append((snoop, True, timed_out))

    def read_in_flight(self, request):
        rd_valid = self.read("rd_valid")
        for channel in range(NUM_CHANNELS):
            if (rd_valid >> channel & 1
                    and self.lane_value("rd_entry", ENTRY_W, channel) == request.entry):
                return True
        return request.rd_issued and not request.rd_done

    # SAMPLING
    def sample(self):
        now = self.cycle

        # commit monitor shows last cycle's allocations
        monitor = "u_dut.u_commit_mon."
        commit_valid = self.read(monitor + "commit_valid")
        for lane in range(NUM_LANES):
            if commit_valid >> lane & 1:
                self.commit_seen.append((self.lane_value(monitor + "commit_tag", TAG_W, lane),
                                         self.lane_value(monitor + "commit_line", LINE_W, lane)))

        # Inputs are taken from what the testbench drove, outputs are read
        driven = self.driven

        # allocation, lane 0 first, then a recall in lane 1's slot
        alloc_valid = driven["alloc_valid"]
        alloc_ready = self.read("alloc_ready")
        alloc_ready_writeback = self.read("alloc_ready_writeback")
        for lane in range(NUM_LANES):
            request = self.presented[lane]
            ready = alloc_ready_writeback if request is not None and request.op in WRITEBACKS \
                else alloc_ready
            if alloc_valid >> lane & ready >> lane & 1:
                self.presented[lane] = None
                entry = self.lane_value("alloc_entry", ENTRY_W, lane)
                self.allocate(request, entry)
                self.alloc_log.append((request.tag, request.line))
                if request.needs_fill and request.op != OP_WR_EVICT:
                    self.queue_fill(lane, request, request)
        if self.read("u_dut.recall_take"):
            self.check(self.victims, "recall allocated without a victim")
            if self.victims:
                waiter, line, set_index, way, _ = self.victims.popleft()
                recall = Request(1, SRC_INTERNAL, 0, OP_INT_EVICT, line, False)
                recall.waiter = waiter
                recall.hold = (set_index, way, now, None)
                waiter.recall = recall
                waiter.victim_pending = False
                self.counts["recall"] += 1
                self.allocate(recall, self.lane_value("u_dut.offer_entry", ENTRY_W, 1))

        # A request that waits for its page's bias leaves the line order and
        # history at its link stage, and joins their tails again in the cycle
        # a release links it, after the allocations of that cycle.
        intake = "u_dut.u_intake."
        waiting = self.read(intake + "stage_wait")
        for lane in range(NUM_LANES):
            if waiting >> lane & 1:
                entry = self.lane_value(intake + "stage_entry", ENTRY_W, lane)
                request = self.request_at(entry, "bias wait")
                if request is not None:
                    self.line_order[request.line].remove(request)
                    self.line_history[request.line].remove(request)
                    self.counts["bias_wait"] += 1
        if self.read(intake + "u_bias.release_link"):
            request = self.request_at(self.read(intake + "u_bias.release_entry"), "bias release")
            if request is not None:
                self.check(request not in self.line_order[request.line],
                           f"{request} linked twice after waiting for its bias")
                self.line_order[request.line].append(request)
                self.open_lines.add(request.line)
                self.line_history[request.line].append(request)

        # A writeback or eviction answered at its link stage is marked there
        # and takes no place in the chain.
        while self.solo_peeks and self.solo_peeks[0][0] <= now:
            _, request = self.solo_peeks.popleft()
            request.transparent = bool(self.read("u_dut.entry_solo") >> request.entry & 1)

        # writeback routes
        route_valid = self.read("route_valid")
        for lane in range(NUM_LANES):
            if route_valid >> lane & 1:
                self.on_route(lane, self.lane_value("route_entry", ENTRY_W, lane),
                              self.lane_value("route_slot", ENTRY_W, lane))

        # filter passes and answers
        pass_valid = self.read("pass_valid")
        for bank in range(NUM_BANKS):
            if pass_valid >> bank & self.pass_ready >> bank & 1:
                self.on_pass(bank, self.lane_value("pass_entry", ENTRY_W, bank),
                             self.lane_value("pass_source", 2, bank),
                             self.lane_value("pass_op", 4, bank),
                             self.lane_value("pass_line", LINE_W, bank),
                             self.lane_value("pass_shared", 1, bank))
        if self.deciding:
            self.decide([self.lane_value("busy_ways", FILTER_WAYS, port)
                         for port in range(RESULT_PORTS)])

        # snoops and landings
        if driven["snoop_ready"] and self.read("snoop_valid"):
            self.on_snoop(self.read("snoop_entry"), self.read("snoop_hosts"),
                          self.read("snoop_excl"), self.read("snoop_land_dirty"),
                          self.read("snoop_line"))
        if self.landing is not None and self.read("land_ready"):
            self.on_land()

        # memory commands
        rd_taken = self.read("rd_valid") & driven["rd_ready"]
        wr_taken = self.read("wr_valid") & driven["wr_ready"]
        for channel in range(NUM_CHANNELS):
            if rd_taken >> channel & 1:
                entry = self.lane_value("rd_entry", ENTRY_W, channel)
                line = self.lane_value("rd_line", LINE_W, channel)
                self.on_read(channel, entry, line)
            if wr_taken >> channel & 1:
                entry = self.lane_value("wr_entry", ENTRY_W, channel)
                line = self.lane_value("wr_line", LINE_W, channel)
                poison = self.lane_value("wr_poison", 1, channel)
                self.on_write(channel, entry, line, poison)

        # atomic issue
        if driven["amo_issue_ready"] and self.read("amo_issue_valid"):
            self.on_amo_issue()

        # responses
        rsp_valid = self.read("rsp_valid")
        rsp_ready = driven["rsp_ready"]
        for lane in range(NUM_LANES):
            if rsp_valid >> lane & rsp_ready >> lane & 1:
                self.on_response(lane)

        # error log
        if driven["elog_ready"] and self.read("elog_valid"):
            self.received_elog.append((self.read("elog_class"), self.read("elog_source"),
                                       self.read("elog_tag"), self.read("elog_addr")))
        if self.read("elog_lost"):
            self.lost_pulses += 1

        self.retire_complete()

    def allocate(self, request, entry):
        now = self.cycle
        self.check(entry < self.trackers, f"entry {entry} out of range")
        self.check(entry not in self.by_entry,
                   f"entry {entry} allocated while held by {self.by_entry.get(entry)}")
        request.entry = entry
        request.seq = len(self.requests)
        request.alloc_cycle = now
        self.requests.append(request)
        self.by_entry[entry] = request
        self.line_order.setdefault(request.line, []).append(request)
        self.open_lines.add(request.line)
        self.line_history.setdefault(request.line, []).append(request)
        self.counts["alloc"] += 1
        if request.op in WRITEBACKS:
            self.solo_peeks.append((now + 3, request))
        if request.op == OP_EVICT:
            self.counts["evict"] += 1
        if request.op == OP_WR_EVICT:
            self.counts["writeback"] += 1

    def queue_fill(self, lane, request, slot_owner, earliest=None):
        low, high = self.knobs.fill_delay if earliest is None else self.knobs.route_fill_delay
        now = self.cycle if earliest is None else earliest
        previous = self.fills[lane][-1][0] if self.fills[lane] else now
        request.fill_cycle = max(now + random.randint(low, high), previous + 1)
        self.fills[lane].append((request.fill_cycle, request, slot_owner))

    def request_at(self, entry, what):
        request = self.by_entry.get(entry)
        if request is None:
            self.fail(f"{what} for free entry {entry}")
        return request

    def on_route(self, lane, entry, slot):
        request = self.request_at(entry, "route")
        if request is None:
            return
        self.check(request.op == OP_WR_EVICT, f"route for {request}")
        self.check(request.lane == lane, f"route of {request} on lane {lane}")
        self.check(request.routed_slot is None, f"second route for {request}")
        request.routed_slot = slot
        # A writeback that took no place in the chain shows its own slot only
        # when its data was dropped, which the link stage decided already.
        request.transparent = bool(self.read("u_dut.entry_solo") >> entry & 1)
        owner = request
        if slot == entry and request.transparent:
            # The data of a legitimate writeback is dropped only when the
            # line's active entry is a full-line write, whose data wins.
            writer = any(earlier.op in (OP_WR, OP_WR_EVICT) and not earlier.complete
                         for earlier in self.earlier_same_line(request))
            self.check(request.stale_expected or writer, f"legitimate {request} dropped at its merge")
        if slot != entry:
            owner = self.request_at(slot, "merge target")
            if owner is None:
                return
            self.counts["merge"] += 1
            self.check(owner.line == request.line, f"{request} merged into {owner} of another line")
            self.check(owner.op not in (OP_WR, OP_WR_EVICT),
                       f"{request} merged into the slot of full-line write {owner}")
            self.check(not self.read_in_flight(owner),
                       f"{request} lands in {owner} while its memory read can still write the slot")
            self.check(not owner.responded and owner.amo_issue_cycle is None,
                       f"{request} merged into {owner} after it used its slot")
            self.check(owner.merged_from is None, f"second merge into {owner}")
            self.check(not request.stale_expected or owner.pass_done is False,
                       f"stale {request} merged into {owner}")
            owner.merged_from = request
            owner.landed = True
            owner.landed_from_merge = True
            owner.merge_done = False
            self.check(request.transparent, f"merged {request} also joined the chain")
        if request.transparent:
            self.deferred.pop(request, None)
        else:
            for later, what in self.deferred.pop(request, []):
                self.fail(f"{what} of {later} before earlier chained writeback {request} completed")
        self.queue_fill(lane, request, owner, earliest=self.cycle)

    def on_read(self, channel, entry, line):
        request = self.request_at(entry, "read")
        if request is None:
            return
        self.counts["rd"] += 1
        self.check(line == request.line, f"read line {line:#x} for {request}")
        self.check(channel == channel_of(line), f"read of {line:#x} on channel {channel}")
        self.check(request.op in HOST_READS or (request.op == OP_ATOMIC and not request.poison),
                   f"read issued for {request}")
        self.check(request.pass_done, f"read before the pass of {request}")
        self.check(not request.rd_issued and request.amo_issue_cycle is None,
                   f"second read or read after forward for {request}")
        self.check(not request.landed, f"read of {request} sent over its landed line")
        self.check_in_order(request, "read")
        request.rd_issued = True
        self.pending_rd[channel].append((self.latency(), request))

    def read_skipped(self, request):
        """A read still queued when a dirty line landed is never sent."""
        if request.landed and not request.rd_issued:
            if not request.skip_counted:
                request.skip_counted = True
                self.counts["skip"] += 1
            return True
        return False

    def host_holds_exclusive(self, line):
        return [host for host in range(NUM_HOSTS)
                if self.host_state[host].get(line, ("I", 0))[0] in ("E", "M")]

    def on_write(self, channel, entry, line, poison):
        request = self.request_at(entry, "write")
        if request is None:
            return
        self.counts["wr"] += 1
        self.check(line == request.line, f"write line {line:#x} for {request}")
        self.check(channel == channel_of(line), f"write of {line:#x} on channel {channel}")
        self.check(not request.wr_issued, f"second write for {request}")
        self.check(request.pass_done or request.amo_forward, f"write before the pass of {request}")
        self.check(request.snoop is None or request.snoop_done,
                   f"write of {request} before its snoop completed")
        self.check(request.merge_done, f"write of {request} before its merged data landed")
        if self.knobs.coherent:
            self.check(not self.host_holds_exclusive(line),
                       f"write of {request} to a line host {self.host_holds_exclusive(line)} "
                       "may write")
        if request.op in (OP_WR, OP_WR_EVICT):
            self.check(request.filled, f"write before data fill for {request}")
            self.check(poison == int(request.poison), f"write poison {poison} for {request}")
            self.check(not (request.op == OP_WR_EVICT and request.stale_expected),
                       f"stale writeback {request} wrote memory")
            self.check_in_order(request, "write")
            if self.knobs.check_data:
                self.golden[line] = (request.value, bool(request.poison))
        elif request.op == OP_ATOMIC and not request.poison:
            self.check(request.amo_done and (request.amo_wrote or request.slot_dirty),
                       f"write issued for {request}")
            self.check(poison == int((request.slot[1] or request.timed_out)
                                     and not request.amo_wrote),
                       f"atomic write poison {poison} for {request}")
            for earlier in self.earlier_blocking(request, "atomic write"):
                writes = earlier.op == OP_WR or earlier.needs_write or earlier.slot_dirty
                self.check(not writes or earlier.wr_issued,
                           f"atomic write of {request} before write of earlier {earlier}")
        else:
            self.check(request.slot_dirty, f"write of {request} whose slot is not dirty")
            self.check(poison == int(request.slot[1] or request.timed_out),
                       f"forced write poison {poison} for {request}")
        request.wr_issued = True
        value, slot_poison = request.slot
        if request.op in (OP_WR, OP_WR_EVICT):
            request.wr_value = (request.value, bool(request.poison))
        else:
            request.wr_value = (value, bool(poison))
        self.pending_wr[channel].append((self.latency(), request))

    def on_amo_issue(self):
        now = self.cycle
        entry = self.read("amo_issue_entry")
        request = self.request_at(entry, "atomic issue")
        if request is None:
            return
        forward = self.read("amo_issue_forward")
        self.counts["amo_issue"] += 1
        self.counts["forward"] += forward
        self.check(request.op == OP_ATOMIC and not request.poison, f"atomic issue for {request}")
        self.check(request.filled, f"atomic issue before operand fill for {request}")
        self.check(request.amo_issue_cycle is None, f"second atomic issue for {request}")
        self.check(self.read("amo_issue_tag") == request.tag, f"atomic tag for {request}")
        self.check(self.read("amo_issue_source") == request.source, f"atomic source for {request}")
        self.check(self.read("amo_issue_line") == request.line, f"atomic line for {request}")
        self.check(self.read("amo_issue_offset") == request.offset, f"atomic offset for {request}")
        self.check(self.read("amo_issue_op") == request.amo_op, f"atomic op for {request}")
        self.check(self.read("amo_issue_size") == request.amo_size, f"atomic size for {request}")
        line_poison = self.read("amo_issue_line_poison")
        previous = None
        if forward:
            # the predecessor may have retired already while the unit stalled
            history = [r for r in self.line_history[request.line]
                       if r is request or not r.solo]
            earlier = history[: history.index(request)]
            previous = earlier[-1] if earlier else None
            self.check(previous is not None and previous.op == OP_ATOMIC and not previous.poison
                       and previous.amo_issue_cycle is not None,
                       f"forwarded {request} without an issued atomic predecessor")
            self.check(request.passes == 0, f"forwarded {request} made a pass")
            if previous is not None and previous.amo_issue_cycle is not None:
                advances = sum(1 for cycle in range(previous.amo_issue_cycle + 1, now)
                               if self.amo_ready_history.get(cycle))
                self.check(advances == 1,
                           f"forwarded {request} issued {now - previous.amo_issue_cycle} cycles "
                           f"after its predecessor with {advances} pipeline advances between")
                self.check(line_poison == int(previous.amo_line_poison),
                           f"forwarded poison for {request}")
                for older in earlier[:-1]:
                    self.check(older.complete or older.amo_issue_cycle is not None
                               or older.op == OP_EVICT or older.solo,
                               f"forwarded {request} passes {older}")
        else:
            self.check(request.pass_done, f"atomic issue before the pass of {request}")
            self.check(request.rd_done or self.read_skipped(request),
                       f"atomic issue before memory read for {request}")
            self.check(request.snoop is None or request.snoop_done,
                       f"atomic issue of {request} before its snoop completed")
            self.check(request.merge_done, f"atomic issue of {request} before its merge landed")
            self.check_in_order(request, "atomic issue")
            if self.knobs.check_data:
                self.check(line_poison == int(request.slot[1] or request.timed_out),
                           f"atomic line poison {line_poison} for {request}")
            else:
                self.check(line_poison == int(request.mem_poison or request.timed_out),
                           f"atomic line poison for {request}")
        if self.knobs.check_data:
            old = previous.amo_result if forward and previous is not None else request.slot[0]
            golden, golden_poison = self.golden_of(request.line)
            self.check(bool(line_poison) == golden_poison,
                       f"atomic {request} sees poison {line_poison}, serial poison {golden_poison}")
            if not line_poison:
                self.check(old == golden, f"atomic {request} sees {old}, serial value {golden}")
        request.amo_issue_cycle = now
        request.amo_forward = bool(forward)
        request.amo_line_poison = bool(line_poison)
        request.amo_wrote = not line_poison and random.random() >= self.knobs.amo_nowrite_prob
        if request.amo_wrote:
            request.amo_result = self.new_value()
            self.golden[request.line] = (request.amo_result, False)
        else:
            request.amo_result = old if self.knobs.check_data else None
        self.amo_pipe.append([self.knobs.amo_latency, request])

    def on_response(self, lane):
        entry = self.lane_value("rsp_entry", ENTRY_W, lane)
        request = self.request_at(entry, "response")
        if request is None:
            return
        source = self.lane_value("rsp_source", 2, lane)
        tag = self.lane_value("rsp_tag", TAG_W, lane)
        kind = self.lane_value("rsp_kind", 2, lane)
        code = self.lane_value("rsp_code", 4, lane)
        poison = self.lane_value("rsp_poison", 1, lane)
        state = self.lane_value("rsp_state", 2, lane)
        self.check(not request.responded, f"second response for {request}")
        self.check(lane == (0 if request.source == SRC_HOST0 else 1),
                   f"response of {request} on destination {lane}")
        self.check((source, tag) == (request.source, request.tag), f"response id for {request}")
        if request.op in HOST_READS:
            self.check(request.pass_done and (request.snoop is None or request.snoop_done),
                       f"DRS of {request} before its snoop completed")
            self.check(request.rd_done or self.read_skipped(request),
                       f"read response before data for {request}")
            self.check(request.merge_done, f"DRS of {request} before its merged data landed")
            self.check(not request.slot_dirty or request.wr_done,
                       f"DRS of {request} before its dirty slot was written")
            line_poison = request.slot[1] or request.timed_out if self.knobs.check_data \
                else request.mem_poison or request.timed_out
            grant = {OP_RD: GRANT_I, OP_RD_S: GRANT_S, OP_RD_E: GRANT_E}[request.op]
            if line_poison:
                grant = GRANT_I
            expected = (RSP_DRS, ERR_NONE, int(line_poison), grant)
            if self.knobs.check_data:
                golden, golden_poison = self.golden_of(request.line)
                self.check(golden_poison == bool(line_poison),
                           f"DRS of {request} poison {line_poison}, serial poison {golden_poison}")
                if not line_poison:
                    self.check(request.slot[0] == golden,
                               f"DRS of {request} carries {request.slot[0]}, serial value {golden}")
            self.on_host_data(request, line_poison)
        elif request.op in (OP_WR, OP_WR_EVICT):
            stale = request.op == OP_WR_EVICT and request.stale_expected
            expected = (RSP_ERR, ERR_POISON, 0, GRANT_I) if request.poison and not stale \
                else (RSP_CMP, ERR_NONE, 0, GRANT_I)
            self.check(request.filled, f"write response before its data fill for {request}")
            if request.op == OP_WR or (not stale and not request.solo):
                self.check(request.wr_done, f"write response before B for {request}")
            if stale:
                self.counts["stale"] += 1
                self.expected_elog.append((ELOG_STALE_WRITEBACK, request.source, request.tag,
                                           request.line << 6))
            self.release_host(request)
        elif request.op == OP_EVICT:
            expected = (RSP_CMP, ERR_NONE, 0, GRANT_I)
            self.check(not request.rd_issued and not request.wr_issued or request.slot_dirty,
                       f"memory access for {request}")
            self.release_host(request)
        else:
            expected = (RSP_ERR, ERR_POISON, 0, GRANT_I)
            self.check(request.poison and request.filled, f"response for atomic {request}")
            self.check(request.pass_done, f"poisoned atomic response before the pass of {request}")
            self.check_in_order(request, "poisoned atomic response")
            self.release_host(request)
        self.check((kind, code, poison, state) == expected,
                   f"response {(kind, code, poison, state)} for {request}, expected {expected}")
        request.responded = True

    def on_host_data(self, request, poison):
        if request.source not in (SRC_HOST0, SRC_HOST1) or not self.knobs.coherent:
            return
        host = request.source
        if request.op == OP_RD_S and not poison:
            self.host_state[host][request.line] = ("S", request.slot[0])
        elif request.op == OP_RD_E and not poison:
            self.host_state[host][request.line] = ("E", request.slot[0])
        self.release_host(request)

    def release_host(self, request):
        if request.source in (SRC_HOST0, SRC_HOST1):
            self.host_busy[request.source].discard(request.line)
            if request in self.host_writebacks[request.source]:
                self.host_writebacks[request.source].remove(request)
            if request.op == OP_WR_EVICT and request.stale_expected:
                self.orphans[request.source].pop(request.line, None)
                self.quarantine[request.source].discard(request.line)

    def retire_complete(self):
        # An entry is reused only once the tracker retired it, which the model
        # treats as soon as the request is complete and every earlier one too.
        # Answered writebacks and clean evictions are not in the chain.
        for line in list(self.open_lines):
            order = self.line_order[line]
            if len(order) > 1:
                for request in [r for r in order
                                if (r.transparent or r.op == OP_EVICT) and r.complete]:
                    self.release(request)
                    order.remove(request)
            while order and order[0].complete:
                self.release(order.pop(0))
            if not order:
                self.open_lines.discard(line)

    def release(self, request):
        self.by_entry.pop(request.entry, None)
        self.in_flight_tags.discard((request.source, request.tag))
        if request.hold is not None:
            self.hold_log.append((request.hold[0], request.hold[1], self.cycle))
            if len(self.hold_log) > 64:
                self.hold_log.pop(0)

    # PHASES
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def outstanding(self):
        # Requests retired from the model are skipped from then on
        while self.first_open < len(self.requests):
            request = self.requests[self.first_open]
            if not request.complete or self.by_entry.get(request.entry) is request:
                break
            self.first_open += 1
        return any(not request.complete for request in self.requests[self.first_open:])

    async def drain(self, limit=20000):
        self.generate = [False, False]
        knobs = self.knobs
        knobs.hold_all_memory = False
        knobs.hold_lines = set()
        knobs.timeout_prob = 0.0
        # What is left is worked off without backpressure and with short
        # memory and filter latencies, so a long chain drains quickly.
        for name in ("rd_ready_prob", "wr_ready_prob", "amo_ready_prob", "rsp_ready_prob",
                     "pass_ready_prob", "snoop_ready_prob"):
            setattr(knobs, name, 1.0)
        knobs.mem_latency = (2, 4)
        knobs.filter_latency = (3, 3)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.outstanding() and self.presented == [None, None]
                    and not any(self.scripted) and not self.amo_pipe
                    and not any(value is not None for orphans in self.orphans
                                for value in orphans.values())):
                break
        # the tracker retires a little after the model sees completion
        for _ in range(200):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.idle.value) == 1:
                break
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.check(not self.outstanding(), "requests left after drain: "
                   + ", ".join(repr(r) for r in self.requests if not r.complete)[:400])
        self.check(int(self.dut.idle.value) == 1, "idle low after drain")
        self.check(int(self.dut.u_dut.free_count.value) == self.trackers,
                   f"free list holds {int(self.dut.u_dut.free_count.value)} entries after drain")
        self.check(not self.by_entry, f"model still holds entries {sorted(self.by_entry)}")
        if int(self.dut.idle.value) != 1:
            self.report_stuck_entries()

    def report_stuck_entries(self):
        entries = self.dut.u_dut.u_entries
        flags = {name: str(getattr(entries, name).value)[::-1]
                 for name in ("valid", "head", "tail", "next_valid", "fill_done", "read_done",
                              "claimed", "finished", "solo")}
        coherence = self.dut.u_dut.u_coherence
        flags.update({name: str(getattr(coherence, name).value)[::-1]
                      for name in ("pass_wait", "passed", "snoop_wait", "merge_wait", "dirty")})
        last = {}
        for request in self.requests:
            last[request.entry] = request
        for entry in range(self.trackers):
            if flags["valid"][entry] == "1":
                state = " ".join(name for name, bits in flags.items() if bits[entry] == "1")
                self.log.error("stuck entry %d: %s, last %s", entry, state, last.get(entry))

    def final_checks(self):
        # Writebacks and evictions answered at their link stage take no place
        # in the commit order, and recalls never appear.
        expected = [(request.tag, request.line) for request in self.requests
                    if not request.internal and not request.transparent]
        self.check(self.commit_seen == expected[: len(self.commit_seen)]
                   and len(self.commit_seen) >= len(expected) - 2,
                   "commit monitor order differs from the allocation handshakes")
        for request in self.requests:
            if request.internal:
                continue
            if request.op == OP_ATOMIC and not request.poison:
                self.check(request.amo_issue_cycle is not None, f"atomic never issued {request}")
            else:
                self.check(request.responded, f"no response for {request}")
        if self.knobs.check_data:
            for line, (value, poison) in self.golden.items():
                owners = [host for host in range(NUM_HOSTS)
                          if self.host_state[host].get(line, ("I", 0))[0] == "M"]
                if owners:
                    continue
                stored = self.memory.get(line, (0, False))
                self.check(stored[1] == poison and (poison or stored[0] == value),
                           f"memory of line {line:#x} holds {stored}, serial {(value, poison)}")
        remaining = list(self.expected_elog)
        for report in self.received_elog:
            if report in remaining:
                remaining.remove(report)
            else:
                self.fail(f"unexpected error report {report}")
        if self.lost_pulses == 0:
            self.check(not remaining, f"error reports missing: {remaining[:4]}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"



async def new_bench(dut, seed_offset=0, **knobs):
    random.seed(int(os.environ.get("RANDOM_SEED", "1")) + seed_offset)
    bench = TrackerBench(dut)
    bench.knobs = Knobs(**knobs)
    await bench.start()
    return bench


@cocotb.test()
async def random_mix_few_lines(dut):
    """Both lanes, random RD/WR/ATOMIC on eight lines, random backpressure, refusals and errors."""
    bench = await new_bench(dut, 1)
    bench.generate = [True, True]
    await bench.cycles(6000)
    await bench.drain()
    bench.log.info("random mix: %s", bench.counts)
    bench.final_checks()
    assert bench.counts["forward"] > 0, "no forwarded atomic in the random mix"


@cocotb.test()
async def random_mix_single_line(dut):
    """Every request on one line, so every request waits in one chain."""
    bench = await new_bench(dut, 2, lines=[0x2A5], valid_prob=[0.9, 0.9])
    bench.generate = [True, True]
    await bench.cycles(3000)
    await bench.drain()
    bench.log.info("single line: %s", bench.counts)
    bench.final_checks()


@cocotb.test()
async def retire_recheck(dut):
    """A same-line request allocated in each cycle around the retirement of its only predecessor."""
    bench = await new_bench(dut, 3, rd_ready_prob=1.0, wr_ready_prob=1.0, amo_ready_prob=1.0,
                            read_poison_prob=0.0, read_error_prob=0.0, write_error_prob=0.0,
                            mem_latency=(2, 2), elog_ready_prob=1.0, refuse_prob=0.0,
                            pass_ready_prob=1.0, filter_latency=(3, 3))
    # Keep the free list short, so a retired entry number is offered again at once.
    general = bench.trackers - NUM_HOSTS * bench.writeback_reserve
    filler_lines = [0x4000 + index for index in range(general - 4)]
    bench.knobs.hold_lines = set(filler_lines)
    for index, line in enumerate(filler_lines):
        bench.script(index % 2, bench.make_request(index % 2, op=OP_RD, line=line))
    while any(bench.scripted) or bench.presented != [None, None]:
        await bench.cycles(1)
    await bench.cycles(4)
    # The second request reaches the lane one cycle after it is scripted, and
    # the waiting response is released 0 to 7 cycles after that.
    for delay in range(8):
        for second_op in (OP_RD, OP_WR, OP_ATOMIC):
            line = 0x300 + delay + 8 * second_op
            first = bench.make_request(0, op=OP_RD, line=line)
            bench.rsp_ready_override = [0, 1]
            bench.script(0, first)
            for _ in range(200):
                await RisingEdge(dut.clk)
                await ReadOnly()
                if first.rd_done and int(dut.rsp_valid.value) & 1:
                    break
            await RisingEdge(dut.clk)
            second = bench.make_request(0, op=second_op, line=line, poison=False)
            other = bench.make_request(1, op=OP_RD, line=line + 0x1000)
            bench.script(0, second)
            bench.script(1, other)
            await bench.cycles(delay)
            bench.rsp_ready_override = [1, 1]
            for _ in range(200):
                await RisingEdge(dut.clk)
                if second.complete and other.complete:
                    break
            bench.check(second.complete, f"R7 delay {delay}: {second} never completed")
            bench.check(first.responded, f"R7 delay {delay}: {first} lost")
    bench.rsp_ready_override = None
    await bench.drain()
    bench.final_checks()


@cocotb.test()
async def fill_every_entry(dut):
    """Requests take every entry outside the writeback reserves, then writebacks take the reserves."""
    bench = await new_bench(dut, 4, hold_all_memory=True, refuse_prob=0.0)
    general = bench.trackers - NUM_HOSTS * bench.writeback_reserve
    for index in range(general):
        lane = index % 2
        op = random.choice((OP_RD, OP_WR))
        bench.script(lane, bench.make_request(lane, op=op, line=0x500 + index))
    for _ in range(general + 50):
        await RisingEdge(dut.clk)
    await ReadOnly()
    held = len(bench.by_entry)
    bench.check(held == general, f"{held} entries allocated to requests, expected {general}")
    bench.check(int(dut.alloc_ready.value) == 0, "ready high with every general entry in use")
    bench.check(int(dut.alloc_ready_writeback.value) == 3, "writeback ready low with the reserves free")
    extra = [bench.make_request(lane, op=OP_RD, line=0x700 + lane) for lane in range(NUM_LANES)]
    for lane in range(NUM_LANES):
        bench.script(lane, extra[lane])
    # Writebacks of lines nothing holds are stale, so each is answered without a write.
    for index in range(NUM_HOSTS * bench.writeback_reserve):
        lane = index % 2
        request = bench.make_request(lane, op=OP_WR_EVICT, line=0x9000 + index, source=lane)
        request.stale_expected = True
        bench.script(lane, request)
    for _ in range(bench.writeback_reserve * 2 + 50):
        await RisingEdge(dut.clk)
    await ReadOnly()
    bench.check(all(request.entry is None for request in extra),
                "a request took an entry of a writeback reserve")
    bench.check(int(dut.idle.value) == 0, "idle while full")
    await bench.drain()
    bench.log.info("fill: %s", bench.counts)
    bench.final_checks()
    bench.check(bench.counts["writeback"] == NUM_HOSTS * bench.writeback_reserve,
                f"{bench.counts['writeback']} writebacks allocated")
    assert not bench.errors, bench.errors[0]


async def measure(bench, warmup, window, counter):
    await bench.cycles(warmup)
    start_cycle = bench.cycle
    start_count = bench.counts[counter]
    await bench.cycles(window)
    return (bench.counts[counter] - start_count) / (bench.cycle - start_cycle)


def rate_knobs(**extra):
    knobs = dict(rd_ready_prob=1.0, wr_ready_prob=1.0, amo_ready_prob=1.0, rsp_ready_prob=1.0,
                 elog_ready_prob=1.0, read_poison_prob=0.0, read_error_prob=0.0,
                 write_error_prob=0.0, write_poison_prob=0.0, operand_poison_prob=0.0,
                 amo_nowrite_prob=0.0, fill_delay=(1, 2), lane1_sources=(1,), refuse_prob=0.0,
                 pass_ready_prob=1.0, filter_latency=(5, 5))
    knobs.update(extra)
    return knobs


@cocotb.test()
async def allocation_rate(dut):
    """Reads on random lines from both lanes, memory answering after 48 cycles."""
    bench = await new_bench(dut, 5, **rate_knobs(
        op_weights={OP_RD: 1}, valid_prob=[1.0, 1.0], mem_latency=(48, 48),
        lines=list(range(0x10000, 0x10000 + 4096))))
    bench.generate = [True, True]
    rate = await measure(bench, 400, 3000, "alloc")
    bench.log.info("allocation rate %.3f per cycle at %d entries", rate, bench.trackers)
    await bench.drain()
    bench.final_checks()
    # Little's law bounds the rate once the 48-cycle reads hold every entry.
    if bench.trackers >= 256:
        assert rate >= 1.95, f"allocation rate {rate:.3f}"


@cocotb.test()
async def read_write_mix_rate(dut):
    """Both lanes offer 0.9 requests a cycle, half reads and half writes, 48-cycle memory."""
    bench = await new_bench(dut, 6, **rate_knobs(
        op_weights={OP_RD: 1, OP_WR: 1}, valid_prob=[0.9, 0.9], mem_latency=(48, 48),
        lines=list(range(0x20000, 0x20000 + 4096))))
    bench.generate = [True, True]
    rate = await measure(bench, 400, 3000, "alloc")
    bench.log.info("read/write mix rate %.3f per cycle at %d entries", rate, bench.trackers)
    await bench.drain()
    bench.final_checks()
    if bench.trackers >= 256:
        assert rate >= 1.75, f"read/write mix rate {rate:.3f}"


@cocotb.test()
async def atomic_rate_random_lines(dut):
    """Atomics on random lines from both lanes."""
    bench = await new_bench(dut, 7, **rate_knobs(
        op_weights={OP_ATOMIC: 1}, valid_prob=[1.0, 1.0], mem_latency=(48, 48),
        lines=list(range(0x30000, 0x30000 + 4096))))
    bench.generate = [True, True]
    rate = await measure(bench, 400, 3000, "amo_issue")
    bench.log.info("random-line atomic issue rate %.3f per cycle at %d entries", rate,
                   bench.trackers)
    await bench.drain()
    bench.final_checks()
    if bench.trackers >= 256:
        assert rate >= 0.95, f"atomic issue rate {rate:.3f}"


@cocotb.test()
async def atomic_rate_same_line(dut):
    """Atomics to one line from lane 0, forwarded from one to the next."""
    bench = await new_bench(dut, 8, **rate_knobs(
        op_weights={OP_ATOMIC: 1}, valid_prob=[1.0, 0.0], mem_latency=(48, 48), lines=[0x777]))
    bench.generate = [True, False]
    rate = await measure(bench, 400, 2000, "amo_issue")
    bench.log.info("same-line atomic issue rate %.3f per cycle, %d forwarded of %d", rate,
                   bench.counts["forward"], bench.counts["amo_issue"])
    await bench.drain()
    bench.final_checks()
    assert rate >= 0.49, f"same-line atomic rate {rate:.3f}"


def coherent_knobs(**extra):
    knobs = dict(coherent=True, check_data=True, lane1_sources=(1,), read_poison_prob=0.0,
                 read_error_prob=0.0, write_error_prob=0.0, write_poison_prob=0.0,
                 operand_poison_prob=0.0, amo_nowrite_prob=0.2,
                 op_weights={OP_RD: 1, OP_RD_S: 2, OP_RD_E: 2, OP_WR: 1, OP_ATOMIC: 2},
                 filter_sets=16, filter_ways=2, lines=[0x40 + index for index in range(48)])
    knobs.update(extra)
    return knobs


@cocotb.test()
async def coherent_mix(dut):
    """Two caching hosts share 48 lines in a two-way filter: snoops, dirty landings, writebacks,
    recalls and requests waiting on the bias unit's fill lists."""
    bench = await new_bench(dut, 11, **coherent_knobs())
    bench.generate = [True, True]
    # The full-size wrapper simulates slowly, so it runs a shorter mix.
    await bench.cycles(6000 if bench.trackers <= 64 else 3000)
    await bench.drain()
    bench.log.info("coherent mix: %s", bench.counts)
    bench.final_checks()
    for name in ("snoop", "land", "merge", "recall", "writeback", "evict", "bias_wait"):
        assert bench.counts[name] > 0, f"no {name} in the coherent mix: {bench.counts}"


@cocotb.test()
async def coherent_faults(dut):
    """Silent hosts, stale writebacks and few lines: poisoned lines, quarantine and the stale log."""
    bench = await new_bench(dut, 12, **coherent_knobs(
        timeout_prob=0.05, bogus_writeback_prob=0.05, timeout_delay=(20, 40),
        lines=[0x80 + index for index in range(12)], refuse_prob=0.1))
    bench.generate = [True, True]
    await bench.cycles(5000 if bench.trackers <= 64 else 2500)
    await bench.drain()
    bench.log.info("coherent faults: %s", bench.counts)
    bench.final_checks()
    for name in ("timeout", "stale", "snoop"):
        assert bench.counts[name] > 0, f"no {name} in the fault mix: {bench.counts}"
