import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env import traffic
from env.bias_watch import wait_answered
from env.directed_host import filter_tag_word, forget_filter_row, inject_filter_double_bit_error
from env.uvm_env import DcohBaseTest
from model import spec

ERROR_SETS = 6
MOST_ERROR_SETS = 8  # four locked and four waiting for a lock entry
ERROR_SET_BASE = 0x700
SILENT_TIMEOUT = 1_000


@pyuvm.test()
class test_silent_set_invalidations_within_bound(DcohBaseTest):
    """Uncorrectable errors in six filter sets start six set invalidations
    while host 1 never answers. Each read that met an error set is answered
    within the response bound, which allows twice SNOOP_TIMEOUT for snoops."""

    watchdog_cycles = 60_000
    coherent = True

    async def scenario(self, env):
        await silent_set_invalidations(env, ERROR_SETS, "silent_set_invalidations_within_bound")


@pyuvm.test()
class test_eight_silent_set_invalidations_within_bound(DcohBaseTest):
    """Eight uncorrectable sets, the most for which the specification keeps
    the response bound: four are locked at once and four wait for a lock
    entry, while host 1 never answers."""

    watchdog_cycles = 60_000
    coherent = True

    async def scenario(self, env):
        await silent_set_invalidations(env, MOST_ERROR_SETS, "eight_silent_set_invalidations_within_bound")


async def silent_set_invalidations(env, count, name):
    env.require_commit_monitor()
    await env.set_snoop_timeout(SILENT_TIMEOUT)
    cocotb.start_soon(env.log_drainer(32))
    env.host[1].config.snoop_silent = True
    reads = []
    for offset in range(count):
        index = ERROR_SET_BASE + offset
        line = env.host[0].dpa_line(env.host_address(0, index, shared=True))
        set_index = line % env.filter_sets
        ram_path, word = filter_tag_word(env.dut, set_index)
        problem = inject_filter_double_bit_error(env.dut, ram_path, word)
        if problem:
            env.error(problem)
            env.check()
        forget_filter_row(env.dut, set_index)
        request = traffic.read(env, 0, index, shared=True)
        env.send(request)
        reads.append(request)
    bound = env.model.bound(reads[-1])
    while any(request.accept_cycle < 0 for request in reads):
        await RisingEdge(env.dut.clk)
    # The scoreboard moves accept_cycle on when it reports a late tag
    handshakes = [request.accept_cycle for request in reads]
    await wait_answered(env, reads, count * (SILENT_TIMEOUT + 2 * spec.SNOOP_TIMEOUT_SCAN) + bound)
    latencies = [request.response_cycle - handshake for request, handshake in zip(reads, handshakes)]
    env.log.info("reads of the error sets answered after %s cycles, bound %d", latencies, bound)
    for request, latency in zip(reads, latencies):
        if request.response_cycle >= 0 and latency > bound:
            env.error(f"{request.describe()} answered {latency} cycles after its handshake, bound {bound}")
    await env.wait_quiet()
    await take_filter_errors(env, count)
    await env.finish(name)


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
