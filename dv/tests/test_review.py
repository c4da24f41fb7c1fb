import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env.directed_host import TIMEOUT_MARGIN, TIMEOUT_SCAN, DirectedBench, LogExpect, describe_entry
from env.uvm_env import BenchBaseTest
from model import spec

ONE_WAY = 0x0001
SHORT_TIMEOUT = 256
WATCHDOG_CYCLES = 150_000
FILL_STALL_CYCLES = 64
HELD_ANSWER_CYCLES = 2_000
SLOW_READ_CYCLES = 400

# Lines of the shared window, apart for each test
R2_LINES = 0x6000
R3_LINES = 0x6100
R4_LINES = 0x6200
R5_LINES = 0x6300
S2_LINES = 0x6400
S4_LINES = 0x6500
S6_LINES = 0x6600
M1_LINES = 0x6700
M2_LINES = 0x6800

# Relative start of two requests that race in the filter, in cycles
RACE_OFFSETS = range(-4, 16)


class ReviewTest(BenchBaseTest):
    watchdog_cycles = WATCHDOG_CYCLES
    bench_class = DirectedBench


async def logged(bench, expected, what, ordered=True):
    await ClockCycles(bench.dut.clk, 32)
    entries = await bench.collect_log()
    bench.check_log(entries, expected, what, ordered)


def stale_addresses(bench, host, line):
    """A stale writeback is refused in the tracker after translation, and the
    specification does not say whether that is found at the host port (host
    address) or inside the block (DPA), so either is taken."""
    return {bench.host_address(host, line), line << 6}


def set_partner(bench, line):
    """Another line of the same filter set."""
    return line + bench.filter_sets


def expect_line(bench, line, value, what):
    data, poison = bench.memory_line(line)
    if (data, poison) != (value, False):
        bench.error(f"{what}: memory holds {data:#x} poison {int(poison)}, expected {value:#x}")


def expect_data(bench, request, value, what):
    response = request.response
    if response is None:
        bench.error(f"{what}: {request.describe()} has no response")
    elif response.kind != "DRS" or response.poison or response.data != value:
        bench.error(f"{what}: {request.describe()} returned {response.describe()}, expected data {value:#x}")


async def send_apart(bench, first, second, offset):
    """Send two (host, kind, line) requests, the second offset cycles after the
    handshake of the first, or the other way round for a negative offset."""
    if offset < 0:
        second_request = await send_apart(bench, second, first, -offset)
        return second_request[1], second_request[0]
    host, kind, line = first
    leading = bench.host[host].send(kind, line)
    await bench.wait_until(lambda: leading.accept_cycle >= 0, 200, f"the handshake of {leading.describe()}")
    while bench.cycle < leading.accept_cycle + offset:
        await RisingEdge(bench.dut.clk)
    host, kind, line = second
    return leading, bench.host[host].send(kind, line)


# R2
@pyuvm.test()
class test_r2_writeback_with_full_tracker(ReviewTest):
    """R2: with the tracker full of atomics waiting on snoops to h0, a dirty
    writeback from h0 still completes, and the snoop responses behind it then
    answer the atomics."""

    async def scenario(self, bench):
        held = [bench.line(R2_LINES + index) for index in range(bench.trackers)]
        dirty = bench.line(R2_LINES + bench.trackers)
        for line in held + [dirty]:
            bench.host[1].send("WR", line, value=0)
        await bench.wait_idle()
        for line in held + [dirty]:
            bench.host[0].send("RD_E", line)
        await bench.wait_idle()
        bench.host[0].store(dirty, 0xD1)
        bench.check()

        # FILL THE TRACKER
        bench.host[0].hold_snoops()
        atomics = []
        for line in held:
            request = bench.host[1].send("ATOMIC", line)
            atomics.append(request)
            for _ in range(FILL_STALL_CYCLES):
                if request.commit_cycle >= 0:
                    break
                await RisingEdge(bench.dut.clk)
            else:
                break
        else:
            bench.error(f"the tracker allocated all {len(atomics)} atomics, so it never filled")
        bench.log.info("tracker full after %d atomics", len(atomics))

        # WRITEBACK, THEN THE SNOOP RESPONSES
        writeback = bench.host[0].send("WR_EVICT", dirty)
        await bench.wait_response(writeback, HELD_ANSWER_CYCLES)
        bench.host[0].release_snoops()
        await bench.wait_idle()
        for request in atomics:
            expect_data(bench, request, 0, "atomic behind the full tracker")
            expect_line(bench, request.line, 1, f"line {request.line:#x}")
        expect_line(bench, dirty, 0xD1, "written-back line")
        await logged(bench, [], "R2")
        await bench.finish()


# R3
@pyuvm.test()
class test_r3_victim_with_waiting_atomic(ReviewTest):
    """R3: an atomic to a line h0 holds modified is allocated around the pass
    of a read that picks the line as its victim. The atomic must still see
    the dirty line."""

    start_options = {"part_ways_shared": ONE_WAY}

    async def scenario(self, bench):
        for slot, offset in enumerate(RACE_OFFSETS):
            victim = bench.line(R3_LINES + slot)
            newcomer = set_partner(bench, victim)
            dirty = 0x300 + slot
            await bench.acquire(0, victim, "M", dirty)
            bench.host[1].send("WR", newcomer, value=0x3FF)
            await bench.wait_idle()
            bench.check()
            first_snoop = len(bench.host[0].snoops)
            atomic, read = await send_apart(bench, (1, "ATOMIC", victim), (0, "RD_S", newcomer), offset)
            await bench.wait_idle()
            what = f"offset {offset}"
            expect_data(bench, atomic, dirty, what)
            expect_data(bench, read, 0x3FF, what)
            expect_line(bench, victim, dirty + 1, what)
            if bench.host[0].state(victim) != "I" or bench.host[0].state(newcomer) != "S":
                bench.error(f"{what}: h0 holds the victim in {bench.host[0].state(victim)} and the new "
                            f"line in {bench.host[0].state(newcomer)}, expected I and S")
            if not any(snoop.covers(victim, bench.filter_sets) for snoop in bench.host[0].snoops[first_snoop:]):
                bench.error(f"{what}: h0 was never snooped for the victim")
            bench.check()
        await logged(bench, [], "R3")
        await bench.finish()


# R4
@pyuvm.test()
class test_r4_dirty_data_reaches_memory(ReviewTest):
    """R4: dirty data merged from a snoop or a writeback reaches memory
    whatever its owner did: a failing CAS, a poisoned operand, an uncached
    read or a read that took a merged writeback."""

    async def scenario(self, bench):
        cas_line, poison_line, read_line, merge_line = (bench.line(R4_LINES + index) for index in range(4))
        for index, line in enumerate((cas_line, poison_line, read_line, merge_line)):
            await bench.acquire(0, line, "M", 0x400 + index)
        bench.check()

        cas = bench.host[1].send("CAS_FAIL", cas_line)
        poisoned = bench.host[1].send("ATOMIC", poison_line, poison=True)
        read = bench.host[1].send("RD", read_line)
        await bench.wait_idle()
        expect_data(bench, cas, 0x400, "failing CAS")
        expect_data(bench, read, 0x402, "uncached read")

        # Writeback merged into the read that snoops it
        bench.host[0].hold_snoops()
        merged_read = bench.host[1].send("RD", merge_line)
        await bench.wait_snoop(0, spec.SNP_INV, merge_line)
        writeback = bench.host[0].send("WR_EVICT", merge_line)
        await bench.wait_response(writeback, HELD_ANSWER_CYCLES)
        bench.host[0].release_snoops()
        await bench.wait_idle()
        expect_data(bench, merged_read, 0x403, "read with a merged writeback")

        for index, line in enumerate((cas_line, poison_line, read_line, merge_line)):
            expect_line(bench, line, 0x400 + index, f"line {index}")
            if bench.host[0].state(line) != "I":
                bench.error(f"line {index}: h0 still holds it in {bench.host[0].state(line)}")
        await logged(bench, [LogExpect(spec.ELOG_WRITE_POISON, 1, poisoned.tag, bench.host_address(1, poison_line))],
                     "R4")
        await bench.finish()


# R5
@pyuvm.test()
class test_r5_set_invalidation_after_grant(ReviewTest):
    """R5: an RD_E has passed the filter and its data is in flight when an
    uncorrectable error starts a set invalidation. The grant reaches h0 before
    the INV_SET, and a later atomic finds no holder."""

    async def scenario(self, bench):
        granted = bench.line(R5_LINES)
        trigger = set_partner(bench, granted)
        bench.host[1].send("WR", granted, value=0x51)
        bench.host[1].send("WR", trigger, value=0x52)
        await bench.wait_idle()
        channel = bench.memory[spec.mem_channel(granted)]
        channel.config.read_latency = SLOW_READ_CYCLES
        reads_before = channel.read_count
        exclusive = bench.host[0].send("RD_E", granted)
        await bench.wait_until(lambda: channel.read_count > reads_before, 500, "the memory read of the RD_E")
        if not bench.inject_filter_error(granted):
            bench.check()
        first_snoop = len(bench.host[0].snoops)
        read = bench.host[1].send("RD", trigger)
        await bench.wait_idle()
        channel.config.read_latency = spec.MEMORY_LATENCY
        expect_data(bench, read, 0x52, "read that met the error")

        set_snoops = [snoop for snoop in bench.host[0].snoops[first_snoop:]
                      if snoop.opcode == spec.SNP_INV_SET and snoop.covers(granted, bench.filter_sets)]
        if not set_snoops:
            bench.error("h0 got no INV_SET after the double-bit error")
        elif exclusive.response is None or set_snoops[0].cycle <= exclusive.response.cycle:
            bench.error(f"INV_SET reached h0 at cycle {set_snoops[0].cycle}, before the grant of {exclusive.describe()}")
        if bench.host[0].state(granted) != "I":
            bench.error(f"h0 holds the line in {bench.host[0].state(granted)} after INV_SET")

        atomic = bench.host[1].send("ATOMIC", granted)
        await bench.wait_idle()
        expect_data(bench, atomic, 0x51, "atomic after the set invalidation")
        expect_line(bench, granted, 0x52, "granted line")
        await logged(bench, [LogExpect(spec.ELOG_FILTER_ECC)], "R5")
        await bench.finish()


# S2
@pyuvm.test()
class test_s2_writeback_merges_before_pass(ReviewTest):
    """S2: an atomic waits for its filter pass while a set invalidation runs,
    and h0 writes back its dirty line before it answers INV_SET. The writeback
    merges into the atomic, which sees the dirty data."""

    async def scenario(self, bench):
        line = bench.line(S2_LINES)
        await bench.acquire(0, line, "M", 0x71)
        bench.check()
        if not bench.inject_filter_error(line):
            bench.check()
        atomic = bench.host[1].send("ATOMIC", line)
        await bench.wait_idle()
        expect_data(bench, atomic, 0x71, "atomic under the set invalidation")
        expect_line(bench, line, 0x72, "line")
        writebacks = [request for request in bench.host[0].requests if request.kind == "WR_EVICT"]
        if not writebacks:
            bench.error("h0 got no INV_SET, so it wrote nothing back")
        await logged(bench, [LogExpect(spec.ELOG_FILTER_ECC)], "S2")
        await bench.finish()


# S4
@pyuvm.test()
class test_s4_stale_writeback_discarded(ReviewTest):
    """S4: after h0's snoop times out and h1 writes the line, h0's writeback
    of its stale copy is answered CMP, logged and discarded."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        line = bench.line(S4_LINES)
        await bench.acquire(0, line, "M", 0x81)
        bench.host[0].silent_lines.add(line)
        read = bench.host[1].send("RD", line)
        snoop = await bench.wait_snoop(0, spec.SNP_INV, line)
        await bench.wait_response(read, 4 * SHORT_TIMEOUT)
        await bench.wait_idle()
        bench.check()
        if not read.response.poison:
            bench.error(f"{read.describe()} returned {read.response.describe()} after the timeout, expected poison")

        snoops_before = len(bench.host[0].snoops)
        write = bench.host[1].send("WR", line, value=0x8F)
        await bench.wait_idle()
        if len(bench.host[0].snoops) != snoops_before:
            bench.error("h0 was snooped again after its snoop timed out")
        writeback = bench.host[0].send("WR_EVICT", line)
        await bench.wait_idle()
        late = bench.host[0].answer(snoop)
        await bench.wait_until(lambda: late.accept_cycle >= 0, 200, "the late response")
        await bench.wait_idle()
        expect_line(bench, line, 0x8F, "line after the stale writeback")
        if write.response is None or writeback.response is None:
            bench.error("the write or the writeback got no response")
        await logged(bench, [
            LogExpect(spec.ELOG_SNOOP_TIMEOUT, 0, snoop.tag, {0, line << 6}),
            LogExpect(spec.ELOG_STALE_WRITEBACK, 0, writeback.tag, stale_addresses(bench, 0, line)),
            LogExpect(spec.ELOG_SNOOP_LATE, 0, snoop.tag, 0),
        ], "S4")
        await bench.finish()


# S6
@pyuvm.test()
class test_s6_evict_meets_active_entry(ReviewTest):
    """S6: clean evictions that cross snoops of their lines are answered at
    once, more of them than any writeback reserve holds, while the snoops
    wait at h0."""

    async def scenario(self, bench):
        count = min(40, bench.trackers // 2)
        lines = [bench.line(S6_LINES + index) for index in range(count)]
        for line in lines:
            bench.host[1].send("WR", line, value=0)
        await bench.wait_idle()
        for line in lines:
            bench.host[0].send("RD_E", line)
        await bench.wait_idle()
        bench.check()

        bench.host[0].hold_snoops()
        atomics = [bench.host[1].send("ATOMIC", line) for line in lines]
        await bench.wait_until(lambda: all(request.commit_cycle >= 0 for request in atomics),
                               HELD_ANSWER_CYCLES, "the allocation of every atomic")
        evicts = [bench.host[0].send("EVICT", line) for line in lines]
        await bench.wait_until(lambda: all(request.response is not None for request in evicts),
                               HELD_ANSWER_CYCLES, "a CMP for every EVICT while the snoops wait")
        bench.host[0].release_snoops()
        await bench.wait_idle()
        for request in atomics:
            expect_data(bench, request, 0, "atomic")
            expect_line(bench, request.line, 1, f"line {request.line:#x}")
        await logged(bench, [], "S6")
        await bench.finish()


# M1
@pyuvm.test()
class test_m1_victim_link_race(ReviewTest):
    """M1: h1 reads a line that h0 holds modified just as h0's read of another
    line of the set picks it as victim. The read must get the dirty line."""

    start_options = {"part_ways_shared": ONE_WAY}

    async def scenario(self, bench):
        for slot, offset in enumerate(RACE_OFFSETS):
            victim = bench.line(M1_LINES + slot)
            newcomer = set_partner(bench, victim)
            dirty = 0x500 + slot
            await bench.acquire(0, victim, "M", dirty)
            bench.host[1].send("WR", newcomer, value=0x5FF)
            await bench.wait_idle()
            bench.check()
            newcomer_read, victim_read = await send_apart(bench, (0, "RD_S", newcomer), (1, "RD_S", victim), offset)
            await bench.wait_idle()
            what = f"offset {offset}"
            expect_data(bench, victim_read, dirty, what)
            expect_data(bench, newcomer_read, 0x5FF, what)
            expect_line(bench, victim, dirty, what)
            # The set has one way, so whichever read passes last keeps it and the
            # other line was recalled from its holder
            holders = {line for line in (victim, newcomer)
                       for host in bench.host if host.state(line) != "I"}
            if bench.host[0].state(victim) != "I" or len(holders) > 1:
                bench.error(f"{what}: h0 holds the victim and the new line in {bench.host[0].state(victim)} and "
                            f"{bench.host[0].state(newcomer)}, h1 the victim in {bench.host[1].state(victim)}")
            bench.check()
        await logged(bench, [], "M1")
        await bench.finish()


# M2
@pyuvm.test()
class test_m2_writeback_with_quarantined_tag(ReviewTest):
    """M2: h0's INV times out while a set invalidation to h0 is live, then h0
    writes back its stale line. The quarantined tag discards the writeback."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        line = bench.line(M2_LINES)
        trigger = set_partner(bench, line)
        await bench.acquire(0, line, "M", 0x91)
        bench.host[1].send("WR", trigger, value=0x92)
        await bench.wait_idle()
        bench.check()
        bench.host[0].hold_snoops()
        exclusive = bench.host[1].send("RD_E", line)
        snoop = await bench.wait_snoop(0, spec.SNP_INV, line)
        if not bench.inject_filter_error(line):
            bench.check()
        read = bench.host[1].send("RD", trigger)
        await bench.wait_response(exclusive, 4 * SHORT_TIMEOUT)
        writeback = bench.host[0].send("WR_EVICT", line)
        await bench.wait_response(writeback, HELD_ANSWER_CYCLES)
        set_snoop = await bench.wait_snoop(0, spec.SNP_INV_SET, line)
        bench.host[0].release_snoops()
        await bench.wait_idle()
        bench.check()
        if not exclusive.response.poison:
            bench.error(f"{exclusive.describe()} returned {exclusive.response.describe()} after the timeout, "
                        "expected poison")
        expect_data(bench, read, 0x92, "read that met the error")
        if bench.memory_line(line) == (0x91, False):
            bench.error("the stale writeback overwrote the line")
        if not bench.memory_line(line)[1]:
            bench.error("the line lost the poison of the timed-out INV")

        expected = [
            LogExpect(spec.ELOG_FILTER_ECC),
            LogExpect(spec.ELOG_SNOOP_TIMEOUT, 0, snoop.tag, {0, line << 6}),
            LogExpect(spec.ELOG_STALE_WRITEBACK, 0, writeback.tag, stale_addresses(bench, 0, line)),
            LogExpect(spec.ELOG_SNOOP_LATE, 0, snoop.tag, 0),
        ]
        # The INV_SET was held as well. It times out if the release came late,
        # and near the timeout either outcome is allowed.
        if set_snoop is not None:
            held = set_snoop.answered_cycle - set_snoop.cycle
            if held >= bench.snoop_timeout - TIMEOUT_MARGIN:
                optional = held < bench.snoop_timeout + TIMEOUT_SCAN + TIMEOUT_MARGIN
                expected += [LogExpect(spec.ELOG_SNOOP_TIMEOUT, 0, set_snoop.tag, optional=optional),
                             LogExpect(spec.ELOG_SNOOP_LATE, 0, set_snoop.tag, 0, optional=optional)]
        await ClockCycles(bench.dut.clk, 32)
        entries = await bench.collect_log()
        bench.log.info("M2 log: %s", "; ".join(describe_entry(entry) for entry in entries))
        bench.check_log(entries, expected, "M2", ordered=False)
        await bench.finish()
