import pyuvm

from env import DcohEnv, traffic
from env.accel_agent import LINE_BYTES, AccelEnv
from env.bias_watch import wait_answered
from env.uvm_env import DcohBaseTest
from model import spec
from test_gap_coherence import (
    ANSWER_LIMIT,
    BUILD,
    hold_line,
    inject_filter_error,
    settle,
    take_filter_errors,
    wait_for,
)
from test_gap_writeback import address, expect_line, rogue_writeback, stale_entries, took_set_snoop

SNOOP_TIMEOUT = 300

# Window lines, in the shared window in 2H
INV_INDEX = 0x7601
SET_INDEX = 0x7602
CONTROL_INDEX = 0x7603

OLD_DATA = 0x0AD0_0000_0000_0001
WRITE_DATA = 0x3333_0000_0000_0005
NEW_DATA = 0x6EE0_0000_0000_0009


# HELPERS
def for_builds(*builds):
    def register(test):
        return pyuvm.test()(test) if BUILD in builds else test

    return register


def other_write(env, index, line, data):
    """Full-line write from lane 1: host 1's in 2H, the accelerator's in 1H."""
    if env.has_accel:
        return env.accel.write(line * LINE_BYTES, [data])
    request = traffic.write(env, 1, index, data, shared=True)
    env.send(request)
    return request


def other_read(env, index, line):
    if env.has_accel:
        return env.accel.read(line * LINE_BYTES)
    request = traffic.read(env, 1, index, shared=True)
    env.send(request)
    return request


async def wait_other(env, target):
    if env.has_accel:
        await env.accel.wait([target])
    else:
        await wait_answered(env, [target], ANSWER_LIMIT)


def record_answers(agent):
    """Channel and fields of every response the host takes from now on, by tag."""
    answers = {}
    take = agent.on_response

    def recording(channel, fields, cycle):
        answers[fields["tag"]] = (channel, fields)
        take(channel, fields, cycle)

    agent.on_response = recording
    return answers


def expect_timeout_logged(env, snoop, since):
    entries = [entry for entry in env.scoreboard.seen_log[since:]
               if entry.klass == spec.ELOG_SNOOP_TIMEOUT and entry.source == 0 and entry.tag == snoop.tag]
    if len(entries) != 1:
        env.error(f"{len(entries)} ElogSnoopTimeout entries for h0 tag {snoop.tag}, expected one")
        return
    if snoop.opcode == spec.SNP_INV and entries[0].addr not in (0, snoop.line << 6):
        env.error(f"ElogSnoopTimeout of the INV of line {snoop.line:#x} carries address {entries[0].addr:#x}")


def expect_nothing_stale(env, since):
    for entry in stale_entries(env, since):
        env.error(f"ElogStaleWriteback logged from source {entry.source} tag {entry.tag:#x} "
                  f"address {entry.addr:#x}")


async def silent_inv_times_out(env, index):
    """Host 0 holds the line modified and never answers the INV of a
    full-line write from lane 1. Returns the line and the INV."""
    holder = env.host[0]
    line = await hold_line(env, 0, address(env, 0, index), OLD_DATA)
    await settle(env)
    snoop_mark = len(holder.snoops)
    log_mark = len(env.scoreboard.seen_log)
    holder.silence(line)
    write = other_write(env, index, line, WRITE_DATA)
    await wait_other(env, write)
    await settle(env)

    snoops = [snoop for snoop in holder.snoops[snoop_mark:] if snoop.line == line]
    if len(snoops) != 1 or not snoops[0].silent:
        env.error(f"h0 took {len(snoops)} INVs of line {line:#x}, expected one left unanswered")
        env.check()
    snoop = snoops[0]
    await env.drain_log()
    expect_timeout_logged(env, snoop, log_mark)
    env.check()
    env.log.info("INV tag %d of line %#x to h0 taken at cycle %d timed out, write answered",
                 snoop.tag, line, snoop.cycle)

    # The model leaves a full-line write behind a timed-out INV open, so the
    # line is set to what memory was checked to hold.
    expect_line(env, line, WRITE_DATA, "the full-line write")
    env.check()
    env.model.write_line(line, WRITE_DATA, False)
    return line, snoop


class RegrantTest(DcohBaseTest):
    watchdog_cycles = 40_000
    coherent = True
    bench_class = AccelEnv if BUILD == "1h" else DcohEnv

    async def scenario(self, env):
        env.require_commit_monitor()
        await env.set_snoop_timeout(SNOOP_TIMEOUT)
        await self.body(env)
        await env.finish(type(self).__name__)

    async def body(self, env):
        raise NotImplementedError


# GRANTED AGAIN AFTER AN INV TIMEOUT
@for_builds("1h", "2h")
class test_writeback_after_regrant_past_inv_timeout(RegrantTest):
    """Host 0's INV of a line it held modified times out under a full-line
    write from lane 1, and its tag stays quarantined. Host 0 then takes the
    line again with RD_E, modifies it and writes it back. It is the
    exclusive holder, so its data reaches memory and nothing is stale."""

    async def body(self, env):
        holder = env.host[0]
        line, _ = await silent_inv_times_out(env, INV_INDEX)

        log_mark = len(env.scoreboard.seen_log)
        await hold_line(env, 0, address(env, 0, INV_INDEX), NEW_DATA)
        env.log.info("h0 granted line %#x exclusive again at cycle %d", line, env.cycle)
        writeback = holder.evict(line)
        if writeback is None:
            env.error(f"h0 could not write back line {line:#x}")
            env.check()
        await wait_answered(env, [writeback], ANSWER_LIMIT)
        await settle(env)

        expect_line(env, line, NEW_DATA, "h0's writeback of the copy granted again")
        await env.drain_log()
        expect_nothing_stale(env, log_mark)


# GRANTED AGAIN AFTER AN INV_SET TIMEOUT
@for_builds("1h", "2h")
class test_writeback_after_regrant_past_set_timeout(RegrantTest):
    """An uncorrectable error in a filter set is met by a read from lane 1,
    and host 0 never answers the set's INV_SET, whose tag stays quarantined.
    Host 0 then takes another line of the set with RD_E, modifies it and
    writes it back. Its data reaches memory and nothing is stale."""

    async def body(self, env):
        holder = env.host[0]
        line = holder.dpa_line(address(env, 0, SET_INDEX))
        snoop_mark = len(holder.snoops)
        log_mark = len(env.scoreboard.seen_log)

        holder.config.snoop_silent = True
        inject_filter_error(env, line)
        trigger = other_read(env, SET_INDEX, line)
        await wait_for(env, lambda: took_set_snoop(holder, line, env.filter_sets, snoop_mark), ANSWER_LIMIT,
                       f"h0's INV_SET of the set of line {line:#x}")
        holder.config.snoop_silent = False
        await wait_other(env, trigger)
        await settle(env)

        snoops = [snoop for snoop in holder.snoops[snoop_mark:] if snoop.covers(line, env.filter_sets)]
        if len(snoops) != 1 or snoops[0].opcode != spec.SNP_INV_SET or not snoops[0].silent:
            env.error(f"h0 took {len(snoops)} snoops of the set of line {line:#x}, expected one silent INV_SET")
            env.check()
        snoop = snoops[0]
        await env.drain_log()
        expect_timeout_logged(env, snoop, log_mark)
        await take_filter_errors(env, 1)
        env.check()
        env.log.info("INV_SET tag %d of set %#x to h0 taken at cycle %d timed out, read answered",
                     snoop.tag, snoop.set_index, snoop.cycle)

        # ANOTHER LINE OF THE SET
        index = SET_INDEX + env.filter_sets
        log_mark = len(env.scoreboard.seen_log)
        regranted = await hold_line(env, 0, address(env, 0, index), NEW_DATA)
        if regranted % env.filter_sets != snoop.set_index:
            env.error(f"line {regranted:#x} is not in set {snoop.set_index:#x}")
        env.log.info("h0 granted line %#x of set %#x exclusive at cycle %d", regranted, snoop.set_index, env.cycle)
        writeback = holder.evict(regranted)
        if writeback is None:
            env.error(f"h0 could not write back line {regranted:#x}")
            env.check()
        await wait_answered(env, [writeback], ANSWER_LIMIT)
        await settle(env)

        expect_line(env, regranted, NEW_DATA, "h0's writeback of a line of the set granted after the timeout")
        await env.drain_log()
        expect_nothing_stale(env, log_mark)


# OLD COPY WRITTEN BACK AFTER THE TIMEOUT
@for_builds("1h", "2h")
class test_old_copy_writeback_after_inv_timeout(RegrantTest):
    """After its INV timed out under a full-line write from lane 1, and
    before any new grant, host 0 writes back the copy that the INV covered.
    It is discarded, answered CMP and logged stale, and memory keeps the
    full-line write."""

    async def body(self, env):
        holder = env.host[0]
        answers = record_answers(holder)
        line, _ = await silent_inv_times_out(env, CONTROL_INDEX)

        log_mark = len(env.scoreboard.seen_log)
        writeback = rogue_writeback(env, 0, CONTROL_INDEX, line, OLD_DATA)
        await wait_answered(env, [writeback], ANSWER_LIMIT)
        await settle(env)
        env.log.info("h0's WR_EVICT of the old copy of line %#x answered at cycle %d",
                     line, writeback.response_cycle)

        channel, fields = answers.get(writeback.tag, (None, {}))
        if channel != "ndr" or fields.get("opcode") != spec.NDR_CMP:
            env.error(f"{writeback.describe()} answered {channel} {fields}, expected NDR CMP")
        expect_line(env, line, WRITE_DATA, "the full-line write")
        await env.drain_log()
        entries = stale_entries(env, log_mark)
        if [(entry.source, entry.tag, entry.addr) for entry in entries] != [(0, writeback.tag, line << 6)]:
            found = [(entry.source, entry.tag, entry.addr) for entry in entries]
            env.error(f"stale writebacks logged as (source, tag, address) {found}, "
                      f"expected [(0, {writeback.tag:#x}, {line << 6:#x})]")
