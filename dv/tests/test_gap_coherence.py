import os

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import ATOP_ADD, LINE_BYTES, AccelEnv
from env.bias_watch import BiasWatch, wait_answered
from env.directed_host import (
    FILTER_TAG_RAM_PATH,
    filter_tag_word,
    forget_filter_row,
    inject_filter_double_bit_error,
)
from env.env import HOST_WINDOW_BASE, HOST_WINDOW_DPA, PRIVATE_WINDOW_MB
from env.signals import value_of
from env.uvm_env import DcohBaseTest
from model import spec
from model.bias import PAGES_PER_TABLE_LINE, page_of_line
from model.reference import Request

BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"

# Bias table at 2 GB, clear of every window, 1 MB covering the first 4 GB
TABLE_BASE_MB = 0x800
TABLE_SIZE_MB = 1

# Page of the poisoned table line, as a page of host 0's window (1H) or of
# the shared window (2H)
POISON_PAGE = 0x1C0
HELD_OFFSETS = (0, 1)
DIRTY_VALUE = 0x0BAD_F00D_0000_0011
REPAIR_LIMIT = 4_000

# Eviction traffic: one RD_S to each of this many table lines other than the
# poisoned one, twice the bias cache's 1,024 lines. Only an RD_S or RD_E that
# misses the bias cache is sure to read its table line.
EVICT_TABLE_LINES = 2_048
EVICT_FIRST_DPA_PAGE = 0x10000  # DPA 256 MB, far from every line in use
EVICT_WINDOW_MB = 512
# Reads sent before their lines are evicted again, one line per filter set
EVICT_BATCH = 64

# Lines of the shared window for the writeback tests
ROGUE_INDEX = 0x7100
EVICT_INDEX = 0x7200
HOST_DATA = 0x4444_0000_0000_0007
ROGUE_DATA = 0xDEAD_0000_0000_0099
FILL_HOLD_CYCLES = 400
ANSWER_LIMIT = 4_000


def for_builds(*builds):
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


# HELPERS
async def place_table(env):
    """Table placed and preloaded with zeros, as a clear would leave it, then enable."""
    watch = BiasWatch(env)
    await watch.configure(TABLE_BASE_MB, TABLE_SIZE_MB)
    first = watch.bias.first_table_line()
    for line in range(first, first + watch.bias.table_lines()):
        env.store.write(line, 0, False)
    watch.bias.clear()
    if env.has_accel:
        env.accel.bias_base = TABLE_BASE_MB
        env.accel.bias_size = TABLE_SIZE_MB
    await env.enable()
    return watch


def preload_device(env, watch, dpa_page):
    """The table byte of the page says device, as a flip before reset would leave it."""
    line = watch.bias.table_line(dpa_page)
    data = 1 << (8 * (dpa_page % PAGES_PER_TABLE_LINE))
    env.store.write(line, data, False)
    env.model.write_line(line, data, False)
    watch.bias.device.add(dpa_page)
    return line


def watch_reads(env, watch, line):
    """Record the cycle and stored contents of every AR of one line, and
    count the ARs of table lines."""
    seen = []
    table_reads = {"count": 0}
    for channel in env.memory:
        take = channel._take_ar

        def take_ar(cycle, channel=channel, take=take):
            addr = value_of(channel.port["araddr"])
            if addr is not None and addr >> 6 == line:
                seen.append((cycle, channel.store.read(line)))
            if addr is not None and watch.bias.is_table_line(addr >> 6):
                table_reads["count"] += 1
            take(cycle)

        channel._take_ar = take_ar
    return seen, table_reads


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    env.error(f"{what} did not happen within {limit} cycles")
    return False


async def settle(env):
    await env.wait_quiet()
    await ClockCycles(env.dut.clk, 256)
    await env.wait_quiet()


async def take_filter_errors(env, count):
    """Filter ECC entries carry no tag the model knows, so they are checked here."""
    await env.drain_log()
    seen = env.scoreboard.seen_log
    taken = [entry for entry in seen if entry.klass == spec.ELOG_FILTER_ECC]
    env.scoreboard.seen_log = [entry for entry in seen if entry not in taken]
    if len(taken) != count:
        env.error(f"{len(taken)} ElogFilterEcc entries, expected {count}")
    for entry in taken:
        if entry.source != spec.SRC_INTERNAL:
            env.error(f"ElogFilterEcc logged from source {entry.source}, expected {spec.SRC_INTERNAL}")


def inject_filter_error(env, line):
    set_index = line % env.filter_sets
    ram_path, word = filter_tag_word(env.dut, set_index)
    problem = inject_filter_double_bit_error(env.dut, ram_path, word)
    if problem:
        env.error(f"no double-bit error injected at {FILTER_TAG_RAM_PATH}: {problem}")
        env.check()
    forget_filter_row(env.dut, set_index)


async def hold_line(env, host, addr, value=None):
    """RD_E of a line, then a silent write when a value is given. Returns the DPA line."""
    agent = env.host[host]
    request = agent.read_exclusive(addr)
    if request is None:
        env.error(f"h{host} could not send RD_E to {addr:#x}")
        env.check()
    await wait_answered(env, [request])
    line = agent.dpa_line(addr)
    if agent.state(line) != "E":
        env.error(f"h{host} holds line {line:#x} in {agent.state(line)} after RD_E")
    if value is not None:
        agent.modify(line, value)
    return line


# POISONED TABLE READ
@for_builds("1h", "2h")
class test_poisoned_table_line_written_back(DcohBaseTest):
    """A table line whose byte says device for a page is read with poison,
    host 0 takes lines of that page, and the line is pushed out of the bias
    cache by reads of other pages. The line must have been written back as
    host bias, so its second read finds the page host-biased and a device
    atomic to a held line snoops host 0 before it writes."""

    watchdog_cycles = 150_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.registers.write(spec.REG_FLIP_THRESHOLD, 0)
        watch = await place_table(env)
        watch.bias.configure(threshold=0)
        shared = env.two_hosts
        holder = env.host[0]

        def address(offset):
            return env.host_address(0, (POISON_PAGE << 6) + offset, shared=shared)

        dpa_page = page_of_line(holder.dpa_line(address(0)))
        table_line = preload_device(env, watch, dpa_page)
        reads, table_reads = watch_reads(env, watch, table_line)
        watch.fail_next_fill(dpa_page, "poison")

        # HOST 0 TAKES LINES OF THE PAGE
        lines = []
        for offset in HELD_OFFSETS:
            value = DIRTY_VALUE + offset if offset == 0 else None
            lines.append(await hold_line(env, 0, address(offset), value))
        await wait_for(env, lambda: not watch.bias.repairs_due, REPAIR_LIMIT,
                       f"the write-back of table line {table_line:#x} as host bias after its poisoned read")

        # OTHER PAGES PUSH THE LINE OUT OF THE BIAS CACHE
        before = table_reads["count"]
        await self.evict_table_line(env, watch, table_line)
        env.log.info("eviction traffic made %d table reads", table_reads["count"] - before)
        first_reads = len(reads)

        # DEVICE ATOMICS TO THE HELD LINES
        snoops_before = len(holder.snoops)
        await self.device_atomics(env, lines)
        await settle(env)

        for cycle, (data, poison) in reads[1:]:
            byte = (data >> (8 * (dpa_page % PAGES_PER_TABLE_LINE))) & 0xFF
            if poison or byte != 0:
                env.error(f"table line {table_line:#x} read again at cycle {cycle} holding byte {byte} "
                          f"poison {int(poison)} for page {dpa_page:#x}, not the host bias written back")
        if len(reads) <= first_reads:
            env.error(f"table line {table_line:#x} was not read again after the eviction traffic, "
                      "so it never left the bias cache")
        for line in lines:
            if not any(snoop.line == line for snoop in holder.snoops[snoops_before:]):
                env.error(f"h0 took no INV of line {line:#x}, which it held, before the device atomic")
        env.log.info("table line %#x read at cycles %s, written back at %s",
                     table_line, [cycle for cycle, _ in reads], watch.bias.repaired)
        await watch.check(flips=0)
        await env.finish("poisoned_table_line_written_back")

    async def evict_table_line(self, env, watch, table_line):
        first = watch.bias.first_table_line()
        pages = [EVICT_FIRST_DPA_PAGE + index * PAGES_PER_TABLE_LINE for index in range(EVICT_TABLE_LINES)]
        if any(watch.bias.table_line(page) == table_line for page in pages):
            env.error("eviction traffic touches the poisoned table line")
        # A host's private window is widened over DPA 256 MB to 768 MB for the
        # traffic, host 1's in 2H and host 0's in 1H, whose base stays put.
        host = 1 if env.two_hosts else 0
        dpa_base_mb = EVICT_FIRST_DPA_PAGE >> 8
        if env.two_hosts:
            await env.set_window(1, HOST_WINDOW_BASE[1], EVICT_WINDOW_MB, dpa_base_mb)
            offset = 0
        else:
            await env.set_window(0, HOST_WINDOW_BASE[0], dpa_base_mb + EVICT_WINDOW_MB, HOST_WINDOW_DPA[0])
            offset = EVICT_FIRST_DPA_PAGE << 6
        agent = env.host[host]
        batch = []
        for number, page in enumerate(pages):
            # The line within the page picks the filter set, so that a batch
            # takes one way of each of its sets and no line is recalled
            index = ((page - EVICT_FIRST_DPA_PAGE) << 6) + number % EVICT_BATCH + offset
            request = agent.read_shared(env.host_address(host, index))
            if request is None:
                env.error(f"h{host} could not send RD_S to window line {index:#x}")
                env.check()
            batch.append(request)
            if len(batch) == EVICT_BATCH or number == len(pages) - 1:
                await wait_answered(env, batch)
                for request in batch:
                    if agent.evict(agent.dpa_line(request.addr)) is None:
                        env.error(f"h{host} could not evict the line of {request.describe()}")
                batch = []
        await env.wait_quiet()
        await env.set_window(host, HOST_WINDOW_BASE[host], PRIVATE_WINDOW_MB, HOST_WINDOW_DPA[host])
        env.log.info("eviction traffic read %d table lines from %#x", len(pages), first)

    async def device_atomics(self, env, lines):
        """One atomic after the other, so that the first reads the table line
        again and the second finds it in the bias cache."""
        for line in lines:
            if env.has_accel:
                transfer = env.accel.atomic("load", line * LINE_BYTES, 5, op=ATOP_ADD, size=3)
                await env.accel.wait([transfer])
            else:
                index = line - env.host[1].dpa_line(env.host_address(1, 0, shared=True))
                request = traffic.atomic(env, 1, index, spec.AMO_ADD, 1, 0, 5, shared=True)
                env.send(request)
                await wait_answered(env, [request])
            await env.wait_quiet()


# STALE WRITEBACK
@for_builds("2h")
class test_stale_writeback_beside_waiting_entry(DcohBaseTest):
    """Host 0 holds a line modified and host 1's atomic to it waits for its
    filter pass behind a set invalidation. Host 1, no longer covered by any
    snoop, sends a WR_EVICT of the line, and host 0 then writes back. The
    stale writeback is discarded and logged, and host 0's data reaches the
    atomic and memory."""

    watchdog_cycles = 80_000
    coherent = True

    async def scenario(self, env):
        env.require_commit_monitor()
        holder, rogue_host = env.host
        addr = env.host_address(0, ROGUE_INDEX, shared=True)
        line = await hold_line(env, 0, addr, HOST_DATA)
        await env.wait_quiet()

        # ATOMIC WAITS FOR ITS PASS
        holder.config.ready_probability["bisnp"] = 0.0
        inject_filter_error(env, line)
        atomic = traffic.atomic(env, 1, ROGUE_INDEX, spec.AMO_ADD, 1, 0, 1, shared=True)
        env.send(atomic)
        set_index = line % env.filter_sets

        def answered_set():
            return any(snoop.opcode == spec.SNP_INV_SET and snoop.set_index == set_index
                       and snoop.answered_cycle is not None for snoop in rogue_host.snoops)

        await wait_for(env, answered_set, ANSWER_LIMIT, "h1's answer to the INV_SET")

        # ROGUE WRITEBACK, THEN HOST 0'S
        rogue = Request(1, "rwd", spec.OP_WR_EVICT, env.free_tag(1),
                        env.host_address(1, ROGUE_INDEX, shared=True), data=ROGUE_DATA)
        env.model.host_release(1, line, "writeback", ROGUE_DATA, rogue)
        env.send(rogue)
        await wait_answered(env, [rogue], ANSWER_LIMIT)
        if atomic.response_cycle >= 0:
            env.error(f"{atomic.describe()} was answered before host 0 answered its INV_SET, "
                      "so it never waited for its pass")
        holder.config.ready_probability["bisnp"] = 1.0
        await wait_answered(env, [atomic], ANSWER_LIMIT)
        await settle(env)

        data, poison = env.store.read(line)
        if (data, poison) != (HOST_DATA + 1, False):
            env.error(f"line {line:#x} holds {data:#x} poison {int(poison)}, expected host 0's "
                      f"data plus one ({HOST_DATA + 1:#x}), rogue data was {ROGUE_DATA:#x}")
        await take_filter_errors(env, 1)
        await env.finish("stale_writeback_beside_waiting_entry")


# EVICT BESIDE A WAITING ENTRY
@for_builds("1h", "2h")
class test_evict_beside_waiting_entry(DcohBaseTest):
    """Host 0 holds a line, and a write to it from lane 1 waits behind an
    RD_S of another line of its page, whose bias fill memory holds back, so
    the only entry on the line is a waiting one.
    Host 0's EVICT is answered CMP, its presence bit stays in the filter, and
    the write snoops host 0 once when it goes on, which answers RspI."""

    watchdog_cycles = 60_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.registers.write(spec.REG_FLIP_THRESHOLD, 0)
        watch = await place_table(env)
        watch.bias.configure(threshold=0)
        holder = env.host[0]
        shared = env.two_hosts
        addr = env.host_address(0, EVICT_INDEX, shared=shared)
        line = await hold_line(env, 0, addr)
        await settle(env)

        # WRITE WAITS ON THE FILL
        await watch.empty_cache()
        table_line = watch.bias.table_line(page_of_line(line))
        channel = env.memory[spec.mem_channel(table_line)]
        release = env.cycle + FILL_HOLD_CYCLES
        channel.config.stall_r_until = release
        env.scoreboard.bound_extra = FILL_HOLD_CYCLES
        # A cacheable read that misses waits on the fill, and every later
        # request to the page waits behind it
        opener = holder.read_shared(env.host_address(0, EVICT_INDEX + 1, shared=shared))
        await ClockCycles(env.dut.clk, 4)
        if env.has_accel:
            writes = [env.accel.write(line * LINE_BYTES, [HOST_DATA])]
        else:
            writes = [traffic.write(env, 1, EVICT_INDEX, HOST_DATA, shared=True)]
            env.send(writes[0])
        await ClockCycles(env.dut.clk, FILL_HOLD_CYCLES // 4)
        if opener.response_cycle >= 0:
            env.error(f"{opener.describe()} was answered before its bias fill was let go, so nothing waited")

        # EVICT BESIDE IT
        mark = len(holder.snoops)
        evict = holder.evict(line)
        if evict is None:
            env.error(f"h0 no longer holds line {line:#x}, so it could not evict it")
            env.check()
        await wait_answered(env, [evict, opener], ANSWER_LIMIT)
        env.log.info("EVICT answered at cycle %d, the fill let go at %d", evict.response_cycle, release)
        if env.has_accel:
            await env.accel.wait(writes)
        else:
            await wait_answered(env, writes, ANSWER_LIMIT)
            if writes[0].response_cycle < release:
                env.error(f"{writes[0].describe()} was answered at cycle {writes[0].response_cycle}, before "
                          f"its bias fill was let go at {release}, so it never waited")
        await settle(env)
        env.scoreboard.bound_extra = 0

        snoops = [snoop for snoop in holder.snoops[mark:] if snoop.line == line]
        if len(snoops) != 1:
            env.error(f"h0 took {len(snoops)} INVs of line {line:#x} after its EVICT, expected one")
        for snoop in snoops:
            if snoop.answer != spec.RSP_I:
                env.error(f"h0 answered the INV of line {line:#x} with state {snoop.answer}, expected RspI")
        data, poison = env.store.read(line)
        if (data, poison) != (HOST_DATA, False):
            env.error(f"line {line:#x} holds {data:#x} poison {int(poison)}, expected {HOST_DATA:#x}")
        await watch.check(flips=0)
        await env.finish("evict_beside_waiting_entry")
