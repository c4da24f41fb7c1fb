from dataclasses import dataclass, field

INV = 0
INV_SET = 1
RSP_I = 0
RSP_I_DIRTY = 1

ELOG_SNOOP_TAG = 10
ELOG_SNOOP_STATE = 11
ELOG_SNOOP_TIMEOUT = 12
ELOG_SNOOP_LATE = 13

MAX_SNOOPS = 64
SET_INV_LIVE = 4  # set invalidations in flight, each with its own id
REQUEST_QUEUE_DEPTH = 4  # requests that may wait per set of target hosts
# A request with room and nothing waiting ahead may still lose a turn to each
# other set of targets and to a set invalidation.
PROMPT_CYCLES = 3
TAGS_PER_HOST = 256
LINE_OFFSET_BITS = 6
GRANULE_BITS = 20
HOST_GRANULES = 1 << 32
DPA_GRANULES = 1 << 20

# Timeouts and quarantine: a snoop may time out up to this many cycles after
# SNOOP_TIMEOUT has run out, and a snoop to a host with no tag left within
# this many cycles of taking its slot.
TIMEOUT_LATENESS = 128

# A host seen out of tags may still have had none a few cycles later, because
# the model frees tags at containment and a late answer before the engine does.
TAGLESS_MARGIN = 16

# Cycles after a change at the ports during which the writeback check may
# still show the old answer.
SETTLE_CYCLES = 4


@dataclass
class Window:
    valid: bool = False
    host_base: int = 0
    size: int = 0
    dpa_base: int = 0


def forward_translate(window, addr):
    """DPA of host address addr through window, or None on a miss."""
    granule = addr >> GRANULE_BITS
    if not window.valid or granule < window.host_base:
        return None
    if granule - window.host_base >= window.size:
        return None
    dpa_granule = (granule - window.host_base + window.dpa_base) % DPA_GRANULES
    return (dpa_granule << GRANULE_BITS) | (addr & ((1 << GRANULE_BITS) - 1))


def window_order(hosts, host):
    """Windows a host searches, in order: its private one, then the shared one."""
    return [0] if hosts == 1 else [host, 2]


def host_address(windows, hosts, host, line):
    """Host address of a DPA line in the host's own window, or None."""
    dpa = line << LINE_OFFSET_BITS
    low = dpa & ((1 << GRANULE_BITS) - 1)
    for index in window_order(hosts, host):
        window = windows[index]
        if not window.valid:
            continue
        offset = ((dpa >> GRANULE_BITS) - window.dpa_base) % DPA_GRANULES
        granule = window.host_base + offset
        if offset >= window.size or granule >= HOST_GRANULES:
            continue
        addr = (granule << GRANULE_BITS) | low
        if forward_translate(window, addr) == dpa:
            return addr
    return None


def set_address(set_index):
    return set_index << LINE_OFFSET_BITS


class ModelError(Exception):
    pass


@dataclass
class Target:
    owner: object
    host: int
    kind: int
    addr: int
    tag: int = None
    # queued, issued, sent, answered, timed_out, timed_out_unlogged, timed_out_tagless
    state: str = "queued"
    sent_cycle: int = None
    answer_cycle: int = None
    settle_cycle: int = 0
    arrivals: int = 0        # responses taken on the host port and not yet judged
    resume_cycle: int = 0    # a malformed response restarted the timer

    @property
    def resolved(self):
        return self.state in ("answered", "timed_out", "timed_out_unlogged", "timed_out_tagless")


@dataclass
class Landing:
    target: Target
    data: int
    poison: bool
    granted: bool = False
    written: bool = False


@dataclass
class SnoopRequest:
    entry: int
    hosts: int
    excl: int
    land: bool
    line: int
    accept_cycle: int
    targets: dict = field(default_factory=dict)
    landings: list = field(default_factory=list)
    dirty: bool = False
    poison: bool = False
    prompt: bool = False  # surely took its slots within a few cycles of acceptance


@dataclass
class SetInvalidation:
    ident: int
    set_index: int
    hosts: int
    accept_cycle: int
    targets: dict = field(default_factory=dict)


@dataclass
class QuarantinedTag:
    tag: int
    kind: int
    line: int   # the set index for INV_SET
    number: int  # count of the host's timeouts when it timed out
    granted: bool = False  # the host was granted a covered line exclusively since


class HostTags:
    def __init__(self):
        self.busy = {}          # tag -> target
        self.quarantined = {}   # tag -> QuarantinedTag
        self.retired = set()
        self.timeouts = 0
        self.recent_free = {}   # tag -> cycle it came back
        self.arrivals = []      # (tag, target on the link at arrival) in port order
        # A tagless timeout names no target. It is given to the first queued
        # target of the host found at a done.
        self.tagless_unclaimed = 0
        self.tagless_total = 0
        self.exhausted_cycle = None  # last cycle the host was seen with no tag left


class SnoopModel:
    """Back-invalidate engine as seen at its ports."""

    def __init__(self, hosts, filter_sets):
        self.hosts = hosts
        self.set_mask = filter_sets - 1
        self.cap = MAX_SNOOPS // 2 if hosts == 2 else MAX_SNOOPS
        self.windows = [Window(), Window(), Window()]
        self.timeout = 8192
        self.quarantine = 16
        self.contained = [False] * hosts
        self.requests = {}
        self.setinvs = {}   # id -> SetInvalidation
        self.tags = [HostTags() for _ in range(hosts)]
        self.expected_logs = []
        self.timeouts_logged = 0
        # With the error log always ready a timeout is reported in the cycle
        # after it is taken, so an answer seen before the report was taken first.
        self.prompt_log = True
        self.changes = []   # (host, kind, line or set, until cycle) for the writeback check

    # CONFIGURATION
    def set_contained(self, host, contained):
        self.contained[host] = contained
        if contained:
            self.tags[host].retired.clear()

    # HELPERS
    def targets_of_host(self, host):
        for request in self.requests.values():
            if host in request.targets:
                yield request.targets[host]
        for setinv in self.setinvs.values():
            if host in setinv.targets:
                yield setinv.targets[host]

    def held(self, host):
        return sum(1 for _ in self.targets_of_host(host))

    def issued_held(self, host):
        """Targets of the host that surely hold a slot: issued and not yet done."""
        return sum(1 for target in self.targets_of_host(host) if target.state != "queued")

    def waiting(self, host_mask):
        """Requests to exactly these hosts with no target issued yet. A request
        leaves its queue before it is issued, so this bounds the queue from above."""
        return sum(1 for request in self.requests.values()
                   if request.hosts == host_mask
                   and all(target.state == "queued" for target in request.targets.values()))

    def surely_full(self, host):
        """The host has no slot, or no free tag while one of its tags is surely busy.
        With every tag quarantined or retired and none busy it still takes
        targets, without a tag."""
        tags = self.tags[host]
        used = len(tags.busy) + len(tags.quarantined) + len(tags.retired)
        unsent = any(target.state == "issued" for target in tags.busy.values())
        return self.issued_held(host) >= self.cap or (used >= TAGS_PER_HOST and unsent)

    def exhausted(self, host):
        """Every tag of the host is quarantined or retired."""
        tags = self.tags[host]
        return not tags.busy and len(tags.quarantined) + len(tags.retired) >= TAGS_PER_HOST

    def recently_exhausted(self, host, cycle):
        tags = self.tags[host]
        if self.exhausted(host):
            tags.exhausted_cycle = cycle
        return tags.exhausted_cycle is not None and \
            cycle - tags.exhausted_cycle <= TIMEOUT_LATENESS + TAGLESS_MARGIN

    def tick(self, cycle):
        for host in range(self.hosts):
            self.recently_exhausted(host, cycle)

    def free_tags(self, host, cycle, guard=0):
        tags = self.tags[host]
        used = len(tags.busy) + len(tags.quarantined) + len(tags.retired)
        # A tag comes back when its target is resolved, which for a dirty
        # landing is after the line is written.
        queued = sum(1 for target in self.targets_of_host(host)
                     if target.tag is None or (target.state == "answered"
                                               and target.settle_cycle is None))
        recent = sum(1 for freed in tags.recent_free.values() if cycle - freed < guard)
        return TAGS_PER_HOST - used - queued - recent

    def room(self, host_mask, cycle, guard=0):
        """True when every target host has a slot and a tag to spare."""
        for host in range(self.hosts):
            if host_mask >> host & 1:
                if self.held(host) >= self.cap or self.free_tags(host, cycle, guard) <= 0:
                    return False
        return True

    def log(self, class_id, host, tag):
        self.expected_logs.append((class_id, host, tag))

    def note_change(self, host, kind, line, until):
        self.changes.append((host, kind, line, until))

    def free_tag(self, host, tag, cycle):
        self.tags[host].recent_free[tag] = cycle

    # ACCEPTANCE
    def accept(self, cycle, entry, hosts, excl, land, line):
        if entry in self.requests:
            raise ModelError(f"entry {entry} snooped twice")
        prompt = self.room(hosts, cycle) and self.waiting(hosts) == 0
        request = SnoopRequest(entry, hosts, excl, land, line, cycle)
        request.prompt = prompt
        for host in range(self.hosts):
            if hosts >> host & 1:
                addr = host_address(self.windows, self.hosts, host, line)
                if addr is None:
                    raise ModelError(f"line {line:#x} is in no window of host {host}")
                request.targets[host] = Target(request, host, INV, addr)
        self.requests[entry] = request

    def free_setinv_ids(self):
        return [ident for ident in range(SET_INV_LIVE) if ident not in self.setinvs]

    def accept_setinv(self, cycle, ident, set_index, hosts):
        if ident in self.setinvs:
            raise ModelError(f"second set invalidation accepted with id {ident}")
        for host in range(self.hosts):
            if hosts >> host & 1 and self.surely_full(host):
                raise ModelError(f"set invalidation accepted without room at host {host}")
        setinv = SetInvalidation(ident, set_index & self.set_mask, hosts, cycle)
        for host in range(self.hosts):
            if hosts >> host & 1:
                setinv.targets[host] = Target(setinv, host, INV_SET, set_address(setinv.set_index))
        self.setinvs[ident] = setinv

    # EGRESS
    def issued(self, cycle, host, opcode, tag, addr):
        queued = [target for target in self.targets_of_host(host)
                  if target.state == "queued" and target.kind == opcode and target.addr == addr]
        if not queued:
            raise ModelError(f"host {host} got snoop {opcode} tag {tag} address {addr:#x} "
                             "that matches no request")
        target = min(queued, key=lambda item: item.owner.accept_cycle)
        if target.kind == INV:
            # Requests to the same hosts take their slots in port order. One
            # that came while the host was out of tags may have gone without.
            exhausted = self.tags[host].exhausted_cycle
            for request in self.requests.values():
                earlier = request.targets.get(host)
                maybe_tagless = exhausted is not None and \
                    request.accept_cycle <= exhausted + TAGLESS_MARGIN
                if request.hosts == target.owner.hosts and earlier is not None \
                        and earlier.state == "queued" and not maybe_tagless \
                        and request.accept_cycle < target.owner.accept_cycle:
                    raise ModelError(f"host {host} got the snoop of entry {target.owner.entry} "
                                     f"before that of entry {request.entry}, accepted earlier")
        if self.issued_held(host) >= self.cap:
            raise ModelError(f"host {host} got a snoop with {self.cap} snoops already held")
        tags = self.tags[host]
        if tag in tags.busy:
            raise ModelError(f"host {host} tag {tag} reused while its snoop is outstanding")
        if tag in tags.quarantined:
            raise ModelError(f"host {host} tag {tag} reused while quarantined")
        if tag in tags.retired:
            raise ModelError(f"host {host} tag {tag} reused after its release")
        tags.busy[tag] = target
        tags.recent_free.pop(tag, None)
        target.tag = tag
        target.state = "issued"
        return target

    def sent(self, cycle, host, tag):
        target = self.tags[host].busy.get(tag)
        if target is None or target.state != "issued":
            raise ModelError(f"host {host} tag {tag} reported sent but not issued")
        target.state = "sent"
        target.sent_cycle = cycle

    # RESPONSES
    def arrived(self, cycle, host, tag):
        """A BIRsp was taken on the host port in the cycle before. Its snoop's timer stops."""
        tags = self.tags[host]
        target = tags.busy.get(tag)
        if target is not None and target.state == "sent":
            if not self.prompt_log and cycle > target.sent_cycle + self.timeout:
                raise ModelError(f"host {host} tag {tag} answered {cycle - target.sent_cycle} "
                                 f"cycles after it was sent with timeout {self.timeout} while "
                                 "timeout reports may be late, which a test must not do")
            target.arrivals += 1
        else:
            target = None
        tags.arrivals.append((tag, target))

    def response(self, cycle, host, tag, state, data, poison):
        """Judge a BIRsp that reached the engine at cycle."""
        tags = self.tags[host]
        if not tags.arrivals or tags.arrivals[0][0] != tag:
            raise ModelError(f"host {host} response tag {tag} reached the engine out of port order")
        arrived_for = tags.arrivals.pop(0)[1]
        target = tags.busy.get(tag)
        if target is not None and target.state == "sent":
            if arrived_for is target:
                target.arrivals -= 1
            if state > RSP_I_DIRTY or (state == RSP_I_DIRTY and (
                    target.kind == INV_SET or not target.owner.excl >> host & 1)):
                target.resume_cycle = cycle
                self.log(ELOG_SNOOP_STATE, host, tag)
                return "bad_state"
            del tags.busy[tag]
            self.free_tag(host, tag, cycle)
            target.state = "answered"
            target.answer_cycle = cycle
            if state == RSP_I_DIRTY and target.owner.land:
                target.owner.landings.append(Landing(target, data, bool(poison)))
                target.settle_cycle = None
            else:
                target.settle_cycle = cycle + SETTLE_CYCLES
            return "match"
        if tag in tags.quarantined:
            held = tags.quarantined.pop(tag)
            self.free_tag(host, tag, cycle)
            self.note_change(host, held.kind, held.line, cycle + SETTLE_CYCLES)
            self.log(ELOG_SNOOP_LATE, host, tag)
            return "late"
        self.log(ELOG_SNOOP_TAG, host, tag)
        return "unknown"

    # TIMEOUTS
    def timeout_logged(self, cycle, host, tag):
        tags = self.tags[host]
        target = tags.busy.get(tag)
        # A tagless timeout is logged with tag 0. It is told from a timeout of
        # tag 0 by the time that snoop has been on the link.
        if tag == 0 and self.recently_exhausted(host, cycle) and (
                target is None or target.state not in ("sent", "timed_out_unlogged")
                or target.arrivals or cycle <= target.sent_cycle + self.timeout):
            return self.tagless_timeout(host)
        if target is None or target.state not in ("sent", "timed_out_unlogged"):
            raise ModelError(f"timeout logged for host {host} tag {tag}, which has no snoop "
                             "on the link")
        if target.arrivals:
            raise ModelError(f"host {host} tag {tag} timed out after its response arrived")
        if cycle <= target.sent_cycle + self.timeout:
            raise ModelError(f"host {host} tag {tag} timed out after "
                             f"{cycle - target.sent_cycle} cycles, timeout {self.timeout}")
        del tags.busy[tag]
        target.state = "timed_out"
        target.settle_cycle = cycle + SETTLE_CYCLES
        tags.timeouts += 1
        line = target.owner.set_index if target.kind == INV_SET else target.owner.line
        if self.quarantine == 0:
            tags.retired.add(tag)
        else:
            tags.quarantined[tag] = QuarantinedTag(tag, target.kind, line, tags.timeouts)
        released = [held for held in tags.quarantined.values()
                    if held.number == tags.timeouts - self.quarantine]
        for held in released:
            del tags.quarantined[held.tag]
            tags.retired.add(held.tag)
            self.note_change(host, held.kind, held.line, cycle + SETTLE_CYCLES)
        self.note_change(host, target.kind, line, cycle + SETTLE_CYCLES)
        if self.contained[host]:
            tags.retired.clear()
        self.timeouts_logged += 1
        return target

    def tagless_timeout(self, host):
        """A target that took its slot while its host had no tag timed out
        unsent. It quarantines nothing and does not count as a timeout of the
        host for the release of quarantined tags."""
        tags = self.tags[host]
        queued = sum(1 for target in self.targets_of_host(host) if target.state == "queued")
        if queued <= tags.tagless_unclaimed:
            raise ModelError(f"tagless timeout logged for host {host} with {queued} targets "
                             f"waiting for a tag and {tags.tagless_unclaimed} such timeouts "
                             "not yet done")
        tags.tagless_unclaimed += 1
        tags.tagless_total += 1
        self.timeouts_logged += 1
        return None

    def overdue(self, cycle, margin):
        """Targets that should have timed out by now."""
        late = []
        for host in range(self.hosts):
            for target in self.targets_of_host(host):
                if target.state != "sent" or target.arrivals:
                    continue
                start = max(target.sent_cycle + self.timeout, target.resume_cycle)
                if cycle > start + TIMEOUT_LATENESS + margin:
                    late.append(target)
        return late

    # LANDINGS
    def landing_asked(self, entry):
        request = self.requests.get(entry)
        if request is None:
            raise ModelError(f"landing asked for entry {entry}, which has no snoop")
        waiting = [landing for landing in request.landings if not landing.granted]
        if not waiting:
            raise ModelError(f"landing asked for entry {entry} without a dirty response")
        return waiting[0]

    def landing_granted(self, entry):
        self.landing_asked(entry).granted = True

    def line_written(self, cycle, entry, data):
        request = self.requests.get(entry)
        if request is None:
            raise ModelError(f"line written into entry {entry}, which has no snoop")
        granted = [landing for landing in request.landings
                   if landing.granted and not landing.written]
        if not granted:
            raise ModelError(f"line written into entry {entry} without a granted landing")
        landing = granted[0]
        if data != landing.data:
            raise ModelError(f"entry {entry} written with other data than the dirty response")
        landing.written = True
        landing.target.settle_cycle = cycle + SETTLE_CYCLES
        self.free_tag(landing.target.host, landing.target.tag, cycle)
        request.dirty = True
        request.poison = request.poison or landing.poison

    # DONE
    def resolve_on_done(self, cycle, targets, what):
        timed_out = False
        for target in targets.values():
            if target.state == "sent" and not target.arrivals and not self.prompt_log \
                    and cycle > target.sent_cycle + self.timeout:
                # Done and its timeout report can leave in either order.
                target.state = "timed_out_unlogged"
            tags = self.tags[target.host]
            if target.state == "queued" and tags.tagless_unclaimed:
                tags.tagless_unclaimed -= 1
                target.state = "timed_out_tagless"
            if not target.resolved:
                raise ModelError(f"{what} done while host {target.host} tag {target.tag} "
                                 f"is {target.state}")
            timed_out = timed_out or target.state != "answered"
        return timed_out

    def done(self, cycle, entry, dirty, poison, timed_out):
        request = self.requests.get(entry)
        if request is None:
            raise ModelError(f"done for entry {entry}, which has no snoop")
        expect_timed_out = self.resolve_on_done(cycle, request.targets, f"entry {entry}")
        for landing in request.landings:
            if not landing.written:
                raise ModelError(f"entry {entry} done before its dirty line was written")
        expected = (request.dirty, request.poison, expect_timed_out)
        seen = (bool(dirty), bool(poison), bool(timed_out))
        if seen != expected:
            raise ModelError(f"entry {entry} done (dirty, poison, timed out) = {seen}, "
                             f"expected {expected}")
        del self.requests[entry]
        return request

    def setinv_done(self, cycle, ident, timed_out_mask):
        setinv = self.setinvs.get(ident)
        if setinv is None:
            raise ModelError(f"set invalidation done with id {ident}, which has no request")
        self.resolve_on_done(cycle, setinv.targets, f"set invalidation {ident}")
        expected = 0
        for host, target in setinv.targets.items():
            if target.state != "answered":
                expected |= 1 << host
        if timed_out_mask != expected:
            raise ModelError(f"set invalidation {ident} done with timed-out hosts {timed_out_mask:#x}, "
                             f"expected {expected:#x}")
        del self.setinvs[ident]
        return setinv

    # EXCLUSIVE GRANTS
    def exclusive_grant(self, cycle, host, line):
        """A filter pass made host the exclusive holder of line."""
        for held in self.tags[host].quarantined.values():
            covered = held.line == (line & self.set_mask) if held.kind == INV_SET \
                else held.line == line
            if covered and not held.granted:
                held.granted = True
                self.note_change(host, held.kind, held.line, cycle + SETTLE_CYCLES)

    # WRITEBACK CHECK
    def writeback_check(self, cycle, host, line):
        """(live, quarantined, certain) for a WR_EVICT of line from host."""
        set_index = line & self.set_mask

        def matches(kind, value):
            return value == line if kind == INV else value == set_index

        certain = True
        live = False
        for target in self.targets_of_host(host):
            value = target.owner.set_index if target.kind == INV_SET else target.owner.line
            if not matches(target.kind, value):
                continue
            if target.owner.accept_cycle >= cycle:
                continue
            if target.state == "queued" and target.kind == INV:
                # A request is live once it has its slots, which one that
                # waits in its queue has not. A tagless target stops being
                # live at its timeout, which the model learns only at done.
                live = True
                if not target.owner.prompt or cycle <= target.owner.accept_cycle + PROMPT_CYCLES \
                        or self.recently_exhausted(host, cycle):
                    certain = False
            elif target.state in ("queued", "issued"):
                live = True
                if target.state == "queued" and self.recently_exhausted(host, cycle):
                    certain = False
            elif target.state == "sent":
                live = True
                if cycle >= target.sent_cycle + self.timeout and not target.arrivals:
                    certain = False
            elif target.settle_cycle is None or cycle <= target.settle_cycle \
                    or target.state == "timed_out_unlogged":
                certain = False
        quarantined = any(matches(held.kind, held.line) and not held.granted
                          for held in self.tags[host].quarantined.values())
        # A timeout not yet reported may have released any quarantined tag of the host.
        for target in self.targets_of_host(host):
            if target.state == "timed_out_unlogged" or (
                    target.state == "sent" and not target.arrivals and
                    cycle >= target.sent_cycle + self.timeout):
                certain = False
        self.changes = [change for change in self.changes if change[3] >= cycle]
        for change_host, kind, value, until in self.changes:
            if change_host == host and matches(kind, value):
                certain = False
        return live, quarantined, certain
