import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.accel_agent import (
    ATOP_ADD, ATOP_BIG_ENDIAN, ATOP_CLR, ATOP_COMPARE, ATOP_LOAD, ATOP_OPS, ATOP_STORE, ATOP_SWAP,
    BURST_FIXED, BURST_INCR, BURST_WRAP, LINE_BYTES, LINES_PER_PAGE, PAGE_BYTES, POISON_ALL,
    STRB_ALL, AccelEnv, AccelAgent, AccelTraffic, Transfer, atomic_form, place, refused_r_beats,
)  # fmt: skip
from env.uvm_env import DcohBaseTest, ModelOnlyTest
from model import spec
from model.host_cache import STATE_E, STATE_I

# Lines of the accelerator tests, as DPA line numbers. Window 0 maps host 0's
# window lines onto the same numbers, so both reach every line below.
ATOMIC_BASE = 0x1000
MIX_BASE = 0x2000
MIX_LINES = 48
BURST_BASE = 0x3000
BURST_PAGES = 32
REFUSAL_BASE = 0x4000
POISON_BASE = 0x5000
CONTAIN_BASE = 0x6000
PRESSURE_BASE = 0x7000
CONTENTION_BASE = 0x8000
CONTENTION_LINES = 16
RESET_BASE = 0x9000
FIRST_CYCLE_LINE = 0x9800
FLIP_PAGE = 0x2A0  # DPA page, lines 0xA800 to 0xA83F

# The bias table sits at 2 GB, far above the window.
BIAS_BASE_MB = 0x800
BIAS_SIZE_MB = 2
EVENT_BIAS_FLIP = 7

RATE_WARMUP = 512
RATE_WINDOW = 8192
# Lane 1 allocates one line request a cycle, so reads and writes of the port
# share a ceiling of 1.0, and the limit allows 2% for the window's edges.
RATE_LIMIT = 0.98
RATE_BEATS = 16
# Atomics of distinct lines have the same ceiling, and the limit is the one the
# host port's random-line atomics are held to.
ATOMIC_RATE_LIMIT = 0.98
ATOMIC_RATE_OUTSTANDING = 224


# HELPERS
def addr(line, offset=0):
    return line * LINE_BYTES + offset


def random_lines(env, count):
    return [env.rng.getrandbits(spec.LINE_BITS) for _ in range(count)]


class AccelTest(DcohBaseTest):
    bench_class = AccelEnv


async def enable_with_bias_table(env):
    await env.accel.set_bias_table(BIAS_BASE_MB, BIAS_SIZE_MB)
    await env.enable()


async def no_flips(env):
    """Atomics of these tests must not make pages hot."""
    await env.registers.write(spec.REG_FLIP_THRESHOLD, 0)


async def settled(env):
    await env.wait_quiet()
    for _ in range(64):
        if await env.registers.read(spec.REG_STATUS) & spec.STATUS_IDLE:
            return
    env.error("STATUS.IDLE stayed low after every response arrived")


def memory_writes(env):
    return sum(channel.write_count for channel in env.memory)


def table_byte(env, page):
    location = (BIAS_BASE_MB << 20) + page
    data, _ = env.store.read(location // LINE_BYTES)
    return (data >> (8 * (location % LINE_BYTES))) & 0xFF


async def flip_count(env, wanted, limit):
    count = 0
    for _ in range(limit // 32):
        count = await env.registers.read(spec.event_reg(EVENT_BIAS_FLIP))
        if count >= wanted:
            return count
        await ClockCycles(env.dut.clk, 32)
    return count


async def host_answered(env, requests, limit=20_000):
    for _ in range(limit):
        if all(request.response_cycle >= 0 for request in requests):
            return
        await RisingEdge(env.dut.clk)
    env.error(f"host requests {[request.describe() for request in requests]} not all answered")


async def acquire(env, lines):
    """Host 0 reads the lines for ownership; returns the requests."""
    agent = env.host[0]
    requests = [agent.read_exclusive(env.host_address(0, line)) for line in lines]
    if None in requests:
        env.error("host 0 could not send a cacheable read")
        env.check()
    await host_answered(env, requests)
    for line in lines:
        if agent.state(line) != STATE_E:
            env.error(f"host 0 holds line {line:#x} in {agent.state(line)}, expected E")
    return requests


# PORT RULES
def check_port_rules():
    """The agent's reading of the port's rules, against cases worked by hand."""
    problems = []

    def expect(condition, text):
        if not condition:
            problems.append(text)

    load = atomic_form(ATOP_LOAD | ATOP_ADD, 0x1008, 0, 3, BURST_INCR)
    expect(load is not None and (load.amo_op, load.amo_size, load.offset) == (spec.AMO_ADD, 1, 8), "AtomicLoad ADD, 8 bytes at 8")
    expect(load is not None and load.lanes == 0xFF << 8 and load.returns_data, "AtomicLoad lanes")

    clear = atomic_form(ATOP_STORE | ATOP_CLR, 0x100C, 0, 2, BURST_INCR)
    expect(clear is not None and (clear.amo_op, clear.amo_size) == (spec.AMO_AND, 0), "AtomicStore CLR is a 32-bit AND")
    expect(clear is not None and clear.operands(0xFFFF << 96) == (0xFFFF0000, 0), "CLR inverts its operand")
    expect(clear is not None and not clear.returns_data, "AtomicStore returns only B")

    upper = atomic_form(ATOP_COMPARE, 0x1018, 0, 4, BURST_INCR)
    beat = (0x1111 << 128) | (0x2222 << 192)
    expect(upper is not None and (upper.amo_size, upper.offset, upper.swap_at) == (1, 24, 16), "16-byte AtomicCompare at 24")
    expect(upper is not None and upper.operands(beat) == (0x1111, 0x2222), "compare value at AWADDR, swap value in the other half")
    expect(upper is not None and upper.lanes == 0xFFFF << 16, "AtomicCompare lanes cover the whole 16 bytes")
    wide = atomic_form(ATOP_COMPARE, 0x1000, 0, 5, BURST_WRAP)
    expect(wide is not None and (wide.amo_size, wide.offset, wide.swap_at) == (2, 0, 16), "32-byte AtomicCompare is 128-bit CAS")
    narrow = atomic_form(ATOP_COMPARE, 0x1004, 0, 3, BURST_INCR)
    expect(narrow is not None and (narrow.amo_size, narrow.offset, narrow.swap_at) == (0, 4, 0), "8-byte AtomicCompare at 4")
    swap = atomic_form(ATOP_SWAP, 0x1010, 0, 2, BURST_INCR)
    expect(swap is not None and (swap.amo_op, swap.amo_size) == (spec.AMO_SWAP, 0), "AtomicSwap of 4 bytes")

    refused = [
        (ATOP_LOAD | ATOP_BIG_ENDIAN, 0x1000, 0, 3, BURST_INCR),
        (ATOP_LOAD, 0x1000, 1, 3, BURST_INCR),
        (ATOP_STORE, 0x1000, 0, 4, BURST_INCR),
        (ATOP_SWAP, 0x1000, 0, 3, BURST_WRAP),
        (ATOP_COMPARE, 0x1000, 0, 4, BURST_FIXED),
        (ATOP_COMPARE, 0x1004, 0, 4, BURST_INCR),
        (ATOP_COMPARE, 0x1000, 0, 2, BURST_INCR),
        (ATOP_LOAD, 0x1004, 0, 3, BURST_INCR),
        (0x32, 0x1000, 0, 3, BURST_INCR),
    ]
    for case in refused:
        expect(atomic_form(*case) is None, f"{case} must be refused")
    expect(refused_r_beats(ATOP_LOAD, 3) == 4, "refused AtomicLoad of 4 beats returns 4 R beats")
    expect(refused_r_beats(ATOP_COMPARE, 3) == 2, "refused AtomicCompare of 4 beats returns 2 R beats")
    expect(refused_r_beats(ATOP_COMPARE, 0) == 1, "refused AtomicCompare returns at least one beat")
    expect(refused_r_beats(ATOP_STORE, 0) == 0, "refused AtomicStore returns no R")
    expect(refused_r_beats(0x32, 0) == 0 and refused_r_beats(0x3F, 3) == 0, "a reserved AWATOP returns no R")

    def plain(location, length, size=6, burst=BURST_INCR):
        return AccelAgent._well_formed(Transfer("read", 0, location, length, size, burst))

    expect(plain(0x1000 + 60 * LINE_BYTES, 3), "four beats ending at the page edge are legal")
    expect(not plain(0x1000 + 60 * LINE_BYTES, 4), "five beats from line 60 cross 4 KB")
    expect(plain(0x1000, 63) and not plain(0x1000, 64), "64 beats is the longest burst")
    expect(not plain(0x1020, 0) and not plain(0x1000, 0, size=5), "misaligned or narrow bursts are refused")
    return problems


@pyuvm.test()
class test_port_rules(ModelOnlyTest):
    """The agent decodes atomics and burst forms as the port must."""

    async def scenario(self, env):
        problems = check_port_rules()
        assert not problems, "; ".join(problems)


# READS, WRITES AND ATOMICS
def atomic_cases():
    """Every AtomicStore and AtomicLoad operation at both sizes, AtomicSwap at
    both sizes, and AtomicCompare at every size, with the compare value in
    either half, matching or not, and with a WRAP burst."""
    cases = []
    for kind in ("store", "load"):
        for op in ATOP_OPS:
            for size in (2, 3):
                cases.append((kind, op, size, False, True, BURST_INCR))
    for size in (2, 3):
        cases.append(("swap", 0, size, False, True, BURST_INCR))
    for size in (3, 4, 5):
        for upper in (False, True):
            for match in (True, False):
                cases.append(("compare", 0, size, upper, match, BURST_INCR))
        cases.append(("compare", 0, size, size == 4, True, BURST_WRAP))
    return cases


@pyuvm.test()
class test_reads_writes_and_every_atomic(AccelTest):
    """Each atomic type, operation and size on a line set up by a write and
    read back after, then a random mix with host 0 on the same lines."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        env.require_commit_monitor()
        agent = env.accel
        rng = env.rng
        cases = atomic_cases()
        lines = [ATOMIC_BASE + index for index in range(len(cases))]
        images = {}
        atomics = []
        plans = []
        for index, (kind, op, size, upper, match, burst) in enumerate(cases):
            outbound = 1 << size
            width_bytes = outbound // 2 if kind == "compare" else outbound
            width = 8 * width_bytes
            slot = index % (LINE_BYTES // outbound)
            offset = slot * outbound + (width_bytes if upper else 0)
            top = 1 << (width - 1)
            mask = (1 << width) - 1
            old, operand = [(top - 1, 1), (top, top - 1), (mask, 1), (0, mask), (top, top)][index % 5]
            if index % 7 == 6:
                old, operand = rng.getrandbits(width), rng.getrandbits(width)
            images[lines[index]] = place(rng.getrandbits(spec.LINE_BITS), offset, width_bytes, old)
            compare = old if match else old ^ 1
            plans.append((kind, addr(lines[index], offset), operand, compare, op, size, burst))

        # Set every line up with bursts of up to 8 lines
        writes = []
        for first in range(0, len(lines), 8):
            chunk = lines[first:first + 8]
            writes.append(agent.write(addr(chunk[0]), [images[line] for line in chunk]))
        await agent.wait(writes)
        for kind, location, operand, compare, op, size, burst in plans:
            atomics.append(agent.atomic(kind, location, operand, compare, op=op, size=size, burst=burst))
        await agent.wait(atomics)
        reads = [agent.read(addr(lines[first]), min(8, len(lines) - first)) for first in range(0, len(lines), 8)]
        for line in lines[::5]:
            env.send(traffic.read(env, 0, line))
        await agent.wait(reads)
        await env.wait_quiet()

        # Random mix on shared lines, host 0 included
        mix_lines = range(MIX_BASE, MIX_BASE + MIX_LINES)
        generator = AccelTraffic(env, mix_lines, mix=(2, 2, 3), max_beats=8)
        host = traffic.RandomTraffic(env, 0, mix_lines, mix=(2, 2, 1), max_outstanding=24)
        host_task = cocotb.start_soon(host.run(250))
        await generator.run(250)
        await host_task
        await env.finish("accel_reads_writes_atomics")


# BURSTS AND IDS
@pyuvm.test()
class test_bursts_and_id_order(AccelTest):
    """Bursts of every length from 1 to 64 beats on a few IDs, with memory
    responses reordered, then short transfers on 64 IDs interleaved. Each ID's
    responses must follow its address order."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        env.require_commit_monitor()
        agent = env.accel
        rng = env.rng
        for channel in env.memory:
            channel.config.jitter = 64
        agent.bound_extra = 4_000
        lengths = list(range(1, LINES_PER_PAGE + 1))
        rng.shuffle(lengths)
        transfers = []
        for position, beats in enumerate(lengths):
            page = rng.randrange(BURST_PAGES)
            first = BURST_BASE + page * LINES_PER_PAGE + rng.randrange(LINES_PER_PAGE - beats + 1)
            ident = rng.choice((0x01, 0x02, 0x40, 0x41, 0x80, 0xFE))
            if position % 2:
                transfers.append(agent.read(addr(first), beats, ident))
            else:
                transfers.append(agent.write(addr(first), random_lines(env, beats), ident))
        await agent.wait(transfers)

        generator = AccelTraffic(
            env, range(BURST_BASE, BURST_BASE + BURST_PAGES * LINES_PER_PAGE), mix=(3, 3, 1),
            max_beats=4, ids=range(64), max_outstanding=48,
        )  # fmt: skip
        await generator.run(300)
        await env.finish("accel_bursts_and_id_order")


# REFUSALS
@pyuvm.test()
class test_refusals(AccelTest):
    """Every refusal of the port, each logged once with its class, the AXI ID
    and the address, in the order the port checks them."""

    watchdog_cycles = 200_000
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        await enable_with_bias_table(env)
        await no_flips(env)
        agent = env.accel
        table = BIAS_BASE_MB << 20
        table_end = table + (BIAS_SIZE_MB << 20)
        base = addr(REFUSAL_BASE)
        page = PAGE_BYTES
        sent = []

        def read(location, beats=1, **options):
            sent.append(agent.read(location, beats, **options))

        def write(location, beats=1, **options):
            sent.append(agent.write(location, random_lines(env, beats), **options))

        # Malformed reads and writes
        read(base, 2, size=5)
        read(base + page, size=3)
        read(base + 2 * page, 4, burst=BURST_FIXED)
        read(base + 3 * page, 4, burst=BURST_WRAP)
        read(base + 4 * page + 0x20)
        read(base + 5 * page + 60 * LINE_BYTES, 8)
        read(base + 6 * page, 100)
        write(base + 7 * page, 2, size=5)
        write(base + 8 * page, 4, burst=BURST_FIXED)
        write(base + 9 * page, 4, burst=BURST_WRAP)
        write(base + 10 * page + 0x08, 1)
        write(base + 11 * page + 62 * LINE_BYTES, 4)
        write(base + 12 * page, 128)

        # The bias table, its edges and the 256 MB cap
        read(table)
        read(table_end - LINE_BYTES, 1)
        read(table_end)
        read(table - LINE_BYTES)
        write(table + 5 * page, 2)
        read(table + 7 * page, 1, size=5)
        sent.append(agent.atomic("load", table + 0x40, 1))

        # Each group stays well under the log's 32 entries and is drained before
        # the next, so that every refusal's entry is seen and none is lost.
        await agent.wait(sent)
        await env.drain_log()

        # Beat faults: the faulty beats are dropped or written poisoned, the
        # others are written, and the burst ends in SLVERR
        partial = STRB_ALL ^ (1 << 17)
        faulty_lines = REFUSAL_BASE + 13 * LINES_PER_PAGE
        sent.append(agent.write(addr(faulty_lines), random_lines(env, 4), strobes=[partial, STRB_ALL, STRB_ALL, STRB_ALL]))
        sent.append(agent.write(addr(faulty_lines + 8), random_lines(env, 4), strobes=[STRB_ALL, 0, STRB_ALL, STRB_ALL]))
        sent.append(agent.write(addr(faulty_lines + 16), random_lines(env, 3), strobes=[STRB_ALL, STRB_ALL, 1]))
        sent.append(agent.write(addr(faulty_lines + 24), random_lines(env, 4), poison=[0, 0, 0x10, 0]))
        # WLAST is ignored: the beats are counted from AWLEN
        sent.append(agent.write(addr(faulty_lines + 32), random_lines(env, 4), last=[0, 1, 0, 0]))

        # Atomics of forms outside the table
        atomic_line = REFUSAL_BASE + 14 * LINES_PER_PAGE
        forms = [
            dict(kind="load", atop=ATOP_LOAD | ATOP_BIG_ENDIAN | ATOP_ADD),
            dict(kind="store", atop=ATOP_STORE | ATOP_BIG_ENDIAN | 3),
            dict(kind="load", length=3),
            dict(kind="compare", length=3),
            dict(kind="compare", length=1),
            dict(kind="store", size=4),
            dict(kind="swap", size=1),
            dict(kind="compare", size=2),
            dict(kind="compare", size=6),
            dict(kind="load", size=3, offset=4),
            dict(kind="compare", size=4, offset=4),
            dict(kind="swap", burst=BURST_FIXED),
            dict(kind="swap", burst=BURST_WRAP),
            dict(kind="load", burst=BURST_FIXED),
        ]
        for index, form in enumerate(forms):
            offset = form.pop("offset", 0)
            kind = form.pop("kind")
            sent.append(agent.atomic(kind, addr(atomic_line + index, offset), env.rng.getrandbits(64), 5, **form))
        # Reserved AWATOP values, answered on B only
        for index, atop in enumerate((0x32, 0x3F)):
            sent.append(agent.atomic("swap", addr(atomic_line + 20 + index), 1, atop=atop))
        # A strobe missing from the outbound data
        sent.append(agent.atomic("load", addr(atomic_line + 24, 8), 3, size=3, strobe=0xFF << 8 & ~(1 << 12)))
        sent.append(agent.atomic("compare", addr(atomic_line + 25, 16), 3, 4, size=5, strobe=0xFFFF_FFFF ^ 1))
        # A legal AtomicCompare with a WRAP burst next to them
        sent.append(agent.atomic("compare", addr(atomic_line + 26, 8), 3, 4, size=4, burst=BURST_WRAP))
        await agent.wait(sent)
        await env.drain_log()

        # Containment is checked first, then the form, then the table
        await env.registers.write(spec.REG_CONTAIN, 1 << spec.SRC_ACCEL)
        env.model.contained[spec.SRC_ACCEL] = True
        contained = [agent.read(table, 2, size=5), agent.atomic("load", table + 0x80, 9, size=2)]
        await agent.wait(contained)
        await env.registers.write(spec.REG_CONTAIN, 0)
        env.model.contained[spec.SRC_ACCEL] = False

        # The table check stops at 256 MB whatever BIAS_SIZE says
        await agent.set_bias_table(BIAS_BASE_MB, 300, preload_lines=1 << 15)
        capped = [agent.read(table + (256 << 20) - LINE_BYTES), agent.read(table + (256 << 20))]
        await agent.wait(capped)
        await agent.set_bias_table(BIAS_BASE_MB, BIAS_SIZE_MB)

        await env.drain_log()
        sticky = await env.registers.read(spec.REG_ELOG_STICKY)
        for klass in (spec.ELOG_ACC_SLVERR, spec.ELOG_ACC_DECERR, spec.ELOG_WRITE_POISON, spec.ELOG_CONTAINED):
            if not sticky >> klass & 1:
                env.error(f"ELOG_STICKY {sticky:#x} misses class {klass}")
        status = await env.registers.read(spec.REG_IRQ_STATUS)
        if not status & spec.IRQ_ERROR_LOGGED:
            env.error(f"IRQ_STATUS {status:#x} after refusals, ERROR_LOGGED not set")
        await env.finish("accel_refusals")


# POISON
@pyuvm.test()
class test_poison(AccelTest):
    """Poisoned read data, WPOISON writes, atomics on poisoned lines and
    atomics with poisoned operands."""

    watchdog_cycles = 200_000

    async def scenario(self, env):
        env.require_commit_monitor()
        agent = env.accel
        cocotb.start_soon(env.log_drainer(128))

        # Poison stored with the line, and read errors, reach RPOISON on their beat only
        stored = [POISON_BASE + 1, POISON_BASE + 6]
        for line in stored:
            data, _ = env.store.read(line)
            env.store.write(line, data, True)
            env.model.set_poison(line)
        faults = {POISON_BASE + 9: "slverr", POISON_BASE + 10: "decerr", POISON_BASE + 12: "poison"}
        for line, kind in faults.items():
            env.memory[spec.mem_channel(line)].arm_read_fault(line, kind)
            env.model.arm_read_fault(line, kind)
        await agent.wait([agent.read(addr(POISON_BASE), 8), agent.read(addr(POISON_BASE + 8), 8)])

        # WPOISON writes the line poisoned; one log entry per burst
        written = POISON_BASE + 0x40
        await agent.wait([agent.write(addr(written), random_lines(env, 3), poison=[0, 0x10, 0])])
        await agent.wait([agent.write(addr(written + 4), random_lines(env, 4), poison=[POISON_ALL, 0, 0x01, 0])])
        await agent.wait([agent.read(addr(written), 8)])
        env.send(traffic.read(env, 0, written + 1))
        await env.wait_quiet()
        await agent.wait([agent.write(addr(written + 1), random_lines(env, 1))])
        await agent.wait([agent.read(addr(written), 2)])
        env.send(traffic.read(env, 0, written + 1))
        await env.wait_quiet()

        # Atomics on a poisoned line or a failed read execute nothing
        target = POISON_BASE + 0x80
        for offset in range(4):
            data, _ = env.store.read(target + offset)
            env.store.write(target + offset, data, True)
            env.model.set_poison(target + offset)
        error_line = POISON_BASE + 0x84
        env.memory[spec.mem_channel(error_line)].arm_read_fault(error_line, "slverr")
        env.model.arm_read_fault(error_line, "slverr")
        await settled(env)
        before = memory_writes(env)
        atomics = [
            agent.atomic("load", addr(target, 8), 5, op=ATOP_ADD),
            agent.atomic("store", addr(target + 1, 4), 5, size=2),
            agent.atomic("swap", addr(target + 2, 16), 5),
            agent.atomic("compare", addr(target + 3, 32), 5, 6, size=5),
            agent.atomic("load", addr(error_line), 1),
        ]
        await agent.wait(atomics)
        await settled(env)
        if memory_writes(env) != before:
            env.error(f"atomics on poisoned lines made {memory_writes(env) - before} memory writes")

        # Poisoned operands execute nothing on clean lines
        clean = POISON_BASE + 0xC0
        before = memory_writes(env)
        atomics = [
            agent.atomic("load", addr(clean), 5, poison=0x01),
            agent.atomic("store", addr(clean + 1, 8), 5, poison=POISON_ALL),
            agent.atomic("swap", addr(clean + 2, 4), 5, size=2, poison=0x80),
            agent.atomic("compare", addr(clean + 3, 16), 5, 6, size=4, poison=0x04),
        ]
        await agent.wait(atomics)
        await settled(env)
        if memory_writes(env) != before:
            env.error(f"atomics with poisoned operands made {memory_writes(env) - before} memory writes")
        await agent.wait([agent.read(addr(clean), 4)])
        await env.finish("accel_poison")


# CONTAINMENT
@pyuvm.test()
class test_containment(AccelTest):
    """Software and hardware containment of the accelerator: new transfers get
    SLVERR and are logged, transfers already taken drain normally, and host 0
    goes on."""

    watchdog_cycles = 200_000
    start_options = {"enable": False}

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        await enable_with_bias_table(env)
        await no_flips(env)
        agent = env.accel
        table = BIAS_BASE_MB << 20
        lines = [CONTAIN_BASE + index for index in range(64)]

        await env.registers.write(spec.REG_CONTAIN, 1 << spec.SRC_ACCEL)
        env.model.contained[spec.SRC_ACCEL] = True
        refused = [
            agent.read(addr(lines[0]), 4),
            agent.write(addr(lines[4]), random_lines(env, 2)),
            agent.atomic("load", addr(lines[8]), 1),
            agent.atomic("store", addr(lines[9]), 1),
            agent.atomic("compare", addr(lines[10]), 1, 2),
        ]
        for index in range(4):
            env.send(traffic.write(env, 0, lines[12 + index], env.rng.getrandbits(spec.LINE_BITS)))
        await agent.wait(refused)
        await env.wait_quiet()
        await env.registers.write(spec.REG_CONTAIN, 0)
        env.model.contained[spec.SRC_ACCEL] = False
        await agent.wait([agent.read(addr(lines[0]), 4), agent.atomic("load", addr(lines[8]), 1)])

        # A DECERR contains the port while slow reads and atomics are in the tracker
        await env.registers.write(spec.REG_CONTAIN_MASK, 1 << spec.ELOG_ACC_DECERR)
        env.model.contain_mask = 1 << spec.ELOG_ACC_DECERR
        for channel in env.memory:
            channel.config.read_latency = 600
        agent.bound_extra = 1_000
        in_flight = [agent.read(addr(lines[16 + 8 * index]), 8, ident=0x10 + index) for index in range(3)]
        in_flight += [agent.atomic("load", addr(lines[40 + index], 8), 2, ident=0x20 + index) for index in range(4)]
        in_flight.append(agent.write(addr(lines[48]), random_lines(env, 4), ident=0x30))
        while agent.w_order or agent.aw_pending or agent.ar_pending:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 40)
        bad = agent.read(table + PAGE_BYTES, 1, ident=0x40)
        await agent.wait([bad])
        await ClockCycles(dut.clk, 8)
        if all(transfer.done for transfer in in_flight):
            env.error("the transfers meant to be in the tracker finished before the containment")
        after = [
            agent.read(addr(lines[56]), 2, ident=0x41),
            agent.write(addr(lines[58]), random_lines(env, 2), ident=0x42),
            agent.atomic("swap", addr(lines[60]), 7, ident=0x43),
        ]
        env.send(traffic.read(env, 0, lines[62]))
        await agent.wait(after + in_flight)
        for channel in env.memory:
            channel.config.read_latency = spec.MEMORY_LATENCY
        contain = await env.registers.read(spec.REG_CONTAIN)
        if contain != 1 << spec.SRC_ACCEL:
            env.error(f"CONTAIN reads {contain:#x} after the DECERR, expected {1 << spec.SRC_ACCEL:#x}")
        status = await env.registers.read(spec.REG_IRQ_STATUS)
        if not status & spec.IRQ_CONTAINED:
            env.error(f"IRQ_STATUS {status:#x} after the hardware contained the port, CONTAINED not set")
        await env.wait_quiet()

        await env.registers.write(spec.REG_CONTAIN_MASK, 0)
        env.model.contain_mask = 0
        await env.registers.write(spec.REG_CONTAIN, 0)
        env.model.contained[spec.SRC_ACCEL] = False
        await agent.wait([agent.read(addr(lines[56]), 8), agent.atomic("swap", addr(lines[60]), 9)])
        await env.finish("accel_containment")


# BACKPRESSURE
@pyuvm.test()
class test_backpressure_on_every_channel(AccelTest):
    """Gaps on AW, W and AR, random ready on B and R and on every memory
    channel, then R and B held long enough to fill the port."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        agent = env.accel
        agent.set_gaps(0.3)
        agent.set_response_stall(0.5)
        for channel in env.memory:
            channel.config.jitter = 32
            for name in ("aw", "w", "ar"):
                channel.config.ready_probability[name] = 0.4
        agent.bound_extra = 20_000
        env.scoreboard.bound_extra = 20_000
        agent.progress_limit = 6_000
        lines = range(PRESSURE_BASE, PRESSURE_BASE + 128)
        host = traffic.RandomTraffic(env, 0, lines, mix=(2, 2, 1), max_outstanding=16)
        host_task = cocotb.start_soon(host.run(200))
        await AccelTraffic(env, lines, mix=(3, 3, 2), max_beats=8, max_outstanding=32).run(250)
        await host_task
        await env.wait_quiet()

        # R held: the port stops taking reads at its limit and loses none
        agent.set_gaps(0)
        agent.set_response_stall(0)
        for channel in env.memory:
            for name in ("aw", "w", "ar"):
                channel.config.ready_probability[name] = 1.0
        agent.hold("r")
        before = agent.counts["ar"]
        reads = [agent.read(addr(PRESSURE_BASE + 0x100 + index % 512)) for index in range(300)]
        await ClockCycles(dut.clk, 1_500)
        taken = agent.counts["ar"] - before
        if not agent.ar_pending:
            env.error(f"the port took all {taken} reads while R was held")
        agent.hold("r", False)
        await agent.wait(reads)

        # B held likewise
        agent.hold("b")
        writes = [agent.write(addr(PRESSURE_BASE + 0x400 + index), random_lines(env, 1)) for index in range(64)]
        await ClockCycles(dut.clk, 600)
        agent.hold("b", False)
        await agent.wait(writes)
        await env.finish("accel_backpressure")


# CONTENTION WITH A HOST
@pyuvm.test()
class test_host_contention(AccelTest):
    """Host 0 caches lines with RD_E and modifies them while the accelerator
    reads them and runs atomics on them. The device never writes a line the
    host may write, and final memory matches the model once the host has
    written everything back."""

    watchdog_cycles = 400_000
    bench_options = {"coherent": True}

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(256))
        for agent in env.host:
            agent.config.snoop_delay = 0
            agent.config.snoop_delay_max = 30
        lines = range(CONTENTION_BASE, CONTENTION_BASE + CONTENTION_LINES)
        weights = {"rd": 0, "wr": 0, "amo": 0, "rd_s": 1, "rd_e": 4, "evict": 2, "modify": 5}
        host = traffic.CoherentTraffic(env, 0, lines, weights=weights, max_outstanding=16)
        host_task = cocotb.start_soon(host.run(500))
        accel = AccelTraffic(env, lines, mix=(4, 1, 4), max_beats=2, max_outstanding=12)
        await accel.run(300)
        await host_task
        await env.finish("accel_host_contention")

        snoops = env.host[0].snoops
        dirty = sum(1 for snoop in snoops if snoop.answer == spec.RSP_I_DIRTY)
        env.log.info("host: %s, %d silent writes; %d snoops, %d dirty", host.counts, host.modified, len(snoops), dirty)
        if not snoops or not dirty:
            env.error(f"{len(snoops)} snoops with {dirty} dirty answers, so the accelerator never met a modified line")
        env.check()


# RESET
@pyuvm.test()
class test_reset_in_traffic_and_first_cycle(AccelTest):
    """Reset with accelerator and host traffic in flight, transfers waiting on
    every address channel as reset ends, and ENABLE cleared with bursts half
    sent."""

    watchdog_cycles = 300_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        agent = env.accel
        rng = env.rng
        lines = range(RESET_BASE, RESET_BASE + 64)
        for _ in range(2):
            accel = AccelTraffic(env, lines, mix=(2, 2, 1), max_beats=6)
            host = traffic.RandomTraffic(env, 0, lines, mix=(2, 2, 1))
            tasks = [cocotb.start_soon(accel.run(10_000)), cocotb.start_soon(host.run(10_000))]
            await ClockCycles(dut.clk, rng.randrange(300, 700))
            for task in tasks:
                task.cancel()
            env.forget_in_flight()
            reset = cocotb.start_soon(env.reset(rng.randrange(2, 12)))
            await RisingEdge(dut.clk)

            # Valid from the first cycle out of reset; nothing is taken before ENABLE
            first = [
                agent.read(addr(FIRST_CYCLE_LINE), 4),
                agent.write(addr(FIRST_CYCLE_LINE + 8), random_lines(env, 2)),
                agent.atomic("load", addr(FIRST_CYCLE_LINE + 12, 16), 3),
            ]
            await reset
            await env.wait_init_done()
            await env.set_default_windows()
            taken = agent.counts["aw"] + agent.counts["ar"] + agent.counts["w"]
            if taken:
                env.error(f"{taken} accelerator handshakes before the block was enabled")
            await env.enable()
            await agent.wait(first)
            await env.drain_log()
            env.scoreboard.seen_log.clear()
            env.model.expected_log.clear()
            await env.wait_quiet()

        # ENABLE cleared: data and responses of taken bursts still flow, new
        # addresses wait
        agent.hold("w")
        writes = [agent.write(addr(RESET_BASE + 0x100 + 8 * index), random_lines(env, 4)) for index in range(3)]
        while agent.aw_pending:
            await RisingEdge(dut.clk)
        await env.disable()
        late = agent.read(addr(RESET_BASE + 0x100), 4)
        agent.hold("w", False)
        await agent.wait(writes)
        await ClockCycles(dut.clk, 64)
        if late.address_cycle >= 0:
            env.error("a read was taken while CTRL.ENABLE was clear")
        await env.enable()
        await agent.wait([late])

        await AccelTraffic(env, lines, mix=(2, 2, 1), max_beats=6).run(60)
        await env.finish("accel_reset")


# RATE
@pyuvm.test()
class test_read_write_rate(AccelTest):
    """Reads and writes of 16 beats together, to lines with no conflict, with
    120 ns memory. Reports line requests, R beats and W beats per cycle."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        agent = env.accel
        rng = env.rng
        pages = rng.sample(range(1 << 12), 1 << 10)
        cursor = {"next": 0}
        stop = {"done": False}

        def next_page():
            cursor["next"] += 1
            return pages[cursor["next"] % len(pages)]

        async def feed():
            while not stop["done"]:
                reads = sum(1 for transfer in agent.live if transfer.kind == "read")
                writes = len(agent.live) - reads
                if reads < 12:
                    agent.read(next_page() * PAGE_BYTES, RATE_BEATS, agent.pick_id(range(0, 128)))
                if writes < 6:
                    agent.write(next_page() * PAGE_BYTES + PAGE_BYTES // 2, random_lines(env, RATE_BEATS), agent.pick_id(range(128, 256)))
                await RisingEdge(dut.clk)

        feeder = cocotb.start_soon(feed())
        await ClockCycles(dut.clk, RATE_WARMUP)
        start_counts = dict(agent.counts, commits=agent.commits)
        await ClockCycles(dut.clk, RATE_WINDOW)
        stop["done"] = True
        counts = dict(agent.counts, commits=agent.commits)
        await feeder
        lines = (counts["commits"] - start_counts["commits"]) / RATE_WINDOW
        r_beats = (counts["r"] - start_counts["r"]) / RATE_WINDOW
        w_beats = (counts["w"] - start_counts["w"]) / RATE_WINDOW
        env.log.info(
            "accelerator reads and writes: %.3f line requests, %.3f R beats and %.3f W beats per cycle",
            lines, r_beats, w_beats,
        )  # fmt: skip
        if lines < RATE_LIMIT:
            env.error(f"accelerator reads and writes ran at {lines:.3f} line requests per cycle, limit {RATE_LIMIT}")
        await env.finish("accel_read_write_rate")


@pyuvm.test()
class test_atomic_rate(AccelTest):
    """AtomicStore and AtomicLoad ADD of 8 bytes to distinct random lines, many
    in flight, with 120 ns memory. Reports line requests per cycle."""

    watchdog_cycles = 100_000

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        agent = env.accel
        rng = env.rng
        lines = rng.sample(range(1 << 18), 16384)
        loads = []
        stop = {"done": False}

        async def feed():
            cursor = 0
            while not stop["done"]:
                while agent.outstanding() < ATOMIC_RATE_OUTSTANDING:
                    ident = agent.pick_id(atomic=True)
                    if ident is None:
                        break
                    kind = rng.choice(("store", "load"))
                    location = addr(lines[cursor % len(lines)], 8 * rng.randrange(8))
                    cursor += 1
                    transfer = agent.atomic(kind, location, rng.getrandbits(64), op=ATOP_ADD, size=3, ident=ident)
                    if kind == "load":
                        loads.append(transfer)
                await RisingEdge(dut.clk)

        feeder = cocotb.start_soon(feed())
        await ClockCycles(dut.clk, RATE_WARMUP)
        start_counts = dict(agent.counts, commits=agent.commits)
        await ClockCycles(dut.clk, RATE_WINDOW)
        stop["done"] = True
        counts = dict(agent.counts, commits=agent.commits)
        await feeder
        rates = {name: (counts[name] - start_counts[name]) / RATE_WINDOW for name in ("commits", "aw", "b", "r")}
        env.log.info(
            "accelerator atomics: %.3f line requests, %.3f AW, %.3f B and %.3f R per cycle",
            rates["commits"], rates["aw"], rates["b"], rates["r"],
        )  # fmt: skip
        if rates["commits"] < ATOMIC_RATE_LIMIT:
            env.error(f"accelerator atomics ran at {rates['commits']:.3f} line requests per cycle, limit {ATOMIC_RATE_LIMIT}")

        # Every AtomicLoad's old value was compared with the model
        await env.wait_quiet()
        unchecked = [
            transfer.describe() for transfer in loads
            if transfer.r_seen != 1 or not transfer.lines or transfer.lines[0].model is None
            or transfer.lines[0].model.expect is None or not transfer.lines[0].model.expect.data_known
        ]  # fmt: skip
        if unchecked:
            env.error(f"{len(unchecked)} of {len(loads)} AtomicLoads returned no old value the model knew, first {unchecked[0]}")
        await env.finish("accel_atomic_rate")


# BIAS FLIP
@pyuvm.test()
class test_flip_back_with_atomics_in_tracker(AccelTest):
    """Accelerator atomics make a page hot, which flips to device bias after
    the host's lines of it are invalidated. With atomics on the page held in
    the tracker by slow memory, host RD_E flips it back."""

    watchdog_cycles = 300_000
    bench_options = {"coherent": True}
    start_options = {"enable": False}

    async def scenario(self, env):
        dut = env.dut
        env.require_commit_monitor()
        await enable_with_bias_table(env)
        agent = env.accel
        host = env.host[0]
        page_lines = [FLIP_PAGE * LINES_PER_PAGE + index for index in range(LINES_PER_PAGE)]

        await acquire(env, page_lines[:4])
        for line in page_lines[:2]:
            host.modify(line)
        hot = [agent.atomic("load", addr(page_lines[8 + index % 8], 8 * (index // 8)), 1) for index in range(16)]
        await agent.wait(hot)
        flips = await flip_count(env, 1, 4_000)
        if flips < 1:
            env.error(f"no flip to device bias after 16 atomics to page {FLIP_PAGE:#x} (event 7 reads {flips})")
            env.check()
        if table_byte(env, FLIP_PAGE) != 1:
            env.error(f"bias byte of page {FLIP_PAGE:#x} is {table_byte(env, FLIP_PAGE)} after the flip to device bias")
        for line in page_lines[:4]:
            if host.state(line) != STATE_I:
                env.error(f"host 0 still holds line {line:#x} of the page after its flip to device bias")

        # Atomics held by slow memory meet the flip back
        await settled(env)
        for channel in env.memory:
            channel.config.read_latency = 400
        agent.bound_extra = 2_000
        queued = [
            agent.atomic("load", addr(page_lines[8 + index % 6], 8 * (index // 6)), index + 1)
            for index in range(24)
        ]  # fmt: skip
        await ClockCycles(dut.clk, 60)
        requests = [
            host.read_exclusive(env.host_address(0, page_lines[8])),
            host.read_exclusive(env.host_address(0, page_lines[30])),
        ]
        await host_answered(env, requests)
        committed = [request.commit_cycle for request in requests if request.commit_cycle >= 0]
        held = 0
        if committed:
            first = min(committed)
            for transfer in queued:
                model = transfer.lines[0].model if transfer.lines else None
                if model is not None and model.commit_cycle < first and model.response_cycle > first:
                    held += 1
        if not held:
            env.error("no accelerator atomic was in the tracker when the host's RD_E was allocated")
        await agent.wait(queued)
        for channel in env.memory:
            channel.config.read_latency = spec.MEMORY_LATENCY
        flips = await flip_count(env, 2, 4_000)
        if flips != 2:
            env.error(f"event 7 reads {flips} after the flip back, expected 2")
        if table_byte(env, FLIP_PAGE) != 0:
            env.error(f"bias byte of page {FLIP_PAGE:#x} is {table_byte(env, FLIP_PAGE)} after the flip back to host bias")

        # The page is host-biased again, so atomics now snoop the host's copies
        for line in (page_lines[8], page_lines[30]):
            host.modify(line)
        more = [agent.atomic("load", addr(line), 1) for line in (page_lines[8], page_lines[30], page_lines[9])]
        await agent.wait(more)
        await env.finish("accel_flip_back")
