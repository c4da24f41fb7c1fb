import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.bias_watch import wait_answered
from env.directed_host import filter_tag_word, forget_filter_row, inject_filter_double_bit_error
from env.uvm_env import DcohBaseTest
from model import spec

BUILD = "2h" if os.environ.get("SIM_TOPLEVEL", "").endswith("_2h") else "1h"
NEVER = 1 << 40

# Recalls against QUOTA_MIN
QUOTA_MIN_ENTRIES = 32
RECALL_LINES = 120
RECALL_BASE = 0x200
ONE_WAY = 0x0001
SETTLE_CYCLES = 200
SETTLE_LIMIT = 20_000

# Silent host with its snoop cap full
CAP_TIMEOUT = 3_000
CAP_SILENT_LINES = 40
CAP_BOTH_LINES = 8
CAP_ANSWERED_LINES = 8
CAP_SILENT_BASE = 0x400
CAP_BOTH_BASE = 0x480
CAP_ANSWERED_BASE = 0x500
CAP_SETTLE = 200
CAP_SET_BASE = 0x600
CAP_SET_INVALIDATIONS = 1
CAP_ANSWERED_SHARE = 16  # TRACKERS / 16 lines for host 1's requests
CAP_BOTH_SHARE = 8  # an eighth of lane 0's entries for lines held by both hosts
TIMEOUT_SLACK = 128
WRITEBACK_RESERVE_SHARE = 8  # TRACKERS / 8 entries per host


def for_builds(*builds):
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


# HELPERS
def allocated(requests):
    return sum(1 for request in requests if request is not None and request.commit_cycle >= 0)


async def allocation_settles(env, groups, what):
    last = None
    still = 0
    for _ in range(SETTLE_LIMIT):
        counts = [allocated(group) for group in groups]
        if counts == last:
            still += 1
            if still >= SETTLE_CYCLES:
                return counts
        else:
            still = 0
            last = counts
        await RisingEdge(env.dut.clk)
    env.error(f"{what}: allocation still moving after {SETTLE_LIMIT} cycles")
    return last


def hold_memory(env):
    for channel in env.memory:
        channel.config.stall_r_until = NEVER
        channel.config.stall_b_until = NEVER
    env.scoreboard.bound_extra = NEVER
    return env.cycle


def release_memory(env, began):
    for channel in env.memory:
        channel.config.stall_r_until = 0
        channel.config.stall_b_until = 0
    env.scoreboard.bound_extra = env.cycle - began


# RECALLS AND QUOTA_MIN
@for_builds("2h")
class test_recalls_keep_quota_min(DcohBaseTest):
    """Host 0 holds modified lines in one-way sets and reads new lines of the
    same sets, so every read needs a recall whose write memory holds back.
    Host 1, at QUOTA_MIN_1, must still get its minimum entries."""

    watchdog_cycles = 120_000
    coherent = True

    async def scenario(self, env):
        env.require_commit_monitor()
        holder = env.host[0]
        await env.set_partition(0, ONE_WAY)
        await env.registers.write(spec.REG_QUOTA_MIN_1, QUOTA_MIN_ENTRIES)

        # HOST 0 HOLDS ONE MODIFIED LINE PER SET
        victims = [RECALL_BASE + index for index in range(RECALL_LINES)]
        reads = [holder.read_exclusive(env.host_address(0, index)) for index in victims]
        await wait_answered(env, reads)
        await env.wait_quiet()
        for index in victims:
            line = holder.dpa_line(env.host_address(0, index))
            if not holder.modify(line):
                env.error(f"h0 could not write line {line:#x} after its RD_E")

        # NEW LINES OF THE SAME SETS, WITH MEMORY HELD
        began = hold_memory(env)
        mark = len(holder.snoops)
        newcomers = [holder.read_exclusive(env.host_address(0, index + env.filter_sets)) for index in victims]
        (count,) = await allocation_settles(env, [newcomers], "host 0's reads")
        victim_lines = {holder.dpa_line(env.host_address(0, index)) for index in victims}
        recalls = sum(1 for snoop in holder.snoops[mark:] if snoop.line in victim_lines)
        env.log.info("host 0: %d reads allocated, %d recall snoops taken", count, recalls)
        if not recalls:
            env.error("no recall snoop reached host 0, so nothing tested the minimum")

        # HOST 1 ASKS FOR ITS MINIMUM AND MORE
        asks = []
        for index in range(QUOTA_MIN_ENTRIES + 16):
            request = traffic.read(env, 1, 0x8000 + index)
            env.send(request)
            asks.append(request)
        count, got = await allocation_settles(env, [newcomers, asks], "host 1's reads")
        recalls = sum(1 for snoop in holder.snoops[mark:] if snoop.line in victim_lines)
        env.log.info("host 1 holds %d entries beside %d reads and %d recalls of host 0", got, count, recalls)
        if got < QUOTA_MIN_ENTRIES:
            env.error(f"host 1 got {got} entries while host 0 was recalling ({recalls} recall snoops), "
                      f"QUOTA_MIN_1 is {QUOTA_MIN_ENTRIES}")
        release_memory(env, began)
        await env.wait_quiet()
        await env.finish("recalls_keep_quota_min")


# SILENT HOST WITH A FULL SNOOP CAP
@for_builds("2h")
class test_silent_host_leaves_other_snoops(DcohBaseTest):
    """Host 1 never answers, holds as many snoops as it may, and more requests
    for it wait: a set invalidation, requests that snoop host 1 alone and
    requests that snoop both hosts. Snoops to host 0 alone must still issue
    and complete before any of host 1's snoops can time out."""

    watchdog_cycles = 150_000
    coherent = True

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(CAP_TIMEOUT)
        cocotb.start_soon(env.log_drainer(32))
        answering, silent = env.host

        # HOLDINGS
        async def take(host, indices, exclusive=True):
            agent = env.host[host]
            send = agent.read_exclusive if exclusive else agent.read_shared
            requests = [send(env.host_address(host, index, shared=True)) for index in indices]
            await wait_answered(env, requests)
            await env.wait_quiet()
            return [agent.dpa_line(env.host_address(host, index, shared=True)) for index in indices]

        # FOOTPRINT
        # Host 1's requests get their entries through QUOTA_MIN_1, and host 0's
        # waiting requests fit in the entries left to lane 0. Below full size
        # the footprint shrinks with the tracker.
        answered_count = min(CAP_ANSWERED_LINES, env.trackers // CAP_ANSWERED_SHARE)
        await env.registers.write(spec.REG_QUOTA_MIN_1, answered_count)
        int_reserve = spec.reset_values(env.trackers, env.two_hosts, env.has_accel)[spec.REG_INT_RESERVE]
        lane_room = env.trackers - 2 * (env.trackers // WRITEBACK_RESERVE_SHARE) - int_reserve - answered_count
        both_count = min(CAP_BOTH_LINES, lane_room // CAP_BOTH_SHARE)
        silent_count = min(CAP_SILENT_LINES, lane_room - CAP_SET_INVALIDATIONS - both_count)
        env.log.info("footprint: %d silent lines, %d lines held by both hosts, %d answered lines",
                     silent_count, both_count, answered_count)

        silent_indices = [CAP_SILENT_BASE + offset for offset in range(silent_count)]
        both_indices = [CAP_BOTH_BASE + offset for offset in range(both_count)]
        answered_indices = [CAP_ANSWERED_BASE + offset for offset in range(answered_count)]
        silent_lines = await take(1, silent_indices)
        both_lines = await take(1, both_indices, exclusive=False)
        await take(0, both_indices, exclusive=False)
        answered_lines = await take(0, answered_indices)
        silent.config.snoop_silent = True

        # A SET INVALIDATION THAT HOST 1 NEVER ANSWERS
        triggers = []
        for offset in range(CAP_SET_INVALIDATIONS):
            index = CAP_SET_BASE + offset
            line = answering.dpa_line(env.host_address(0, index, shared=True))
            set_index = line % env.filter_sets
            ram_path, word = filter_tag_word(env.dut, set_index)
            problem = inject_filter_double_bit_error(env.dut, ram_path, word)
            if problem:
                env.error(problem)
                env.check()
            forget_filter_row(env.dut, set_index)
            request = traffic.read(env, 0, index, shared=True)
            env.send(request)
            triggers.append(request)
        # The triggers wait for their passes until host 1's INV_SET times out
        for _ in range(CAP_TIMEOUT // 2):
            if sum(1 for snoop in silent.snoops if snoop.opcode == spec.SNP_INV_SET) >= CAP_SET_INVALIDATIONS:
                break
            await RisingEdge(env.dut.clk)
        else:
            env.error(f"h1 did not take {CAP_SET_INVALIDATIONS} INV_SETs within {CAP_TIMEOUT // 2} cycles")

        # HOST 1'S SNOOPS FILL ITS CAP, MORE WAIT
        waiters = list(triggers)
        for position, index in enumerate(silent_indices):
            if position % 2:
                request = traffic.write(env, 0, index, env.rng.getrandbits(spec.LINE_BITS), shared=True)
            else:
                request = traffic.read(env, 0, index, shared=True)
            env.send(request)
            waiters.append(request)
        for index in both_indices:
            request = traffic.atomic(env, 0, index, spec.AMO_ADD, 1, 0, 1, shared=True)
            env.send(request)
            waiters.append(request)
        give_up = env.cycle + CAP_TIMEOUT // 2
        still = last = 0
        while still < CAP_SETTLE and env.cycle < give_up:
            await RisingEdge(env.dut.clk)
            count = len(silent.snoops)
            still = still + 1 if count == last else 0
            last = count
        if not silent.snoops:
            env.error("h1 took no snoop")
            env.check()
        held_back = silent_count + both_count + CAP_SET_INVALIDATIONS - len(silent.snoops)
        if held_back <= 0:
            env.error(f"h1 took all {len(silent.snoops)} snoops at once, so none waited for its cap")
        first_timeout = min(snoop.cycle for snoop in silent.snoops) + CAP_TIMEOUT - TIMEOUT_SLACK

        # SNOOPS TO HOST 0 ALONE
        mark = len(answering.snoops)
        requests = []
        for position, index in enumerate(answered_indices):
            if position % 2:
                request = traffic.write(env, 1, index, env.rng.getrandbits(spec.LINE_BITS), shared=True)
            else:
                request = traffic.atomic(env, 1, index, spec.AMO_ADD, 1, 0, 1, shared=True)
            env.send(request)
            requests.append(request)
        await wait_answered(env, requests, max(first_timeout - env.cycle, 1))
        for request in requests:
            if not 0 <= request.response_cycle < first_timeout:
                env.error(f"{request.describe()} was not answered before h1's first snoop could time out "
                          f"at cycle {first_timeout}")
        taken = {snoop.line for snoop in answering.snoops[mark:]}
        for line in answered_lines:
            if line not in taken:
                env.error(f"h0 took no INV of line {line:#x} before h1's snoops could time out")
        env.log.info("h1 took %d snoops, %d held back; h0's requests answered at %s, first timeout %d",
                     len(silent.snoops), held_back,
                     [request.response_cycle for request in requests], first_timeout)
        await wait_answered(env, waiters, 4 * CAP_TIMEOUT + spec.BOUND_BASE)
        await env.wait_quiet()
        await ClockCycles(env.dut.clk, 2 * CAP_TIMEOUT)
        await take_filter_errors(env, CAP_SET_INVALIDATIONS)
        await env.finish("silent_host_leaves_other_snoops")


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
