import random
from collections import Counter, defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from filter_model import (BANKS, ELOG_FILTER_ECC, GRANT_E, GRANT_I, GRANT_S, LINE_OFFSET_BITS,
                          OP_ATOMIC, OP_EVICT, OP_INT_EVICT, OP_INT_FLIP_INV, OP_INT_PROBE, OP_RD,
                          OP_RD_EXCL, OP_RD_SHARED, OP_WR, OP_WR_EVICT, PASS_DONE, PASS_FULL,
                          PASS_LOCKED, PASS_LOCKED_WB, PASS_SET_ERR, PASS_VICTIM, SRC_ACCEL,
                          SRC_HOST0, SRC_HOST1, SRC_INTERNAL, STATUS_NAMES, WAYS, FilterModel,
                          Pass, Result)

CLOCK_NS = 10
INIT_LIMIT = 1024
ENTRY_W = 8
LINE_W = 34
SET_FIELD_W = 12
WAY_W = 4
SRC_INTERNAL_CODE = 3
ALL_WAYS = (1 << WAYS) - 1
POLL_PORT = 1
LOCK_ENTRIES = 4  # sets locked, each with its INV_SET out, at once
SIDE_BY_SIDE_DONE = 300  # cycles from an INV_SET to its done


def bits_of(bits, width, index):
    """Lane index of a packed vector, read as text because other lanes may hold X."""
    return int(bits[len(bits) - (index + 1) * width: len(bits) - index * width], 2)


def lane_bits(handle, width, index):
    return bits_of(str(handle.value), width, index)


class RamView:
    """Set words in the macro models, reached by hierarchical name."""

    def __init__(self, dut, geometry):
        self.geometry = geometry
        banks = dut.u_filter.u_banks.g_bank
        first = banks[0].u_ram.g_macros.g_bank[0].g_slice[0].g_ram.u_macro.mem
        self.depth = len(first)
        self.width = len(first[0])
        macro_banks = -(-geometry.rows // self.depth)
        slices = -(-geometry.word_width // self.width)
        self.macros = [[[banks[bank].u_ram.g_macros.g_bank[index].g_slice[slice_index]
                         .g_ram.u_macro.mem for slice_index in range(slices)]
                        for index in range(macro_banks)] for bank in range(BANKS)]
        self.checkers = [banks[bank].u_ram.u_ak_ram_sp_chk for bank in range(BANKS)]

    def locate(self, set_index):
        row = set_index // BANKS
        return self.macros[set_index % BANKS][row // self.depth], row % self.depth

    def read(self, set_index):
        slices, address = self.locate(set_index)
        word = 0
        for index, memory in enumerate(slices):
            word |= int(memory[address].value) << (index * self.width)
        return word & ((1 << self.geometry.word_width) - 1)

    def write(self, set_index, word):
        slices, address = self.locate(set_index)
        for index, memory in enumerate(slices):
            memory[address].value = Immediate((word >> (index * self.width))
                                              & ((1 << self.width) - 1))

    def flip(self, set_index, bit):
        self.write(set_index, self.read(set_index) ^ (1 << bit))
        # The RAM checker compares reads with the last write. A flipped word
        # is no longer that, so its row is marked as not written.
        checker = self.checkers[set_index % BANKS]
        written = int(checker.written_q.value)
        checker.written_q.value = Immediate(written & ~(1 << (set_index // BANKS)))


class FilterBench:
    """Drives the pass ports, plays the tracker's busy ways and the engine's
    set invalidation, and checks every result against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.sets = int(dut.FILTER_SETS.value)
        self.hosts = int(dut.HOSTS.value)
        self.trackers = int(dut.TRACKERS.value)
        self.model = FilterModel(self.sets, self.hosts)
        self.geometry = self.model.geometry
        self.row_bits = self.geometry.set_bits - 3
        self.ram = None
        self.cycle = 0
        self.started = False
        self.port_queue = [deque() for _ in range(BANKS)]
        self.port_current = [None] * BANKS
        self.free_entries = deque(range(self.trackers))
        self.inflight = {}
        self.inflight_sets = Counter()
        self.last_result_cycle = defaultdict(lambda: -1)
        self.busy_fixed = defaultdict(int)
        self.busy_count = Counter()
        self.finished = {}
        self.result_cycles = []
        self.latency = Counter()
        self.writes_seen = Counter()
        self.corrections_seen = 0
        self.report_count = Counter()
        self.lost_seen = 0
        self.setinv_log = []
        self.setinv_ready_prob = 1.0
        self.setinv_delay = (5, 40)
        self.setinv_pending = {}    # id -> (set, cycle of its done)
        self.setinv_hold = False
        self.setinv_most_out = 0
        self.setinv_done_log = []   # (cycle, set) of the dones given
        self.elog_ready_prob = 1.0
        self.poll_sets = Counter()
        self.query_cycles = Counter()
        self.queries = {}
        self.agent = None
        self.drive = {}

    # SET-UP
    def set_masks(self, host0=ALL_WAYS, host1=ALL_WAYS, shared=ALL_WAYS):
        self.dut.way_mask0.value = host0
        self.dut.way_mask1.value = host1
        self.dut.shared_way_mask.value = shared
        self.model.way_mask = [host0, host1]
        self.model.shared_way_mask = shared

    async def start(self, scramble=False):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("pass_valid", "pass_entry", "pass_source", "pass_op", "pass_line",
                     "pass_shared", "busy_ways", "setinv_req_ready", "setinv_done_valid",
                     "setinv_done_id", "setinv_done_timed_out", "elog_ready"):
            getattr(dut, name).value = 0
            self.drive[name] = 0
        self.set_masks()
        for _ in range(4):
            await RisingEdge(dut.clk)
        self.ram = RamView(dut, self.geometry)
        if scramble:
            # Data RAMs are not reset, so the clear must overwrite whatever is there
            for set_index in range(self.sets):
                self.ram.write(set_index, random.getrandbits(self.geometry.word_width))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # The edge that ends reset samples the error report outputs
        await ReadOnly()
        assert int(dut.elog_valid.value) == 0, "error report valid as reset ends"
        assert int(dut.elog_lost.value) == 0, "error report lost as reset ends"
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            waited += 1
            if int(dut.init_done.value):
                break
            assert int(dut.pass_ready.value) == 0, "pass taken before the filter is cleared"
            assert int(dut.result_valid.value) == 0, "result before the filter is cleared"
            assert waited <= INIT_LIMIT, f"init_done not raised within {INIT_LIMIT} cycles"
        self.init_cycles = waited
        dut._log.info("filter of %d sets cleared in %d cycles", self.sets, waited)
        self.started = True
        cocotb.start_soon(self.cycle_loop())

    # ENTRIES AND PASSES
    def new_pass(self, source, op, line, shared=0):
        assert self.free_entries, "testbench ran out of entries"
        return Pass(entry=self.free_entries.popleft(), source=source, op=op, line=line,
                    shared=shared)

    def release(self, request):
        self.free_entries.append(request.entry)

    def submit(self, request):
        set_index = self.geometry.set_of(request.line)
        self.port_queue[self.geometry.bank_of(set_index)].append(request)

    async def run_pass(self, request, release=True):
        self.finished.pop(request.entry, None)
        self.submit(request)
        await self.wait_for(lambda: request.entry in self.finished, 200,
                            f"no result for {request}")
        seen = self.finished.pop(request.entry)
        if release:
            self.release(request)
        # The set is written at the edge after its result
        await FallingEdge(self.dut.clk)
        return seen

    async def run_line(self, source, op, line, shared=0):
        return await self.run_pass(self.new_pass(source, op, line, shared))

    async def wait_for(self, condition, limit, message):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), f"cycle {self.cycle}: {message} ({self.pending()})"

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def busy_mask(self, set_index):
        mask = self.busy_fixed[set_index]
        for way in range(WAYS):
            if self.busy_count[(set_index, way)]:
                mask |= 1 << way
        return mask

    def quiet(self):
        return (not self.inflight and all(not queue for queue in self.port_queue)
                and all(current is None for current in self.port_current))

    def set_quiet(self, set_index):
        return self.inflight_sets[set_index] == 0 and \
            self.last_result_cycle[set_index] < self.cycle

    def inject(self, set_index, way, bit):
        assert self.set_quiet(set_index), f"set {set_index} has a pass in flight"
        self.ram.flip(set_index, way * self.geometry.way_width + bit)
        self.model.inject(set_index, way, bit)

    # CYCLE LOOP
    # Everything is sampled and driven at the falling edge. Every output the
    # loop reads comes from registers, so it holds until the rising edge that
    # completes the handshakes.
    async def cycle_loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            results = self.check_results()
            self.answer_queries()
            for request, seen in results:
                if self.agent is not None:
                    self.agent.on_result(request, seen)
                else:
                    self.finished[request.entry] = seen
            if self.agent is not None:
                self.agent.step()
            self.drive_passes()
            self.drive_setinv()
            self.drive_elog()
            self.watch_writes()
            if int(self.dut.evt_filter_corr.value):
                self.corrections_seen += 1

    def set_vector(self, name, value):
        if self.drive.get(name) != value:
            getattr(self.dut, name).value = value
            self.drive[name] = value

    def check_results(self):
        dut = self.dut
        valid = int(dut.result_valid.value)
        if not valid:
            return []
        vectors = {name: str(getattr(dut, "result_" + name).value) for name in (
            "entry", "status", "snoop_hosts", "snoop_excl", "grant", "holds_way", "set", "way",
            "requester_excl", "held", "victim_line", "victim_way")}
        widths = {"entry": ENTRY_W, "status": 3, "snoop_hosts": 2, "snoop_excl": 2, "grant": 2,
                  "holds_way": 1, "set": SET_FIELD_W, "way": WAY_W, "requester_excl": 1,
                  "held": 1, "victim_line": LINE_W, "victim_way": WAY_W}
        results = []
        for port in range(2):
            if not (valid >> port) & 1:
                continue
            seen = Result(**{name: bits_of(vectors[name], widths[name], port) for name in widths})
            assert seen.entry in self.inflight, \
                f"cycle {self.cycle}: result for entry {seen.entry} that has no pass in flight"
            request, accepted = self.inflight.pop(seen.entry)
            set_index = self.geometry.set_of(request.line)
            self.inflight_sets[set_index] -= 1
            previous = self.last_result_cycle[set_index]
            self.last_result_cycle[set_index] = self.cycle
            self.latency[self.cycle - accepted] += 1
            self.result_cycles.append(self.cycle)

            # A cached read is decided with the busy ways it asked for. The
            # question must come after the previous result of the set has
            # reached the tracker's state, which takes two cycles.
            query = self.queries.pop(set_index, None)
            busy = self.busy_mask(set_index)
            cached = request.op in (OP_RD_SHARED, OP_RD_EXCL) and request.source < 2
            if cached and seen.status not in (PASS_LOCKED, PASS_LOCKED_WB):
                assert query is not None, \
                    f"cycle {self.cycle}: {request} decided without asking for busy ways"
            if query is not None:
                busy, asked = query
                assert asked >= previous + 2, \
                    f"cycle {self.cycle}: {request} asked for busy ways in cycle {asked}, " \
                    f"the previous result of its set came in cycle {previous}"
            expected = self.model.apply(request, busy, seen.status)
            differences = expected.differences(seen)
            assert not differences, (f"cycle {self.cycle} {request} busy {busy:#06x}: "
                                     + "; ".join(differences))
            results.append((request, seen))
        return results

    def answer_queries(self):
        dut = self.dut
        valid = int(dut.busy_query_valid.value)
        self.query_cycles[valid] += 1
        # The poll of a set invalidation is told apart by the filter's own
        # signal, because it shares the port of the second lane.
        poll = (valid >> POLL_PORT) & 1 and int(dut.u_filter.poll_valid.value)
        answer = 0
        for port in range(2):
            if (valid >> port) & 1:
                set_index = lane_bits(dut.busy_query_set, SET_FIELD_W, port)
                assert set_index < self.sets, f"busy query for set {set_index:#x}"
                mask = self.busy_mask(set_index)
                answer |= mask << (WAYS * port)
                if port == POLL_PORT and poll:
                    assert self.model.lock[set_index] in (self.model.LOCKED, self.model.MAYBE), \
                        f"cycle {self.cycle}: busy poll for set {set_index}, which is not locked"
                    self.poll_sets[set_index] += 1
                else:
                    assert set_index not in self.queries, \
                        f"cycle {self.cycle}: second busy query for set {set_index}"
                    self.queries[set_index] = (mask, self.cycle)
        self.set_vector("busy_ways", answer)

    def drive_passes(self):
        ready = int(self.dut.pass_ready.value)
        valid = entry = source = op = line = shared = 0
        for bank in range(BANKS):
            if self.port_current[bank] is None and self.port_queue[bank]:
                self.port_current[bank] = self.port_queue[bank].popleft()
            request = self.port_current[bank]
            if request is None:
                continue
            valid |= 1 << bank
            entry |= request.entry << (bank * ENTRY_W)
            source |= request.source << (bank * 2)
            op |= request.op << (bank * 4)
            line |= request.line << (bank * LINE_W)
            shared |= request.shared << bank
            if (ready >> bank) & 1:
                assert request.entry not in self.inflight
                self.inflight[request.entry] = (request, self.cycle)
                self.inflight_sets[self.geometry.set_of(request.line)] += 1
                self.port_current[bank] = None
        self.set_vector("pass_valid", valid)
        if valid:
            self.set_vector("pass_entry", entry)
            self.set_vector("pass_source", source)
            self.set_vector("pass_op", op)
            self.set_vector("pass_line", line)
            self.set_vector("pass_shared", shared)

    def drive_setinv(self):
        dut = self.dut
        done = 0
        done_id = 0
        due_ids = [ident for ident, (_, due) in self.setinv_pending.items() if self.cycle >= due]
        if due_ids and not self.setinv_hold:
            # The engine finishes one set invalidation a cycle
            done_id = min(due_ids, key=lambda ident: self.setinv_pending[ident][1])
            set_index, _ = self.setinv_pending.pop(done_id)
            self.setinv_done_log.append((self.cycle, set_index))
            done = 1
            self.model.set_invalidated(set_index)
        self.set_vector("setinv_done_valid", done)
        self.set_vector("setinv_done_id", done_id)
        ready = int(random.random() < self.setinv_ready_prob)
        self.set_vector("setinv_req_ready", ready)
        if ready and int(dut.setinv_req_valid.value):
            set_index = int(dut.setinv_req_set.value)
            hosts = int(dut.setinv_req_hosts.value)
            ident = int(dut.setinv_req_id.value)
            assert ident not in self.setinv_pending and not (done and done_id == ident), \
                f"cycle {self.cycle}: INV_SET with id {ident}, which is still out"
            assert all(pending_set != set_index for pending_set, _ in self.setinv_pending.values()), \
                f"cycle {self.cycle}: second INV_SET for set {set_index}"
            assert hosts == (1 << self.hosts) - 1, f"INV_SET to hosts {hosts:#x}"
            assert set_index < self.sets
            assert self.busy_mask(set_index) == 0, \
                f"cycle {self.cycle}: INV_SET for set {set_index} with busy ways " \
                f"{self.busy_mask(set_index):#06x}"
            if self.model.lock[set_index] == self.model.MAYBE:
                self.model.note_lock(set_index)
            assert self.model.lock[set_index] == self.model.LOCKED, \
                f"INV_SET for set {set_index} in state {self.model.lock[set_index]}"
            self.setinv_log.append((self.cycle, set_index))
            self.setinv_pending[ident] = (set_index, self.cycle + random.randint(*self.setinv_delay))
            self.setinv_most_out = max(self.setinv_most_out, len(self.setinv_pending))

    def drive_elog(self):
        dut = self.dut
        ready = int(random.random() < self.elog_ready_prob)
        self.set_vector("elog_ready", ready)
        if int(dut.elog_lost.value):
            self.lost_seen += 1
        if ready and int(dut.elog_valid.value):
            assert int(dut.elog_class.value) == ELOG_FILTER_ECC
            assert int(dut.elog_source.value) == SRC_INTERNAL_CODE
            assert int(dut.elog_tag.value) == 0
            address = int(dut.elog_addr.value)
            set_index = address >> LINE_OFFSET_BITS
            assert address == set_index << LINE_OFFSET_BITS and set_index < self.sets, \
                f"error log address {address:#x} is not the DPA of a set"
            state = self.model.lock[set_index]
            assert state != self.model.UNLOCKED or self.report_count[set_index] < \
                self.model.lock_episodes[set_index], \
                f"cycle {self.cycle}: error logged for set {set_index} with no uncorrectable error"
            if state == self.model.MAYBE:
                self.model.note_lock(set_index)
            self.report_count[set_index] += 1

    def watch_writes(self):
        enables = int(self.dut.u_filter.write_en.value)
        if not enables:
            return
        rows = str(self.dut.u_filter.write_row.value)
        for bank in range(BANKS):
            if (enables >> bank) & 1:
                self.writes_seen[bits_of(rows, self.row_bits, bank) * BANKS + bank] += 1

    # FINAL CHECKS
    def pending(self):
        locked = {index: state for index, state in enumerate(self.model.lock)
                  if state != self.model.UNLOCKED}
        text = (f"in flight {sorted(self.inflight)}, queued "
                f"{[len(queue) for queue in self.port_queue]}, INV_SET {self.setinv_pending}, "
                f"lock states {locked}")
        if self.agent is not None:
            text += (f", agent live {self.agent.live}, retiring {len(self.agent.retire_queue)}, "
                     f"retrying {len(self.agent.retry_queue)}, recalls {self.agent.waiting_recall}")
        return text

    async def drain(self, limit=20000):
        await self.wait_for(lambda: self.quiet() and not self.setinv_pending
                            and (self.agent is None or self.agent.idle()), limit,
                            "passes or set invalidations still pending")
        await self.cycles(8)

    def check_ram(self, sets=None):
        geometry = self.geometry
        chosen = range(self.sets) if sets is None else sets
        for set_index in chosen:
            if self.model.lock[set_index] in (self.model.LOCKED, self.model.MAYBE):
                continue
            ways, lru, verdicts = geometry.decode_set(self.ram.read(set_index))
            expected = self.model.sets[set_index]
            for index in range(WAYS):
                flips = expected.flips[index]
                want = "ok" if not flips else ("single" if len(flips) == 1 else "double")
                assert verdicts[index] == want, \
                    f"set {set_index} way {index}: RAM word reads {verdicts[index]}, expected {want}"
                if flips:
                    continue
                model_way = expected.ways[index]
                if model_way.occupied:
                    assert (ways[index].tag, ways[index].presence, ways[index].exclusive) == \
                        (model_way.tag, model_way.presence, model_way.exclusive), \
                        f"set {set_index} way {index}: RAM holds {ways[index]}, model {model_way}"
                else:
                    assert ways[index].presence == 0 and ways[index].exclusive == 0, \
                        f"set {set_index} way {index}: RAM holds {ways[index]} for a free way"
            assert lru == expected.lru, \
                f"set {set_index}: LRU field {lru:#06x}, model {expected.lru:#06x}"

    def check_counts(self):
        wrong = [(set_index, self.model.expected_writes[set_index], self.writes_seen[set_index])
                 for set_index in range(self.sets)
                 if self.model.expected_writes[set_index] != self.writes_seen[set_index]]
        assert not wrong, f"RAM writes per set (set, expected, seen): {wrong[:8]}"
        assert self.corrections_seen == self.model.expected_corrections, \
            f"corrected-error events {self.corrections_seen}, " \
            f"expected {self.model.expected_corrections}"
        reports = [(set_index, self.model.lock_episodes[set_index], self.report_count[set_index])
                   for set_index in range(self.sets)
                   if self.model.lock_episodes[set_index] != self.report_count[set_index]]
        assert not reports, f"error log reports per set (set, locks, reports): {reports[:8]}"
        assert self.lost_seen == 0, f"{self.lost_seen} error reports lost"

    async def finish(self, ram_sets=None):
        await self.drain()
        self.check_counts()
        self.check_ram(ram_sets)
        self.dut._log.info("results by status: %s", {STATUS_NAMES[status]: count for status, count
                                                     in self.model.status_counts.items()})


# TRAFFIC AGENT

class TrafficAgent:
    """Plays the tracker around the filter: requests, retries, victim
    recalls, busy ways held until retirement, and error injection."""

    OP_SOURCES = {
        OP_RD: (SRC_HOST0, SRC_HOST1, SRC_ACCEL),
        OP_RD_SHARED: (SRC_HOST0, SRC_HOST1),
        OP_RD_EXCL: (SRC_HOST0, SRC_HOST1),
        OP_WR: (SRC_HOST0, SRC_HOST1, SRC_ACCEL),
        OP_ATOMIC: (SRC_HOST0, SRC_HOST1, SRC_ACCEL),
        OP_WR_EVICT: (SRC_HOST0, SRC_HOST1),
        OP_EVICT: (SRC_HOST0, SRC_HOST1),
        OP_INT_FLIP_INV: (SRC_INTERNAL,),
        OP_INT_PROBE: (SRC_INTERNAL,),
    }

    def __init__(self, bench, lines, weights, rate=0.5, outstanding=96, retire=(2, 60),
                 single_rate=0.0, double_rate=0.0, shared_rate=0.3, error_sets=None, burst=1,
                 retry=(0, 6)):
        self.bench = bench
        self.burst = burst
        self.retry_delay = retry
        self.retry_queue = []
        self.lines = lines
        self.ops = list(weights)
        self.weights = [weights[op] for op in self.ops]
        self.rate = rate
        self.outstanding = outstanding
        self.retire_delay = retire
        self.single_rate = single_rate
        self.double_rate = double_rate
        self.shared_rate = shared_rate
        self.error_sets = error_sets or sorted({bench.geometry.set_of(line) for line in lines})
        self.generating = True
        self.live = 0
        self.retire_queue = []
        self.waiting_recall = {}
        self.recalls_dropped = 0
        self.issued = 0

    def idle(self):
        return self.live == 0 and not self.retire_queue and not self.retry_queue

    def retry(self, request):
        self.retry_queue.append((self.bench.cycle + random.randint(*self.retry_delay), request))

    def new_request(self):
        op = random.choices(self.ops, self.weights)[0]
        source = random.choice(self.OP_SOURCES[op])
        if self.bench.hosts == 1 and source == SRC_HOST1:
            source = SRC_HOST0
        line = random.choice(self.lines)
        shared = int(source < 2 and random.random() < self.shared_rate)
        self.live += 1
        self.issued += 1
        self.bench.submit(self.bench.new_pass(source, op, line, shared))

    def step(self):
        bench = self.bench
        for _ in range(self.burst):
            if self.generating and self.live < self.outstanding and random.random() < self.rate:
                self.new_request()

        # Refused requests go back to their bank queue a little later
        due = [request for cycle, request in self.retry_queue if cycle <= bench.cycle]
        self.retry_queue = [(cycle, request) for cycle, request in self.retry_queue
                            if cycle > bench.cycle]
        for request in due:
            bench.submit(request)

        # Retirement releases busy ways
        still = []
        for due, request, set_index, way, after in self.retire_queue:
            if due <= bench.cycle:
                bench.busy_count[(set_index, way)] -= 1
                self.finish(request)
                if after is not None:
                    bench.submit(after)
            else:
                still.append((due, request, set_index, way, after))
        self.retire_queue = still

        if self.generating and (self.single_rate or self.double_rate):
            self.maybe_inject()

    def maybe_inject(self):
        bench = self.bench
        roll = random.random()
        if roll >= self.single_rate + self.double_rate:
            return
        set_index = random.choice(self.error_sets)
        model = bench.model
        if not bench.set_quiet(set_index) or model.lock[set_index] != model.UNLOCKED \
                or model.has_double(set_index) or model.has_single(set_index):
            return
        way = random.randrange(WAYS)
        bits = random.sample(range(bench.geometry.way_width), 2 if roll >= self.single_rate
                             else 1)
        for bit in bits:
            bench.inject(set_index, way, bit)

    def finish(self, request):
        self.bench.release(request)
        self.live -= 1

    def hold(self, request, set_index, way, after=None):
        self.bench.busy_count[(set_index, way)] += 1
        self.retire_queue.append((self.bench.cycle + random.randint(*self.retire_delay),
                                  request, set_index, way, after))

    def on_result(self, request, seen):
        bench = self.bench
        set_index = seen.set
        waiter = self.waiting_recall.pop(request.entry, None)
        if waiter is not None:
            # A victim recall: it keeps its way busy until it retires, then
            # the refused request tries again.
            recall_way = waiter[1]
            if seen.status == PASS_DONE:
                bench.busy_count[(set_index, recall_way)] -= 1
                self.hold(request, set_index, recall_way, after=waiter[0])
            elif seen.status == PASS_SET_ERR:
                self.waiting_recall[request.entry] = waiter
                self.retry(request)
            else:
                # The set is being invalidated, which removes the line anyway
                bench.busy_count[(set_index, recall_way)] -= 1
                self.recalls_dropped += 1
                self.finish(request)
                self.retry(waiter[0])
            return
        if seen.status == PASS_DONE:
            if seen.holds_way:
                self.hold(request, set_index, seen.way)
            else:
                self.finish(request)
        elif seen.status == PASS_VICTIM:
            recall = bench.new_pass(SRC_INTERNAL, OP_INT_EVICT, seen.victim_line)
            self.live += 1
            bench.busy_count[(set_index, seen.victim_way)] += 1
            self.waiting_recall[recall.entry] = (request, seen.victim_way)
            bench.submit(recall)
        elif seen.status == PASS_LOCKED_WB:
            self.finish(request)
        else:
            self.retry(request)


def hot_lines(geometry, sets, tags_per_set):
    lines = []
    for set_index in sets:
        for tag in random.sample(range(1, 1 << min(geometry.tag_width, 20)), tags_per_set):
            lines.append(geometry.line_of(tag, set_index))
    return lines


RANDOM_WEIGHTS = {OP_RD_SHARED: 24, OP_RD_EXCL: 14, OP_RD: 14, OP_WR: 8, OP_ATOMIC: 6,
                  OP_WR_EVICT: 8, OP_EVICT: 10, OP_INT_FLIP_INV: 3, OP_INT_PROBE: 5}


# TESTS

@cocotb.test()
async def test_init_clears_every_set(dut):
    """Sets hold random words before reset; after init every set reads empty."""
    bench = FilterBench(dut)
    await bench.start(scramble=True)
    assert bench.init_cycles <= INIT_LIMIT
    bench.check_ram()
    line = bench.geometry.line_of(5, 3)
    seen = await bench.run_line(SRC_HOST0, OP_INT_PROBE, line)
    assert seen.status == PASS_DONE and seen.held == 0
    await bench.finish()


@cocotb.test()
async def test_decision_table(dut):
    """Every operation from every requester against every holder state."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    states = {
        "none": [],
        "S0": [(SRC_HOST0, OP_RD_SHARED)],
        "S1": [(SRC_HOST1, OP_RD_SHARED)],
        "S01": [(SRC_HOST0, OP_RD_SHARED), (SRC_HOST1, OP_RD_SHARED)],
        "E0": [(SRC_HOST0, OP_RD_EXCL)],
        "E1": [(SRC_HOST1, OP_RD_EXCL)],
    }
    requests = [(source, OP_RD) for source in (SRC_HOST0, SRC_HOST1, SRC_ACCEL)]
    requests += [(source, op) for op in (OP_RD_SHARED, OP_RD_EXCL, OP_WR_EVICT, OP_EVICT)
                 for source in (SRC_HOST0, SRC_HOST1)]
    requests += [(source, op) for op in (OP_WR, OP_ATOMIC)
                 for source in (SRC_HOST0, SRC_HOST1, SRC_ACCEL)]
    requests += [(SRC_INTERNAL, op) for op in (OP_INT_EVICT, OP_INT_FLIP_INV, OP_INT_PROBE)]
    outcomes = {}
    tag = 1
    for state_name, setup in states.items():
        for source, op in requests:
            set_index = (tag * 7) % bench.sets
            line = geometry.line_of(tag, set_index)
            tag += 1
            for setup_source, setup_op in setup:
                await bench.run_line(setup_source, setup_op, line)
            seen = await bench.run_line(source, op, line)
            after = await bench.run_line(SRC_INTERNAL, OP_INT_PROBE, line)
            outcomes[(state_name, source, op)] = (seen, after)

    # Rows worked out by hand from the coherence rules
    def check(state_name, source, op, snoop, excl, grant, held_after, requester_excl=0):
        seen, after = outcomes[(state_name, source, op)]
        assert seen.status == PASS_DONE
        assert (seen.snoop_hosts, seen.snoop_excl, seen.grant, seen.requester_excl) == \
            (snoop, excl, grant, requester_excl), f"{state_name} {source} {op}: {seen}"
        assert after.held == held_after, f"{state_name} {source} {op}: probe {after}"

    check("S01", SRC_HOST1, OP_RD_EXCL, 0b01, 0b00, GRANT_E, 1)
    check("E0", SRC_HOST1, OP_RD_SHARED, 0b01, 0b01, GRANT_S, 1)
    check("E0", SRC_HOST0, OP_RD_SHARED, 0b00, 0b00, GRANT_S, 1)
    check("S0", SRC_HOST1, OP_RD_SHARED, 0b00, 0b00, GRANT_S, 1)
    check("E1", SRC_HOST0, OP_RD, 0b10, 0b10, GRANT_I, 0)
    check("S01", SRC_HOST0, OP_RD, 0b00, 0b00, GRANT_I, 1)
    check("E0", SRC_ACCEL, OP_RD, 0b01, 0b01, GRANT_I, 0)
    check("S01", SRC_HOST0, OP_WR, 0b11, 0b00, GRANT_I, 0)
    check("E1", SRC_ACCEL, OP_ATOMIC, 0b10, 0b10, GRANT_I, 0)
    check("E0", SRC_HOST0, OP_WR_EVICT, 0b00, 0b00, GRANT_I, 0, requester_excl=1)
    check("S01", SRC_HOST0, OP_WR_EVICT, 0b00, 0b00, GRANT_I, 1)
    check("E1", SRC_HOST0, OP_EVICT, 0b00, 0b00, GRANT_I, 1)
    check("S1", SRC_HOST1, OP_EVICT, 0b00, 0b00, GRANT_I, 0)
    check("S01", SRC_INTERNAL, OP_INT_EVICT, 0b11, 0b00, GRANT_I, 0)
    check("E0", SRC_INTERNAL, OP_INT_FLIP_INV, 0b01, 0b01, GRANT_I, 0)
    check("E1", SRC_INTERNAL, OP_INT_PROBE, 0b00, 0b00, GRANT_I, 1)
    check("none", SRC_HOST0, OP_RD_EXCL, 0b00, 0b00, GRANT_E, 1)
    assert outcomes[("E1", SRC_INTERNAL, OP_INT_PROBE)][0].held == 1
    assert outcomes[("none", SRC_INTERNAL, OP_INT_PROBE)][0].held == 0
    await bench.finish()


@cocotb.test()
async def test_victim_rules(dut):
    """Pseudo-LRU order, busy ways, partitions, the shared window and PassFull."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    set_index = 5 % bench.sets

    # Fill in way order, then walk the tree with hits
    lines = [geometry.line_of(0x100 + index, set_index) for index in range(24)]
    for index in range(WAYS):
        seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, lines[index])
        assert (seen.status, seen.way) == (PASS_DONE, index), f"fill: {seen}"
    for index in (3, 9, 0, 14, 7):
        await bench.run_line(SRC_HOST1, OP_RD_SHARED, lines[index])

    # Victims with more and more ways busy, down to none left
    victims = []
    for _ in range(WAYS + 1):
        seen = await bench.run_line(SRC_HOST0, OP_RD_EXCL, lines[20])
        if seen.status == PASS_FULL:
            break
        assert seen.status == PASS_VICTIM, f"{seen}"
        assert seen.victim_line == lines[seen.victim_way]
        victims.append(seen.victim_way)
        bench.busy_fixed[set_index] |= 1 << seen.victim_way
    assert seen.status == PASS_FULL, "no PassFull with every way busy"
    assert sorted(victims) == list(range(WAYS)), f"victim order {victims}"
    dut._log.info("victim order %s", victims)

    # A recall frees its way and the refused request then takes it
    bench.busy_fixed[set_index] = ALL_WAYS & ~(1 << victims[3])
    seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, lines[21])
    assert (seen.status, seen.victim_way) == (PASS_VICTIM, victims[3])
    recall = await bench.run_line(SRC_INTERNAL, OP_INT_EVICT, seen.victim_line)
    assert recall.status == PASS_DONE and recall.snoop_hosts != 0
    bench.busy_fixed[set_index] = 0
    seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, lines[21])
    assert (seen.status, seen.way) == (PASS_DONE, victims[3])

    # Partitions per host and for the shared window
    bench.set_masks(host0=0x000F, host1=0x00F0, shared=0x0F00)
    part_set = 6 % bench.sets
    part_lines = [geometry.line_of(0x200 + index, part_set) for index in range(16)]
    for index in range(6):
        seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, part_lines[index])
        assert seen.status == PASS_DONE and seen.way < 4 or seen.status == PASS_VICTIM and \
            seen.victim_way < 4, f"host 0 partition: {seen}"
    for index in range(6, 11):
        seen = await bench.run_line(SRC_HOST1, OP_RD_EXCL, part_lines[index])
        assert seen.status == PASS_DONE and 4 <= seen.way < 8 or seen.status == PASS_VICTIM \
            and 4 <= seen.victim_way < 8, f"host 1 partition: {seen}"
    for index in range(11, 16):
        seen = await bench.run_line(SRC_HOST1, OP_RD_SHARED, part_lines[index], shared=1)
        assert seen.status == PASS_DONE and 8 <= seen.way < 12 or seen.status == PASS_VICTIM \
            and 8 <= seen.victim_way < 12, f"shared partition: {seen}"
    bench.busy_fixed[part_set] = 0x0F00
    seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, geometry.line_of(0x300, part_set),
                                shared=1)
    assert seen.status == PASS_FULL, f"shared partition all busy: {seen}"
    bench.busy_fixed[part_set] = 0
    bench.set_masks(host0=0, host1=ALL_WAYS, shared=ALL_WAYS)
    seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, geometry.line_of(0x301, part_set))
    assert seen.status == PASS_FULL, f"empty partition: {seen}"
    bench.set_masks()
    await bench.finish()


@cocotb.test()
async def test_set_hazard(dut):
    """Back-to-back passes to one set see each other's writes."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    set_index = 9 % bench.sets
    other = (set_index + BANKS) % bench.sets
    line_a = geometry.line_of(0x40, set_index)
    line_b = geometry.line_of(0x41, set_index)
    sequence = [(SRC_HOST0, OP_RD_SHARED, line_a), (SRC_HOST1, OP_RD_SHARED, line_a),
                (SRC_HOST0, OP_RD_EXCL, line_a), (SRC_HOST1, OP_RD_SHARED, line_b),
                (SRC_HOST1, OP_WR, line_a), (SRC_HOST0, OP_RD_SHARED, line_a),
                (SRC_HOST0, OP_EVICT, line_b), (SRC_HOST1, OP_RD_EXCL, line_b),
                (SRC_HOST0, OP_RD_EXCL, line_b), (SRC_INTERNAL, OP_INT_PROBE, line_a),
                (SRC_HOST1, OP_WR_EVICT, line_b), (SRC_HOST0, OP_WR_EVICT, line_b)]
    requests = []
    for round_index in range(4):
        for source, op, line in sequence:
            request = bench.new_pass(source, op, line)
            requests.append(request)
            bench.submit(request)
            if other != set_index and round_index % 2:
                filler = bench.new_pass(SRC_HOST0, OP_RD_SHARED,
                                        geometry.line_of(0x80 + len(requests), other))
                requests.append(filler)
                bench.submit(filler)
    await bench.wait_for(lambda: all(request.entry in bench.finished for request in requests),
                         5000, "back-to-back passes did not finish")
    for request in requests:
        bench.finished.pop(request.entry)
        bench.release(request)
    gaps = [later - earlier for earlier, later in zip(bench.result_cycles, bench.result_cycles[1:])]
    dut._log.info("result latency histogram %s, smallest gap between results %d",
                  dict(bench.latency), min(gaps))
    await bench.finish()


@cocotb.test()
async def test_skipped_writes(dut):
    """A pass that changes nothing leaves its bank alone."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    set_index = 12 % bench.sets
    held = geometry.line_of(0x55, set_index)
    missing = geometry.line_of(0x56, set_index)

    async def writes_of(source, op, line):
        before = bench.writes_seen[set_index]
        await bench.run_line(source, op, line)
        await bench.cycles(2)
        return bench.writes_seen[set_index] - before

    assert await writes_of(SRC_HOST0, OP_RD_SHARED, held) == 1
    # Same holder, same state, way already the most recent
    assert await writes_of(SRC_HOST0, OP_RD_SHARED, held) == 0
    assert await writes_of(SRC_HOST1, OP_RD, held) == 0
    assert await writes_of(SRC_ACCEL, OP_RD, missing) == 0
    assert await writes_of(SRC_HOST0, OP_WR, missing) == 0
    assert await writes_of(SRC_INTERNAL, OP_INT_PROBE, held) == 0
    assert await writes_of(SRC_HOST1, OP_EVICT, held) == 0
    assert await writes_of(SRC_HOST0, OP_RD_SHARED, missing) == 1
    # The touch of the other way moved the tree, so this hit writes again
    assert await writes_of(SRC_HOST0, OP_RD_SHARED, held) == 1
    assert await writes_of(SRC_HOST0, OP_EVICT, held) == 1
    await bench.finish()


@cocotb.test()
async def test_single_bit_errors(dut):
    """Single flips in data and check bits are corrected, written back and counted."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    sets = [index % bench.sets for index in range(BANKS * 3)]
    lines = {}
    for set_index in sets:
        for way in range(4):
            line = geometry.line_of(0x500 + way, set_index)
            lines.setdefault(set_index, []).append(line)
            await bench.run_line(random.choice((SRC_HOST0, SRC_HOST1)), OP_RD_SHARED, line)
    bit_choices = list(range(geometry.way_width))
    for round_index in range(6):
        for set_index in sets:
            bench.inject(set_index, random.randrange(WAYS), random.choice(bit_choices))
        # A tag flip must not hide the line: look it up after the flip
        requests = [bench.new_pass(SRC_INTERNAL, OP_INT_PROBE, random.choice(lines[set_index]))
                    for set_index in sets]
        for request in requests:
            bench.submit(request)
        await bench.wait_for(lambda: all(r.entry in bench.finished for r in requests), 500,
                             "probes did not finish")
        for request in requests:
            seen = bench.finished.pop(request.entry)
            assert seen.held == 1, f"line lost after a single flip: {request} {seen}"
            bench.release(request)
        await bench.cycles(20)
        bench.check_ram(sets)
    assert bench.model.expected_corrections == len(sets) * 6
    await bench.finish()


async def invalidation_sequence(bench, set_index):
    """Run one set invalidation with a grant in flight on the set."""
    geometry = bench.geometry
    granted = geometry.line_of(0x700, set_index)
    seen = await bench.run_line(SRC_HOST0, OP_RD_EXCL, granted)
    assert seen.holds_way
    bench.busy_fixed[set_index] = 1 << seen.way
    await bench.run_line(SRC_HOST1, OP_RD_SHARED, geometry.line_of(0x701, set_index))
    bench.inject(set_index, (seen.way + 5) % WAYS, 1)
    bench.inject(set_index, (seen.way + 5) % WAYS, geometry.way_width - 2)
    reports_before = bench.report_count[set_index]
    requests_before = len(bench.setinv_log)
    bench.setinv_hold = True

    seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x702, set_index))
    assert seen.status == PASS_SET_ERR, f"{seen}"
    await bench.wait_for(lambda: bench.report_count[set_index] == reports_before + 1, 50,
                         "uncorrectable set not logged")
    for source, op in ((SRC_HOST0, OP_RD_SHARED), (SRC_HOST1, OP_WR_EVICT),
                       (SRC_HOST0, OP_EVICT), (SRC_INTERNAL, OP_INT_PROBE)):
        seen = await bench.run_line(source, op, granted)
        want = PASS_LOCKED_WB if op in (OP_WR_EVICT, OP_EVICT) else PASS_LOCKED
        assert seen.status == want, f"locked set: {seen}"

    # No INV_SET while the grant still holds its way
    await bench.cycles(300)
    assert len(bench.setinv_log) == requests_before, "INV_SET sent while a way is busy"
    assert bench.poll_sets[set_index] > 0, "busy ways of the locked set never asked for"
    bench.busy_fixed[set_index] = 0
    await bench.wait_for(lambda: len(bench.setinv_log) > requests_before, 200,
                         "INV_SET not sent after the busy ways cleared")
    assert bench.setinv_log[-1][1] == set_index

    # Still locked until done
    await bench.cycles(40)
    seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, granted)
    assert seen.status == PASS_LOCKED
    bench.setinv_hold = False
    await bench.wait_for(lambda: not bench.setinv_pending, 200, "done not given")
    await bench.cycles(6)
    seen = await bench.run_line(SRC_INTERNAL, OP_INT_PROBE, granted)
    assert (seen.status, seen.held) == (PASS_DONE, 0), f"set not emptied: {seen}"
    seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, granted)
    assert (seen.status, seen.way) == (PASS_DONE, 0), f"after the clear: {seen}"
    bench.check_ram([set_index])


@cocotb.test()
async def test_set_invalidation(dut):
    """Double flip: PassSetErr, log, lock, wait for busy ways, INV_SET, clear, unlock."""
    bench = FilterBench(dut)
    await bench.start()
    bench.setinv_delay = (1, 1)
    await invalidation_sequence(bench, 17 % bench.sets)

    # Again with both lanes kept busy by traffic to other sets, so the busy
    # poll has to make room for itself.
    locked_set = 22 % bench.sets
    geometry = bench.geometry
    pools = {bank: [geometry.line_of(tag, set_index) for set_index in range(bank, bench.sets, BANKS)
                    for tag in range(0xA00, 0xA08)]
             for bank in range(BANKS) if bank != locked_set % BANKS}
    agent = TrafficAgent(bench, [], {OP_RD_SHARED: 1}, outstanding=200, retire=(1, 4))

    def top_up():
        for bank, pool in pools.items():
            while len(bench.port_queue[bank]) < 2 and agent.live < agent.outstanding:
                agent.live += 1
                bench.submit(bench.new_pass(random.choice((SRC_HOST0, SRC_HOST1)),
                                            random.choice((OP_RD_SHARED, OP_RD_EXCL)),
                                            random.choice(pool)))

    agent.new_request = top_up
    bench.agent = agent
    original = agent.on_result

    def on_result(request, seen):
        if geometry.set_of(request.line) == locked_set:
            bench.finished[request.entry] = seen
        else:
            original(request, seen)

    agent.on_result = on_result
    await bench.cycles(50)
    before = Counter(bench.query_cycles)
    await invalidation_sequence(bench, locked_set)
    during = bench.query_cycles - before
    share = sum(count for valid, count in during.items() if valid & 2) / sum(during.values())
    dut._log.info("lane 1 asked for busy ways in %.2f of the cycles", share)
    assert share > 0.8, "background traffic did not keep the poll lane busy"
    agent.generating = False
    await bench.finish()


@cocotb.test()
async def test_lock_table_full(dut):
    """A fifth uncorrectable set waits for a free lock entry."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    sets = [(index * 3 + 1) % bench.sets for index in range(5)]
    for set_index in sets:
        seen = await bench.run_line(SRC_HOST0, OP_RD_SHARED, geometry.line_of(0x900, set_index))
        bench.busy_fixed[set_index] = 1 << seen.way
        bench.inject(set_index, 7, 0)
        bench.inject(set_index, 7, 3)
    for set_index in sets[:4]:
        seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x901, set_index))
        assert seen.status == PASS_SET_ERR
    await bench.cycles(10)
    assert all(bench.report_count[set_index] == 1 for set_index in sets[:4])

    for _ in range(3):
        seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x901, sets[4]))
        assert seen.status == PASS_SET_ERR, f"fifth set: {seen}"
        await bench.cycles(10)
    assert bench.report_count[sets[4]] == 0, "fifth set logged while the table is full"
    assert not bench.setinv_log

    bench.busy_fixed[sets[1]] = 0
    await bench.wait_for(lambda: bench.setinv_log, 200, "first INV_SET missing")
    await bench.wait_for(lambda: not bench.setinv_pending, 200, "done not given")
    await bench.cycles(6)
    for _ in range(10):
        seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x901, sets[4]))
        if seen.status == PASS_LOCKED:
            break
        assert seen.status == PASS_SET_ERR
    assert seen.status == PASS_LOCKED, "fifth set never locked"
    assert bench.report_count[sets[4]] == 1
    for set_index in sets:
        bench.busy_fixed[set_index] = 0
    await bench.wait_for(lambda: len(bench.setinv_log) == 5 and not bench.setinv_pending,
                         2000, "set invalidations did not all run")
    await bench.finish()


@cocotb.test()
async def test_set_invalidations_side_by_side(dut):
    """Four locked sets have their INV_SETs out at once, and a fifth
    uncorrectable set locks only when one of them is done."""
    bench = FilterBench(dut)
    await bench.start()
    bench.setinv_delay = (SIDE_BY_SIDE_DONE, SIDE_BY_SIDE_DONE)
    geometry = bench.geometry
    sets = [(index * 5 + 2) % bench.sets for index in range(LOCK_ENTRIES + 1)]
    for set_index in sets:
        await bench.run_line(SRC_HOST0, OP_RD_SHARED, geometry.line_of(0x980, set_index))
        bench.inject(set_index, 3, 0)
        bench.inject(set_index, 3, 2)
    for set_index in sets[:LOCK_ENTRIES]:
        seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x981, set_index))
        assert seen.status == PASS_SET_ERR, f"set {set_index}: {seen}"
    await bench.wait_for(lambda: len(bench.setinv_log) == LOCK_ENTRIES, 200,
                         f"{LOCK_ENTRIES} INV_SETs not sent")
    assert not bench.setinv_done_log, "a done came back before the INV_SETs were all out"
    assert bench.setinv_most_out == LOCK_ENTRIES, \
        f"at most {bench.setinv_most_out} INV_SETs out at once, expected {LOCK_ENTRIES}"
    assert sorted(set_index for _, set_index in bench.setinv_log) == sorted(sets[:LOCK_ENTRIES])

    # The fifth set waits for a free lock entry
    seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x981, sets[-1]))
    assert seen.status == PASS_SET_ERR, f"fifth set: {seen}"
    assert bench.report_count[sets[-1]] == 0, "fifth set logged while the table is full"
    await bench.wait_for(lambda: bench.setinv_done_log, 2 * SIDE_BY_SIDE_DONE, "no done given")
    first_done = bench.setinv_done_log[0][0]
    for _ in range(20):
        seen = await bench.run_line(SRC_HOST1, OP_RD, geometry.line_of(0x981, sets[-1]))
        if seen.status == PASS_LOCKED:
            break
        assert seen.status == PASS_SET_ERR, f"fifth set: {seen}"
        await bench.cycles(4)
    assert seen.status == PASS_LOCKED, "fifth set never locked"
    await bench.wait_for(lambda: len(bench.setinv_log) == LOCK_ENTRIES + 1, 200,
                         "INV_SET of the fifth set not sent")
    assert bench.setinv_log[-1] == (bench.setinv_log[-1][0], sets[-1])
    assert bench.setinv_log[-1][0] > first_done, "fifth INV_SET sent before a lock entry was free"
    await bench.finish()


async def random_mix(dut, cycles, hot_set_count, tags_per_set, single_rate, double_rate):
    bench = FilterBench(dut)
    await bench.start()
    bench.setinv_ready_prob = 0.7
    bench.elog_ready_prob = 0.8
    geometry = bench.geometry
    masks = random.choice([(ALL_WAYS, ALL_WAYS, ALL_WAYS), (0x00FF, 0xFF00, ALL_WAYS),
                           (0x0FFF, 0xFFF0, 0x3C3C), (0x7777, 0x8888, 0xF00F),
                           (0x0003, 0x0030, 0x0300)])
    bench.set_masks(*masks)
    hot_sets = random.sample(range(bench.sets), min(hot_set_count, bench.sets))
    lines = hot_lines(geometry, hot_sets, tags_per_set)
    agent = TrafficAgent(bench, lines, RANDOM_WEIGHTS, rate=0.9, outstanding=150,
                         single_rate=single_rate, double_rate=double_rate)
    bench.agent = agent
    await bench.cycles(cycles)
    agent.generating = False
    await bench.finish(ram_sets=hot_sets)
    counts = bench.model.status_counts
    dut._log.info("%d requests, masks %s, %d recalls dropped at a locked set, %d INV_SET",
                  agent.issued, [hex(mask) for mask in masks], agent.recalls_dropped,
                  len(bench.setinv_log))
    for status in (PASS_DONE, PASS_VICTIM, PASS_SET_ERR, PASS_LOCKED):
        assert counts[status] > 0, f"random mix never produced {STATUS_NAMES[status]}"
    assert bench.model.expected_corrections > 0


@cocotb.test()
async def test_random_mix(dut):
    """Random operations on a few crowded sets with injected errors."""
    await random_mix(dut, cycles=8000, hot_set_count=24, tags_per_set=28,
                     single_rate=0.01, double_rate=0.002)


@cocotb.test()
async def test_throughput(dut):
    """All eight ports loaded with passes to random sets, half of them writing."""
    bench = FilterBench(dut)
    await bench.start()
    geometry = bench.geometry
    lines = [random.getrandbits(LINE_W) for _ in range(20000)]
    agent = TrafficAgent(bench, lines, {OP_RD_SHARED: 1, OP_RD: 1}, rate=1.0,
                         outstanding=200, retire=(4, 30), shared_rate=0.0)
    bench.agent = agent

    def top_up():
        for bank in range(BANKS):
            while len(bench.port_queue[bank]) < 2 and agent.live < agent.outstanding:
                line = geometry.line_of(random.getrandbits(geometry.tag_width),
                                        random.randrange(bench.sets // BANKS) * BANKS + bank)
                op = random.choice((OP_RD_SHARED, OP_RD))
                agent.live += 1
                bench.submit(bench.new_pass(random.choice((SRC_HOST0, SRC_HOST1)), op, line))

    agent.new_request = top_up
    await bench.cycles(300)
    window = 4000
    start_results = len(bench.result_cycles)
    start_writes = sum(bench.writes_seen.values())
    await bench.cycles(window)
    results = len(bench.result_cycles) - start_results
    writes = sum(bench.writes_seen.values()) - start_writes
    agent.generating = False
    rate = results / window
    dut._log.info("%.3f passes a cycle over %d cycles, %.2f of them writing, latency %s",
                  rate, window, writes / max(results, 1), dict(bench.latency))
    await bench.finish(ram_sets=[])
    assert 0.4 <= writes / results <= 0.6, f"write share {writes / results:.2f}"
    assert rate >= 1.9, f"throughput {rate:.3f} passes a cycle"
