import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

NUM_LANES = 2
NUM_CHANNELS = 2
ENTRY_W = 8
TAG_W = 10
LINE_W = 34

OP_RD = 0
OP_WR = 4
OP_ATOMIC = 6

RSP_CMP = 0
RSP_ERR = 1
RSP_DRS = 2
ERR_NONE = 0
ERR_POISON = 5

ELOG_MEM_POISON = 7
ELOG_MEM_READ_ERR = 8
ELOG_MEM_WRITE_ERR = 9

SRC_HOST0 = 0


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def lane_value(handle, width, index):
    bits = str(handle.value)
    return int(bits[len(bits) - (index + 1) * width: len(bits) - index * width], 2)


def channel_of(line):
    return (line >> 2) & 1


class Request:
    def __init__(self, lane, source, tag, op, line, poison):
        self.lane = lane
        self.source = source
        self.tag = tag
        self.op = op
        self.line = line
        self.poison = poison
        self.offset = random.randrange(0, 64, 8)
        self.amo_op = random.randrange(0, 10)
        self.amo_size = random.randrange(0, 2)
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
        self.amo_issue_cycle = None
        self.amo_forward = False
        self.amo_line_poison = False
        self.amo_done = False
        self.amo_wrote = False
        self.responded = False

    @property
    def needs_fill(self):
        return self.op in (OP_WR, OP_ATOMIC)

    @property
    def complete(self):
        if self.op == OP_ATOMIC and not self.poison:
            return self.amo_done and (self.wr_done or not self.amo_wrote)
        return self.responded

    def __repr__(self):
        return (f"Request(seq={self.seq}, lane={self.lane}, src={self.source}, tag={self.tag}, "
                f"op={self.op}, line={self.line:#x}, entry={self.entry}, poison={self.poison})")


class Knobs:
    """Traffic and backpressure settings of one test phase."""

    def __init__(self, **settings):
        self.valid_prob = [0.7, 0.7]
        self.op_weights = (1, 1, 1)  # RD, WR, ATOMIC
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
        for name, value in settings.items():
            if not hasattr(self, name):
                raise AttributeError(name)
            setattr(self, name, value)


class TrackerBench:
    """Drives every tracker port each cycle and checks it against an ordering model."""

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
        self.knobs = Knobs()
        self.cycle = 0
        self.requests = []
        self.by_entry = {}
        self.line_order = {}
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
        self.counts = {"alloc": 0, "amo_issue": 0, "forward": 0, "rd": 0, "wr": 0}
        self.rsp_ready_override = None
        self.errors = []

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

    # START
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.quota_max0.value = self.trackers
        dut.quota_max1.value = self.trackers
        dut.internal_reserve.value = 0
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
        dut = self.dut
        for name in ("alloc_valid", "alloc_source", "alloc_tag", "alloc_op", "alloc_line",
                     "alloc_offset", "alloc_amo_op", "alloc_amo_size", "alloc_poison",
                     "fill_valid", "fill_entry", "cpl_rd_valid", "cpl_rd_entry", "cpl_rd_poison",
                     "cpl_rd_error", "cpl_wr_valid", "cpl_wr_entry", "cpl_wr_error"):
            getattr(dut, name).value = 0
        dut.rd_ready.value = 0
        dut.wr_ready.value = 0
        dut.amo_issue_ready.value = 0
        dut.amo_done_valid.value = 0
        dut.amo_done_entry.value = 0
        dut.amo_done_wrote.value = 0
        dut.amo_done_poison.value = 0
        dut.rsp_ready.value = 0
        dut.elog_ready.value = 0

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

    def make_request(self, lane, op=None, line=None, poison=None):
        knobs = self.knobs
        source = SRC_HOST0 if lane == 0 else random.choice(knobs.lane1_sources)
        if op is None:
            op = random.choices((OP_RD, OP_WR, OP_ATOMIC), weights=knobs.op_weights)[0]
        if line is None:
            line = random.choice(knobs.lines)
        if poison is None:
            probability = {OP_RD: 0.0, OP_WR: knobs.write_poison_prob,
                           OP_ATOMIC: knobs.operand_poison_prob}[op]
            poison = random.random() < probability
        return Request(lane, source, self.new_tag(source), op, line, poison)

    def script(self, lane, request):
        self.scripted[lane].append(request)

    # CYCLE LOOP
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        knobs = self.knobs
        now = self.cycle

        # lanes
        valid = [0, 0]
        fields = {name: [0, 0] for name in ("source", "tag", "op", "line", "offset", "amo_op",
                                            "amo_size", "poison")}
        for lane in range(NUM_LANES):
            if self.presented[lane] is None:
                if self.scripted[lane]:
                    self.presented[lane] = self.scripted[lane].pop(0)
                elif self.generate[lane] and random.random() < knobs.valid_prob[lane]:
                    self.presented[lane] = self.make_request(lane)
            request = self.presented[lane]
            if request is not None:
                valid[lane] = 1
                for name in fields:
                    fields[name][lane] = int(getattr(request, name))
        dut.alloc_valid.value = pack(valid, 1)
        dut.alloc_source.value = pack(fields["source"], 2)
        dut.alloc_tag.value = pack(fields["tag"], TAG_W)
        dut.alloc_op.value = pack(fields["op"], 4)
        dut.alloc_line.value = pack(fields["line"], LINE_W)
        dut.alloc_offset.value = pack(fields["offset"], 6)
        dut.alloc_amo_op.value = pack(fields["amo_op"], 4)
        dut.alloc_amo_size.value = pack(fields["amo_size"], 2)
        dut.alloc_poison.value = pack(fields["poison"], 1)

        # slot fills, in allocation order per lane
        fill_valid = [0, 0]
        fill_entry = [0, 0]
        for lane in range(NUM_LANES):
            if self.fills[lane] and self.fills[lane][0].fill_cycle <= now:
                request = self.fills[lane].pop(0)
                request.filled = True
                fill_valid[lane] = 1
                fill_entry[lane] = request.entry
        dut.fill_valid.value = pack(fill_valid, 1)
        dut.fill_entry.value = pack(fill_entry, ENTRY_W)

        # memory completions
        values = {name: [0, 0] for name in ("rd_valid", "rd_entry", "rd_poison", "rd_error",
                                            "wr_valid", "wr_entry", "wr_error")}
        for channel in range(NUM_CHANNELS):
            ready = [item for item in self.pending_rd[channel]
                     if item[0] <= now and not self.held(item[1])]
            if ready:
                item = random.choice(ready)
                self.pending_rd[channel].remove(item)
                request = item[1]
                error = random.random() < knobs.read_error_prob
                poison = error or random.random() < knobs.read_poison_prob
                request.rd_done = True
                request.mem_poison = poison
                values["rd_valid"][channel] = 1
                values["rd_entry"][channel] = request.entry
                values["rd_poison"][channel] = int(poison)
                values["rd_error"][channel] = int(error)
                if poison:
                    self.expected_elog.append(
                        (ELOG_MEM_READ_ERR if error else ELOG_MEM_POISON, request.source,
                         request.tag, request.line << 6))
            oldest = {}
            for item in self.pending_wr[channel]:
                oldest.setdefault(item[1].line, item)
            ready = [item for item in oldest.values() if item[0] <= now and not self.held(item[1])]
            if ready:
                item = random.choice(ready)
                self.pending_wr[channel].remove(item)
                request = item[1]
                error = random.random() < knobs.write_error_prob
                request.wr_done = True
                values["wr_valid"][channel] = 1
                values["wr_entry"][channel] = request.entry
                values["wr_error"][channel] = int(error)
                if error:
                    self.expected_elog.append(
                        (ELOG_MEM_WRITE_ERR, request.source, request.tag, request.line << 6))
        for name, pair in values.items():
            getattr(dut, "cpl_" + name).value = pack(pair, ENTRY_W if name.endswith("entry") else 1)

        # atomic unit stand-in with a fixed pipeline
        done = None
        if self.amo_pipe and self.amo_pipe[0][0] <= now:
            done = self.amo_pipe.pop(0)[1]
        if done is not None:
            done.amo_done = True
            done.amo_wrote = not done.amo_line_poison and random.random() >= knobs.amo_nowrite_prob
            dut.amo_done_valid.value = 1
            dut.amo_done_entry.value = done.entry
            dut.amo_done_wrote.value = int(done.amo_wrote)
            dut.amo_done_poison.value = int(done.amo_line_poison)
        else:
            dut.amo_done_valid.value = 0

        # backpressure
        dut.rd_ready.value = pack([random.random() < knobs.rd_ready_prob for _ in range(2)], 1)
        dut.wr_ready.value = pack([random.random() < knobs.wr_ready_prob for _ in range(2)], 1)
        amo_ready = random.random() < knobs.amo_ready_prob
        self.amo_ready_history[now] = amo_ready
        dut.amo_issue_ready.value = int(amo_ready)
        if self.rsp_ready_override is not None:
            rsp_ready = self.rsp_ready_override
        else:
            rsp_ready = [random.random() < knobs.rsp_ready_prob for _ in range(2)]
        dut.rsp_ready.value = pack(rsp_ready, 1)
        dut.elog_ready.value = int(random.random() < knobs.elog_ready_prob)

    def held(self, request):
        return self.knobs.hold_all_memory or request.line in self.knobs.hold_lines

    def latency(self):
        low, high = self.knobs.mem_latency
        return self.cycle + random.randint(low, high)

    def sample(self):
        dut = self.dut
        now = self.cycle

        # commit monitor shows last cycle's allocations
        monitor = dut.u_dut.u_commit_mon
        commit_valid = int(monitor.commit_valid.value)
        for lane in range(NUM_LANES):
            if commit_valid >> lane & 1:
                self.commit_seen.append((lane_value(monitor.commit_tag, TAG_W, lane),
                                         lane_value(monitor.commit_line, LINE_W, lane)))

        # allocation, lane 0 first
        alloc_valid = int(dut.alloc_valid.value)
        alloc_ready = int(dut.alloc_ready.value)
        for lane in range(NUM_LANES):
            if alloc_valid >> lane & alloc_ready >> lane & 1:
                request = self.presented[lane]
                self.presented[lane] = None
                entry = lane_value(dut.alloc_entry, ENTRY_W, lane)
                self.check(entry < self.trackers, f"entry {entry} out of range")
                self.check(entry not in self.by_entry,
                           f"entry {entry} allocated while held by {self.by_entry.get(entry)}")
                request.entry = entry
                request.seq = len(self.requests)
                request.alloc_cycle = now
                self.requests.append(request)
                self.by_entry[entry] = request
                self.line_order.setdefault(request.line, []).append(request)
                self.line_history.setdefault(request.line, []).append(request)
                self.alloc_log.append((request.tag, request.line))
                self.counts["alloc"] += 1
                if request.needs_fill:
                    low, high = self.knobs.fill_delay
                    previous = self.fills[lane][-1].fill_cycle if self.fills[lane] else now
                    request.fill_cycle = max(now + random.randint(low, high), previous + 1)
                    self.fills[lane].append(request)

        # memory commands
        for channel in range(NUM_CHANNELS):
            if int(dut.rd_valid.value) >> channel & int(dut.rd_ready.value) >> channel & 1:
                entry = lane_value(dut.rd_entry, ENTRY_W, channel)
                line = lane_value(dut.rd_line, LINE_W, channel)
                self.on_read(channel, entry, line)
            if int(dut.wr_valid.value) >> channel & int(dut.wr_ready.value) >> channel & 1:
                entry = lane_value(dut.wr_entry, ENTRY_W, channel)
                line = lane_value(dut.wr_line, LINE_W, channel)
                poison = lane_value(dut.wr_poison, 1, channel)
                self.on_write(channel, entry, line, poison)

        # atomic issue
        if int(dut.amo_issue_valid.value) and int(dut.amo_issue_ready.value):
            self.on_amo_issue()

        # responses
        rsp_valid = int(dut.rsp_valid.value)
        rsp_ready = int(dut.rsp_ready.value)
        for lane in range(NUM_LANES):
            if rsp_valid >> lane & rsp_ready >> lane & 1:
                self.on_response(lane)

        # error log
        if int(dut.elog_valid.value) and int(dut.elog_ready.value):
            self.received_elog.append((int(dut.elog_class.value), int(dut.elog_source.value),
                                       int(dut.elog_tag.value), int(dut.elog_addr.value)))
        if int(dut.elog_lost.value):
            self.lost_pulses += 1

        self.retire_complete()

    def request_at(self, entry, what):
        request = self.by_entry.get(entry)
        if request is None:
            self.fail(f"{what} for free entry {entry}")
        return request

    def check_in_order(self, request, what):
        for earlier in self.earlier_same_line(request):
            self.check(earlier.complete, f"{what} of {request} before earlier {earlier} completed")

    def on_read(self, channel, entry, line):
        request = self.request_at(entry, "read")
        if request is None:
            return
        self.counts["rd"] += 1
        self.check(line == request.line, f"read line {line:#x} for {request}")
        self.check(channel == channel_of(line), f"read of {line:#x} on channel {channel}")
        self.check(request.op == OP_RD or (request.op == OP_ATOMIC and not request.poison),
                   f"read issued for {request}")
        self.check(not request.rd_issued and request.amo_issue_cycle is None,
                   f"second read or read after forward for {request}")
        self.check_in_order(request, "read")
        request.rd_issued = True
        self.pending_rd[channel].append((self.latency(), request))

    def on_write(self, channel, entry, line, poison):
        request = self.request_at(entry, "write")
        if request is None:
            return
        self.counts["wr"] += 1
        self.check(line == request.line, f"write line {line:#x} for {request}")
        self.check(channel == channel_of(line), f"write of {line:#x} on channel {channel}")
        self.check(not request.wr_issued, f"second write for {request}")
        if request.op == OP_WR:
            self.check(request.filled, f"write before data fill for {request}")
            self.check(poison == int(request.poison), f"write poison {poison} for {request}")
            self.check_in_order(request, "write")
        else:
            self.check(request.op == OP_ATOMIC and request.amo_done and request.amo_wrote,
                       f"write issued for {request}")
            self.check(poison == 0, f"poisoned atomic result write for {request}")
            for earlier in self.earlier_same_line(request):
                writes = earlier.op == OP_WR or (earlier.op == OP_ATOMIC and earlier.amo_wrote)
                self.check(not writes or earlier.wr_issued,
                           f"atomic write of {request} before write of earlier {earlier}")
        request.wr_issued = True
        self.pending_wr[channel].append((self.latency(), request))

    def on_amo_issue(self):
        dut = self.dut
        now = self.cycle
        entry = int(dut.amo_issue_entry.value)
        request = self.request_at(entry, "atomic issue")
        if request is None:
            return
        forward = int(dut.amo_issue_forward.value)
        self.counts["amo_issue"] += 1
        self.counts["forward"] += forward
        self.check(request.op == OP_ATOMIC and not request.poison, f"atomic issue for {request}")
        self.check(request.filled, f"atomic issue before operand fill for {request}")
        self.check(request.amo_issue_cycle is None, f"second atomic issue for {request}")
        self.check(int(dut.amo_issue_tag.value) == request.tag, f"atomic tag for {request}")
        self.check(int(dut.amo_issue_source.value) == request.source, f"atomic source for {request}")
        self.check(int(dut.amo_issue_line.value) == request.line, f"atomic line for {request}")
        self.check(int(dut.amo_issue_offset.value) == request.offset, f"atomic offset for {request}")
        self.check(int(dut.amo_issue_op.value) == request.amo_op, f"atomic op for {request}")
        self.check(int(dut.amo_issue_size.value) == request.amo_size, f"atomic size for {request}")
        line_poison = int(dut.amo_issue_line_poison.value)
        if forward:
            # the predecessor may have retired already while the unit stalled
            history = self.line_history[request.line]
            earlier = history[: history.index(request)]
            previous = earlier[-1] if earlier else None
            self.check(previous is not None and previous.op == OP_ATOMIC and not previous.poison
                       and previous.amo_issue_cycle is not None,
                       f"forwarded {request} without an issued atomic predecessor")
            if previous is not None and previous.amo_issue_cycle is not None:
                advances = sum(1 for cycle in range(previous.amo_issue_cycle + 1, now)
                               if self.amo_ready_history.get(cycle))
                self.check(advances == 1,
                           f"forwarded {request} issued {now - previous.amo_issue_cycle} cycles "
                           f"after its predecessor with {advances} pipeline advances between")
                self.check(line_poison == int(previous.amo_line_poison),
                           f"forwarded poison for {request}")
                for older in earlier[:-1]:
                    self.check(older.complete or older.amo_issue_cycle is not None,
                               f"forwarded {request} passes {older}")
        else:
            self.check(request.rd_done, f"atomic issue before memory read for {request}")
            self.check_in_order(request, "atomic issue")
            self.check(line_poison == int(request.mem_poison), f"atomic line poison for {request}")
        request.amo_issue_cycle = now
        request.amo_forward = bool(forward)
        request.amo_line_poison = bool(line_poison)
        self.amo_pipe.append((now + self.knobs.amo_latency, request))

    def on_response(self, lane):
        dut = self.dut
        entry = lane_value(dut.rsp_entry, ENTRY_W, lane)
        request = self.request_at(entry, "response")
        if request is None:
            return
        source = lane_value(dut.rsp_source, 2, lane)
        tag = lane_value(dut.rsp_tag, TAG_W, lane)
        kind = lane_value(dut.rsp_kind, 2, lane)
        code = lane_value(dut.rsp_code, 4, lane)
        poison = lane_value(dut.rsp_poison, 1, lane)
        self.check(not request.responded, f"second response for {request}")
        self.check(lane == (0 if request.source == SRC_HOST0 else 1),
                   f"response of {request} on destination {lane}")
        self.check((source, tag) == (request.source, request.tag), f"response id for {request}")
        if request.op == OP_RD:
            expected = (RSP_DRS, ERR_NONE, int(request.mem_poison))
            self.check(request.rd_done, f"read response before data for {request}")
        elif request.op == OP_WR:
            expected = (RSP_ERR, ERR_POISON, 0) if request.poison else (RSP_CMP, ERR_NONE, 0)
            self.check(request.wr_done, f"write response before B for {request}")
        else:
            expected = (RSP_ERR, ERR_POISON, 0)
            self.check(request.poison and request.filled, f"response for atomic {request}")
            self.check_in_order(request, "poisoned atomic response")
        self.check((kind, code, poison) == expected,
                   f"response {(kind, code, poison)} for {request}, expected {expected}")
        request.responded = True

    def retire_complete(self):
        # An entry is reused only once the tracker retired it, which the model
        # treats as soon as the request is complete and every earlier one too.
        for line, order in self.line_order.items():
            while order and order[0].complete:
                request = order.pop(0)
                self.by_entry.pop(request.entry, None)
                self.in_flight_tags.discard((request.source, request.tag))
            self.line_order[line] = order

    # PHASES
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def outstanding(self):
        return any(not request.complete for request in self.requests)

    async def drain(self, limit=20000):
        self.generate = [False, False]
        knobs = self.knobs
        knobs.hold_all_memory = False
        knobs.hold_lines = set()
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.outstanding() and self.presented == [None, None]
                    and not any(self.scripted) and not self.amo_pipe):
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
                              "claimed", "finished")}
        last = {}
        for request in self.requests:
            last[request.entry] = request
        for entry in range(self.trackers):
            if flags["valid"][entry] == "1":
                state = " ".join(name for name, bits in flags.items() if bits[entry] == "1")
                self.log.error("stuck entry %d: %s, last %s", entry, state, last.get(entry))

    def final_checks(self):
        self.check(self.commit_seen == self.alloc_log[: len(self.commit_seen)]
                   and len(self.commit_seen) >= len(self.alloc_log) - 2,
                   "commit monitor order differs from the allocation handshakes")
        for request in self.requests:
            if request.op == OP_ATOMIC and not request.poison:
                self.check(request.amo_issue_cycle is not None, f"atomic never issued {request}")
            else:
                self.check(request.responded, f"no response for {request}")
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
    """Both lanes, random RD/WR/ATOMIC on eight lines, random backpressure and errors."""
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
                            mem_latency=(2, 2), elog_ready_prob=1.0)
    # Keep the free list short, so a retired entry number is offered again at once.
    filler_lines = [0x4000 + index for index in range(bench.trackers - 4)]
    bench.knobs.hold_lines = set(filler_lines)
    for index, line in enumerate(filler_lines):
        bench.script(index % 2, bench.make_request(index % 2, op=OP_RD, line=line))
    while any(bench.scripted) or bench.presented != [None, None]:
        await bench.cycles(1)
    await bench.cycles(4)
    # The second request reaches the lane in the cycle after it is scripted,
    # and the waiting response is released 0 to 7 cycles after scripting.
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
    """Both lanes allocate until the tracker is full, then everything drains."""
    bench = await new_bench(dut, 4, hold_all_memory=True, op_weights=(1, 1, 0),
                            lines=[0x500 + index for index in range(64)],
                            valid_prob=[1.0, 1.0])
    bench.generate = [True, True]
    for _ in range(bench.trackers * 2 + 50):
        await RisingEdge(dut.clk)
    await ReadOnly()
    held = len(bench.by_entry)
    bench.check(held == bench.trackers, f"{held} entries allocated, expected {bench.trackers}")
    bench.check(int(dut.alloc_ready.value) == 0, "ready high with every entry in use")
    bench.check(len({r.entry for r in bench.requests}) == bench.trackers, "entries repeat")
    bench.check(int(dut.idle.value) == 0, "idle while full")
    await bench.drain()
    bench.log.info("fill: %s", bench.counts)
    bench.final_checks()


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
                 amo_nowrite_prob=0.0, fill_delay=(1, 2), lane1_sources=(1,))
    knobs.update(extra)
    return knobs


@cocotb.test()
async def allocation_rate(dut):
    """Reads on random lines from both lanes, memory answering after 48 cycles."""
    bench = await new_bench(dut, 5, **rate_knobs(
        op_weights=(1, 0, 0), valid_prob=[1.0, 1.0], mem_latency=(48, 48),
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
        op_weights=(1, 1, 0), valid_prob=[0.9, 0.9], mem_latency=(48, 48),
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
        op_weights=(0, 0, 1), valid_prob=[1.0, 1.0], mem_latency=(48, 48),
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
        op_weights=(0, 0, 1), valid_prob=[1.0, 0.0], mem_latency=(48, 48), lines=[0x777]))
    bench.generate = [True, False]
    rate = await measure(bench, 400, 2000, "amo_issue")
    bench.log.info("same-line atomic issue rate %.3f per cycle, %d forwarded of %d", rate,
                   bench.counts["forward"], bench.counts["amo_issue"])
    await bench.drain()
    bench.final_checks()
    assert rate >= 0.49, f"same-line atomic rate {rate:.3f}"
