import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import PAGE_BYTES, AccelEnv
from env.bias_watch import BiasWatch, wait_answered
from env.env import PRIVATE_WINDOW_MB
from env.uvm_env import DcohBaseTest
from model import spec

BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"

TABLE_BASE_MB = 0x800
TABLE_SIZE_MB = 1
FLIP_PAGES = (0x2000, 0x2040, 0x2080)  # pages of host 0's window, each in a table line of its own
FLIP_ATOMIC_OFFSETS = range(8, 24)
PARKED_READS = 48
HOST_WARMUP = 1_024
HOST_WINDOW = 8_192
HOST_TARGET = 0.9
# The accelerator's own rate test measures over 2,048 cycles after 512, with
# a limit of 0.9 line requests per cycle.
ACCEL_WARMUP = 512
ACCEL_WINDOW = 2_048
ACCEL_LIMIT = 0.9
ACCEL_BEATS = 16
ACCEL_PAGES = 1 << 10
MIX_POOL = 16_384
FEED_OUTSTANDING = 900


def for_builds(*builds):
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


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


def accepted(agent):
    return agent.accepted["req"] + agent.accepted["rwd"]


# FLIPS
async def flip_rounds(env, page_index, stop, tally):
    """Atomics flip the page to device bias, then an RD_S flips it back with
    reads parked behind the page lock, over and over."""
    agent = env.host[0]

    def address(offset):
        return env.host_address(0, (page_index << 6) + offset)

    while not stop["done"]:
        atomics = []
        for offset in FLIP_ATOMIC_OFFSETS:
            request = traffic.atomic(env, 0, (page_index << 6) + offset, spec.AMO_ADD, 1, 0, 1)
            env.send(request)
            atomics.append(request)
        await wait_answered(env, atomics)
        line = agent.dpa_line(address(0))
        if agent.state(line) != "I":
            evict = agent.evict(line)
            await wait_answered(env, [evict])
        reader = agent.read_shared(address(0))
        parked = []
        for offset in range(1, PARKED_READS + 1):
            request = traffic.read(env, 0, (page_index << 6) + offset)
            env.send(request)
            parked.append(request)
        await wait_answered(env, [reader] + parked)
        tally["rounds"] += 1


async def feed_host(env, host, pool, stop):
    agent = env.host[host]
    cursor = 0
    while not stop["done"]:
        while len(agent.queues["req"]) + len(agent.queues["rwd"]) < 8 and len(agent.outstanding) < FEED_OUTSTANDING:
            index = pool[cursor % len(pool)]
            cursor += 1
            if env.rng.random() < 0.5:
                env.send(traffic.read(env, host, index))
            else:
                env.send(traffic.write(env, host, index, env.rng.getrandbits(spec.LINE_BITS)))
        await RisingEdge(env.dut.clk)


async def feed_accelerator(env, stop):
    agent = env.accel
    pages = env.rng.sample(range(1 << 12), ACCEL_PAGES)
    cursor = 0
    while not stop["done"]:
        reads = sum(1 for transfer in agent.live if transfer.kind == "read")
        writes = len(agent.live) - reads
        if reads < 12:
            cursor += 1
            agent.read(pages[cursor % len(pages)] * PAGE_BYTES, ACCEL_BEATS, agent.pick_id(range(0, 128)))
        if writes < 6:
            cursor += 1
            data = [env.rng.getrandbits(spec.LINE_BITS) for _ in range(ACCEL_BEATS)]
            agent.write(pages[cursor % len(pages)] * PAGE_BYTES + PAGE_BYTES // 2, data, agent.pick_id(range(128, 256)))
        await RisingEdge(env.dut.clk)


@for_builds("1h", "2h")
class test_lane1_rate_during_bias_walks(DcohBaseTest):
    """Host 0 flips three pages back and forth with reads parked behind each
    flip, so that waiter lists are walked again and again. Lane 1 (host 1's
    read and write mix, or accelerator reads and writes) must keep its rate."""

    watchdog_cycles = 120_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv
    start_options = {"enable": False}

    async def scenario(self, env):
        env.require_commit_monitor()
        watch = await place_table(env)
        stop = {"done": False}
        tally = {"rounds": 0}
        flips_before = len(watch.flips())
        flippers = [cocotb.start_soon(flip_rounds(env, page, stop, tally)) for page in FLIP_PAGES]

        if env.two_hosts:
            lines = PRIVATE_WINDOW_MB << 14
            pool = env.rng.sample(range(lines), MIX_POOL)
            feeder = cocotb.start_soon(feed_host(env, 1, pool, stop))
            await ClockCycles(env.dut.clk, HOST_WARMUP)
            first = accepted(env.host[1])
            flips_start = len(watch.flips())
            await ClockCycles(env.dut.clk, HOST_WINDOW)
            rate = (accepted(env.host[1]) - first) / HOST_WINDOW
            limit, what = HOST_TARGET, "host 1 messages"
        else:
            agent = env.accel
            feeder = cocotb.start_soon(feed_accelerator(env, stop))
            await ClockCycles(env.dut.clk, ACCEL_WARMUP)
            first = agent.commits
            flips_start = len(watch.flips())
            await ClockCycles(env.dut.clk, ACCEL_WINDOW)
            rate = (agent.commits - first) / ACCEL_WINDOW
            limit, what = ACCEL_LIMIT, "accelerator line requests"
        flips_in_window = len(watch.flips()) - flips_start
        stop["done"] = True
        await feeder
        for flipper in flippers:
            await flipper

        env.log.info("%s: %.4f per cycle with %d flips in the window, %d flip rounds in all",
                     what, rate, flips_in_window, tally["rounds"])
        if flips_in_window == 0:
            env.error("no flip ran during the measured window")
        if rate < limit:
            env.error(f"{what} ran at {rate:.4f} per cycle while host 0 flipped pages "
                      f"({flips_in_window} flips in the window), limit {limit}")
        await env.wait_quiet()
        await ClockCycles(env.dut.clk, 256)
        await watch.check()
        await env.finish("lane1_rate_during_bias_walks")


