import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import DcohEnv, traffic
from env.accel_agent import LINE_BYTES, AccelEnv
from env.bias_watch import wait_answered
from env.directed_host import filter_tag_word, find_handle, forget_filter_row, inject_filter_double_bit_error
from env.signals import value_of
from env.uvm_env import DcohBaseTest
from model import spec
from test_acceptance import FILTER_TAG_RAM_PATH, inject_filter_tag_error
from test_gap_snoop_tags import (
    DRAIN_PERIOD,
    QUARANTINE,
    SNOOP_TIMEOUT,
    WRITE_SPACING,
    expect_written_or_poisoned,
    line_data,
    settle,
    take_lines,
    timeout_entries,
)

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

# Silent host out of tags, with requests waiting in the engine
QUEUE_FREE_TAGS = 2  # tags host 1 keeps, which its held snoops then take
QUEUE_LOST_LINES = spec.SNOOP_TAGS - QUEUE_FREE_TAGS
QUEUE_ONE_LINES = 8
QUEUE_BOTH_LINES = 8
QUEUE_ANSWERED_LINES = 8
QUEUE_LOST_BASE = 0x3000
QUEUE_HELD_BASE = 0x3200
QUEUE_ONE_BASE = 0x3300
QUEUE_BOTH_BASE = 0x3400
QUEUE_ANSWERED_BASE = 0x3500
QUEUE_WAITING_BEYOND = 4
QUEUE_SNOOP_LIMIT = 2_000
QUEUE_COUNTS = {
    "host 1": "u_core.u_snoop.u_requests.g_set[1].u_queue.count",
    "both hosts": "u_core.u_snoop.u_requests.g_set[2].u_queue.count",
}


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
    """Host 0 holds modified lines in one-way sets, fills lane 0 with plain
    reads and then reads new lines of the same sets, so that it runs out of
    entries while every new read still needs a recall whose write memory holds
    back. Host 1, at QUOTA_MIN_1, must still get its minimum entries."""

    watchdog_cycles = 120_000
    coherent = True
    # Plain reads of host 0, in sets of their own, take lane 0 to within one
    # internal pool of the entries kept for host 1. Lane 0 then stops a few
    # cycles into the new lines, ahead of most of their recalls.
    filler_base = RECALL_BASE + RECALL_LINES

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

        # PLAIN READS, THEN NEW LINES OF THE SAME SETS, WITH MEMORY HELD
        began = hold_memory(env)
        writeback_reserves = 2 * (env.trackers // WRITEBACK_RESERVE_SHARE)
        int_reserve = spec.int_reserve_reset(env.trackers)
        filler_reads = (env.trackers - writeback_reserves - int_reserve - QUOTA_MIN_ENTRIES -
                        spec.internal_pool(env.trackers))
        fillers = []
        for index in range(filler_reads):
            request = traffic.read(env, 0, self.filler_base + index)
            env.send(request)
            fillers.append(request)
        await allocation_settles(env, [fillers], "host 0's plain reads")
        mark = len(holder.snoops)
        newcomers = [holder.read_exclusive(env.host_address(0, index + env.filter_sets)) for index in victims]
        (count,) = await allocation_settles(env, [newcomers], "host 0's reads")
        if count == len(newcomers):
            env.error(f"all {count} of host 0's reads allocated, so lane 0 never reached the entries kept "
                      "for host 1")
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


# SILENT HOST OUT OF TAGS, REQUESTS WAITING IN THE ENGINE
class QueueWatch:
    """Largest count seen in each of the engine's request queues for host 1
    and for both hosts, sampled every cycle."""

    def __init__(self, env):
        self.env = env
        self.handles = {}
        self.most = {}
        self.first_beyond = {}
        for name, path in QUEUE_COUNTS.items():
            try:
                self.handles[name] = find_handle(env.dut, path)
            except (AttributeError, IndexError, TypeError) as problem:
                env.error(f"no count of the engine's queue for {name} at {path} ({problem})")
            self.most[name] = 0
        env.check()

    async def run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            for name, handle in self.handles.items():
                count = value_of(handle) or 0
                if count > self.most[name]:
                    self.most[name] = count
                    if count > QUEUE_WAITING_BEYOND and name not in self.first_beyond:
                        self.first_beyond[name] = self.env.cycle

    def counts(self):
        return tuple(value_of(handle) or 0 for handle in self.handles.values())


@for_builds("2h")
class test_engine_queue_beyond_four(DcohBaseTest):
    """Host 1 never answers and loses all but two snoop tags to timeouts, with
    SNOOP_TIMEOUT 60, QUARANTINE 1 and CONTAIN_MASK 0. SNOOP_TIMEOUT is then
    raised, and two writes of host 0 give host 1 snoops that take its last
    tags and stay unanswered. Further writes snoop host 1 alone and atomics
    snoop both hosts, so more than four requests of each set of targets wait
    in the engine. Host 1's writes and atomics to lines that host 0 holds
    exclusive must still snoop host 0 and be answered before the first of
    host 1's snoops can time out, and every request is answered within the
    response bound."""

    watchdog_cycles = 150_000
    coherent = True

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(SNOOP_TIMEOUT)
        await env.registers.write(spec.REG_QUARANTINE, QUARANTINE)
        env.model.quarantine_limit = QUARANTINE
        await env.registers.write(spec.REG_CONTAIN_MASK, 0)
        env.model.contain_mask = 0
        cocotb.start_soon(env.log_drainer(DRAIN_PERIOD))
        answering, silent = env.host
        watch = QueueWatch(env)

        # HOLDINGS
        lost_indices = [QUEUE_LOST_BASE + offset for offset in range(QUEUE_LOST_LINES)]
        held_indices = [QUEUE_HELD_BASE + offset for offset in range(QUEUE_FREE_TAGS)]
        one_indices = [QUEUE_ONE_BASE + offset for offset in range(QUEUE_ONE_LINES)]
        both_indices = [QUEUE_BOTH_BASE + offset for offset in range(QUEUE_BOTH_LINES)]
        answered_indices = [QUEUE_ANSWERED_BASE + offset for offset in range(QUEUE_ANSWERED_LINES)]
        lost_lines = await take_lines(env, 1, lost_indices)
        held_lines = await take_lines(env, 1, held_indices)
        one_lines = await take_lines(env, 1, one_indices)
        await take_lines(env, 1, both_indices)
        await take_lines(env, 0, both_indices)
        answered_lines = await take_lines(env, 0, answered_indices, exclusive=True)
        await env.wait_quiet()
        silent.config.snoop_silent = True
        log_mark = len(env.scoreboard.seen_log)
        tagless_mark = env.model.tagless_timeouts

        # HOST 1 LOSES ALL BUT TWO TAGS
        mark = len(silent.snoops)
        writes = []
        for index, line in zip(lost_indices, lost_lines):
            request = traffic.write(env, 0, index, line_data(line), shared=True)
            env.send(request)
            writes.append(request)
            await ClockCycles(env.dut.clk, WRITE_SPACING)
        await wait_answered(env, writes)
        await settle(env)
        lost = silent.snoops[mark:]
        lost_tags = {snoop.tag for snoop in lost}
        if len(lost) != QUEUE_LOST_LINES or len(lost_tags) != QUEUE_LOST_LINES:
            env.error(f"h1 took {len(lost)} INV with {len(lost_tags)} tags for {QUEUE_LOST_LINES} writes, "
                      "expected one INV with a tag of its own for each")
        env.check()

        # SNOOPS THAT HOLD THE LAST TAGS
        await env.set_snoop_timeout(CAP_TIMEOUT)
        cocotb.start_soon(watch.run())
        mark = len(silent.snoops)
        waiters = []
        for index, line in zip(held_indices, held_lines):
            request = traffic.write(env, 0, index, line_data(line), shared=True)
            env.send(request)
            waiters.append(request)
        for _ in range(QUEUE_SNOOP_LIMIT):
            if len(silent.snoops) - mark >= QUEUE_FREE_TAGS:
                break
            await RisingEdge(env.dut.clk)
        held = silent.snoops[mark:]
        if len(held) != QUEUE_FREE_TAGS:
            env.error(f"h1 took {len(held)} INV for the writes that should hold its last "
                      f"{QUEUE_FREE_TAGS} tags")
            env.check()
        reused = [snoop.tag for snoop in held if snoop.tag in lost_tags]
        if reused:
            env.error(f"h1 took INV with tags {reused}, which it had lost to timeouts")
        first_timeout = min(snoop.slot_free for snoop in held)

        # REQUESTS WAITING FOR HOST 1
        for index, line in zip(one_indices, one_lines):
            request = traffic.write(env, 0, index, line_data(line), shared=True)
            env.send(request)
            waiters.append(request)
        for index in both_indices:
            request = traffic.atomic(env, 0, index, spec.AMO_ADD, 1, 0, 1, shared=True)
            env.send(request)
            waiters.append(request)
        give_up = env.cycle + CAP_TIMEOUT // 2
        still = 0
        last = watch.counts()
        while still < CAP_SETTLE and env.cycle < give_up:
            await RisingEdge(env.dut.clk)
            counts = watch.counts()
            still = still + 1 if counts == last else 0
            last = counts
        env.log.info("engine queues for %s hold %s, at most %s, first beyond %d at cycles %s",
                     " and ".join(QUEUE_COUNTS), last, watch.most, QUEUE_WAITING_BEYOND, watch.first_beyond)
        for name, most in watch.most.items():
            if most <= QUEUE_WAITING_BEYOND:
                env.error(f"the engine's queue for {name} held at most {most} requests, "
                          f"so no more than {QUEUE_WAITING_BEYOND} waited there")
        if len(silent.snoops) != mark + QUEUE_FREE_TAGS:
            env.error(f"h1 took {len(silent.snoops) - mark} BISnp while it had no free tag, "
                      f"expected the {QUEUE_FREE_TAGS} that hold its last tags")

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
                env.error(f"{request.describe()} was not answered before h1's first held snoop could "
                          f"time out at cycle {first_timeout}")
        taken = {snoop.line for snoop in answering.snoops[mark:]}
        for line in answered_lines:
            if line not in taken:
                env.error(f"h0 took no INV of line {line:#x} before h1's first held snoop could time out")
        env.log.info("h0's requests answered at %s, h1's first held snoop could time out at %d",
                     [request.response_cycle for request in requests], first_timeout)

        # EVERYTHING ANSWERED
        await wait_answered(env, waiters, 4 * CAP_TIMEOUT + spec.BOUND_BASE)
        await settle(env)
        await env.drain_log()
        timeouts = timeout_entries(env, log_mark, host=1)
        tagless = env.model.tagless_timeouts - tagless_mark
        expected_tagless = QUEUE_ONE_LINES + QUEUE_BOTH_LINES
        env.log.info("h1: %d ElogSnoopTimeout logged, %d of them without a tag", len(timeouts), tagless)
        if tagless != expected_tagless:
            env.error(f"{tagless} tagless timeouts in the model, expected {expected_tagless} for the "
                      "requests that waited in the engine")
        if len(timeouts) != spec.SNOOP_TAGS + expected_tagless:
            env.error(f"{len(timeouts)} ElogSnoopTimeout entries for h1, "
                      f"expected {spec.SNOOP_TAGS + expected_tagless}")
        for line in lost_lines + held_lines + one_lines:
            expect_written_or_poisoned(env, line, line_data(line), "host 0's write")
        await env.finish("engine_queue_beyond_four")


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


# SET INVALIDATION WITH THE SNOOP CAP NEARLY FULL
SETINV_TIMEOUT = 4_000
SETINV_LIVE = 4  # one INV_SET per set lock entry
SETINV_NEARLY_FULL = 2  # INV places that may still be free below the cap
SETINV_WAITING = 8  # requests past the cap that wait for the silent host
SETINV_HELD_BASE = 0xA00
SETINV_SET_BASE = 0xB00
SETINV_ANSWERED_BASE = 0xB80
SETINV_ANSWERED_LINES = 8
SETINV_SETTLE = 200
# The requests that fill the cap are spaced so that the background drain keeps
# up with the timeouts of their INV. At once, 60 of them overflow the log.
SETINV_SPACING = 24
SETINV_DRAIN_PERIOD = 16
SETINV_WAIT = 4 * SETINV_TIMEOUT + spec.BOUND_BASE


class SilentTarget:
    """The host that stops answering and the requests that snoop it: host 1
    and host 0's requests in 2H, host 0 and accelerator writes in 1H."""

    def __init__(self, env):
        self.env = env
        self.host = 1 if env.two_hosts else 0
        self.agent = env.host[self.host]
        per_host = spec.SNOOPS_PER_HOST_2H if env.two_hosts else spec.SNOOPS_OUTSTANDING
        self.inv_cap = per_host - SETINV_LIVE
        self.items = []

    def address(self, host, index):
        return self.env.host_address(host, index, shared=self.env.two_hosts)

    async def hold(self, host, indices, exclusive):
        agent = self.env.host[host]
        send = agent.read_exclusive if exclusive else agent.read_shared
        reads = [send(self.address(host, index)) for index in indices]
        if None in reads:
            self.env.error(f"h{host} could not send every cacheable read")
            self.env.check()
        await wait_answered(self.env, reads)
        await self.env.wait_quiet()
        return [agent.dpa_line(self.address(host, index)) for index in indices]

    def snoop(self, index, write):
        env = self.env
        data = env.rng.getrandbits(spec.LINE_BITS)
        if env.two_hosts:
            if write:
                item = traffic.write(env, 0, index, data, shared=True)
            else:
                item = traffic.read(env, 0, index, shared=True)
            env.send(item)
        else:
            line = self.agent.dpa_line(self.address(self.host, index))
            item = env.accel.write(line * LINE_BYTES, [data])
        self.items.append(item)
        return item

    def answered(self, item):
        return item.response_cycle >= 0 if self.env.two_hosts else item.done

    async def wait(self, limit):
        for _ in range(limit):
            if all(self.answered(item) for item in self.items):
                return
            await RisingEdge(self.env.dut.clk)
        for item in [item for item in self.items if not self.answered(item)][:4]:
            self.env.error(f"{item.describe()} got no answer within {limit} cycles")


class CapWatch:
    """Counts the silent host's outstanding INV and INV_SET at every snoop it
    takes, and keeps the INV count seen by each INV_SET."""

    def __init__(self, env, agent, inv_cap):
        self.env = env
        self.agent = agent
        self.inv_cap = inv_cap
        self.most_inv = 0
        self.most_sets = 0
        self.arrivals = []  # (INV_SET, INV outstanding when it was taken)
        cocotb.start_soon(self._run())

    async def _run(self):
        seen = len(self.agent.snoops)
        while True:
            await RisingEdge(self.env.dut.clk)
            for snoop in self.agent.snoops[seen:]:
                self._count(snoop)
            seen = len(self.agent.snoops)

    def _count(self, snoop):
        # Snoops taken after this one may already be in the live list.
        live = [item for item in self.agent.live_snoops(snoop.cycle) if item.cycle <= snoop.cycle]
        invs = sum(1 for item in live if item.opcode == spec.SNP_INV)
        sets = len(live) - invs
        host = self.agent.host
        if invs > self.inv_cap and self.most_inv <= self.inv_cap:
            self.env.error(f"h{host} holds {invs} INV at cycle {snoop.cycle}, more than its cap of {self.inv_cap}")
        if sets > SETINV_LIVE and self.most_sets <= SETINV_LIVE:
            self.env.error(f"h{host} holds {sets} INV_SET at cycle {snoop.cycle}, at most {SETINV_LIVE} can be live")
        self.most_inv = max(self.most_inv, invs)
        self.most_sets = max(self.most_sets, sets)
        if snoop.opcode == spec.SNP_INV_SET:
            self.arrivals.append((snoop, invs))
            self.env.log.info("h%d took INV_SET of set %#x at cycle %d with %d INV and %d INV_SET outstanding",
                              host, snoop.set_index, snoop.cycle, invs, sets)


async def snoops_settle(env, agent, limit):
    give_up = env.cycle + limit
    still = 0
    last = len(agent.snoops)
    while still < SETINV_SETTLE and env.cycle < give_up:
        await RisingEdge(env.dut.clk)
        count = len(agent.snoops)
        still = still + 1 if count == last else 0
        last = count


async def other_host_snooped(env, indices, lines, deadline):
    """Host 1 writes and adds to lines that host 0 holds, and host 0 must take
    and answer the INV of each before the deadline."""
    answering = env.host[0]
    mark = len(answering.snoops)
    requests = []
    for position, index in enumerate(indices):
        if position % 2:
            request = traffic.write(env, 1, index, env.rng.getrandbits(spec.LINE_BITS), shared=True)
        else:
            request = traffic.atomic(env, 1, index, spec.AMO_ADD, 1, 0, 1, shared=True)
        env.send(request)
        requests.append(request)
    await wait_answered(env, requests, max(deadline - env.cycle, 1))
    for request in requests:
        if not 0 <= request.response_cycle < deadline:
            env.error(f"{request.describe()} was not answered before h1's first INV could time out "
                      f"at cycle {deadline}")
    taken = {snoop.line for snoop in answering.snoops[mark:] if snoop.opcode == spec.SNP_INV}
    for line in lines:
        if line not in taken:
            env.error(f"h0 took no INV of line {line:#x} while h1's snoop cap was full")
    env.log.info("h0's snoops issued, h1's requests answered at cycles %s, first INV timeout of h1 at %d",
                 [request.response_cycle for request in requests], deadline)
    return requests


@for_builds("1h", "2h")
class test_set_invalidation_with_cap_nearly_full(DcohBaseTest):
    """The silent host (host 1 in 2H, host 0 in 1H) holds every INV the
    tracker may send it, and more requests for it wait. Uncorrectable errors
    in a set it holds a line of, and then in three more such sets, must each
    reach it as INV_SET before any of its INV can time out. It never holds
    more than its INV cap plus the live INV_SETs, and in 2H snoops to host 0
    still issue and complete meanwhile."""

    watchdog_cycles = 150_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(SETINV_TIMEOUT)
        cocotb.start_soon(env.log_drainer(SETINV_DRAIN_PERIOD))
        if not env.two_hosts:
            # The accelerator sees no handshake while its writes wait out the
            # silent host's timeouts, which its own watchdog would take for a hang.
            env.accel.progress_limit = SETINV_WAIT
        target = SilentTarget(env)
        silent = target.agent

        # HOLDINGS
        held_indices = [SETINV_HELD_BASE + offset for offset in range(target.inv_cap + SETINV_WAITING)]
        set_indices = [SETINV_SET_BASE + offset for offset in range(SETINV_LIVE)]
        answered_indices = [SETINV_ANSWERED_BASE + offset for offset in range(SETINV_ANSWERED_LINES)]
        held_lines = await target.hold(target.host, held_indices, exclusive=True)
        set_lines = await target.hold(target.host, set_indices, exclusive=False)
        answered_lines = []
        if env.two_hosts:
            answered_lines = await target.hold(0, answered_indices, exclusive=True)
        error_sets = [line % env.filter_sets for line in set_lines]
        other_sets = {line % env.filter_sets for line in held_lines + answered_lines}
        if len(set(error_sets)) != SETINV_LIVE or other_sets & set(error_sets):
            env.error(f"error sets {error_sets} are not apart from each other and from the held lines")
            env.check()
        silent.config.snoop_silent = True
        watch = CapWatch(env, silent, target.inv_cap)

        # THE CAP FILLS AND MORE WAIT
        for position, index in enumerate(held_indices):
            target.snoop(index, write=position % 2 == 1 or not env.two_hosts)
            await ClockCycles(env.dut.clk, SETINV_SPACING)
        await snoops_settle(env, silent, SETINV_TIMEOUT // 2)
        outstanding = [snoop for snoop in silent.live_snoops(env.cycle) if snoop.opcode == spec.SNP_INV]
        if not outstanding:
            env.error(f"h{target.host} took no INV")
            env.check()
        first_timeout = min(snoop.slot_free for snoop in outstanding)
        env.log.info("h%d holds %d INV of a cap of %d with %d requests for it sent, first INV timeout at cycle %d",
                     target.host, len(outstanding), target.inv_cap, len(held_indices), first_timeout)
        if len(outstanding) < target.inv_cap - SETINV_NEARLY_FULL:
            env.error(f"h{target.host} holds only {len(outstanding)} INV, so its cap of {target.inv_cap} "
                      "is not nearly full")
        if len(outstanding) >= len(held_indices):
            env.error(f"h{target.host} took all {len(outstanding)} INV at once, so none waited for its cap")

        # ONE ERROR SET, THEN FOUR
        for first, last in ((0, 1), (1, SETINV_LIVE)):
            for position in range(first, last):
                problem = await inject_filter_tag_error(env.dut, FILTER_TAG_RAM_PATH, error_sets[position],
                                                        env.filter_sets)
                if problem:
                    env.error(problem)
                    env.check()
                target.snoop(set_indices[position], write=True)
            while len(watch.arrivals) < last and env.cycle < first_timeout:
                await RisingEdge(env.dut.clk)
            if len(watch.arrivals) < last:
                env.error(f"h{target.host} took {len(watch.arrivals)} INV_SET of {last} before its first INV "
                          f"could time out at cycle {first_timeout}")

        # SNOOPS TO HOST 0
        other = []
        if env.two_hosts:
            other = await other_host_snooped(env, answered_indices, answered_lines, first_timeout)

        # EVERY REQUEST ANSWERED
        await target.wait(SETINV_WAIT)
        await wait_answered(env, other, SETINV_WAIT)
        for snoop, invs in watch.arrivals:
            if snoop.set_index not in error_sets:
                env.error(f"h{target.host} took INV_SET of set {snoop.set_index:#x}, which holds no error")
            if snoop.cycle >= first_timeout:
                env.error(f"INV_SET of set {snoop.set_index:#x} reached h{target.host} at cycle {snoop.cycle}, "
                          f"after its first INV could time out at cycle {first_timeout}")
            if invs < target.inv_cap - SETINV_NEARLY_FULL:
                env.error(f"INV_SET of set {snoop.set_index:#x} reached h{target.host} with only {invs} INV "
                          "outstanding, so the cap was not nearly full")
        env.log.info("h%d: INV_SET with %s INV outstanding, at most %d INV and %d INV_SET at once",
                     target.host, [invs for _, invs in watch.arrivals], watch.most_inv, watch.most_sets)
        await env.wait_quiet()
        expiry = max(snoop.expires for snoop in silent.snoops if snoop.expires is not None)
        await ClockCycles(env.dut.clk, max(expiry - env.cycle, 1))
        await take_filter_errors(env, SETINV_LIVE)
        await env.finish("set_invalidation_with_cap_nearly_full")
