import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import ATOP_ADD, LINE_BYTES, AccelEnv
from env.bias_watch import wait_answered
from env.signals import value_of
from env.uvm_env import DcohBaseTest
from model import spec
from model.reference import Request
from test_gap_coherence import (
    ANSWER_LIMIT,
    BUILD,
    hold_line,
    inject_filter_error,
    settle,
    take_filter_errors,
    wait_for,
)

# Window lines, in the shared window in 2H, each in a filter set of its own
OWNER_INDEX = 0x7400
BOTH_SET_INDEX = 0x7440
ROGUE_SECOND_INDEX = 0x7480
NOBODY_INDEX = 0x74C0
SWEEP_INDEX = 0x7500
PARKED_INDEX = 0x7C40
RACE_INDEX = 0x7D00
QUIET_INDEX = 0x8000
OWNER_QUIET_INDEX = 0x9000

HOST_DATA = 0x5151_0000_0000_0003
ROGUE_DATA = 0xDEAD_0000_0000_0077
OTHER_ROGUE_DATA = 0xBEEF_0000_0000_0066
ATOMIC_OPERAND = 5

BLOCK_INDEXES = (0x7010, 0x7011, 0x7012, 0x7013)
PASS_WAIT_CYCLES = 64
SWEEP_BEFORE = 18
SWEEP_AFTER = 2
QUIET_SWEEP_BEFORE = 24  # from the atomic's memory read
RACE_DELAYS = range(-3, 5)
CHECKER_PATH = ("u_core", "u_tracker", "u_tracker_chk")


# HELPERS
def for_builds(*builds):
    # Kept here rather than imported, because pyuvm adds the test to the
    # module that calls the decorator.
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


def address(env, host, index):
    return env.host_address(host, index, shared=env.two_hosts)


def send_target_atomic(env, index, line):
    """Atomic ADD from lane 1: host 1's in 2H, the accelerator's in 1H."""
    if env.has_accel:
        return env.accel.atomic("load", line * LINE_BYTES, ATOMIC_OPERAND, op=ATOP_ADD, size=3)
    request = traffic.atomic(env, 1, index, spec.AMO_ADD, 1, 0, ATOMIC_OPERAND, shared=True)
    env.send(request)
    return request


async def wait_target(env, target):
    if env.has_accel:
        await env.accel.wait([target])
    else:
        await wait_answered(env, [target], ANSWER_LIMIT)


def target_answered(env, target):
    if env.has_accel:
        return target.done
    return target.response_cycle >= 0


class PassBlocker:
    """Locks four other filter sets with uncorrectable errors and holds one
    host's answers to their INV_SET, so that every set lock entry is taken.
    A further error in a line's set then refuses the line's pass without
    locking the set. Flipping the bits back lets a later pass through
    normally, and releasing the answers lets the set lock instead."""

    def __init__(self, env):
        self.env = env
        self.agent = env.host[1] if env.two_hosts else env.host[0]
        self.reads = []

    async def lock_others(self):
        env = self.env
        mark = len(self.agent.snoops)
        self.agent.hold_snoops()
        lines = []
        for index in BLOCK_INDEXES:
            line = env.host[0].dpa_line(address(env, 0, index))
            inject_filter_error(env, line)
            lines.append(line)
            request = traffic.read(env, 0, index, shared=env.two_hosts)
            env.send(request)
            self.reads.append(request)

        def all_taken():
            return all(took_set_snoop(self.agent, line, env.filter_sets, mark) for line in lines)

        await wait_for(env, all_taken, ANSWER_LIMIT, f"h{self.agent.host}'s INV_SET of the four blocking sets")

    def release(self):
        self.agent.release_snoops()

    async def close(self):
        self.release()
        await wait_answered(self.env, self.reads, ANSWER_LIMIT)
        self.reads = []


async def refuse_pass(env, line, target):
    """An error in the line's set refuses the target's pass while every lock
    entry is taken."""
    inject_filter_error(env, line)
    await ClockCycles(env.dut.clk, PASS_WAIT_CYCLES)
    expect_waiting(env, target, "its set had an error")


def rogue_writeback(env, host, index, line, data):
    """A WR_EVICT of a line the host does not hold, as a host whose copy
    timed out would send it."""
    request = Request(host, "rwd", spec.OP_WR_EVICT, env.free_tag(host), address(env, host, index), data=data)
    env.model.host_release(host, line, "writeback", data, request)
    env.send(request)
    return request


async def writeback_merged(env, request, what):
    """The writeback is answered and takes no tracker entry."""
    await wait_answered(env, [request], ANSWER_LIMIT)
    if request.commit_cycle >= 0:
        env.error(f"{what} {request.describe()} took a tracker entry at cycle {request.commit_cycle}, "
                  "so it did not merge into the waiting entry")


def record_writebacks(agent):
    """List every writeback the host agent sends from now on."""
    sent = []
    evict = agent.evict

    def recording(line, force=False):
        request = evict(line, force)
        if request is not None:
            sent.append(request)
        return request

    agent.evict = recording
    return sent


def expect_waiting(env, target, what):
    if target_answered(env, target):
        env.error(f"the target was answered before {what}, so it never waited for its pass")


def expect_line(env, line, data, what):
    got, poison = env.store.read(line)
    if (got, poison) != (data, False):
        env.error(f"line {line:#x} holds {got:#x} poison {int(poison)}, expected {what} ({data:#x})")


def stale_entries(env, since):
    return [entry for entry in env.scoreboard.seen_log[since:] if entry.klass == spec.ELOG_STALE_WRITEBACK]


def checker_count(env, name):
    """A cover count kept by the tracker checker, or None when it cannot be read."""
    handle = env.dut
    try:
        for part in CHECKER_PATH + (name,):
            handle = getattr(handle, part)
    except AttributeError:
        return None
    return value_of(handle)


def added(data, size, operand):
    """The line after an atomic ADD of the operand at offset 0."""
    mask = (1 << spec.AMO_SIZE_BITS[size]) - 1
    return (data & ~mask) | (((data & mask) + operand) & mask)


def took_set_snoop(agent, line, filter_sets, since=0):
    return any(snoop.opcode == spec.SNP_INV_SET and snoop.covers(line, filter_sets)
               for snoop in agent.snoops[since:])


class WritebackTest(DcohBaseTest):
    watchdog_cycles = 40_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv

    async def scenario(self, env):
        env.require_commit_monitor()
        await self.body(env)
        await env.finish(type(self).__name__)

    async def body(self, env):
        raise NotImplementedError


# OWNER AFTER A SET ERROR REFUSAL
@for_builds("1h", "2h")
class test_owner_writeback_after_set_error_refusal(WritebackTest):
    """Host 0 holds a line modified and writes it back while an atomic from
    lane 1 waits for its filter pass, with no snoop of the line live. The
    pass was refused by an error in the line's set while every set lock
    entry was taken, and once one is free the set is locked and
    invalidated. Host 0 owned the line, so its data must stand and the
    atomic adds to it."""

    async def body(self, env):
        holder = env.host[0]
        index = OWNER_INDEX
        line = await hold_line(env, 0, address(env, 0, index), HOST_DATA)
        await settle(env)

        blocker = PassBlocker(env)
        await blocker.lock_others()
        target = send_target_atomic(env, index, line)
        await refuse_pass(env, line, target)
        await writeback_merged(env, holder.evict(line), "h0's")
        expect_waiting(env, target, "h0's writeback merged")

        # SET LOCKED AND INVALIDATED
        mark = len(holder.snoops)
        await blocker.close()
        await wait_target(env, target)
        await settle(env)
        if not took_set_snoop(holder, line, env.filter_sets, mark):
            env.error(f"h0 took no INV_SET of the set of line {line:#x}, so the set was never invalidated")

        expect_line(env, line, HOST_DATA + ATOMIC_OPERAND, "h0's data plus the atomic's operand")
        await env.drain_log()
        if stale_entries(env, 0):
            env.error("a writeback was logged stale")
        await take_filter_errors(env, len(BLOCK_INDEXES) + 1)


# FIRST PLACE AHEAD OF THE FIRST REFUSAL
@for_builds("1h", "2h")
class test_merged_writeback_kept_through_set_invalidation(WritebackTest):
    """Host 0 holds a line modified whose set has an uncorrectable error that
    no pass has met yet. An atomic from lane 1 and host 0's writeback are
    sent a sweep of cycles apart, so that in some trials the writeback merges
    while the atomic waits for its first pass, with no snoop of host 0 live.
    That pass is refused by the locked set and the set invalidated. Host 0's
    data is kept in every trial, whether it merged or took an entry, and the
    atomic adds to it."""

    async def body(self, env):
        rows = []
        for number, delay in enumerate(RACE_DELAYS):
            rows.append(await self.trial(env, number, delay))
        for delay, merged, accept, set_snoop in rows:
            env.log.info("delay %2d: writeback %s, handshake %s and INV_SET to h0 %s cycles after the atomic's send",
                         delay, "merged" if merged else "took an entry", accept, set_snoop)
        if not any(merged for _, merged, accept, set_snoop in rows
                   if set_snoop is None or accept is None or accept < set_snoop):
            env.error("no trial merged the writeback ahead of the INV_SET, so none reached the case")
        await take_filter_errors(env, len(RACE_DELAYS))

    async def trial(self, env, number, delay):
        holder = env.host[0]
        index = RACE_INDEX + number * 64
        data = HOST_DATA + (number << 32)
        line = await hold_line(env, 0, address(env, 0, index), data)
        await settle(env)
        log_mark = len(env.scoreboard.seen_log)
        snoop_mark = len(holder.snoops)
        sent = record_writebacks(holder)

        inject_filter_error(env, line)
        start = env.cycle
        if delay < 0:
            holder.evict(line)
            await ClockCycles(env.dut.clk, -delay)
        target = send_target_atomic(env, index, line)
        if delay >= 0:
            await ClockCycles(env.dut.clk, delay)
            holder.evict(line)
        await wait_target(env, target)
        await settle(env)
        del holder.evict

        if len(sent) != 1:
            env.error(f"trial {number}: h0 sent {len(sent)} writebacks of line {line:#x}, expected one")
            env.check()
        expect_line(env, line, data + ATOMIC_OPERAND, f"h0's data plus the atomic's operand (trial {number})")
        await env.drain_log()
        if stale_entries(env, log_mark):
            env.error(f"trial {number}: h0's writeback was logged stale")
        set_snoops = [snoop.cycle for snoop in holder.snoops[snoop_mark:]
                      if snoop.opcode == spec.SNP_INV_SET and snoop.covers(line, env.filter_sets)]
        if not set_snoops:
            env.error(f"trial {number}: h0 took no INV_SET of the set of line {line:#x}")
        return (
            delay,
            sent[0].commit_cycle < 0,
            sent[0].accept_cycle - start,
            set_snoops[0] - start if set_snoops else None,
        )


# BOTH HOSTS UNDER SET INVALIDATION
@for_builds("2h")
class test_owner_first_under_set_invalidation(WritebackTest):
    """Host 0 holds a line modified and both hosts hold back their answers
    to the INV_SET of its set, which an atomic from host 1 meets. Host 0's
    writeback merges first and host 1, which does not hold the line, sends a
    WR_EVICT of it second. The first kept writeback stands, so host 1's is
    stale."""

    async def body(self, env):
        holder = env.host[0]
        index = BOTH_SET_INDEX
        line = await hold_line(env, 0, address(env, 0, index), HOST_DATA)
        await settle(env)

        # BOTH INV_SET LIVE
        sent = record_writebacks(holder)
        for agent in env.host:
            agent.hold_snoops()
        inject_filter_error(env, line)
        target = send_target_atomic(env, index, line)

        def both_taken():
            return all(took_set_snoop(agent, line, env.filter_sets) for agent in env.host)

        await wait_for(env, both_taken, ANSWER_LIMIT, "the INV_SET of both hosts")
        if len(sent) != 1:
            env.error(f"h0 sent {len(sent)} WR_EVICT for its INV_SET, expected one")
            env.check()
        await writeback_merged(env, sent[0], "h0's")
        rogue = rogue_writeback(env, 1, index, line, ROGUE_DATA)
        await writeback_merged(env, rogue, "h1's")
        expect_waiting(env, target, "both writebacks merged")
        for agent in env.host:
            agent.release_snoops()
        await wait_target(env, target)
        await settle(env)

        expect_line(env, line, HOST_DATA + ATOMIC_OPERAND, "h0's data plus the atomic's operand")
        await take_filter_errors(env, 1)


# OWNER FIRST, ROGUE SECOND, AFTER A SET ERROR REFUSAL
@for_builds("2h")
class test_rogue_second_after_set_error_refusal(WritebackTest):
    """Host 0, the exclusive holder, writes back while an atomic from host 1
    waits for its pass with no snoop of the line live, and host 1's rogue
    WR_EVICT of the line merges second. The pass was refused by an error in
    the line's set while every lock entry was taken, and the set is then
    locked and invalidated. Host 0's data stands and host 1's is logged
    stale."""

    async def body(self, env):
        holder = env.host[0]
        index = ROGUE_SECOND_INDEX
        line = await hold_line(env, 0, address(env, 0, index), HOST_DATA)
        await settle(env)

        blocker = PassBlocker(env)
        await blocker.lock_others()
        target = send_target_atomic(env, index, line)
        await refuse_pass(env, line, target)
        await writeback_merged(env, holder.evict(line), "h0's")
        rogue = rogue_writeback(env, 1, index, line, ROGUE_DATA)
        await writeback_merged(env, rogue, "h1's")
        expect_waiting(env, target, "both writebacks merged")

        await blocker.close()
        await wait_target(env, target)
        await settle(env)

        expect_line(env, line, HOST_DATA + ATOMIC_OPERAND, "h0's data plus the atomic's operand")
        await env.drain_log()
        sources = [entry.source for entry in stale_entries(env, 0)]
        if sources != [1]:
            env.error(f"stale writebacks logged from sources {sources}, expected [1]")
        await take_filter_errors(env, len(BLOCK_INDEXES) + 1)


# TWO STALE PLACES AT ONE PASS
@for_builds("2h")
class test_two_stale_places_at_one_pass(WritebackTest):
    """Both hosts send a WR_EVICT of a line neither holds while a read from
    host 1 waits for its pass, refused by an error in its set that the
    testbench then clears. The pass finds neither host holding the line, so
    both are stale and each is logged, and memory keeps its data."""

    async def body(self, env):
        index = NOBODY_INDEX
        line = env.host[0].dpa_line(address(env, 0, index))
        before = env.store.read(line)

        blocker = PassBlocker(env)
        await blocker.lock_others()
        target = traffic.read(env, 1, index, shared=True)
        env.send(target)
        await refuse_pass(env, line, target)
        await writeback_merged(env, rogue_writeback(env, 0, index, line, OTHER_ROGUE_DATA), "h0's")
        await writeback_merged(env, rogue_writeback(env, 1, index, line, ROGUE_DATA), "h1's")
        expect_waiting(env, target, "both writebacks merged")

        # Flipping the bits back lets the next pass through clean
        inject_filter_error(env, line)
        blocker.release()
        await wait_target(env, target)
        await blocker.close()
        await settle(env)

        if env.store.read(line) != before:
            data, poison = env.store.read(line)
            env.error(f"line {line:#x} holds {data:#x} poison {int(poison)}, expected its old data "
                      f"{before[0]:#x}")
        await env.drain_log()
        sources = sorted(entry.source for entry in stale_entries(env, 0))
        if sources != [0, 1]:
            env.error(f"stale writebacks logged from sources {sources}, expected [0, 1]")
        await take_filter_errors(env, len(BLOCK_INDEXES))


# SECOND PLACE AROUND THE PASS
@for_builds("2h")
class test_second_place_around_pass(WritebackTest):
    """A rogue WR_EVICT from host 1 takes the first place of an atomic from
    host 1 whose pass an error in its set refuses. The testbench clears the
    error and lets the other sets go, and host 0, the exclusive holder,
    writes back at a sweep of cycles around the atomic's next pass. In every
    trial host 0's data stands and exactly one stale writeback, host 1's, is
    logged."""

    watchdog_cycles = 80_000

    async def body(self, env):
        self.env_ = env
        # A trial with no writeback from host 0 times its INV from the clear
        gap = (await self.trial(0, None))["inv"]
        if gap is None:
            env.error("the atomic sent h0 no INV, so the sweep cannot be placed")
            return
        rows = []
        for number, offset in enumerate(range(gap - SWEEP_BEFORE, gap + SWEEP_AFTER), start=1):
            rows.append(await self.trial(number, offset))
        env.log.info("INV to h0 %d cycles after the clear", gap)
        for row in rows:
            env.log.info("offset %3d: WR_EVICT handshake %s, INV %s (cycles after the clear)",
                         row["offset"], row["accept"], row["inv"])
        written = [row for row in rows if row["accept"] is not None]
        crossed = [row for row in written if row["inv"] is not None and row["inv"] <= row["accept"]]
        quiet = [row for row in written if row["inv"] is None]
        env.log.info("%d trials wrote back, %d of them after h0 took its INV, %d with no INV to h0; "
                     "%d trials found the INV first and answered it dirty",
                     len(written), len(crossed), len(quiet), len(rows) - len(written))
        if len(written) == len(rows) or not written:
            env.error("the sweep never crossed the INV to h0, so it missed the pass")

    async def trial(self, number, offset):
        env = self.env_
        holder = env.host[0]
        index = SWEEP_INDEX + number * 64
        data = HOST_DATA + (number << 32)
        line = await hold_line(env, 0, address(env, 0, index), data)
        await settle(env)
        log_mark = len(env.scoreboard.seen_log)

        blocker = PassBlocker(env)
        await blocker.lock_others()
        target = send_target_atomic(env, index, line)
        await refuse_pass(env, line, target)
        await writeback_merged(env, rogue_writeback(env, 1, index, line, ROGUE_DATA), "h1's")
        expect_waiting(env, target, "h1's writeback merged")

        # CLEAR AND HOST 0'S WRITEBACK
        snoop_mark = len(holder.snoops)
        writeback = None
        if offset is not None and offset < 0:
            writeback = holder.evict(line)
            await ClockCycles(env.dut.clk, -offset)
        inject_filter_error(env, line)
        blocker.release()
        clear_cycle = env.cycle
        if offset is not None and offset >= 0:
            while env.cycle < clear_cycle + offset:
                await RisingEdge(env.dut.clk)
            writeback = holder.evict(line)
        await wait_target(env, target)
        await blocker.close()
        await settle(env)

        expect_line(env, line, data + ATOMIC_OPERAND, f"h0's data plus the atomic's operand (trial {number})")
        await env.drain_log()
        sources = [entry.source for entry in stale_entries(env, log_mark)]
        if sources != [1]:
            env.error(f"trial {number}: stale writebacks logged from sources {sources}, expected [1]")
        await take_filter_errors(env, len(BLOCK_INDEXES))
        invs = [snoop.cycle for snoop in holder.snoops[snoop_mark:] if snoop.line == line]
        return {
            "offset": offset,
            "accept": None if writeback is None else writeback.accept_cycle - clear_cycle,
            "inv": invs[0] - clear_cycle if invs else None,
        }


# PARKED SECOND PLACE
@for_builds("2h")
class test_parked_writeback_written_first(WritebackTest):
    """A rogue WR_EVICT from host 1 lands in the first place of an atomic
    from host 1 after an error in its set refused the atomic's pass, and host
    0, the exclusive holder, then writes the line back. Its data finds the
    rogue data in the slot, so it waits in its own entry. The testbench
    clears the error and the pass finds host 0 the holder: host 1's place is
    stale and host 0's is kept, so host 0's entry writes its data to memory
    and the atomic reads it from there. The rogue data never reaches
    memory."""

    async def body(self, env):
        holder = env.host[0]
        index = PARKED_INDEX
        line = await hold_line(env, 0, address(env, 0, index), HOST_DATA)
        await settle(env)
        log_mark = len(env.scoreboard.seen_log)

        writes = []
        on_write = env.on_memory_write

        def recording(written, data, poison):
            if written == line:
                writes.append((env.cycle, data, bool(poison)))
            on_write(written, data, poison)

        env.on_memory_write = recording

        blocker = PassBlocker(env)
        await blocker.lock_others()
        target = send_target_atomic(env, index, line)
        await refuse_pass(env, line, target)
        await writeback_merged(env, rogue_writeback(env, 1, index, line, ROGUE_DATA), "h1's")
        await writeback_merged(env, holder.evict(line), "h0's")
        expect_waiting(env, target, "both writebacks merged")

        inject_filter_error(env, line)
        blocker.release()
        await wait_target(env, target)
        await blocker.close()
        await settle(env)
        del env.on_memory_write

        expect_line(env, line, HOST_DATA + ATOMIC_OPERAND, "h0's data plus the atomic's operand")
        await env.drain_log()
        sources = [entry.source for entry in stale_entries(env, log_mark)]
        if sources != [1]:
            env.error(f"stale writebacks logged from sources {sources}, expected [1]")
        env.log.info("memory writes of line %#x: %s", line,
                     ", ".join(f"cycle {cycle} data {data:#x} poison {int(poison)}"
                               for cycle, data, poison in writes))
        datas = [data for _, data, _ in writes]
        if ROGUE_DATA in datas:
            env.error(f"h1's rogue data reached memory for line {line:#x}")
        if HOST_DATA not in datas:
            env.error(f"h0's parked data was never written to memory for line {line:#x}, "
                      "so it did not wait in its own entry")
        elif HOST_DATA + ATOMIC_OPERAND in datas and \
                datas.index(HOST_DATA) > datas.index(HOST_DATA + ATOMIC_OPERAND):
            env.error("h0's parked data was written after the atomic's result")
        await take_filter_errors(env, len(BLOCK_INDEXES))


# SECOND PLACE AT A PASS THAT DOES NOT SNOOP IT
class QuietPassSweep(WritebackTest):
    """Host 0's writeback takes the first place of an atomic from host 1
    whose pass an error in its set refuses. The testbench clears the error
    and lets the other sets go, and host 1 sends a rogue WR_EVICT of the
    line at a sweep of cycles around the atomic's next pass, which sends
    host 1 no snoop. A trial reaches the case when the checker counts a
    second place staged in the cycle of that pass, and the atomic must then
    wait until host 1's data has landed."""

    watchdog_cycles = 80_000
    first_index = QUIET_INDEX
    owner = False  # host 0 holds the line modified and its writeback is kept
    marker = "read"  # what times the pass: the atomic's memory read or the INV to host 0

    async def body(self, env):
        self.env_ = env
        if checker_count(env, "quiet_merge_count_q") is None:
            env.error(f"no cover count at {'.'.join(CHECKER_PATH)}, so the sweep cannot tell its trials apart")
            env.check()
        # A trial without host 1's writeback times the pass from the clear
        gap = (await self.trial(0, None))[self.marker]
        if gap is None:
            env.error(f"no {self.marker} of the line after the clear, so the sweep cannot be placed")
            return
        rows = []
        for number, offset in enumerate(range(gap - QUIET_SWEEP_BEFORE, gap), start=1):
            rows.append(await self.trial(number, offset))
        env.log.info("%s %d cycles after the clear without host 1's writeback", self.marker, gap)
        for row in rows:
            env.log.info("trial %2d offset %3d: WR_EVICT handshake %s, read %s, INV %s (cycles after the clear), "
                         "%s, quiet-pass merges %d, held to landing %d",
                         row["number"], row["offset"], row["accept"], row["read"], row["inv"],
                         "merged" if row["merged"] else "took an entry", row["quiet"], row["held"])
        reached = [row["number"] for row in rows if row["quiet"]]
        env.log.info("cover second_merge_at_quiet_pass fired in trials %s", reached or "none")
        if not reached:
            env.error("no trial merged host 1's writeback in the cycle of the atomic's pass, so none reached the case")
        for row in rows:
            if row["quiet"] and not row["held"]:
                env.error(f"trial {row['number']}: the atomic was not seen held until host 1's data landed")

    async def trial(self, number, offset):
        env = self.env_
        index = self.first_index + number * 64
        if self.owner:
            before = HOST_DATA + (number << 32)
            line = await hold_line(env, 0, address(env, 0, index), before)
            await settle(env)
        else:
            line = env.host[0].dpa_line(address(env, 0, index))
            before, _ = env.store.read(line)
        log_mark = len(env.scoreboard.seen_log)
        snoop_mark = len(env.host[0].snoops)
        quiet_mark = checker_count(env, "quiet_merge_count_q")
        held_mark = checker_count(env, "quiet_held_count_q")

        writes = []
        reads = []
        on_write = env.on_memory_write

        def recording(written, data, poison):
            if written == line:
                writes.append(data)
            on_write(written, data, poison)

        def reading(read, cycle, fault):
            if read == line:
                reads.append(cycle)

        env.on_memory_write = recording
        channel = env.memory[spec.mem_channel(line)]
        on_read = channel.on_read
        channel.on_read = reading

        blocker = PassBlocker(env)
        await blocker.lock_others()
        target = send_target_atomic(env, index, line)
        await refuse_pass(env, line, target)
        if self.owner:
            first = env.host[0].evict(line)
        else:
            first = rogue_writeback(env, 0, index, line, OTHER_ROGUE_DATA)
        await writeback_merged(env, first, "h0's")
        expect_waiting(env, target, "h0's writeback merged")

        # CLEAR AND HOST 1'S WRITEBACK
        writeback = None
        if offset is not None and offset < 0:
            writeback = rogue_writeback(env, 1, index, line, ROGUE_DATA)
            await ClockCycles(env.dut.clk, -offset)
        inject_filter_error(env, line)
        blocker.release()
        clear_cycle = env.cycle
        if offset is not None and offset >= 0:
            while env.cycle < clear_cycle + offset:
                await RisingEdge(env.dut.clk)
            writeback = rogue_writeback(env, 1, index, line, ROGUE_DATA)
        await wait_target(env, target)
        if writeback is not None:
            await wait_answered(env, [writeback], ANSWER_LIMIT)
        await blocker.close()
        await settle(env)
        del env.on_memory_write
        channel.on_read = on_read

        # OUTCOME
        what = "h0's data" if self.owner else "its old data"
        expect_line(env, line, added(before, 1, ATOMIC_OPERAND),
                    f"{what} plus the atomic's operand (trial {number})")
        if ROGUE_DATA in writes or OTHER_ROGUE_DATA in writes:
            env.error(f"trial {number}: rogue data reached memory for line {line:#x}")
        await env.drain_log()
        sources = sorted(entry.source for entry in stale_entries(env, log_mark))
        expected = ([] if self.owner else [0]) + ([] if writeback is None else [1])
        if sources != expected:
            env.error(f"trial {number}: stale writebacks logged from sources {sources}, expected {expected}")
        await take_filter_errors(env, len(BLOCK_INDEXES))
        after = [cycle for cycle in reads if cycle >= clear_cycle]
        invs = [snoop.cycle for snoop in env.host[0].snoops[snoop_mark:] if snoop.line == line]
        return {
            "number": number,
            "offset": offset,
            "accept": None if writeback is None else writeback.accept_cycle - clear_cycle,
            "read": after[0] - clear_cycle if after else None,
            "inv": invs[0] - clear_cycle if invs else None,
            "merged": writeback is not None and writeback.commit_cycle < 0,
            "quiet": checker_count(env, "quiet_merge_count_q") - quiet_mark,
            "held": checker_count(env, "quiet_held_count_q") - held_mark,
        }


@for_builds("2h")
class test_second_place_at_quiet_pass(QuietPassSweep):
    """No host holds the line and host 0's first place is a rogue WR_EVICT
    too, so the atomic's pass snoops no one and only the merges hold it.
    Every writeback is stale and logged, no rogue data reaches memory, and
    the atomic adds to the old data."""


@for_builds("2h")
class test_rogue_second_at_owner_pass(QuietPassSweep):
    """Host 0 holds the line modified and writes it back into the first
    place, so the atomic's pass snoops host 0 alone. The slot then holds
    host 0's kept data and the atomic reads no memory, so the INV to host 0
    times the pass. Host 0's data stands and the atomic adds to it, host 1's
    writeback is the only one logged stale, and its data never reaches
    memory."""

    first_index = OWNER_QUIET_INDEX
    owner = True
    marker = "inv"
