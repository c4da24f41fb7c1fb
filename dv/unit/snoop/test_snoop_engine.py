import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from snoop_model import (ELOG_SNOOP_TIMEOUT, INV, INV_SET, REQUEST_QUEUE_DEPTH, RSP_I,
                         RSP_I_DIRTY, SET_INV_LIVE, TIMEOUT_LATENESS, ModelError, SnoopModel,
                         Window, host_address)

ENTRIES = 256
LINE_BITS = 34
LINE_DATA_BITS = 512
STAMP_BITS = 25
MAX_CYCLES_DRAIN = 20000
SIDE_BY_SIDE_MARGIN = 32  # issue and egress of four INV_SETs
TAGLESS_ACCEPT_MARGIN = 8  # turns lost in the request queues and the done register
FILTER_RESULT_PORTS = 2
GRANT_S = 1
GRANT_E = 2


class Knobs:
    """Traffic, host and backpressure settings of one test phase."""

    def __init__(self, **settings):
        self.request_prob = 0.3
        self.two_host_prob = 0.5
        self.excl_prob = 0.5          # the request names an exclusive holder
        self.modified_prob = 0.6      # an exclusive holder has the line modified
        self.land_prob = 0.9
        self.poison_prob = 0.2
        self.answer_delay = (2, 60)
        self.silent_prob = 0.0
        self.late_prob = 0.5          # of silent snoops, answered after the timeout
        self.late_delay = (20, 200)   # past the timeout and its lateness
        self.ingress_hold = (0, 0)    # cycles ingress holds a response behind writebacks
        self.bad_prob = 0.0           # a malformed response ahead of the answer
        self.unknown_prob = 0.0       # per cycle, a response with a tag no snoop holds
        self.setinv_prob = 0.0
        self.bisnp_ready_prob = 0.8
        self.sent_delay = (1, 4)
        self.grant_delay = (0, 6)
        self.lbuf_ready_prob = 0.8
        self.elog_ready_prob = 1.0
        self.probe_prob = 0.5
        self.grant_prob = 0.0         # per cycle, a filter result for a quarantined line
        self.host_masks = None        # masks to draw from instead of the default mix
        self.queue_limit = None       # offer only while fewer requests of the set wait
        for name, value in settings.items():
            if not hasattr(self, name):
                raise AttributeError(name)
            setattr(self, name, value)


class Plan:
    """One BIRsp the host will send."""

    def __init__(self, due, tag, state, data=0, poison=0, target=None, purpose="answer"):
        self.due = due
        self.tag = tag
        self.state = state
        self.data = data
        self.poison = poison
        self.target = target
        self.purpose = purpose


class Offer:
    def __init__(self, entry, hosts, excl, land, line):
        self.entry = entry
        self.hosts = hosts
        self.excl = excl
        self.land = land
        self.line = line


class SnoopBench:
    """Plays tracker, filter, egress, both hosts, line buffer and error log around the engine."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.hosts = int(dut.build_hosts.value) if dut.build_hosts.value.is_resolvable else 2
        try:
            self.filter_sets = int(dut.FILTER_SETS.value)
        except (AttributeError, TypeError, ValueError):
            self.filter_sets = 4096
        self.model = SnoopModel(self.hosts, self.filter_sets)
        self.knobs = Knobs()
        self.cycle = 0
        self.errors = []
        self.generate = False
        self.hold_answers = False
        self.check_refusals = True
        self.scripted = []
        self.scripted_setinv = []
        self.offer = None
        self.setinv_offer = None
        self.egress = [[] for _ in range(2)]        # (due cycle, tag) of snoops taken
        self.last_sent_due = [0, 0]
        self.plans = [[] for _ in range(2)]
        self.presented = [None, None]
        self.taken_responses = []
        self.host_sent = [None, None]       # taken on the host port this cycle
        self.arriving = [None, None]        # reported to the engine this cycle
        self.arrived_last = []
        self.ingress = [[], []]
        self.grant_due = None
        self.probe = None
        self.probe_queue = []
        self.probe_results = []
        self.grant_queue = []       # (source, line, grant state) of filter results to drive
        self.reserved_entries = set()
        self.lines = []
        self.plan_override = None
        self.rsp_classes = []
        self.counts = {"sent": 0, "sent_events": 0, "timeout_events": 0, "lost": 0,
                       "done": 0, "setinv_done": 0, "landed": 0, "probes": 0, "refused": 0}
        self.timeout_event_cycles = []
        self.setinv_spans = []      # (id, accept cycle, done cycle) of finished set invalidations
        self.done_spans = []        # (hosts, line, accept cycle, done cycle) of finished requests
        self.sent_per_host = [0, 0]
        self.sent_cycles = {}
        self.trace = bool(os.environ.get("SNOOP_TRACE"))

    # CHECKS
    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.log.error("cycle %d: %s", self.cycle, message)
        assert len(self.errors) < 20, "too many errors"

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    def guarded(self, action, *arguments):
        try:
            return action(*arguments)
        except ModelError as error:
            self.fail(str(error))
            return None

    # CONFIGURATION
    def configure(self, windows=None, timeout=8192, quarantine=16, contained=(0, 0)):
        dut = self.dut
        model = self.model
        if windows is None:
            windows = self.default_windows()
        model.windows = [Window(**vars(window)) for window in windows]
        model.timeout = timeout
        model.quarantine = quarantine
        valid = host_base = size = dpa_base = 0
        for index, window in enumerate(windows):
            valid |= int(window.valid) << index
            host_base |= window.host_base << (32 * index)
            size |= window.size << (20 * index)
            dpa_base |= window.dpa_base << (20 * index)
        dut.win_valid.value = valid
        dut.win_host_base.value = host_base
        dut.win_size.value = size
        dut.win_dpa_base.value = dpa_base
        dut.timeout_cycles.value = timeout
        dut.quarantine_bound.value = quarantine
        self.set_contained(contained)

    def set_contained(self, contained):
        value = 0
        for host in range(self.hosts):
            value |= int(bool(contained[host])) << host
            self.model.set_contained(host, bool(contained[host]))
        self.dut.contained.value = value

    def default_windows(self):
        if self.hosts == 1:
            return [Window(True, 0x0100, 64, 0x000), Window(), Window()]
        # The shared window overlaps the upper half of host 0's private window.
        return [Window(True, 0x0200, 32, 0x000), Window(True, 0x0300, 32, 0x040),
                Window(True, 0x0400, 32, 0x010)]

    def pick_line(self, host_mask):
        """A line every target host can reach, not snooped by another request."""
        busy = {request.line for request in self.model.requests.values()}
        if self.offer is not None:
            busy.add(self.offer.line)
        for _ in range(200):
            if self.lines:
                line = random.choice(self.lines)
            else:
                line = random.randrange(0, 0x80 << 14)
            if line in busy:
                continue
            if all(host_address(self.model.windows, self.hosts, host, line) is not None
                   for host in range(self.hosts) if host_mask >> host & 1):
                return line
        return None

    # START
    async def start(self, **configuration):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.drive_idle()
        self.configure(**configuration)
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.check(int(dut.req_ready.value) == 1, "request not ready after reset")
        self.check(int(dut.bisnp0_valid.value) == 0, "BISnp valid after reset")
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.run())

    def drive_idle(self):
        dut = self.dut
        for name in ("req_valid", "req_entry", "req_hosts", "req_excl", "req_land", "req_line",
                     "land_ready", "wb_check_valid", "wb_check_host", "wb_check_line",
                     "setinv_valid", "setinv_id", "setinv_set", "setinv_hosts", "lbuf_ready", "elog_ready",
                     "result_valid", "result_grant", "result_source", "result_line"):
            getattr(dut, name).value = 0
        for host in range(2):
            for name in ("bisnp{}_ready", "bisnp{}_sent", "birsp{}_valid", "birsp{}_tag",
                         "birsp{}_state", "birsp{}_data", "birsp{}_poison", "birsp{}_arrived",
                         "birsp{}_arrived_tag"):
                getattr(dut, name.format(host)).value = 0

    # STIMULUS
    def free_entry(self):
        taken = set(self.model.requests) | self.reserved_entries
        if self.offer is not None:
            taken.add(self.offer.entry)
        free = [entry for entry in range(ENTRIES) if entry not in taken]
        return random.choice(free) if free else None

    def make_offer(self, hosts=None, excl=None, land=None, line=None):
        knobs = self.knobs
        if hosts is None and knobs.host_masks:
            hosts = random.choice(knobs.host_masks)
        if hosts is None:
            if self.hosts == 2 and random.random() < knobs.two_host_prob:
                hosts = 3
            else:
                hosts = 1 << random.randrange(self.hosts)
        if excl is None:
            excl = 0
            if random.random() < knobs.excl_prob:
                excl = 1 << random.choice([host for host in range(2) if hosts >> host & 1])
        if land is None:
            land = random.random() < knobs.land_prob
        if line is None:
            line = self.pick_line(hosts)
            if line is None:
                return None
        entry = self.free_entry()
        if entry is None:
            return None
        return Offer(entry, hosts, excl, int(land), line)

    def script(self, **fields):
        self.scripted.append(fields)

    def script_setinv(self, set_index, hosts=None):
        self.scripted_setinv.append((set_index, hosts if hosts is not None
                                     else (1 << self.hosts) - 1))

    def plan_answer(self, target):
        """Host behaviour for a snoop just sent, from the host obligations."""
        knobs = self.knobs
        model = self.model
        now = self.cycle
        plans = []
        if self.plan_override is not None:
            chosen = self.plan_override(target)
            if chosen is not None:
                return chosen
        state = RSP_I
        data = 0
        poison = 0
        if target.kind == INV and target.owner.excl >> target.host & 1 \
                and random.random() < knobs.modified_prob:
            state = RSP_I_DIRTY
            data = random.getrandbits(LINE_DATA_BITS)
            poison = int(random.random() < knobs.poison_prob)
        if random.random() < knobs.silent_prob:
            if random.random() < knobs.late_prob:
                due = now + model.timeout + TIMEOUT_LATENESS + random.randint(*knobs.late_delay)
                plans.append(Plan(due, target.tag, state, data, poison, target, "late"))
            return plans
        low, high = knobs.answer_delay
        due = now + random.randint(low, high)
        if model.timeout < 1000:
            due = min(due, now + model.timeout // 2)
        if random.random() < knobs.bad_prob:
            bad_state = random.choice([2, 3, RSP_I_DIRTY])
            if bad_state == RSP_I_DIRTY and target.kind == INV \
                    and target.owner.excl >> target.host & 1:
                bad_state = 2
            plans.append(Plan(now + 1, target.tag, bad_state,
                              random.getrandbits(LINE_DATA_BITS), 0, target, "bad"))
            due = max(due, now + 2)
        plans.append(Plan(due, target.tag, state, data, poison, target, "answer"))
        return plans

    def add_unknown(self):
        host = random.randrange(self.hosts)
        tags = self.model.tags[host]
        for _ in range(20):
            tag = random.randrange(256)
            if tag not in tags.busy and tag not in tags.quarantined:
                self.plans[host].append(Plan(self.cycle, tag, random.choice([0, 1, 2, 3]),
                                             random.getrandbits(LINE_DATA_BITS), 0, None,
                                             "unknown"))
                return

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

        # tracker requests
        if self.offer is None:
            if self.scripted:
                self.offer = self.make_offer(**self.scripted.pop(0))
            elif self.generate and random.random() < knobs.request_prob:
                self.offer = self.make_offer()
                if self.offer is not None and knobs.queue_limit is not None \
                        and self.model.waiting(self.offer.hosts) >= knobs.queue_limit:
                    self.offer = None
        offer = self.offer
        dut.req_valid.value = int(offer is not None)
        if offer is not None:
            dut.req_entry.value = offer.entry
            dut.req_hosts.value = offer.hosts
            dut.req_excl.value = offer.excl
            dut.req_land.value = offer.land
            dut.req_line.value = offer.line

        # filter set invalidations
        free_ids = self.model.free_setinv_ids()
        if self.setinv_offer is None and free_ids:
            live_sets = {setinv.set_index for setinv in self.model.setinvs.values()}
            offer = None
            if self.scripted_setinv:
                offer = self.scripted_setinv[0]
            elif self.generate and random.random() < knobs.setinv_prob:
                offer = (random.randrange(self.filter_sets), (1 << self.hosts) - 1)
            # The filter locks a set once, so a set has one invalidation live
            if offer is not None and (offer[0] & (self.filter_sets - 1)) not in live_sets:
                if self.scripted_setinv:
                    self.scripted_setinv.pop(0)
                self.setinv_offer = (random.choice(free_ids), *offer)
        dut.setinv_valid.value = int(self.setinv_offer is not None)
        if self.setinv_offer is not None:
            dut.setinv_id.value = self.setinv_offer[0]
            dut.setinv_set.value = self.setinv_offer[1]
            dut.setinv_hosts.value = self.setinv_offer[2]

        # egress of each host
        for host in range(self.hosts):
            getattr(dut, f"bisnp{host}_ready").value = int(random.random() < knobs.bisnp_ready_prob)
            sent = bool(self.egress[host]) and self.egress[host][0][0] <= now
            getattr(dut, f"bisnp{host}_sent").value = int(sent)

        # host ports and ingress, which reports each response taken on the port
        # in the next cycle and may hold it back behind writebacks
        if self.generate and random.random() < knobs.unknown_prob:
            self.add_unknown()
        for host in range(self.hosts):
            arriving = self.host_sent[host]
            self.host_sent[host] = None
            self.arriving[host] = arriving
            getattr(dut, f"birsp{host}_arrived").value = int(arriving is not None)
            if arriving is not None:
                getattr(dut, f"birsp{host}_arrived_tag").value = arriving.tag
            due = [plan for plan in self.plans[host] if plan.due <= now]
            if due and not self.hold_answers:
                plan = min(due, key=lambda item: item.due)
                self.plans[host].remove(plan)
                plan.release = now + 1 + random.randint(*knobs.ingress_hold)
                self.host_sent[host] = plan
                self.ingress[host].append(plan)
            if self.presented[host] is None and self.ingress[host] and \
                    self.ingress[host][0].release <= now:
                self.presented[host] = self.ingress[host].pop(0)
            plan = self.presented[host]
            getattr(dut, f"birsp{host}_valid").value = int(plan is not None)
            if plan is not None:
                getattr(dut, f"birsp{host}_tag").value = plan.tag
                getattr(dut, f"birsp{host}_state").value = plan.state
                getattr(dut, f"birsp{host}_data").value = plan.data
                getattr(dut, f"birsp{host}_poison").value = plan.poison

        # landing grants and line buffer
        if self.grant_due is not None:
            dut.land_ready.value = int(now >= self.grant_due)
        elif knobs.grant_delay[0] == 0:
            dut.land_ready.value = int(random.random() < 0.5)
        else:
            dut.land_ready.value = 0
        dut.lbuf_ready.value = int(random.random() < knobs.lbuf_ready_prob)
        dut.elog_ready.value = int(random.random() < knobs.elog_ready_prob)

        # filter results, of which an exclusive grant ends the host's quarantine
        # match for the line
        if self.generate and random.random() < knobs.grant_prob:
            host = random.randrange(self.hosts)
            held = list(self.model.tags[host].quarantined.values())
            if held:
                item = random.choice(held)
                line = item.line
                if item.kind == INV_SET:
                    line |= random.randrange(1 << 10) * self.filter_sets
                source = host if random.random() < 0.8 else 1 - host
                state = GRANT_E if random.random() < 0.8 else GRANT_S
                self.grant_queue.append((source, line, state))
        valid = grant = source = line = 0
        for port in range(FILTER_RESULT_PORTS):
            if not self.grant_queue:
                break
            result_source, result_line, result_grant = self.grant_queue.pop(0)
            valid |= 1 << port
            grant |= result_grant << (2 * port)
            source |= result_source << (2 * port)
            line |= result_line << (LINE_BITS * port)
            if result_grant == GRANT_E and result_source < self.hosts:
                self.model.exclusive_grant(now, result_source, result_line)
        dut.result_valid.value = valid
        dut.result_grant.value = grant
        dut.result_source.value = source
        dut.result_line.value = line

        # writeback checks
        self.probe = None
        if self.probe_queue:
            host, line = self.probe_queue.pop(0)
            self.probe = (host, line)
            dut.wb_check_valid.value = 1
            dut.wb_check_host.value = 1 << host
            dut.wb_check_line.value = line
        elif random.random() < knobs.probe_prob:
            host = random.randrange(self.hosts)
            candidates = [request.line for request in self.model.requests.values()]
            candidates += [held.line for held in self.model.tags[host].quarantined.values()
                           if held.kind == INV]
            candidates += self.lines[:8]
            for setinv in self.model.setinvs.values():
                candidates.append(setinv.set_index | (random.randrange(1 << 10) * self.filter_sets))
            for held in self.model.tags[host].quarantined.values():
                if held.kind == INV_SET:
                    candidates.append(held.line | (random.randrange(1 << 10) * self.filter_sets))
            line = random.choice(candidates) if candidates else random.randrange(1 << 20)
            if random.random() < 0.2:
                line ^= 1 << random.randrange(LINE_BITS)
            self.probe = (host, line)
            dut.wb_check_valid.value = 1
            dut.wb_check_host.value = 1 << host
            dut.wb_check_line.value = line
        else:
            dut.wb_check_valid.value = 0

    def sample(self):
        dut = self.dut
        model = self.model
        now = self.cycle

        # error log, timeouts first
        if int(dut.elog_lost.value):
            self.counts["lost"] += 1
        if int(dut.elog_valid.value) and int(dut.elog_ready.value):
            entry = (int(dut.elog_class.value), int(dut.elog_source.value),
                     int(dut.elog_tag.value))
            if self.trace:
                self.log.info("cycle %d: log %s", now, entry)
            self.check(int(dut.elog_addr.value) == 0, "error log address of a snoop error not 0")
            if entry[0] == ELOG_SNOOP_TIMEOUT:
                self.guarded(model.timeout_logged, now, entry[1], entry[2])
            elif entry in model.expected_logs:
                model.expected_logs.remove(entry)
            else:
                self.fail(f"unexpected error log {entry}")

        # Arrivals reported last cycle. The engine registers them, so a timeout
        # taken in the cycle after an arrival still goes first.
        for cycle, host, tag in self.arrived_last:
            self.guarded(model.arrived, cycle, host, tag)
        self.arrived_last = [(now, host, self.arriving[host].tag) for host in range(self.hosts)
                             if self.arriving[host] is not None]

        # Responses taken last cycle. A timeout taken in the cycle of a
        # response is reported now and goes first.
        for cycle, host, plan in self.taken_responses:
            result = self.guarded(model.response, cycle, host, plan.tag, plan.state, plan.data,
                                  plan.poison)
            if self.trace:
                self.log.info("cycle %d: host %d response tag %d state %d due %d %s -> %s",
                              cycle, host, plan.tag, plan.state, plan.due, plan.purpose, result)
            self.rsp_classes.append((plan.purpose, result))
        self.taken_responses = []

        # writeback check, against the state before this cycle's handshakes and after
        # the timeouts reported in it
        if self.probe is not None:
            host, line = self.probe
            live, quarantined, certain = model.writeback_check(now, host, line)
            seen = (int(dut.wb_check_live.value), int(dut.wb_check_quarantined.value))
            self.probe_results.append((host, line, seen, (int(live), int(quarantined)), certain))
            if certain:
                self.counts["probes"] += 1
                self.check(seen == (int(live), int(quarantined)),
                           f"writeback check host {host} line {line:#x}: (live, quarantined) "
                           f"= {seen}, expected {(int(live), int(quarantined))}")
        elif int(dut.wb_check_live.value) or int(dut.wb_check_quarantined.value):
            self.fail("writeback check answered without a check")

        # completions
        if int(dut.done_valid.value):
            self.counts["done"] += 1
            entry = int(dut.done_entry.value)
            request = self.guarded(model.done, now, entry, int(dut.done_dirty.value),
                                   int(dut.done_poison.value), int(dut.done_timed_out.value))
            if request is not None:
                self.done_spans.append((request.hosts, request.line, request.accept_cycle, now))
        if int(dut.setinv_done_valid.value):
            self.counts["setinv_done"] += 1
            ident = int(dut.setinv_done_id.value)
            setinv = model.setinvs.get(ident)
            if setinv is not None:
                self.setinv_spans.append((ident, setinv.accept_cycle, now))
            self.guarded(model.setinv_done, now, ident, int(dut.setinv_done_timed_out.value))

        # dirty landings
        landing = int(dut.land_valid.value)
        writing = int(dut.lbuf_valid.value)
        if landing or writing:
            for host in range(self.hosts):
                self.check(int(getattr(dut, f"birsp{host}_ready").value) == 0,
                           f"BIRsp from host {host} taken while a landing waits")
        if writing and int(dut.lbuf_ready.value):
            self.counts["landed"] += 1
            self.guarded(model.line_written, now, int(dut.lbuf_entry.value),
                         int(dut.lbuf_data.value))
        if landing:
            entry = int(dut.land_entry.value)
            if int(dut.land_ready.value):
                self.guarded(model.landing_granted, entry)
                self.grant_due = None
            else:
                self.guarded(model.landing_asked, entry)
                if self.grant_due is None:
                    self.grant_due = now + random.randint(*self.knobs.grant_delay)

        # snoops into egress and sent reports
        for host in range(self.hosts):
            if int(getattr(dut, f"bisnp{host}_sent").value):
                due, tag = self.egress[host].pop(0)
                self.counts["sent"] += 1
                self.sent_per_host[host] += 1
                self.guarded(model.sent, now, host, tag)
                if self.trace:
                    self.log.info("cycle %d: host %d sent tag %d", now, host, tag)
                target = model.tags[host].busy.get(tag)
                if target is not None:
                    self.sent_cycles[(host, tag)] = now
                    self.plans[host] += self.plan_answer(target)
            if int(getattr(dut, f"bisnp{host}_valid").value) and \
                    int(getattr(dut, f"bisnp{host}_ready").value):
                opcode = int(getattr(dut, f"bisnp{host}_opcode").value)
                tag = int(getattr(dut, f"bisnp{host}_tag").value)
                addr = int(getattr(dut, f"bisnp{host}_addr").value)
                self.guarded(model.issued, now, host, opcode, tag, addr)
                due = max(now + random.randint(*self.knobs.sent_delay),
                          self.last_sent_due[host] + 1)
                self.last_sent_due[host] = due
                self.egress[host].append((due, tag))

        # responses, judged in the next cycle
        for host in range(self.hosts):
            plan = self.presented[host]
            if plan is not None and int(getattr(dut, f"birsp{host}_ready").value):
                self.presented[host] = None
                self.taken_responses.append((now, host, plan))

        # set invalidations and requests
        setinv_fire = False
        if self.setinv_offer is not None and int(dut.setinv_ready.value):
            setinv_fire = True
            self.guarded(model.accept_setinv, now, *self.setinv_offer)
            self.setinv_offer = None
        offer = self.offer
        if offer is not None:
            ready = int(dut.req_ready.value)
            if ready:
                self.guarded(model.accept, now, offer.entry, offer.hosts, offer.excl,
                             bool(offer.land), offer.line)
                self.offer = None
            elif self.check_refusals and model.waiting(offer.hosts) < REQUEST_QUEUE_DEPTH:
                self.counts["refused"] += 1
                self.fail(f"request for entry {offer.entry} to hosts {offer.hosts:#x} refused "
                          f"with {model.waiting(offer.hosts)} such requests waiting")

        # events
        if int(dut.evt_snoop_sent.value):
            self.counts["sent_events"] += 1
        if int(dut.evt_snoop_timeout.value):
            self.counts["timeout_events"] += 1
            self.timeout_event_cycles.append(now)

        model.prompt_log = self.knobs.elog_ready_prob >= 1.0
        model.tick(now)
        for target in model.overdue(now, 8 if model.prompt_log else 400):
            self.fail(f"host {target.host} tag {target.tag} sent at cycle {target.sent_cycle} "
                      "never timed out")
            target.state = "timed_out_unlogged"

    # PHASES
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk)
        self.fail(f"timed out waiting for {what}")
        return False

    def outstanding(self):
        model = self.model
        return (model.requests or model.setinvs or self.offer is not None
                or self.scripted or self.setinv_offer is not None or self.scripted_setinv
                or self.taken_responses or any(self.ingress) or any(self.host_sent)
                or self.arrived_last
                or any(self.plans[host] or self.presented[host] for host in range(self.hosts)))

    async def drain(self, limit=MAX_CYCLES_DRAIN):
        self.generate = False
        self.hold_answers = False
        await self.wait_for(lambda: not self.outstanding(), limit, "the engine to drain")
        await self.cycles(20)

    def finish(self):
        model = self.model
        counts = self.counts
        self.check(counts["sent_events"] == counts["sent"],
                   f"{counts['sent_events']} snoop sent events for {counts['sent']} snoops sent")
        self.check(counts["timeout_events"] == model.timeouts_logged,
                   f"{counts['timeout_events']} timeout events for {model.timeouts_logged} "
                   "timeouts logged")
        for host in range(self.hosts):
            unclaimed = model.tags[host].tagless_unclaimed
            self.check(unclaimed == 0, f"{unclaimed} tagless timeouts of host {host} "
                       "matched no done")
        self.check(len(model.expected_logs) == counts["lost"],
                   f"{len(model.expected_logs)} error reports missing "
                   f"({model.expected_logs[:4]}), {counts['lost']} counted lost")
        self.log.info("cycles %d, counts %s", self.cycle, counts)
        classes = {}
        for item in self.rsp_classes:
            classes[item] = classes.get(item, 0) + 1
        self.log.info("responses %s", classes)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


# TESTS

@cocotb.test()
async def test_clean_answers(dut):
    """Requests to one and both hosts, clean answers in any order."""
    bench = SnoopBench(dut)
    await bench.start()
    bench.knobs = Knobs(request_prob=0.4, modified_prob=0.0, answer_delay=(1, 150))
    bench.generate = True
    await bench.cycles(2500)
    await bench.drain()
    bench.check(bench.counts["done"] >= 300, f"only {bench.counts['done']} requests done")
    bench.finish()


@cocotb.test()
async def test_dirty_landing(dut):
    """Dirty answers with delayed landing grants, line buffer backpressure and no-land writes."""
    bench = SnoopBench(dut)
    await bench.start()
    bench.knobs = Knobs(request_prob=0.4, excl_prob=1.0, modified_prob=0.8, land_prob=0.7,
                        poison_prob=0.3, grant_delay=(0, 30), lbuf_ready_prob=0.5,
                        answer_delay=(1, 40))
    bench.generate = True
    await bench.cycles(3000)
    await bench.drain()
    bench.check(bench.counts["landed"] >= 50, f"only {bench.counts['landed']} lines landed")
    bench.finish()


@cocotb.test()
async def test_timeouts_and_late_responses(dut):
    """Silent hosts time out, late answers are discarded and free their tags."""
    bench = SnoopBench(dut)
    await bench.start(timeout=100, quarantine=16)
    bench.knobs = Knobs(request_prob=0.2, excl_prob=0.7, silent_prob=0.3, late_prob=0.7,
                        answer_delay=(1, 30), grant_delay=(0, 4), ingress_hold=(0, 150))
    bench.generate = True
    await bench.cycles(4000)
    await bench.drain()

    # one silent snoop on its own, to place its timeout
    bench.plan_override = lambda target: []
    bench.script(hosts=1, excl=0, land=1)
    await bench.wait_for(lambda: bench.timeout_event_cycles and
                         bench.timeout_event_cycles[-1] > bench.cycle - 5 and
                         not bench.model.requests, 1000, "the lone timeout")
    sent = max(bench.sent_cycles.values())
    event = bench.timeout_event_cycles[-1]
    bench.check(sent + 100 < event <= sent + 100 + TIMEOUT_LATENESS + 3,
                f"snoop sent at cycle {sent} timed out at cycle {event} with timeout 100")
    bench.plan_override = None
    await bench.drain()

    # an answer taken just before the timeout stops the timer, however long its landing waits
    def near_deadline(target):
        return [Plan(bench.cycle + bench.model.timeout - 3, target.tag, RSP_I_DIRTY,
                     random.getrandbits(LINE_DATA_BITS), 1, target, "near")]

    timeouts = bench.model.timeouts_logged
    bench.knobs = Knobs(grant_delay=(300, 300), probe_prob=0.2)
    bench.plan_override = near_deadline
    done = bench.counts["done"]
    bench.script(hosts=1, excl=1, land=1)
    await bench.wait_for(lambda: bench.counts["done"] > done, 1000, "the held answer")
    bench.check(("near", "match") in bench.rsp_classes, "answer before the timeout not taken")
    bench.plan_override = None
    await bench.drain()

    # an answer held in ingress for three timeouts stopped its timer on arrival
    bench.knobs = Knobs(ingress_hold=(300, 300), answer_delay=(5, 20), excl_prob=0.5,
                        probe_prob=0.2)
    done = bench.counts["done"]
    for _ in range(4):
        bench.script(hosts=1 if bench.hosts == 1 else 3)
    await bench.wait_for(lambda: bench.counts["done"] >= done + 4, 2000, "the held answers")
    await bench.drain()
    bench.check(bench.model.timeouts_logged == timeouts,
                f"{bench.model.timeouts_logged - timeouts} held answers timed out")

    late = [item for item in bench.rsp_classes if item == ("late", "late")]
    bench.check(bench.model.timeouts_logged >= 20, f"only {bench.model.timeouts_logged} timeouts")
    bench.check(len(late) >= 10, f"only {len(late)} late responses")
    bench.finish()


class CheckEdgeMonitor:
    """Counts answers that reach the engine while their slot's timeout is compared
    (forwarded into the expiry registers) and in the cycle that judges it."""

    def __init__(self, dut, hosts):
        self.engine = dut.u_dut
        self.resolve = dut.u_dut.u_resolve
        self.hosts = hosts
        self.on_check = 0
        self.on_expiry = 0
        self.arrival_on_check = False

    def slot_of(self, value, host):
        return (value >> (6 * host)) & 0x3F

    async def run(self, dut):
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            resolve = self.resolve
            expired_valid = int(resolve.expired_valid.value)
            check_live = int(resolve.check_live_q.value)
            if self.arrival_on_check and expired_valid and not check_live:
                self.on_check += 1
            if expired_valid and check_live and not int(resolve.expired_live.value):
                self.on_expiry += 1
            hits = int(self.engine.arrival_hit.value)
            slots = int(self.engine.arrival_slot.value)
            check_slot = int(resolve.read_slot.value)
            running = int(self.engine.running.value)
            self.arrival_on_check = (
                not int(resolve.timeout_wait.value) and running >> check_slot & 1 and
                any(hits >> host & 1 and self.slot_of(slots, host) == check_slot
                    for host in range(self.hosts)))


@cocotb.test()
async def test_answer_in_timeout_check(dut):
    """Answers that arrive in the cycle their slot's timeout is compared, or judged."""
    bench = SnoopBench(dut)
    timeout = 40
    await bench.start(timeout=timeout, quarantine=16)
    monitor = CheckEdgeMonitor(dut, bench.hosts)
    cocotb.start_soon(monitor.run(dut))
    resolve = dut.u_dut.u_resolve
    bench.plan_override = lambda target: []

    # One snoop at a time, so the check pointer never waits. The answer is
    # planned from the pointer and the slot, around the first compare that
    # finds the snoop over its timeout. With ingress holding the answer, only
    # its arrival report reaches the engine in time.
    trials = [(hold, host, lead) for hold in (0, 12) for host in range(bench.hosts)
              for lead in (3, 2, 1, 0)]
    for hold, host, lead in trials:
        bench.knobs = Knobs(bisnp_ready_prob=1.0, probe_prob=0.2, ingress_hold=(hold, hold))
        sent = bench.counts["sent"]
        bench.script(hosts=1 << host, excl=0, land=1)
        await bench.wait_for(lambda: bench.counts["sent"] > sent, 200, "the snoop to be sent")
        await ReadOnly()
        running = int(dut.u_dut.running.value)
        bench.check(bin(running).count("1") == 1, f"running slots {running:#x}, expected one")
        slot = running.bit_length() - 1
        tag = max((key for key in bench.sent_cycles if key[0] == host),
                  key=bench.sent_cycles.get)[1]
        timer = resolve.u_timer
        stamp = int(timer.stamp_q.value) >> (STAMP_BITS * slot) & ((1 << STAMP_BITS) - 1)
        age = (int(timer.now_q.value) - stamp) % (1 << STAMP_BITS)
        now = bench.cycle
        compare = now + (slot - int(resolve.read_slot.value)) % 64
        while compare - now + age < timeout:
            compare += 64
        target = bench.model.tags[host].busy.get(tag)
        bench.plans[host].append(Plan(compare - lead, tag, RSP_I, target=target,
                                      purpose="edge"))
        await bench.drain()

    classes = [item for item in bench.rsp_classes if item[0] == "edge"]
    bench.log.info("answers at the timeout check: %s, forwarded at the compare %d, "
                   "at the judgement %d", classes, monitor.on_check, monitor.on_expiry)
    bench.check(("edge", "match") in classes, "no answer at the edge was taken")
    bench.check(monitor.on_check >= 2 * bench.hosts,
                f"answer in the compare cycle reached {monitor.on_check} times")
    bench.check(monitor.on_expiry >= 2 * bench.hosts,
                f"answer in the judging cycle reached {monitor.on_expiry} times")
    bench.finish()


@cocotb.test()
async def test_quarantine_release(dut):
    """A silent tag is released after QUARANTINE further timeouts and never used again."""
    bench = SnoopBench(dut)
    await bench.start(timeout=50, quarantine=3)
    model = bench.model
    line_a = bench.pick_line(1)

    # four silent snoops to host 0, one after the other
    bench.plan_override = lambda target: []
    quarantined_tags = []
    for index in range(4):
        bench.script(hosts=1, excl=0, land=1, line=line_a if index == 0 else None)
        await bench.wait_for(lambda: not model.requests and bench.offer is None
                             and not bench.scripted, 1000, "a silent snoop to time out")
        await bench.cycles(6)
        quarantined_tags.append(max(bench.sent_cycles, key=bench.sent_cycles.get)[1])
        if index in (0, 2, 3):
            bench.probe_queue.append((0, line_a))
            await bench.cycles(3)
            seen = [result[2][1] for result in bench.probe_results if result[1] == line_a]
            expected = 0 if index == 3 else 1
            bench.check(seen and seen[-1] == expected,
                        f"line of the first silent snoop quarantined {seen[-1:]} after "
                        f"{index} further timeouts, expected {expected}")
    tag_a = quarantined_tags[0]

    # a late answer to the released tag finds no snoop, one to a quarantined tag is late
    bench.plan_override = None
    bench.plans[0].append(Plan(bench.cycle, tag_a, RSP_I, purpose="released"))
    bench.plans[0].append(Plan(bench.cycle + 3, quarantined_tags[2], RSP_I, purpose="late"))
    await bench.cycles(30)
    bench.check(("released", "unknown") in bench.rsp_classes,
                "late answer to a released tag not taken as unknown")
    bench.check(("late", "late") in bench.rsp_classes,
                "late answer to a quarantined tag not taken as late")

    # many answered snoops to host 0, the released tag must not come back
    bench.knobs = Knobs(request_prob=0.3, answer_delay=(1, 10), host_masks=[1],
                        modified_prob=0.3)
    bench.generate = True
    await bench.cycles(3000)
    await bench.drain()
    bench.check(bench.counts["done"] >= 300, f"only {bench.counts['done']} requests done")
    bench.finish()


@cocotb.test()
async def test_tag_retirement(dut):
    """A host that has lost every tag to timeouts: its snoops time out unsent within
    128 cycles of taking their slots, quarantine and release nothing, and leave the
    other host alone. A late answer to a quarantined tag and containment bring
    snoops with tags back."""
    bench = SnoopBench(dut)
    await bench.start(timeout=30, quarantine=2)
    model = bench.model
    tags = model.tags[0]
    bound = TIMEOUT_LATENESS + TAGLESS_ACCEPT_MARGIN

    # host 0 goes silent until every tag is quarantined or retired
    bench.plan_override = lambda target: [] if target.host == 0 else None
    bench.knobs = Knobs(request_prob=0.8, host_masks=[1], probe_prob=0.2,
                        queue_limit=REQUEST_QUEUE_DEPTH - 1)
    bench.generate = True
    await bench.wait_for(lambda: model.exhausted(0), 20000, "every tag of host 0 to be lost")
    bench.generate = False
    await bench.wait_for(lambda: not bench.outstanding(), 2000,
                         "the snoops still waiting for host 0")
    await bench.cycles(20)
    bench.check(len(tags.quarantined) == 2 and len(tags.retired) == 254,
                f"host 0 has {len(tags.quarantined)} tags quarantined and {len(tags.retired)} "
                "retired, expected 2 and 254")
    held = dict(tags.quarantined)
    sent_to_host0 = bench.sent_per_host[0]
    sent_to_host1 = bench.sent_per_host[1]
    tagless_before = tags.tagless_total
    spans_before = len(bench.done_spans)
    setinv_spans_before = len(bench.setinv_spans)

    # further snoops to host 0 time out unsent, alone, paired and as INV_SET
    set_index = 0x1B3 & (bench.filter_sets - 1)
    tagless_expected = 6 + 1
    for _ in range(6):
        bench.script(hosts=1, excl=random.choice([0, 1]), land=1)
    bench.script_setinv(set_index, hosts=1)
    if bench.hosts == 2:
        for _ in range(6):
            bench.script(hosts=2, excl=0, land=1)
        for _ in range(2):
            bench.script(hosts=3, excl=0, land=1)
        bench.script_setinv(set_index ^ 1, hosts=3)
        tagless_expected += 3
    await bench.wait_for(lambda: not bench.outstanding(), 2000, "the snoops to a host with no tag")
    tagless_lines = [line for hosts, line, _, _ in bench.done_spans[spans_before:] if hosts & 1]
    bench.check(bench.sent_per_host[0] == sent_to_host0,
                f"{bench.sent_per_host[0] - sent_to_host0} snoops sent to host 0 with no tag")
    bench.check(tags.tagless_total - tagless_before == tagless_expected,
                f"{tags.tagless_total - tagless_before} tagless timeouts, "
                f"expected {tagless_expected}")
    spans = [(accept, done) for hosts, _, accept, done in bench.done_spans[spans_before:]
             if hosts & 1]
    spans += [(accept, done) for _, accept, done in bench.setinv_spans[setinv_spans_before:]]
    slowest = max((done - accept for accept, done in spans), default=0)
    bench.check(len(spans) == tagless_expected and slowest <= bound,
                f"{len(spans)} snoops to host 0 done, the slowest {slowest} cycles after "
                f"acceptance, expected {tagless_expected} within {bound}")
    if bench.hosts == 2:
        bench.check(bench.sent_per_host[1] - sent_to_host1 == 6 + 2 + 1,
                    f"{bench.sent_per_host[1] - sent_to_host1} snoops sent to host 1, "
                    "expected 9")

    # nothing was quarantined or released: the two quarantined lines still are,
    # the lines of the tagless snoops are not
    bench.check(dict(tags.quarantined) == held, "tagless timeouts changed the quarantine")
    bench.knobs = Knobs(probe_prob=0.0)
    bench.probe_results = []
    probes = [(item.line, 1) for item in held.values()] + \
        [(line, 0) for line in tagless_lines]
    for line, _ in probes:
        bench.probe_queue.append((0, line))
    await bench.wait_for(lambda: not bench.probe_queue, 100, "the writeback checks")
    await bench.cycles(2)
    seen = [result[2] for result in bench.probe_results[:len(probes)]]
    expected = [(0, quarantined) for _, quarantined in probes]
    bench.check(seen == expected, f"writeback checks after tagless timeouts (live, quarantined) "
                f"{seen}, expected {expected}")

    # a late answer frees a quarantined tag, and the next snoops go out with it
    late_tag, other_tag = sorted(held)
    bench.plan_override = None
    bench.plans[0].append(Plan(bench.cycle, late_tag, RSP_I, purpose="late"))
    await bench.wait_for(lambda: ("late", "late") in bench.rsp_classes, 50,
                         "the late answer to be taken")
    done_before = len(bench.done_spans)
    for _ in range(4):
        bench.script(hosts=1, excl=0, land=1)
    await bench.wait_for(lambda: not bench.outstanding(), 1000, "snoops with the freed tag")
    used = {tag for (host, tag) in bench.sent_cycles if host == 0}
    bench.check(bench.sent_per_host[0] - sent_to_host0 == 4 and late_tag in used,
                f"{bench.sent_per_host[0] - sent_to_host0} snoops sent to host 0 after its tag "
                f"{late_tag} was freed, expected 4")
    bench.check(len(bench.done_spans) - done_before == 4 and tags.tagless_total -
                tagless_before == tagless_expected, "snoops after the freed tag timed out")

    # the freed tag times out again, and the host is out of tags once more
    bench.plan_override = lambda target: [] if target.host == 0 else None
    bench.script(hosts=1, excl=0, land=1)
    await bench.wait_for(lambda: not bench.outstanding(), 1000, "the freed tag to time out")
    bench.check(model.exhausted(0), "host 0 has a tag after its last tag timed out")
    bench.script(hosts=1, excl=0, land=1)
    await bench.wait_for(lambda: not bench.outstanding(), 1000, "one more tagless snoop")
    bench.check(tags.tagless_total - tagless_before == tagless_expected + 1,
                "snoop after the freed tag timed out again was not tagless")
    bench.knobs = Knobs(probe_prob=0.0)
    bench.probe_results = []
    for item in tags.quarantined.values():
        bench.probe_queue.append((0, item.line))
    await bench.wait_for(lambda: not bench.probe_queue, 100, "the writeback checks")
    await bench.cycles(2)
    seen = [result[2][1] for result in bench.probe_results]
    bench.check(len(seen) == len(tags.quarantined) and all(seen),
                f"quarantined lines of host 0 answer {seen}")
    bench.check(other_tag in tags.quarantined or other_tag in tags.retired,
                f"tag {other_tag} neither quarantined nor retired")

    # containment returns the retired tags
    bench.check_refusals = False
    bench.plan_override = None
    bench.knobs = Knobs(request_prob=0.3, host_masks=[1], answer_delay=(1, 10))
    sent_to_host0 = bench.sent_per_host[0]
    bench.set_contained((1, 1))
    bench.generate = True
    await bench.cycles(2000)
    await bench.drain()
    bench.check(bench.counts["done"] >= 200, f"only {bench.counts['done']} requests done")
    bench.check(bench.sent_per_host[0] - sent_to_host0 >= 200,
                f"only {bench.sent_per_host[0] - sent_to_host0} snoops sent to host 0 after "
                "containment")
    bench.finish()


@cocotb.test()
async def test_bad_responses(dut):
    """Unknown tags, reserved states, dirty data from sharers and for INV_SET, log backpressure."""
    bench = SnoopBench(dut)
    await bench.start()
    bench.knobs = Knobs(request_prob=0.3, excl_prob=0.3, bad_prob=0.4, unknown_prob=0.02,
                        setinv_prob=0.01, answer_delay=(1, 40), elog_ready_prob=0.3)
    bench.generate = True
    await bench.cycles(4000)
    await bench.drain()
    classes = bench.rsp_classes
    for purpose, result in (("bad", "bad_state"), ("unknown", "unknown")):
        count = classes.count((purpose, result))
        bench.check(count >= 20, f"only {count} {purpose} responses taken as {result}")
    bench.finish()


@cocotb.test()
async def test_set_invalidation(dut):
    """INV_SET to every host, answered, malformed, timed out, and checked against writebacks."""
    bench = SnoopBench(dut)
    await bench.start(timeout=60, quarantine=8)
    model = bench.model
    set_index = 0x2A5 & (bench.filter_sets - 1)

    # every host answers, one first with data, which is refused
    def answers(target):
        now = bench.cycle
        if target.kind != INV_SET:
            return None
        plans = [Plan(now + 2, target.tag, RSP_I, purpose="answer")]
        if target.host == 0:
            plans.insert(0, Plan(now + 1, target.tag, RSP_I_DIRTY,
                                 random.getrandbits(LINE_DATA_BITS), 0, target, "bad"))
        return plans

    bench.plan_override = answers
    bench.script_setinv(set_index)
    await bench.wait_for(lambda: bench.counts["setinv_done"] == 1, 500, "the set invalidation")
    bench.check(("bad", "bad_state") in bench.rsp_classes, "dirty INV_SET answer not refused")

    # the last host stays silent
    silent = bench.hosts - 1
    bench.plan_override = lambda target: [] if target.host == silent else None
    bench.script_setinv(set_index)
    await bench.wait_for(lambda: bench.counts["setinv_done"] == 2, 1000,
                         "the set invalidation to time out")
    await bench.cycles(4)
    held = [item for item in model.tags[silent].quarantined.values() if item.kind == INV_SET]
    bench.check(len(held) == 1, "timed-out INV_SET tag not quarantined")

    # any line of the set is quarantined for that host, no other set is
    bench.knobs.probe_prob = 0.0
    bench.probe_results = []
    expected = []
    for _ in range(20):
        line = set_index | (random.randrange(1 << 16) * bench.filter_sets)
        other = line ^ (1 + random.randrange(bench.filter_sets - 1))
        bench.probe_queue += [(silent, line), (silent, other)]
        expected += [1, 0]
    await bench.wait_for(lambda: not bench.probe_queue, 100, "the writeback checks")
    await bench.cycles(2)
    seen = [result[2][1] for result in bench.probe_results[:len(expected)]]
    bench.check(seen == expected, f"writeback checks after INV_SET timeout: quarantined "
                f"{seen}, expected {expected}")

    # its late answer is discarded
    bench.plan_override = None
    bench.plans[silent].append(Plan(bench.cycle, held[0].tag, RSP_I, purpose="late"))
    await bench.cycles(20)
    bench.check(("late", "late") in bench.rsp_classes, "late INV_SET answer not taken as late")

    # set invalidations among ordinary snoops
    bench.knobs = Knobs(request_prob=0.4, setinv_prob=0.05, answer_delay=(1, 20))
    bench.generate = True
    await bench.cycles(3000)
    await bench.drain()
    bench.check(bench.counts["setinv_done"] >= 10, f"only {bench.counts['setinv_done']} done")
    bench.finish()


@cocotb.test()
async def test_set_invalidations_side_by_side(dut):
    """Four INV_SETs to different sets while the last host never answers:
    all four are live at once and each finishes one timeout after its
    acceptance, so the silent host's timeout is waited out once."""
    bench = SnoopBench(dut)
    timeout = 200
    await bench.start(timeout=timeout, quarantine=8)
    model = bench.model
    silent = bench.hosts - 1
    bench.plan_override = lambda target: [] if target.host == silent else None
    sets = [(0x0C1 + 0x25 * index) & (bench.filter_sets - 1) for index in range(SET_INV_LIVE)]
    for set_index in sets:
        bench.script_setinv(set_index)
    await bench.wait_for(lambda: len(model.setinvs) == SET_INV_LIVE, 50,
                         f"{SET_INV_LIVE} set invalidations to be live")
    await bench.wait_for(lambda: bench.counts["setinv_done"] == SET_INV_LIVE,
                         2 * (timeout + TIMEOUT_LATENESS), "the set invalidations to time out")
    first = min(accept for _, accept, _ in bench.setinv_spans)
    last = max(done for _, _, done in bench.setinv_spans)
    limit = timeout + TIMEOUT_LATENESS + SIDE_BY_SIDE_MARGIN
    bench.check(len(bench.setinv_spans) == SET_INV_LIVE,
                f"{len(bench.setinv_spans)} set invalidations finished, expected {SET_INV_LIVE}")
    bench.check(last - first <= limit, f"set invalidations took {last - first} cycles from the "
                f"first acceptance to the last done, limit {limit}")
    held = [item for item in model.tags[silent].quarantined.values() if item.kind == INV_SET]
    bench.check(len(held) == SET_INV_LIVE, f"{len(held)} INV_SET tags quarantined, "
                f"expected {SET_INV_LIVE}")
    bench.plan_override = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_writeback_check(dut):
    """Live INV and INV_SET and quarantined tags answer the writeback check."""
    bench = SnoopBench(dut)
    await bench.start(timeout=80, quarantine=4)
    bench.knobs = Knobs(request_prob=0.3, silent_prob=0.1, late_prob=0.7, setinv_prob=0.01,
                        answer_delay=(5, 40), probe_prob=1.0, grant_prob=0.02)
    bench.lines = [bench.pick_line(1 if bench.hosts == 1 else 3) for _ in range(24)]
    bench.generate = True
    await bench.cycles(4000)
    await bench.drain()
    bench.check(bench.counts["probes"] >= 500, f"only {bench.counts['probes']} probes compared")
    bench.finish()


@cocotb.test()
async def test_grant_after_timeout(dut):
    """An exclusive grant of a timed-out line to its host ends the quarantine match for
    that line, or for the whole set of a timed-out INV_SET, and the tag stays quarantined."""
    bench = SnoopBench(dut)
    await bench.start(timeout=60, quarantine=8)
    model = bench.model
    bench.knobs.probe_prob = 0.0
    silent = 0
    other = 1
    bench.plan_override = lambda target: [] if target.host == silent else None

    async def quarantined(line):
        bench.probe_queue.append((silent, line))
        await bench.wait_for(lambda: not bench.probe_queue, 50, "the writeback check")
        await bench.cycles(2)
        return bench.probe_results[-1][2][1]

    async def grant(source, line, state):
        bench.grant_queue.append((source, line, state))
        await bench.cycles(6)

    # an INV to the silent host times out
    line_a = bench.pick_line(1)
    neighbour = line_a ^ bench.filter_sets
    bench.script(hosts=1 << silent, excl=1 << silent, land=1, line=line_a)
    await bench.wait_for(lambda: not model.requests and bench.offer is None
                         and not bench.scripted, 1000, "the INV to time out")
    await bench.cycles(6)
    held = [item for item in model.tags[silent].quarantined.values() if item.kind == INV]
    bench.check(len(held) == 1, "timed-out INV tag not quarantined")
    bench.check(await quarantined(line_a) == 1, "timed-out line not quarantined")

    # a shared grant, a grant to the other requester and one of a neighbour change nothing
    await grant(silent, line_a, GRANT_S)
    await grant(other, line_a, GRANT_E)
    await grant(silent, neighbour, GRANT_E)
    bench.check(await quarantined(line_a) == 1,
                "timed-out line passed after a grant that left the host without it")

    # the exclusive grant on the second result port ends the match of that line only
    bench.grant_queue.append((other, neighbour, GRANT_S))
    await grant(silent, line_a, GRANT_E)
    bench.check(await quarantined(line_a) == 0, "regranted line still quarantined")
    bench.log.info("INV of line %#x timed out and was granted again", line_a)

    # the tag itself stays quarantined, so its late answer is discarded
    bench.plan_override = None
    bench.plans[silent].append(Plan(bench.cycle, held[0].tag, RSP_I, purpose="late"))
    await bench.cycles(20)
    bench.check(("late", "late") in bench.rsp_classes, "late answer after a regrant not late")

    # a new timeout of the line is quarantined again
    bench.plan_override = lambda target: [] if target.host == silent else None
    bench.script(hosts=1 << silent, excl=1 << silent, land=1, line=line_a)
    await bench.wait_for(lambda: not model.requests and bench.offer is None
                         and not bench.scripted, 1000, "the second INV to time out")
    await bench.cycles(6)
    bench.check(await quarantined(line_a) == 1, "line timed out again after a regrant passed")

    # an INV_SET times out, and a grant of one line of the set ends the match for the set
    set_index = (line_a + 0x15) & (bench.filter_sets - 1)
    line_c = set_index | (0x3C * bench.filter_sets)
    line_d = set_index | (0x2B1 * bench.filter_sets)
    done_before = bench.counts["setinv_done"]
    bench.script_setinv(set_index)
    await bench.wait_for(lambda: bench.counts["setinv_done"] == done_before + 1, 1000,
                         "the INV_SET to time out")
    await bench.cycles(6)
    bench.check(await quarantined(line_c) == 1 and await quarantined(line_d) == 1,
                "lines of a timed-out INV_SET not quarantined")
    await grant(silent, line_c, GRANT_E)
    bench.check(await quarantined(line_c) == 0, "regranted line of the set still quarantined")
    bench.check(await quarantined(line_d) == 0,
                "set of a regranted INV_SET still quarantined for another line")
    bench.check(await quarantined(line_a) == 1, "regrant in another set released line_a")
    bench.log.info("INV_SET of set %#x timed out and line %#x was granted again",
                   set_index, line_c)

    bench.plan_override = None
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_capacity(dut):
    """64 snoops outstanding, and at most 32 to one host in the 2H build."""
    bench = SnoopBench(dut)
    await bench.start()
    model = bench.model
    bench.hold_answers = True
    bench.knobs = Knobs(probe_prob=0.2)
    cap = model.cap

    # fill host 0
    for _ in range(cap):
        bench.script(hosts=1, excl=0, land=1)
    await bench.wait_for(lambda: model.issued_held(0) == cap, 2000, "host 0 to fill")

    if bench.hosts == 2:
        # host 1 still takes snoops while host 0 is full
        for _ in range(cap):
            bench.script(hosts=2, excl=0, land=1)
        await bench.wait_for(lambda: model.issued_held(1) == cap, 2000, "host 1 to fill")
        bench.check(sum(model.issued_held(host) for host in range(2)) == 64, "64 snoops not held")
        bench.script(hosts=3, excl=0, land=1)
        await bench.cycles(50)
        bench.check(bench.offer is None and model.waiting(3) == 1,
                    "request to two full hosts not taken into its queue")

    # a request to a full host waits
    bench.script(hosts=1, excl=0, land=1)
    await bench.cycles(50)
    bench.check(bench.offer is None and model.waiting(1) == 1 and model.issued_held(0) == cap,
                f"request to full host 0 not waiting, {model.issued_held(0)} snoops held")

    # answers make room
    bench.hold_answers = False
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_no_block_between_hosts(dut):
    """Requests to a full host wait in order in their queue, and requests to
    the other host are taken past them."""
    bench = SnoopBench(dut)
    await bench.start()
    model = bench.model
    bench.hold_answers = True
    bench.knobs = Knobs(probe_prob=0.2)
    cap = model.cap

    for _ in range(cap):
        bench.script(hosts=1, excl=0, land=1)
    await bench.wait_for(lambda: model.issued_held(0) == cap, 2000, "host 0 to fill")

    # a full queue of requests to host 0, and in the 2H build a pair too
    for _ in range(REQUEST_QUEUE_DEPTH):
        bench.script(hosts=1, excl=random.choice([0, 1]), land=1)
    if bench.hosts == 2:
        bench.script(hosts=3, excl=0, land=1)
    await bench.wait_for(lambda: not bench.scripted and bench.offer is None, 200,
                         "the requests to the full host to be taken")
    waiting = sorted((request for request in model.requests.values()
                      if request.targets[0].state == "queued"),
                     key=lambda request: request.accept_cycle)
    bench.check(len(waiting) == REQUEST_QUEUE_DEPTH + (bench.hosts == 2),
                f"{len(waiting)} requests wait for host 0")

    if bench.hosts == 2:
        # host 1 fills while host 0 is full
        sent_before = bench.counts["sent"]
        for _ in range(cap):
            bench.script(hosts=2, excl=0, land=1)
        await bench.wait_for(lambda: model.issued_held(1) == cap, 2000,
                             "host 1 to fill past the waiting requests")
        await bench.cycles(20)
        bench.check(bench.counts["sent"] - sent_before == cap,
                    f"{bench.counts['sent'] - sent_before} snoops sent while host 0 was full")
        bench.check(model.issued_held(0) == cap and all(
            request.targets[0].state == "queued" for request in waiting),
            "a waiting request to host 0 was sent before room came")

    # one more to host 0 finds its queue full
    bench.script(hosts=1, excl=0, land=1)
    await bench.cycles(40)
    bench.check(bench.offer is not None, "request to host 0 taken with its queue full")

    # answers make room, and the waiting requests go in their order
    bench.hold_answers = False
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_address_translation(dut):
    """INV addresses by reverse translation through private and shared windows."""
    bench = SnoopBench(dut)
    await bench.start()
    bench.knobs = Knobs(request_prob=0.5, answer_delay=(1, 10), modified_prob=0.0)
    for _ in range(6):
        windows = []
        for index in range(3):
            if bench.hosts == 1 and index > 0:
                windows.append(Window())
                continue
            size = random.choice([1, 2, 5, 64, 300])
            host_base = random.choice([random.randrange(1 << 32),
                                       (1 << 32) - random.randrange(1, 400)])
            dpa_base = random.randrange(1 << 20)
            if index == 2 and random.random() < 0.5:
                dpa_base = windows[0].dpa_base + random.randrange(-2, 3)
            windows.append(Window(True, host_base, size, dpa_base % (1 << 20)))
        bench.configure(windows=windows)
        bench.lines = []
        for window in windows:
            if window.valid:
                for _ in range(16):
                    granule = (window.dpa_base + random.randrange(window.size)) % (1 << 20)
                    bench.lines.append((granule << 14) | random.randrange(1 << 14))
        bench.generate = True
        await bench.cycles(500)
        await bench.drain()
    bench.check(bench.counts["done"] >= 300, f"only {bench.counts['done']} requests done")
    bench.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Everything at once."""
    bench = SnoopBench(dut)
    await bench.start(timeout=1500, quarantine=6)
    bench.knobs = Knobs(request_prob=0.5, excl_prob=0.6, modified_prob=0.6, land_prob=0.8,
                        silent_prob=0.03, late_prob=0.6, bad_prob=0.1, unknown_prob=0.005,
                        setinv_prob=0.005, answer_delay=(1, 200), grant_delay=(0, 10),
                        bisnp_ready_prob=0.7, sent_delay=(1, 6), lbuf_ready_prob=0.7,
                        ingress_hold=(0, 40))
    bench.generate = True
    await bench.cycles(8000)
    await bench.drain()
    bench.finish()
