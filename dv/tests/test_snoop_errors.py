import pyuvm
from cocotb.triggers import ClockCycles

from env.directed_host import CacheLine, DirectedBench, DirectedHost, LogExpect
from env.env import SHARED_WINDOW_BASE, SHARED_WINDOW_DPA, SHARED_WINDOW_MB
from env.uvm_env import BenchBaseTest, ModelOnlyTest
from model import spec
from model.windows import Window, WindowSet

SHORT_TIMEOUT = 256
LONG_TIMEOUT = 4_000
SNOOP_WAIT = 2_000
SETTLE_CYCLES = 32
WATCHDOG_CYCLES = 60_000

# Lines of the shared window, one group per test so that no test sees another's lines
FIRST_LINE = 0x2000
RESERVED_STATES = (2, 3)


def addresses(line):
    """Addresses a snoop timeout may carry: none, or the DPA of the line."""
    return {0, line << 6}


def lines(bench, count, same_set=False):
    stride = bench.filter_sets if same_set else 1
    return [bench.line(FIRST_LINE + index * stride) for index in range(count)]


class SnoopErrorTest(BenchBaseTest):
    watchdog_cycles = WATCHDOG_CYCLES
    bench_class = DirectedBench


async def logged(bench, expected, what, ordered=True):
    """The error log holds exactly the expected entries since the last call."""
    await ClockCycles(bench.dut.clk, SETTLE_CYCLES)
    entries = await bench.collect_log()
    bench.check_log(entries, expected, what, ordered)


async def accepted(bench, message, what):
    await bench.wait_until(lambda: message.accept_cycle >= 0, SNOOP_WAIT, what)


async def reset_with_message(bench, host, make, snoop_timeout):
    """Reset while the host drives a message from the first cycle after reset
    on. The block must leave it until it is enabled, and then take it."""
    made = []

    def first_cycle():
        message = make(bench.host[host])
        bench.host[host].force(message)
        made.append(message)

    await bench.reset(first_cycle=first_cycle)
    await bench.bring_up(snoop_timeout=snoop_timeout)
    await accepted(bench, made[0], "the handshake of the message driven since reset")
    return made[0]


async def snoop_outstanding(bench, line, hold_state="E"):
    """h0 holds the line, keeps its snoops, and an RD from h1 snoops it."""
    await bench.acquire(0, line, hold_state, 0x11)
    bench.host[0].hold_snoops()
    read = bench.host[1].send("RD", line)
    if bench.errors:
        return read, None
    snoop = await bench.wait_snoop(0, spec.SNP_INV, line)
    return read, snoop


# UNKNOWN TAG
@pyuvm.test()
class test_unknown_tag(SnoopErrorTest):
    """A BIRsp with no snoop behind its host and tag is dropped and logged, and
    an outstanding snoop is not disturbed by it."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):

        # NO SNOOP OUTSTANDING
        bench.host[0].send_birsp(5, spec.RSP_I)
        bench.host[1].send_birsp(0xC8, spec.RSP_I_DIRTY, 0x1234, False)
        await bench.wait_idle()
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, 5, 0),
                             LogExpect(spec.ELOG_SNOOP_TAG, 1, 0xC8, 0)], "no snoop outstanding", ordered=False)
        for agent in bench.host:
            if agent.credits["birsp"] != spec.INBOUND_CREDITS:
                bench.error(f"h{agent.host} holds {agent.credits['birsp']} BIRsp credits after the drops")

        # WRONG TAG, THEN WRONG HOST
        (line,) = lines(bench, 1)
        read, snoop = await snoop_outstanding(bench, line)
        bench.check()
        wrong = bench.host[0].send_birsp((snoop.tag + 1) % 256, spec.RSP_I)
        await accepted(bench, wrong, "the wrong-tag response")
        other = bench.host[1].send_birsp(snoop.tag, spec.RSP_I)
        await accepted(bench, other, "the response on the other host")
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, (snoop.tag + 1) % 256, 0),
                             LogExpect(spec.ELOG_SNOOP_TAG, 1, snoop.tag, 0)], "wrong tag and host")
        if read.response is not None:
            bench.error(f"{read.describe()} was answered before its snoop was")
        bench.host[0].release_snoops()
        await bench.wait_response(read)
        if read.response is not None and (read.response.poison or read.response.data != 0x11):
            bench.error(f"{read.describe()} returned {read.response.describe()}, expected data 0x11")
        await logged(bench, [], "after the good response")
        await bench.finish()


@pyuvm.test()
class test_unknown_tag_after_reset(SnoopErrorTest):
    """A response to a snoop sent before a reset, driven from the first cycle
    after it, finds no snoop and is logged once."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        _, snoop = await snoop_outstanding(bench, line)
        tag = snoop.tag if snoop is not None else 7
        await reset_with_message(bench, 0, lambda host: host.send_birsp(tag, spec.RSP_I), LONG_TIMEOUT)
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, tag, 0)], "response after reset")
        await bench.finish()


# RESERVED STATE
@pyuvm.test()
class test_reserved_state(SnoopErrorTest):
    """A response with a reserved state is dropped and logged, and the snoop
    waits for a good response."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        read, snoop = await snoop_outstanding(bench, line)
        bench.check()
        for state in RESERVED_STATES:
            bad = bench.host[0].send_birsp(snoop.tag, state, bench.rng.getrandbits(spec.LINE_BITS))
            await accepted(bench, bad, f"the response with state {state}")
            await logged(bench, [LogExpect(spec.ELOG_SNOOP_STATE, 0, snoop.tag, 0)], f"state {state}")
            if read.response is not None:
                bench.error(f"{read.describe()} was answered after a response with state {state}")
        bench.host[0].release_snoops()
        await bench.wait_response(read)
        if read.response is not None and (read.response.poison or read.response.data != 0x11):
            bench.error(f"{read.describe()} returned {read.response.describe()}, expected data 0x11")
        await logged(bench, [], "after the good response")
        await bench.finish()


@pyuvm.test()
class test_reserved_state_after_reset(SnoopErrorTest):
    """A reserved-state response to a snoop from before a reset, driven from
    the first cycle after it, is logged once and changes nothing."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        _, snoop = await snoop_outstanding(bench, line)
        tag = snoop.tag if snoop is not None else 7
        await reset_with_message(bench, 0, lambda host: host.send_birsp(tag, 3, 0x77), LONG_TIMEOUT)
        # Unknown tag and reserved state at once, and the specification names no
        # order between the two checks, so either class is taken
        await logged(bench, [LogExpect({spec.ELOG_SNOOP_TAG, spec.ELOG_SNOOP_STATE}, 0, tag, 0)],
                     "reserved state after reset")
        read = bench.host[1].send("RD", line)
        await bench.wait_response(read)
        if read.response is not None and read.response.data != 0x11:
            bench.error(f"{read.describe()} returned {read.response.describe()} after reset, expected 0x11")
        await bench.finish()


# DIRTY DATA FROM A SHARER
@pyuvm.test()
class test_dirty_data_from_sharer(SnoopErrorTest):
    """Dirty data from a host the filter records as a sharer is dropped and
    logged, and the atomic waiting on the snoop uses memory data."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        await bench.acquire(0, line, "S", 0x40)
        bench.host[0].hold_snoops()
        atomic = bench.host[1].send("ATOMIC", line, operand=3)
        snoop = await bench.wait_snoop(0, spec.SNP_INV, line)
        bench.check()
        bad = bench.host[0].send_birsp(snoop.tag, spec.RSP_I_DIRTY, 0xBAD0_0000)
        await accepted(bench, bad, "the dirty response from the sharer")
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_STATE, 0, snoop.tag, 0)], "dirty data from a sharer")
        if atomic.response is not None:
            bench.error(f"{atomic.describe()} was answered before its snoop was")
        bench.host[0].release_snoops()
        await bench.wait_response(atomic)
        await bench.wait_idle()
        if atomic.response is not None and atomic.response.data != 0x40:
            bench.error(f"{atomic.describe()} read old value {atomic.response.data:#x}, expected 0x40")
        data, poison = bench.memory_line(line)
        if (data, poison) != (0x43, False):
            bench.error(f"line holds {data:#x} poison {int(poison)}, expected 0x43")
        await logged(bench, [], "after the good response")
        await bench.finish()


@pyuvm.test()
class test_dirty_data_from_sharer_after_reset(SnoopErrorTest):
    """Dirty data for a snoop from before a reset, driven from the first cycle
    after it, is logged as an unknown tag and never lands in memory."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        await bench.acquire(0, line, "S", 0x40)
        bench.host[0].hold_snoops()
        bench.host[1].send("ATOMIC", line, operand=3)
        snoop = await bench.wait_snoop(0, spec.SNP_INV, line)
        tag = snoop.tag if snoop is not None else 7
        await reset_with_message(bench, 0, lambda host: host.send_birsp(tag, spec.RSP_I_DIRTY, 0xBAD0_0000),
                                 LONG_TIMEOUT)
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, tag, 0)], "dirty data after reset")
        # The atomic never ran before the reset, so memory keeps the old line
        read = bench.host[1].send("RD", line)
        await bench.wait_response(read)
        if read.response is not None and read.response.data != 0x40:
            bench.error(f"{read.describe()} returned {read.response.describe()} after reset, expected 0x40")
        await bench.finish()


# DATA FOR INV_SET
async def set_invalidation(bench, holder_state="S"):
    """h0 holds a line of a set with an uncorrectable error, and a read of
    another line of the set from h1 starts the set invalidation."""
    held, other = lines(bench, 2, same_set=True)
    await bench.acquire(0, held, holder_state, 0x21)
    bench.host[1].send("WR", other, value=0x22)
    await bench.wait_idle()
    bench.host[0].hold_snoops()
    if not bench.inject_filter_error(held):
        bench.check()
    read = bench.host[1].send("RD", other)
    snoop = await bench.wait_snoop(0, spec.SNP_INV_SET, held)
    return held, other, read, snoop


@pyuvm.test()
class test_data_for_inv_set(SnoopErrorTest):
    """A dirty response to INV_SET is dropped and logged, and the set
    invalidation waits for a good one."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        held, other, read, snoop = await set_invalidation(bench)
        bench.check()
        bad = bench.host[0].send_birsp(snoop.tag, spec.RSP_I_DIRTY, 0xBAD1)
        await accepted(bench, bad, "the dirty response to INV_SET")
        bench.host[0].release_snoops()
        await bench.wait_response(read)
        await bench.wait_idle()
        if read.response is not None and (read.response.poison or read.response.data != 0x22):
            bench.error(f"{read.describe()} returned {read.response.describe()}, expected data 0x22")
        for line, value in ((held, 0x21), (other, 0x22)):
            if bench.memory_line(line) != (value, False):
                bench.error(f"line {line:#x} holds {bench.memory_line(line)}, expected {value:#x} clean")
        if bench.host[0].state(held) != "I":
            bench.error("h0 kept its shared line through INV_SET")
        await logged(bench, [LogExpect(spec.ELOG_FILTER_ECC),
                             LogExpect(spec.ELOG_SNOOP_STATE, 0, snoop.tag, 0)], "data for INV_SET")
        await bench.finish()


@pyuvm.test()
class test_data_for_inv_set_after_reset(SnoopErrorTest):
    """A dirty response to an INV_SET from before a reset, driven from the
    first cycle after it, is logged as an unknown tag."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        _, _, _, snoop = await set_invalidation(bench)
        tag = snoop.tag if snoop is not None else 7
        await reset_with_message(bench, 0, lambda host: host.send_birsp(tag, spec.RSP_I_DIRTY, 0xBAD1),
                                 LONG_TIMEOUT)
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, tag, 0)], "INV_SET data after reset")
        await bench.finish()


# LATE RESPONSE
async def timed_out_read(bench, line):
    """h0 holds the line and never answers the INV of an RD from h1."""
    await bench.acquire(0, line, "E", 0x31)
    bench.host[0].silent_lines.add(line)
    read = bench.host[1].send("RD", line)
    snoop = await bench.wait_snoop(0, spec.SNP_INV, line)
    await bench.wait_response(read, SNOOP_WAIT + SHORT_TIMEOUT)
    return read, snoop


@pyuvm.test()
class test_late_response(SnoopErrorTest):
    """A response after the timeout frees the quarantined tag and is logged,
    and a second one finds no snoop."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        read, snoop = await timed_out_read(bench, line)
        bench.check()
        if not read.response.poison:
            bench.error(f"{read.describe()} returned {read.response.describe()} after a snoop timeout, "
                        "expected poison")
        await bench.wait_idle()
        if not bench.memory_line(line)[1]:
            bench.error("the line is not poisoned in memory after the INV timed out")
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TIMEOUT, 0, snoop.tag, addresses(line))],
                     "snoop timeout")
        irq = await bench.read_irq_status()
        if not irq & spec.IRQ_SNOOP_TIMEOUT:
            bench.error(f"IRQ_STATUS {irq:#x} lacks SNOOP_TIMEOUT")
        timeouts = await bench.registers.read(spec.REG_EVENT_COUNT + 4 * 6)
        if timeouts != 1:
            bench.error(f"snoop timeout count {timeouts}, expected 1")

        late = bench.host[0].answer(snoop)
        await accepted(bench, late, "the late response")
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_LATE, 0, snoop.tag, 0)], "late response")
        again = bench.host[0].send_birsp(snoop.tag, spec.RSP_I)
        await accepted(bench, again, "the second late response")
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, snoop.tag, 0)], "second late response")

        # h0 left the filter, so a new read snoops nobody and sees the poison
        snoops_before = len(bench.host[0].snoops)
        reread = bench.host[1].send("RD", line)
        await bench.wait_response(reread)
        if reread.response is not None and not reread.response.poison:
            bench.error(f"{reread.describe()} returned {reread.response.describe()}, expected poison")
        if len(bench.host[0].snoops) != snoops_before:
            bench.error("h0 was snooped again after its snoop timed out")
        await logged(bench, [LogExpect(spec.ELOG_MEM_POISON, 1, reread.tag, line << 6)], "read of the poisoned line")
        await bench.finish()


@pyuvm.test()
class test_late_response_after_reset(SnoopErrorTest):
    """A late response to a tag quarantined before a reset, driven from the
    first cycle after it, finds no snoop."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        _, snoop = await timed_out_read(bench, line)
        await bench.wait_idle()
        tag = snoop.tag if snoop is not None else 7
        await reset_with_message(bench, 0, lambda host: host.send_birsp(tag, spec.RSP_I), SHORT_TIMEOUT)
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TAG, 0, tag, 0)], "late response after reset")
        await bench.finish()


# INV NEVER ANSWERED
@pyuvm.test()
class test_inv_never_answered(SnoopErrorTest):
    """An INV that is never answered poisons its line and quarantines its tag,
    while the snoops queued behind it to the same host are answered."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        silent, *others = lines(bench, 4)
        for index, line in enumerate([silent] + others):
            await bench.acquire(0, line, "E", 0x50 + index)
        bench.host[0].silent_lines.add(silent)
        first = bench.host[1].send("RD", silent)
        behind = [bench.host[1].send("RD", line) for line in others]
        snoop = await bench.wait_snoop(0, spec.SNP_INV, silent)
        await bench.wait_idle()
        bench.check()

        deadline = snoop.cycle + SHORT_TIMEOUT
        for index, read in enumerate(behind):
            response = read.response
            if response.poison or response.data != 0x51 + index:
                bench.error(f"{read.describe()} returned {response.describe()}, expected {0x51 + index:#x}")
            if response.cycle >= deadline:
                bench.error(f"{read.describe()} waited until cycle {response.cycle}, past the timeout "
                            f"of the silent snoop at {deadline}")
        if not first.response.poison:
            bench.error(f"{first.describe()} returned {first.response.describe()}, expected poison")
        if not bench.memory_line(silent)[1]:
            bench.error("the silent line is not poisoned in memory")
        for line in others:
            if bench.memory_line(line)[1]:
                bench.error(f"line {line:#x} was poisoned though its snoop was answered")
        await logged(bench, [LogExpect(spec.ELOG_SNOOP_TIMEOUT, 0, snoop.tag, addresses(silent))],
                     "silent INV")

        # h0 left the filter, so a write proceeds with no snoop and clears the poison
        snoops_before = len(bench.host[0].snoops)
        write = bench.host[1].send("WR", silent, value=0x5F)
        await bench.wait_response(write)
        read = bench.host[1].send("RD", silent)
        await bench.wait_response(read)
        if read.response is not None and (read.response.poison or read.response.data != 0x5F):
            bench.error(f"{read.describe()} returned {read.response.describe()}, expected 0x5f")
        if len(bench.host[0].snoops) != snoops_before:
            bench.error("h0 was snooped again after its snoop timed out")
        await logged(bench, [], "after the timeout")
        await bench.finish()


@pyuvm.test()
class test_inv_never_answered_after_reset(SnoopErrorTest):
    """A reset while an INV is unanswered leaves no timer behind, and a read
    of the line driven from the first cycle after reset proceeds."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        await bench.acquire(0, line, "E", 0x61)
        bench.host[0].silent_lines.add(line)
        bench.host[1].send("RD", line)
        await bench.wait_snoop(0, spec.SNP_INV, line)
        read = await reset_with_message(bench, 1, lambda host: host.send("RD", line), SHORT_TIMEOUT)
        await bench.wait_response(read)
        if read.response is not None and (read.response.poison or read.response.data != 0x61):
            bench.error(f"{read.describe()} returned {read.response.describe()} after reset, expected 0x61")
        await ClockCycles(bench.dut.clk, 3 * SHORT_TIMEOUT)
        await logged(bench, [], "after reset")
        if bench.host[0].snoops:
            bench.error("a snoop was sent after reset, when no host holds a line")
        await bench.finish()


# INV_SET NEVER ANSWERED
@pyuvm.test()
class test_inv_set_never_answered(SnoopErrorTest):
    """An INV_SET that is never answered drops the host from the set and
    poisons nothing."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        held, other = lines(bench, 2, same_set=True)
        await bench.acquire(0, held, "E", 0x71)
        bench.host[1].send("WR", other, value=0x72)
        await bench.wait_idle()
        bench.host[0].silent_sets.add(held % bench.filter_sets)
        if not bench.inject_filter_error(held):
            bench.check()
        read = bench.host[1].send("RD", other)
        snoop = await bench.wait_snoop(0, spec.SNP_INV_SET, held)
        await bench.wait_response(read, SNOOP_WAIT + SHORT_TIMEOUT)
        await bench.wait_idle()
        bench.check()
        if read.response.poison or read.response.data != 0x72:
            bench.error(f"{read.describe()} returned {read.response.describe()}, expected 0x72")
        for line, value in ((held, 0x71), (other, 0x72)):
            if bench.memory_line(line) != (value, False):
                bench.error(f"line {line:#x} holds {bench.memory_line(line)}, expected {value:#x} clean")
        await logged(bench, [LogExpect(spec.ELOG_FILTER_ECC),
                             LogExpect(spec.ELOG_SNOOP_TIMEOUT, 0, snoop.tag, None)], "silent INV_SET")
        irq = await bench.read_irq_status()
        if not irq & spec.IRQ_SNOOP_TIMEOUT:
            bench.error(f"IRQ_STATUS {irq:#x} lacks SNOOP_TIMEOUT")

        # h0 left every way of the set, so a write of its line snoops nobody
        snoops_before = len(bench.host[0].snoops)
        write = bench.host[1].send("WR", held, value=0x7F)
        await bench.wait_response(write)
        if len(bench.host[0].snoops) != snoops_before:
            bench.error("h0 was snooped after it was dropped from the set")
        await logged(bench, [], "after the set invalidation")
        await bench.finish()


@pyuvm.test()
class test_inv_set_never_answered_after_reset(SnoopErrorTest):
    """A reset while an INV_SET is unanswered leaves no timer behind, and a
    read in the set driven from the first cycle after reset proceeds."""

    start_options = {"snoop_timeout": SHORT_TIMEOUT}

    async def scenario(self, bench):
        _, other, _, _ = await set_invalidation(bench, holder_state="E")
        read = await reset_with_message(bench, 1, lambda host: host.send("RD", other), SHORT_TIMEOUT)
        await bench.wait_response(read)
        if read.response is not None and (read.response.poison or read.response.data != 0x22):
            bench.error(f"{read.describe()} returned {read.response.describe()} after reset, expected 0x22")
        await ClockCycles(bench.dut.clk, 3 * SHORT_TIMEOUT)
        await logged(bench, [], "after reset")
        await bench.finish()


# POISON ON AN ATOMIC'S READ
def writes_to(bench, line, since):
    return [write for write in bench.writes if write[1] == line and write[0] >= since]


async def poisoned_atomic(bench, line, what):
    atomic = bench.host[1].send("ATOMIC", line, operand=5)
    await bench.wait_response(atomic)
    await bench.wait_idle()
    response = atomic.response
    if response is not None and (response.kind != "DRS" or not response.poison or response.data != 0):
        bench.error(f"{what}: {atomic.describe()} returned {response.describe()}, expected poison and data 0")
    if writes_to(bench, line, atomic.queued_cycle):
        bench.error(f"{what}: the atomic wrote line {line:#x} after a poisoned read")
    await logged(bench, [LogExpect(spec.ELOG_MEM_POISON, 1, atomic.tag, line << 6)], what)


@pyuvm.test()
class test_atomic_read_poison(SnoopErrorTest):
    """An atomic whose memory read is poisoned writes nothing, with and
    without a snoop of a sharer ahead of the read."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        plain, snooped = lines(bench, 2)

        bench.host[1].send("WR", plain, value=0x81)
        await bench.wait_idle()
        bench.arm_read_fault(plain, "poison")
        await poisoned_atomic(bench, plain, "no holder")

        await bench.acquire(0, snooped, "S", 0x82)
        bench.arm_read_fault(snooped, "poison")
        snoops_before = len(bench.host[0].snoops)
        await poisoned_atomic(bench, snooped, "shared holder")
        if len(bench.host[0].snoops) == snoops_before:
            bench.error("the atomic did not snoop the shared holder")
        if bench.host[0].state(snooped) != "I":
            bench.error("h0 still holds the line after the atomic")

        for line, value in ((plain, 0x81), (snooped, 0x82)):
            read = bench.host[1].send("RD", line)
            await bench.wait_response(read)
            if read.response is not None and (read.response.poison or read.response.data != value):
                bench.error(f"{read.describe()} returned {read.response.describe()}, expected {value:#x}")
        await logged(bench, [], "after the reads")
        await bench.finish()


@pyuvm.test()
class test_atomic_read_poison_after_reset(SnoopErrorTest):
    """An atomic driven from the first cycle after reset on a line stored
    poisoned gets poison and writes nothing."""

    start_options = {"snoop_timeout": LONG_TIMEOUT}

    async def scenario(self, bench):
        (line,) = lines(bench, 1)
        write = bench.host[1].send("WR", line, value=0x91, poison=True)
        await bench.wait_idle()
        await logged(bench, [LogExpect(spec.ELOG_WRITE_POISON, 1, write.tag, bench.host_address(1, line))],
                     "poisoned write")
        atomic = await reset_with_message(bench, 1, lambda host: host.send("ATOMIC", line, operand=5),
                                          LONG_TIMEOUT)
        await bench.wait_response(atomic)
        await bench.wait_idle()
        response = atomic.response
        if response is not None and (not response.poison or response.data != 0):
            bench.error(f"{atomic.describe()} returned {response.describe()}, expected poison and data 0")
        if writes_to(bench, line, atomic.queued_cycle):
            bench.error("the atomic wrote the poisoned line")
        await logged(bench, [LogExpect(spec.ELOG_MEM_POISON, 1, atomic.tag, line << 6)], "atomic after reset")
        await bench.finish()


# HOST DRIVER
class FakeSignal:
    def __init__(self):
        self.value = 0


class FakePorts:
    """Signals created on first use, standing in for the top."""

    def __getattr__(self, name):
        signal = FakeSignal()
        setattr(self, name, signal)
        return signal


class FakeBench:
    """What the host driver needs of a bench, for a check without the design."""

    def __init__(self):
        self.dut = FakePorts()
        self.errors = []
        self.cycle = 0
        self.filter_sets = 4096
        self.snoop_timeout = SHORT_TIMEOUT
        self.two_hosts = True
        self.windows = WindowSet(True)
        self.windows.windows[2] = Window(True, SHARED_WINDOW_BASE, SHARED_WINDOW_MB, SHARED_WINDOW_DPA)
        self.host = []

    def error(self, text):
        self.errors.append(text)

    def host_address(self, host, line):
        return DirectedBench.host_address(self, host, line)

    def on_snoop(self, snoop):
        pass


def tick(bench, host, **signals):
    """One clock of the host with the given port values seen at the edge."""
    for name, value in signals.items():
        getattr(bench.dut, f"h0_{name}").value = value
    bench.cycle += 1
    host.clock(bench.cycle)
    for name in signals:
        getattr(bench.dut, f"h0_{name}").value = 0


@pyuvm.test()
class test_host_driver_rules(ModelOnlyTest):
    """The directed host answers INV and INV_SET as the host obligations say,
    orders a snoop response behind its writebacks and flags device writes."""

    async def scenario(self, bench):
        bench = FakeBench()
        host = DirectedHost(bench, 0)
        bench.host = [host]
        modified, shared, other = (SHARED_WINDOW_DPA << 14) + 5, (SHARED_WINDOW_DPA << 14) + 5 + 4096, \
            (SHARED_WINDOW_DPA << 14) + 6
        problems = []

        def expect(condition, text):
            if not condition:
                problems.append(text)

        # INV of a modified line
        host.cache[modified] = CacheLine("M", 0xAB)
        tick(bench, host)
        tick(bench, host, bisnp_valid=1, bisnp_opcode=spec.SNP_INV, bisnp_tag=3,
             bisnp_addr=bench.host_address(0, modified))
        tick(bench, host, birsp_credit=1)
        expect(bench.dut.h0_birsp_valid.value == 1 and bench.dut.h0_birsp_state.value == spec.RSP_I_DIRTY
               and bench.dut.h0_birsp_data.value == 0xAB, "INV of an M line is not answered RspIDirty with the line")
        tick(bench, host, birsp_ready=1)
        expect(host.snoops[0].answered_cycle == bench.cycle, "the answer was not recorded at its handshake")
        expect(host.state(modified) == "I", "the line is still held after INV")

        # INV_SET held, then released: modified lines go back before the answer
        host.cache[modified] = CacheLine("M", 0xCD)
        host.cache[shared] = CacheLine("S", 0xEF)
        host.cache[other] = CacheLine("E", 0x12)
        host.hold_snoops()
        tick(bench, host, bisnp_valid=1, bisnp_opcode=spec.SNP_INV_SET, bisnp_tag=4, bisnp_addr=(5 << 6))
        expect(len(host.held) == 1 and not host.queues["birsp"], "a held INV_SET was answered")
        host.release_snoops()
        expect(host.state(modified) == "I" and host.state(shared) == "I" and host.state(other) == "E",
               "INV_SET did not drop exactly the lines of its set")
        tick(bench, host, rwd_credit=1, birsp_credit=1)
        expect(bench.dut.h0_rwd_valid.value == 0, "the writeback was sent on a request credit")
        tick(bench, host, rwd_wb_credit=1)
        expect(bench.dut.h0_rwd_valid.value == 1 and bench.dut.h0_rwd_opcode.value == spec.OP_WR_EVICT
               and bench.dut.h0_rwd_data.value == 0xCD, "the modified line of the set was not written back")
        expect(bench.dut.h0_birsp_valid.value == 0, "the INV_SET answer left before the writeback")
        tick(bench, host, rwd_ready=1)
        tick(bench, host)
        expect(bench.dut.h0_birsp_valid.value == 1 and bench.dut.h0_birsp_state.value == spec.RSP_I,
               "the INV_SET answer did not follow the writeback")

        # Device writes and tag reuse
        before = len(bench.errors)
        host.check_device_write(other, bench.cycle)
        expect(len(bench.errors) == before + 1, "a device write of a line held E was not flagged")
        tick(bench, host, birsp_ready=1)
        host.silent_lines.add(other)
        tick(bench, host, bisnp_valid=1, bisnp_opcode=spec.SNP_INV, bisnp_tag=9,
             bisnp_addr=bench.host_address(0, other))
        host.check_device_write(other, bench.cycle)
        expect(len(bench.errors) == before + 2, "a device write before the INV answer was not flagged")
        host.check_device_write(other, bench.cycle + SHORT_TIMEOUT)
        expect(len(bench.errors) == before + 2, "a device write after the INV timed out was flagged")
        tick(bench, host, bisnp_valid=1, bisnp_opcode=spec.SNP_INV, bisnp_tag=9,
             bisnp_addr=bench.host_address(0, other))
        expect(len(bench.errors) == before + 3, "a reused snoop tag was not flagged")
        assert not problems, "; ".join(problems)
