import os

import pyuvm
from cocotb.triggers import RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import AccelEnv
from env.bias_watch import wait_answered, wait_flip_idle
from env.signals import value_of
from env.uvm_env import DcohBaseTest
from model import spec
from model.bias import PAGES_PER_TABLE_LINE, page_of_line
from test_gap_coherence import (
    TABLE_SIZE_MB,
    hold_line,
    place_table,
    preload_device,
    settle,
    wait_for,
    watch_reads,
)
from test_gap_coherence import test_poisoned_table_line_written_back as poisoned_line_test

BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"

THRESHOLD = 16
LINE_BITS_OF_PAGE = 6

# Window pages, each in a table line of its own unless noted
HELD_PAGE = 0x240  # device byte preloaded, read with poison
FLIP_PAGE = HELD_PAGE + 1  # same table line, flipped while the write-back is held
QUIET_PAGE = HELD_PAGE + 2  # same table line, host-biased throughout
MOVE_FLIP_PAGE = 0x2C0
MOVE_PAGE = 0x300
STEADY_PAGES = range(0x400, 0x400 + PAGES_PER_TABLE_LINE)
STEADY_BAD_PAGE = 0x480

HELD_VALUE = 0x5A5A_0000_0000_0001

# Second table for the move, clear of every window and of the first table
MOVED_BASE_MB = 0x900

HOLD_CYCLES = 1_500
RECALL_TIMEOUT = 16_384
ISSUE_LIMIT = 600
FLIP_LIMIT = 1_200
REPAIR_LIMIT = 4_000

# Table writes a write-back may wait for with no other write-back ahead: one
# flip's table write before itself (Bias, interface specification)
WAIT_WRITES_ALONE = 1
FEED_DEPTH = 6
STEADY_START_FLIPS = 8
STEADY_AFTER_FLIPS = 4


def for_builds(*builds):
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


# HELPERS
def watch_table_writes(env, watch, lines=None):
    """AW handshakes of table lines, or of the given lines, as (cycle, line)."""
    seen = []
    for channel in env.memory:
        take = channel._take_aw

        def take_aw(cycle, channel=channel, take=take):
            addr = value_of(channel.port["awaddr"])
            if addr is not None:
                line = addr >> 6
                wanted = line in lines if lines is not None else watch.bias.is_table_line(line)
                if wanted:
                    seen.append((cycle, line))
            take(cycle)

        channel._take_aw = take_aw
    return seen


def watch_read_data(env, line):
    """Cycles of the R handshakes of one line."""
    seen = []
    for channel in env.memory:
        passed = channel.on_read_data

        def on_read_data(read_line, cycle, passed=passed):
            if read_line == line:
                seen.append(cycle)
            passed(read_line, cycle)

        channel.on_read_data = on_read_data
    return seen


def watch_write_responses(env, line):
    """Cycles at which memory answered writes of one line."""
    seen = []
    passed = env.on_memory_write_response

    def on_response(written, passed=passed):
        if written == line:
            seen.append(env.cycle)
        passed(written)

    env.on_memory_write_response = on_response
    return seen


def lines_on_channel(env, page, channel, shared, count, first_offset=0):
    """Window line indices of the page whose DPA lines use the given channel."""
    agent = env.host[0]
    found = []
    for offset in range(first_offset, 1 << LINE_BITS_OF_PAGE):
        index = (page << LINE_BITS_OF_PAGE) + offset
        line = agent.dpa_line(env.host_address(0, index, shared=shared))
        if spec.mem_channel(line) == channel:
            found.append(index)
        if len(found) == count:
            break
    return found


def preload_device_pages(env, watch, pages):
    """Table bytes of the pages say device, as flips before reset would leave them."""
    lines = {}
    for page in pages:
        line = watch.bias.table_line(page)
        lines[line] = lines.get(line, 0) | 1 << (8 * (page % PAGES_PER_TABLE_LINE))
        watch.bias.device.add(page)
    for line, data in lines.items():
        env.store.write(line, data, False)
        env.model.write_line(line, data, False)


def expected_table_line(pages_set, watch, table_line):
    data = 0
    for page in pages_set:
        if watch.bias.table_line(page) == table_line:
            data |= 1 << (8 * (page % PAGES_PER_TABLE_LINE))
    return data


def expect_line(env, line, data, what):
    got, poison = env.store.read(line)
    if (got, poison) != (data, False):
        env.error(f"{what}: table line {line:#x} holds {got:#x} poison {int(poison)}, expected {data:#x} poison 0")


async def hot_atomics(env, indices, shared):
    requests = []
    for number in range(THRESHOLD):
        request = traffic.atomic(env, 0, indices[number % len(indices)], spec.AMO_ADD, 1, 0, number + 1, shared=shared)
        env.send(request)
        requests.append(request)
    await wait_answered(env, requests)
    return requests


async def wait_flip_written(env, watch, dpa_page, limit):
    def written():
        return dpa_page in watch.flipped_pages(True)

    for _ in range(limit):
        if written():
            return True
        await RisingEdge(env.dut.clk)
    return False


# HELD WRITE-BACK AND A FLIP OF ITS LINE
@for_builds("1h", "2h")
class test_write_back_held_while_line_flips(DcohBaseTest):
    """A table line with a device byte is read with poison while host 0 takes
    lines of that page, and memory holds the write-back's response back.
    Meanwhile the bias cache is emptied, a read of another page of the line
    waits for its fill, and atomics flip a third page of the line to device
    bias. The line ends with only the flipped byte set, no read of it reaches
    memory before the write-back's response, a device atomic to a held line
    snoops host 0 first, and an RD_S of the flipped page flips it back."""

    watchdog_cycles = 80_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        watch = await place_table(env)
        shared = env.two_hosts
        holder = env.host[0]

        def address(page, offset):
            return env.host_address(0, (page << LINE_BITS_OF_PAGE) + offset, shared=shared)

        held_page = page_of_line(holder.dpa_line(address(HELD_PAGE, 0)))
        flip_page = page_of_line(holder.dpa_line(address(FLIP_PAGE, 0)))
        table_line = preload_device(env, watch, held_page)
        if watch.bias.table_line(flip_page) != table_line:
            env.error("the flipped page is not in the table line read with poison")
            env.check()
        table_channel = spec.mem_channel(table_line)
        reads, _ = watch_reads(env, watch, table_line)
        writes = watch_table_writes(env, watch, {table_line})
        responses = watch_write_responses(env, table_line)
        watch.fail_next_fill(held_page, "poison")

        # WRITE-BACK HELD AT MEMORY
        release = env.cycle + HOLD_CYCLES
        env.memory[table_channel].config.stall_b_until = release
        env.scoreboard.bound_extra = HOLD_CYCLES
        lines = [await hold_line(env, 0, address(HELD_PAGE, 0), HELD_VALUE),
                 await hold_line(env, 0, address(HELD_PAGE, 1))]
        await wait_for(env, lambda: writes, ISSUE_LIMIT,
                       f"the write-back of table line {table_line:#x} after its poisoned read")
        if not writes:
            env.check()
        issued = writes[0][0]

        # READ OF THE LINE WAITS
        await watch.empty_cache()
        quiet_reader = holder.read_shared(address(QUIET_PAGE, 0))

        # FLIP OF ANOTHER PAGE OF THE LINE
        other_channel = 1 - table_channel
        indices = lines_on_channel(env, FLIP_PAGE, other_channel, shared, 8, first_offset=8)
        atomics = await hot_atomics(env, indices, shared)
        flipped_held = await wait_flip_written(env, watch, flip_page, max(release - env.cycle, 0))
        env.log.info("write-back issued at cycle %d, flip of page %#x written while held: %s",
                     issued, flip_page, flipped_held)

        while env.cycle < release:
            await RisingEdge(env.dut.clk)
        await wait_answered(env, [quiet_reader] + atomics)
        await settle(env)
        await wait_flip_idle(env)
        env.scoreboard.bound_extra = 0

        # ORDER AT MEMORY
        if not responses:
            env.error(f"no write of table line {table_line:#x} was answered")
        expect_line(env, table_line, expected_table_line({flip_page}, watch, table_line),
                    "after the write-back and the flip")

        # BIAS SEEN BY LATER REQUESTS
        await watch.empty_cache()
        snoops_before = len(holder.snoops)
        await poisoned_line_test.device_atomics(self, env, lines[:1])
        if not any(snoop.line == lines[0] for snoop in holder.snoops[snoops_before:]):
            env.error(f"h0 took no INV of line {lines[0]:#x}, which it held, before the device atomic")
        reader = holder.read_shared(address(FLIP_PAGE, 2))
        await wait_answered(env, [reader])
        await settle(env)
        await wait_flip_idle(env)
        if flip_page not in watch.flipped_pages(False):
            env.error(f"the RD_S of page {flip_page:#x} found no device bias to flip back")
        expect_line(env, table_line, 0, "after the flip back")
        env.log.info("table line %#x: AR at %s, AW at %s, B at %s", table_line,
                     [cycle for cycle, _ in reads], [cycle for cycle, _ in writes], responses)
        if len(reads) < 2:
            env.error(f"table line {table_line:#x} was not read again after the bias cache was emptied")
        elif responses:
            early = [cycle for cycle, _ in reads[1:] if cycle <= responses[0]]
            if early:
                env.error(f"table line {table_line:#x} read at cycle {early[0]}, before the write-back "
                          f"issued at {issued} was answered at {responses[0]}")
        await watch.check(flips=2)
        await env.finish("write_back_held_while_line_flips")


# TABLE MOVED UNDER A WAITING WRITE-BACK
@for_builds("1h", "2h")
class test_write_back_stays_with_moved_table(DcohBaseTest):
    """A flip's table write is held at memory, so the flip has not ended when
    another table line's read returns poison and its write-back must wait.
    BIAS_BASE then moves the table. The write-back goes to the old table's
    line, nothing is written to the new table, and a page that the new table
    shows device-biased is flipped back by an RD_S as usual."""

    watchdog_cycles = 60_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        watch = await place_table(env)
        agent = env.host[0]

        def address(page, offset):
            return env.host_address(0, (page << LINE_BITS_OF_PAGE) + offset)

        flip_page = page_of_line(agent.dpa_line(address(MOVE_FLIP_PAGE, 0)))
        bad_page = page_of_line(agent.dpa_line(address(MOVE_PAGE, 0)))
        flip_line = watch.bias.table_line(flip_page)
        old_line = watch.bias.table_line(bad_page)
        flip_channel = spec.mem_channel(flip_line)

        # NEW TABLE, ZERO BUT FOR ONE DEVICE PAGE
        first_new = MOVED_BASE_MB << 14
        new_lines = range(first_new, first_new + (TABLE_SIZE_MB << 14))
        for line in new_lines:
            env.store.write(line, 0, False)
            env.model.write_line(line, 0, False)
        new_line = first_new + (bad_page >> LINE_BITS_OF_PAGE)
        new_data = 1 << (8 * (bad_page % PAGES_PER_TABLE_LINE))
        env.store.write(new_line, new_data, False)
        env.model.write_line(new_line, new_data, False)
        table_writes = watch_table_writes(env, watch, set(new_lines) | {old_line})
        returned = watch_read_data(env, old_line)

        # FLIP HELD AT ITS TABLE WRITE
        release = env.cycle + HOLD_CYCLES
        env.memory[flip_channel].config.stall_b_until = release
        env.scoreboard.bound_extra = HOLD_CYCLES
        indices = lines_on_channel(env, MOVE_FLIP_PAGE, 1 - flip_channel, False, 8)
        atomics = await hot_atomics(env, indices, False)
        if not await wait_flip_written(env, watch, flip_page, FLIP_LIMIT):
            env.error(f"page {flip_page:#x} did not write its flip within {FLIP_LIMIT} cycles")
            env.check()

        # POISONED READ WHILE THE FLIP RUNS
        watch.fail_next_fill(bad_page, "poison")
        reader = agent.read_shared(address(MOVE_PAGE, 0))
        await wait_answered(env, [reader])
        if not returned:
            env.error(f"the read of table line {old_line:#x} returned no data")
        if env.cycle >= release:
            env.error("the flip's write response was let go before the table moved, so nothing waited")
        early = [cycle for cycle, line in table_writes if line == old_line]
        if early:
            env.error(f"write-back of table line {old_line:#x} issued at cycle {early[0]}, between the "
                      f"table write of the flip of page {flip_page:#x} and the end of that flip")

        # MOVE
        moved = env.cycle
        await watch.configure(base_mb=MOVED_BASE_MB)
        while env.cycle < release:
            await RisingEdge(env.dut.clk)
        await wait_for(env, lambda: not watch.bias.repairs_due, REPAIR_LIMIT,
                       f"the write-back of table line {old_line:#x} after the table moved")
        await wait_answered(env, atomics)
        await settle(env)
        env.scoreboard.bound_extra = 0

        old_writes = [cycle for cycle, line in table_writes if line == old_line]
        new_writes = [(cycle, line) for cycle, line in table_writes if line != old_line]
        if len(old_writes) != 1:
            env.error(f"{len(old_writes)} writes of old table line {old_line:#x}, expected its write-back alone")
        for cycle, line in new_writes[:4]:
            env.error(f"cycle {cycle}: new table line {line:#x} written while no flip of its pages ran")
        expect_line(env, old_line, 0, "old table after the write-back")
        expect_line(env, new_line, new_data, "new table")
        env.log.info("table moved at cycle %d, old line written at %s", moved, old_writes)

        # NEW TABLE IN USE
        follower = agent.read_shared(address(MOVE_PAGE, 1))
        await wait_answered(env, [follower])
        await settle(env)
        await wait_flip_idle(env)
        if bad_page not in watch.flipped_pages(False):
            env.error(f"the RD_S of page {bad_page:#x} found no device bias in the new table to flip back")
        expect_line(env, new_line, 0, "new table after the flip back")
        await watch.check(flips=2)
        await env.finish("write_back_stays_with_moved_table")


# BOUND UNDER STEADY FLIPS
@for_builds("1h", "2h")
class test_write_back_bound_under_flips(DcohBaseTest):
    """RD_S after RD_S to device-biased pages of one table line keeps flips to
    host bias running back to back, and an uncached read of a page of another
    line reads that line with poison. The write-back goes out with at most one
    other table write between the poisoned read's data and its own."""

    watchdog_cycles = 60_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        watch = await place_table(env)
        agent = env.host[0]

        def address(page, offset):
            return env.host_address(0, (page << LINE_BITS_OF_PAGE) + offset)

        pages = [page_of_line(agent.dpa_line(address(page, 0))) for page in STEADY_PAGES]
        preload_device_pages(env, watch, pages)
        bad_page = page_of_line(agent.dpa_line(address(STEADY_BAD_PAGE, 0)))
        bad_line = watch.bias.table_line(bad_page)
        table_writes = watch_table_writes(env, watch)
        returned = watch_read_data(env, bad_line)

        # STEADY FLIPS
        readers = []
        bad_reader = None
        for number, page in enumerate(STEADY_PAGES):
            while sum(1 for reader in readers if reader.response_cycle < 0) >= FEED_DEPTH:
                await RisingEdge(env.dut.clk)
            reader = agent.read_shared(address(page, number % PAGES_PER_TABLE_LINE))
            if reader is None:
                env.error(f"h0 could not send RD_S to page {page:#x}")
                env.check()
            readers.append(reader)
            if bad_reader is None and len(watch.flips(False)) >= STEADY_START_FLIPS:
                watch.fail_next_fill(bad_page, "poison")
                bad_reader = traffic.read(env, 0, STEADY_BAD_PAGE << LINE_BITS_OF_PAGE)
                env.send(bad_reader)
        if bad_reader is None:
            env.error(f"fewer than {STEADY_START_FLIPS} flips ran, so the poisoned read was never sent")
            env.check()
        await wait_answered(env, readers + [bad_reader])
        await settle(env)
        await wait_flip_idle(env)

        # BOUND
        issued = [cycle for cycle, line in table_writes if line == bad_line]
        if not returned or not issued:
            env.error(f"table line {bad_line:#x}: read data at {returned}, write-back issued at {issued}")
            env.check()
        start, end = returned[0], issued[0]
        between = [(cycle, line) for cycle, line in table_writes if start < cycle < end and line != bad_line]
        after = [cycle for cycle, line in table_writes if cycle > start and line != bad_line]
        env.log.info("poisoned read returned at cycle %d, write-back issued at %d after %d other table "
                     "writes, %d table writes followed the return", start, end, len(between), len(after))
        if len(between) > WAIT_WRITES_ALONE:
            env.error(f"the write-back of table line {bad_line:#x} waited for {len(between)} other table "
                      f"writes (first at cycles {[cycle for cycle, _ in between[:4]]}), at most "
                      f"{WAIT_WRITES_ALONE} allowed with no write-back ahead of it")
        if len(after) < STEADY_AFTER_FLIPS:
            env.error(f"only {len(after)} flips wrote the table after the poisoned read returned, "
                      "so the write-back did not wait under steady flipping")
        expect_line(env, bad_line, 0, "after the write-back")
        await watch.check(flips=len(pages))
        await env.finish("write_back_bound_under_flips")


# WRITE-BACK PASSES A FLIP'S RECALL
@for_builds("1h", "2h")
class test_write_back_passes_flip_recall(DcohBaseTest):
    """Host 0 holds a modified line of a page that collects enough atomics to
    flip, and keeps the INV of the flip's recall unanswered. A table line of
    another page is read with poison meanwhile. Its write-back does not wait
    for the recall: it is issued before the flip's table write, while the
    INV is still held, and the flip's byte lands after it."""

    watchdog_cycles = 40_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        watch = await place_table(env)
        agent = env.host[0]

        def address(page, offset):
            return env.host_address(0, (page << LINE_BITS_OF_PAGE) + offset)

        flip_page = page_of_line(agent.dpa_line(address(MOVE_FLIP_PAGE, 0)))
        bad_page = page_of_line(agent.dpa_line(address(MOVE_PAGE, 0)))
        flip_line = watch.bias.table_line(flip_page)
        bad_line = watch.bias.table_line(bad_page)
        table_writes = watch_table_writes(env, watch, {flip_line, bad_line})
        returned = watch_read_data(env, bad_line)
        held = await hold_line(env, 0, address(MOVE_FLIP_PAGE, 0), HELD_VALUE)

        # FLIP STOPPED AT ITS RECALL
        await env.set_snoop_timeout(RECALL_TIMEOUT)
        agent.hold_snoops()
        snoops_before = len(agent.snoops)
        indices = [(MOVE_FLIP_PAGE << LINE_BITS_OF_PAGE) + offset for offset in range(8, 16)]
        atomics = await hot_atomics(env, indices, False)

        def recalled():
            return any(snoop.line == held for snoop in agent.snoops[snoops_before:])

        if not await wait_for(env, recalled, FLIP_LIMIT, f"the INV of line {held:#x} for the flip"):
            env.check()

        # POISONED READ DURING THE RECALL
        watch.fail_next_fill(bad_page, "poison")
        bad_reader = traffic.read(env, 0, MOVE_PAGE << LINE_BITS_OF_PAGE)
        env.send(bad_reader)
        await wait_answered(env, [bad_reader])
        await wait_for(env, lambda: any(line == bad_line for _, line in table_writes), ISSUE_LIMIT,
                       f"the write-back of table line {bad_line:#x} while the flip's recall is held")
        if any(line == flip_line for _, line in table_writes):
            env.error(f"the flip of page {flip_page:#x} wrote the table before its recall was answered")
        agent.release_snoops()
        await wait_answered(env, atomics)
        await settle(env)
        await wait_flip_idle(env)

        env.log.info("poisoned read returned at %s, table writes %s", returned, table_writes)
        order = [line for _, line in table_writes]
        if order[:2] != [bad_line, flip_line]:
            env.error(f"table writes went to lines {[hex(line) for line in order]}, expected the write-back "
                      f"of {bad_line:#x} first and then the flip's write of {flip_line:#x}")
        expect_line(env, bad_line, 0, "after the write-back")
        expect_line(env, flip_line, expected_table_line({flip_page}, watch, flip_line), "after the flip")
        await watch.check(flips=1)
        await env.finish("write_back_passes_flip_recall")
