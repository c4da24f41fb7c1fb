import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import ATOP_ADD, LINE_BYTES, AccelEnv
from env.bias_watch import wait_answered
from env.uvm_env import DcohBaseTest, ModelOnlyTest
from model import spec
from model.reference import DcohModel, Request
from model.windows import Window
from test_gap_coherence import BUILD, wait_for

SNOOP_TIMEOUT = 60
QUARANTINE = 1
TAGLESS_WRITES = 12
HELD_LINES = spec.SNOOP_TAGS + TAGLESS_WRITES

# The background drain needs five APB transfers for each log entry, so the
# writes are spaced to let it keep up with their timeouts. The number of tags
# a silent host loses does not depend on the spacing.
WRITE_SPACING = 24
DRAIN_PERIOD = 16

# Window lines, in the shared window in 2H, one filter set each
HELD_BASE = 0x2000
FRESH_BASE = 0x2400
CONTROL_INDEX = 0x2480

# Every write is to a line with nothing else in flight on it (n = 0)
RESPONSE_BOUND = spec.BOUND_BASE + spec.BOUND_SNOOP_TIMEOUTS * SNOOP_TIMEOUT + spec.BOUND_SNOOP_EXTRA
# Cycles past the bound of the last write before the test gives up on it
WAIT_SLACK = 256

ATOMIC_OPERAND = 7
LATE_LIMIT = 256


# HELPERS
def for_builds(*builds):
    # Kept here rather than imported, because pyuvm adds the test to the
    # module that calls the decorator.
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


def address(env, host, index):
    return env.host_address(host, index, shared=env.two_hosts)


def timeout_entries(env, since=0, host=0):
    return [entry for entry in env.scoreboard.seen_log[since:]
            if entry.klass == spec.ELOG_SNOOP_TIMEOUT and entry.source == host]


class OtherWrites:
    """Full-line writes from lane 1 (the accelerator in 1H, host 1 in 2H),
    with the cycles of their handshakes and answers."""

    def __init__(self, env):
        self.env = env
        self.items = []  # (line, data, request or transfer)
        self.handshakes = {}  # id of a host request -> cycle of its handshake
        self.answers = {}  # id of an accelerator transfer -> cycle of its last response

    def send(self, index, line, data):
        env = self.env
        if env.has_accel:
            item = env.accel.write(line * LINE_BYTES, [data])
            cocotb.start_soon(self._stamp(item))
        else:
            item = traffic.write(env, 1, index, data, shared=True)
            env.send(item)
            cocotb.start_soon(self._note_handshake(item))
        self.items.append((line, data, item))
        return item

    async def _stamp(self, transfer):
        await transfer.finished.wait()
        self.answers[id(transfer)] = self.env.cycle

    async def _note_handshake(self, request):
        # Kept apart because the scoreboard moves accept_cycle on each time
        # it reports a tag past its bound.
        while request.accept_cycle < 0:
            await RisingEdge(self.env.dut.clk)
        self.handshakes[id(request)] = request.accept_cycle

    def handshake(self, item):
        if self.env.has_accel:
            return item.address_cycle
        return self.handshakes.get(id(item), -1)

    def answered(self, item):
        if self.env.has_accel:
            return self.answers.get(id(item), -1)
        return item.response_cycle

    def describe(self, item):
        return item.describe()

    async def wait(self, items=None, slack=WAIT_SLACK):
        """Wait until the writes are answered, or until the bound of the last
        one to be sent has passed. Returns the writes still unanswered."""
        env = self.env
        items = [entry[2] for entry in self.items] if items is None else items
        deadline = env.cycle + RESPONSE_BOUND + slack
        while env.cycle < deadline:
            if all(self.answered(item) >= 0 for item in items):
                break
            await RisingEdge(env.dut.clk)
        return [item for item in items if self.answered(item) < 0]

    def check_bound(self, items=None):
        """Every write answered within the response bound of its handshake.
        Returns the longest latency seen."""
        env = self.env
        items = [entry[2] for entry in self.items] if items is None else items
        longest = 0
        for item in items:
            start, end = self.handshake(item), self.answered(item)
            if end < 0:
                waited = env.cycle - start if start >= 0 else None
                env.error(f"{self.describe(item)} not answered, {waited} cycles after its handshake "
                          f"(bound {RESPONSE_BOUND})")
                continue
            latency = end - start
            longest = max(longest, latency)
            if latency > RESPONSE_BOUND:
                env.error(f"{self.describe(item)} answered after {latency} cycles, bound {RESPONSE_BOUND}")
        return longest


def other_atomic(env, index, line):
    """Atomic ADD from lane 1 that returns the old value."""
    if env.has_accel:
        return env.accel.atomic("load", line * LINE_BYTES, ATOMIC_OPERAND, op=ATOP_ADD, size=3)
    request = traffic.atomic(env, 1, index, spec.AMO_ADD, 1, 0, ATOMIC_OPERAND, shared=True)
    env.send(request)
    return request


async def wait_other(env, item):
    if env.has_accel:
        await wait_for(env, lambda: item.done, RESPONSE_BOUND + WAIT_SLACK, f"the answer of {item.describe()}")
    else:
        await wait_answered(env, [item], RESPONSE_BOUND + WAIT_SLACK)


async def settle(env):
    await env.wait_quiet()
    await ClockCycles(env.dut.clk, 256)
    await env.wait_quiet()


async def take_lines(env, host, indices, exclusive=False):
    """Cacheable reads of the lines by one host. Returns the DPA lines."""
    agent = env.host[host]
    send = agent.read_exclusive if exclusive else agent.read_shared
    reads = [send(address(env, host, index)) for index in indices]
    if None in reads:
        env.error(f"h{host} could not send every cacheable read")
        env.check()
    await wait_answered(env, reads)
    lines = [agent.dpa_line(address(env, host, index)) for index in indices]
    wanted = "E" if exclusive else "S"
    for line in lines:
        if agent.state(line) != wanted:
            env.error(f"h{host} holds line {line:#x} in {agent.state(line)} after its read, expected {wanted}")
    env.check()
    return lines


def expect_written_or_poisoned(env, line, data, what):
    """A full-line write whose snoop timed out may keep its data or leave the
    line poisoned, and the model leaves it open. Anything else is wrong."""
    got, poison = env.store.read(line)
    if not poison and got != data:
        env.error(f"line {line:#x} holds {got:#x} without poison after {what}, expected {data:#x} or poison")


def expect_line(env, line, data, what):
    got, poison = env.store.read(line)
    if (got, poison) != (data, False):
        env.error(f"line {line:#x} holds {got:#x} poison {int(poison)}, expected {what} ({data:#x})")


async def expect_irq_snoop_timeout(env, what):
    status = await env.registers.read(spec.REG_IRQ_STATUS)
    if not status & spec.IRQ_SNOOP_TIMEOUT:
        env.error(f"IRQ_STATUS {status:#x} after {what}, SNOOP_TIMEOUT not set")


async def clear_irq_snoop_timeout(env):
    await env.registers.write(spec.REG_IRQ_STATUS, spec.IRQ_SNOOP_TIMEOUT)
    status = await env.registers.read(spec.REG_IRQ_STATUS)
    if status & spec.IRQ_SNOOP_TIMEOUT:
        env.error("IRQ_STATUS.SNOOP_TIMEOUT did not clear on a write of one")


def check_exhaustion(env, since, lines):
    """Host 0 took one INV with a tag of its own for each of the first 256
    lines snooped, and none after. The rest timed out without a BISnp."""
    snoops = env.host[0].snoops[since:]
    tags = {snoop.tag for snoop in snoops}
    if len(snoops) != spec.SNOOP_TAGS or len(tags) != spec.SNOOP_TAGS:
        env.error(f"h0 took {len(snoops)} BISnp with {len(tags)} tags, expected {spec.SNOOP_TAGS} "
                  "with distinct tags and none once they were all lost")
    bad = [snoop for snoop in snoops if snoop.opcode != spec.SNP_INV or snoop.line not in lines or not snoop.silent]
    for snoop in bad[:4]:
        env.error(f"h0 took an unexpected snoop: {snoop}")
    snooped = {snoop.line for snoop in snoops}
    return [line for line in lines if line not in snooped]


class SnoopTagTest(DcohBaseTest):
    watchdog_cycles = 60_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(SNOOP_TIMEOUT)
        await env.registers.write(spec.REG_QUARANTINE, QUARANTINE)
        env.model.quarantine_limit = QUARANTINE
        await env.registers.write(spec.REG_CONTAIN_MASK, 0)
        env.model.contain_mask = 0
        cocotb.start_soon(env.log_drainer(DRAIN_PERIOD))
        self.writes = OtherWrites(env)
        await self.body(env)
        await env.finish(type(self).__name__)

    async def body(self, env):
        raise NotImplementedError

    async def hold_lines(self, env):
        """Host 0 takes the lines shared and then answers no snoop."""
        indices = [HELD_BASE + offset for offset in range(HELD_LINES)]
        lines = await take_lines(env, 0, indices)
        await env.wait_quiet()
        env.host[0].config.snoop_silent = True
        return indices, lines

    async def write_lines(self, env, indices, lines, data):
        for index, line in zip(indices, lines):
            self.writes.send(index, line, data(line))
            await ClockCycles(env.dut.clk, WRITE_SPACING)

    async def wait_writes(self, env, what):
        """Every write so far answered within its bound, or the test ends."""
        missing = await self.writes.wait()
        longest = self.writes.check_bound()
        if missing:
            env.log.info("%s: %d writes unanswered %d cycles after the last was sent",
                         what, len(missing), RESPONSE_BOUND + WAIT_SLACK)
        env.check()
        return longest


def line_data(line):
    return (0x5A5A_0000_0000_0000 | line) << 64 | line


# MODEL
class ModelDriver:
    """Feeds a two-host model requests to lines of the shared window by hand."""

    def __init__(self):
        self.model = DcohModel(two_hosts=True, has_accel=False, coherent=True)
        self.model.windows.windows[2] = Window(True, 0x300, 16, 0x080)
        self.model.quarantine_limit = QUARANTINE
        self.tags = [0, 0]
        self.cycle = 0

    def commit(self, host, opcode, index, data=0, **fields):
        channel = "rwd" if opcode in spec.RWD_OPCODES else "req"
        self.tags[host] += 1
        self.cycle += 1
        addr = (0x300 << 20) + (index << 6)
        request = Request(host, channel, opcode, self.tags[host], addr, data=data, **fields)
        self.model.accept(request, self.cycle)
        return self.model.commit(host, request.tag, request.line, self.cycle)

    def silent(self, tag, index):
        """Host 0 takes an INV of a line it holds and never answers it."""
        line = self.commit(0, spec.OP_RD_S, index).line
        self.commit(1, spec.OP_WR, index, data=index)
        self.model.snoop_timed_out(0, tag, line=line)
        self.model.host_release(0, line, "poison")

    def tagless(self):
        return [entry for entry in self.model.expected_log
                if (entry.klass, entry.source, entry.tag) == (spec.ELOG_SNOOP_TIMEOUT, 0, 0)]


def check_tagless_model():
    problems = []

    def expect(condition, text):
        if not condition:
            problems.append(text)

    # A write that waits when the last tag goes takes the timeout without one
    drive = ModelDriver()
    model = drive.model
    waiting_line = drive.commit(0, spec.OP_RD_S, 0x10).line
    for tag in range(spec.SNOOP_TAGS - 1):
        drive.silent(tag, 0x100 + tag)
    expect(not model.tags_exhausted(0), "255 lost tags exhaust host 0")
    waiting = drive.commit(1, spec.OP_WR, 0x10, data=1)
    expect(waiting.waiting_on == (0,), "a write must wait for host 0 while it has a tag")
    drive.silent(spec.SNOOP_TAGS - 1, 0x100 + spec.SNOOP_TAGS - 1)
    expect(model.tags_exhausted(0), "256 lost tags leave host 0 with a tag")
    expect(waiting.expect is not None and waiting.waiting_on == (), "the waiting write still waits for host 0")
    expect(waiting_line in model.undefined, "a full-line write behind a tagless timeout is not left open")
    expect(len(drive.tagless()) == 1 and model.tagless_timeouts == 1, "no tagless timeout logged for the write")
    held = [entry.tag for entry in model.quarantined if entry.host == 0]
    expect(held == [spec.SNOOP_TAGS - 1], f"quarantined tags {held}, expected only the last")

    # Later requests take it at once, and the other host is snooped as usual
    line = drive.commit(0, spec.OP_RD_S, 0x11).line
    atomic = drive.commit(1, spec.OP_ATOMIC, 0x11, data=1, amo_op=spec.AMO_ADD, amo_size=1)
    expect(atomic.expect is not None and atomic.expect.poison, "an atomic past the last tag gets no poison")
    expect(model.read_line(line)[1], "the line is not poisoned by the tagless timeout")
    other = drive.commit(1, spec.OP_RD_E, 0x12)
    store = drive.commit(0, spec.OP_WR, 0x12, data=2)
    expect(store.waiting_on == (1,), "host 1 is not snooped while host 0 has no tag")
    model.host_release(1, other.line, "clean")
    expect(store.expect is not None and model.read_line(other.line) == (2, False), "write after host 1's answer")
    expect(len(drive.tagless()) == 2, "tagless timeouts miscounted")

    # A late answer frees the quarantined tag, and host 0 is snooped again
    model.late_answer(0, spec.SNOOP_TAGS - 1)
    expect(not model.tags_exhausted(0), "a late answer gives host 0 no tag back")
    drive.commit(0, spec.OP_RD_S, 0x13)
    store = drive.commit(1, spec.OP_WR, 0x13, data=3)
    expect(store.waiting_on == (0,), "host 0 is not snooped after its tag came back")
    expect(len(drive.tagless()) == 2, "a tagless timeout after the late answer")
    expect(not model.problems, f"model problems {model.problems}")

    # Both hosts snooped, host 0 times out without a tag before host 1 answers
    drive = ModelDriver()
    model = drive.model
    line = drive.commit(0, spec.OP_RD_S, 0x20).line
    drive.commit(1, spec.OP_RD_S, 0x20)
    for tag in range(spec.SNOOP_TAGS - 1):
        drive.silent(tag, 0x100 + tag)
    atomic = drive.commit(1, spec.OP_ATOMIC, 0x20, data=1, amo_op=spec.AMO_ADD, amo_size=1)
    expect(atomic.waiting_on == (0, 1), "an atomic of a line both hosts share must snoop both")
    drive.silent(spec.SNOOP_TAGS - 1, 0x100 + spec.SNOOP_TAGS - 1)
    expect(atomic.waiting_on == (1,), "the atomic still waits for host 0 after its last tag went")
    model.host_release(1, line, "clean")
    expect(atomic.expect is not None and atomic.expect.poison,
           "the atomic lost the poison of host 0's tagless timeout when host 1 answered")
    required = [entry for entry in model.expected_log
                if entry.klass == spec.ELOG_MEM_POISON and not entry.optional]
    expect(not required, "a memory poison entry is required for poison that came from a snoop timeout")
    expect(not model.problems, f"model problems {model.problems}")
    return problems


@for_builds("2h")
class test_model_tagless_timeouts(ModelOnlyTest):
    """The reference model times out a snoop without a tag once host 0's 256
    tags are quarantined or retired, and snoops it again after a late answer.
    An atomic that snoops both hosts keeps the poison of host 0's tagless
    timeout when host 1 answers after it."""

    async def scenario(self, env):
        problems = check_tagless_model()
        assert not problems, "; ".join(problems)


# EXHAUSTED BY SILENT SNOOPS
@for_builds("1h", "2h")
class test_writes_past_lost_snoop_tags(SnoopTagTest):
    """Host 0 takes 268 lines shared and then answers no snoop, with
    SNOOP_TIMEOUT 60, QUARANTINE 1 and CONTAIN_MASK 0. Lane 1 writes each
    line in full. The first 256 INV take host 0's 256 tags and time out, and
    the other 12 writes time out without a BISnp. Every write is answered
    within the response bound and every timeout is logged and counted."""

    async def body(self, env):
        holder = env.host[0]
        indices, lines = await self.hold_lines(env)
        snoop_mark = len(holder.snoops)
        log_mark = len(env.scoreboard.seen_log)
        tagless_mark = env.model.tagless_timeouts

        await self.write_lines(env, indices, lines, line_data)
        longest = await self.wait_writes(env, "silent host 0")
        await settle(env)
        await env.drain_log()

        unsnooped = check_exhaustion(env, snoop_mark, lines)
        exhausted = holder.snoops[-1].cycle if holder.snoops[snoop_mark:] else None
        timeouts = timeout_entries(env, log_mark)
        tagless = env.model.tagless_timeouts - tagless_mark
        env.log.info("h0 took its last tagged INV at cycle %s, %d writes then timed out without a BISnp, "
                     "%d ElogSnoopTimeout logged, longest write latency %d of bound %d",
                     exhausted, len(unsnooped), len(timeouts), longest, RESPONSE_BOUND)
        if len(unsnooped) != TAGLESS_WRITES or tagless != TAGLESS_WRITES:
            env.error(f"{len(unsnooped)} lines written without a BISnp and {tagless} tagless timeouts "
                      f"in the model, expected {TAGLESS_WRITES}")
        if len(timeouts) != HELD_LINES:
            env.error(f"{len(timeouts)} ElogSnoopTimeout entries for h0, expected {HELD_LINES}")
        for line in lines:
            expect_written_or_poisoned(env, line, line_data(line), "its write")
        await expect_irq_snoop_timeout(env, "the timeouts")


# A LATE ANSWER GIVES BACK A TAG
@for_builds("1h", "2h")
class test_late_answer_frees_lost_tag(SnoopTagTest):
    """Host 0 loses all its tags as in the fault, with the 256th INV sent
    alone so that its tag is the one left quarantined. The last 12 writes and
    an atomic time out without a BISnp and set IRQ_STATUS.SNOOP_TIMEOUT
    again. Host 0 then answers the quarantined INV late, which is logged and
    frees the tag, and the next write to a line it holds sends a BISnp with
    that tag, is answered and completes without poison."""

    async def body(self, env):
        holder = env.host[0]
        indices, lines = await self.hold_lines(env)
        snoop_mark = len(holder.snoops)
        log_mark = len(env.scoreboard.seen_log)
        last = spec.SNOOP_TAGS - 1

        # EVERY TAG BUT ONE LOST, THEN THE LAST
        await self.write_lines(env, indices[:last], lines[:last], line_data)
        await self.wait_writes(env, "the first 255 writes")
        await self.write_lines(env, indices[last:last + 1], lines[last:last + 1], line_data)
        await self.wait_writes(env, "the 256th write")
        await settle(env)
        quarantined = holder.snoops[-1]
        if len(holder.snoops) - snoop_mark != spec.SNOOP_TAGS or quarantined.line != lines[last]:
            env.error(f"h0 took {len(holder.snoops) - snoop_mark} INVs, the last of line {quarantined.line:#x}, "
                      f"expected {spec.SNOOP_TAGS} ending with line {lines[last]:#x}")
            env.check()
        await expect_irq_snoop_timeout(env, "the tagged timeouts")
        await clear_irq_snoop_timeout(env)

        # WITHOUT A TAG
        fresh_index = FRESH_BASE
        (fresh,) = await take_lines(env, 0, [fresh_index])
        tagless_mark = env.model.tagless_timeouts
        await self.write_lines(env, indices[last + 1:], lines[last + 1:], line_data)
        atomic = other_atomic(env, fresh_index, fresh)
        await self.wait_writes(env, "the writes past the last tag")
        await wait_other(env, atomic)
        await settle(env)
        check_exhaustion(env, snoop_mark, lines)
        tagless = env.model.tagless_timeouts - tagless_mark
        if tagless != TAGLESS_WRITES + 1:
            env.error(f"{tagless} tagless timeouts in the model, expected {TAGLESS_WRITES + 1}")
        if not env.store.read(fresh)[1]:
            env.error(f"line {fresh:#x} is not poisoned after the atomic's snoop timed out")
        await expect_irq_snoop_timeout(env, "the timeouts without a tag")
        await env.drain_log()
        timeouts = timeout_entries(env, log_mark)
        env.log.info("h0 lost its last tag to INV tag %d of line %#x, %d ElogSnoopTimeout logged after "
                     "%d more timeouts without a tag", quarantined.tag, quarantined.line, len(timeouts), tagless)
        if len(timeouts) != HELD_LINES + 1:
            env.error(f"{len(timeouts)} ElogSnoopTimeout entries for h0, expected {HELD_LINES + 1}")

        # LATE ANSWER
        late_mark = len(env.scoreboard.seen_log)
        holder.answer_late(quarantined)
        await wait_for(env, lambda: quarantined.answered_cycle is not None, LATE_LIMIT,
                       f"the handshake of h0's late answer to tag {quarantined.tag}")
        await settle(env)
        await env.drain_log()
        late = [entry for entry in env.scoreboard.seen_log[late_mark:]
                if (entry.klass, entry.source, entry.tag) == (spec.ELOG_SNOOP_LATE, 0, quarantined.tag)]
        if len(late) != 1:
            found = [(entry.klass, entry.source, entry.tag) for entry in env.scoreboard.seen_log[late_mark:]]
            env.error(f"late answer to tag {quarantined.tag} logged as (class, source, tag) {found}, "
                      f"expected one ElogSnoopLate")

        # SNOOPED WITH A TAG AGAIN
        holder.config.snoop_silent = False
        (regained,) = await take_lines(env, 0, [FRESH_BASE + 1])
        snoop_mark = len(holder.snoops)
        write = self.writes.send(FRESH_BASE + 1, regained, line_data(regained))
        await self.wait_writes(env, "the write after the late answer")
        await settle(env)
        snoops = holder.snoops[snoop_mark:]
        if len(snoops) != 1 or snoops[0].line != regained or snoops[0].silent or snoops[0].answered_cycle is None:
            env.error(f"h0 took {len(snoops)} snoops for the write of line {regained:#x}, expected one INV "
                      "that it answered")
        elif snoops[0].tag != quarantined.tag:
            env.error(f"INV of line {regained:#x} carries tag {snoops[0].tag}, but the only free tag of h0 "
                      f"is {quarantined.tag}")
        else:
            env.log.info("INV tag %d of line %#x taken at cycle %d and answered, write answered at cycle %d",
                         snoops[0].tag, regained, snoops[0].cycle, self.writes.answered(write))
        expect_line(env, regained, line_data(regained), "the write after the late answer")


# THE OTHER HOST IS SNOOPED AS USUAL
@for_builds("2h")
class test_other_host_snooped_while_tags_lost(SnoopTagTest):
    """While host 0 has lost every tag as in the fault, host 1 holds a line
    modified that host 0 writes, and host 0 holds a line that host 1's
    atomic reads. Host 1 takes the INV of its line and answers it, and host
    0's write stores its data. The atomic times out without a BISnp and
    returns poison."""

    async def body(self, env):
        holder, other = env.host
        indices, lines = await self.hold_lines(env)
        snoop_mark = len(holder.snoops)
        await self.write_lines(env, indices, lines, line_data)
        await self.wait_writes(env, "silent host 0")
        await settle(env)
        check_exhaustion(env, snoop_mark, lines)

        # BOTH AT ONCE
        (held_by_other,) = await take_lines(env, 1, [CONTROL_INDEX], exclusive=True)
        other.modify(held_by_other, line_data(held_by_other) ^ 1)
        (held_by_silent,) = await take_lines(env, 0, [CONTROL_INDEX + 1])
        other_mark = len(other.snoops)
        tagless_mark = env.model.tagless_timeouts
        write = traffic.write(env, 0, CONTROL_INDEX, line_data(held_by_other), shared=True)
        env.send(write)
        atomic = other_atomic(env, CONTROL_INDEX + 1, held_by_silent)
        await wait_answered(env, [write, atomic], RESPONSE_BOUND + WAIT_SLACK)
        await settle(env)

        snoops = other.snoops[other_mark:]
        if len(snoops) != 1 or snoops[0].line != held_by_other or snoops[0].answered_cycle is None:
            env.error(f"h1 took {len(snoops)} snoops for h0's write of line {held_by_other:#x}, "
                      "expected one INV that it answered")
        else:
            env.log.info("h1 took INV tag %d of line %#x at cycle %d and answered at cycle %d, h0's write "
                         "answered after %d cycles", snoops[0].tag, held_by_other, snoops[0].cycle,
                         snoops[0].answered_cycle, write.response_cycle - write.accept_cycle)
        if env.model.tagless_timeouts - tagless_mark != 1:
            env.error(f"{env.model.tagless_timeouts - tagless_mark} tagless timeouts for the atomic, expected one")
        check_exhaustion(env, snoop_mark, lines)
        expect_line(env, held_by_other, line_data(held_by_other), "h0's write")
        if not env.store.read(held_by_silent)[1]:
            env.error(f"line {held_by_silent:#x} is not poisoned after the atomic's snoop timed out")
