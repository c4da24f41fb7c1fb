import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env import traffic
from env.uvm_env import DcohBaseTest
from model import spec
from model.host_cache import STATE_E, STATE_I, STATE_M

CAPACITY_SETS = 64
FOOTPRINT = 4096
SWEEP_OUTSTANDING = 64
SWEEP_EXCLUSIVE = 0.6
SWEEP_WRITE = 0.3
MIX_MESSAGES = 2000
MIX_WEIGHTS = {"rd": 1, "rd_s": 3, "rd_e": 4, "wr": 2, "amo": 3, "evict": 1, "modify": 3}

# In 2H the partitions are made disjoint, so that each holds its own share of
# every set: 8 ways for host 0's window, 4 for host 1's and 4 for the shared one.
PARTITIONS_2H = {0: 0x00FF, 1: 0x0F00, 2: 0xF000}
PRIVATE_LINES_2H = 1536
SHARED_LINES_2H = 1024


def footprint(env, host):
    """(window line, shared) pairs the host works on, 4,096 lines over all hosts."""
    if not env.two_hosts:
        return [(index, False) for index in range(FOOTPRINT)]
    return [(index, False) for index in range(PRIVATE_LINES_2H)] + [
        (index, True) for index in range(SHARED_LINES_2H)
    ]


async def sweep(env, host, targets):
    """Read every line of the footprint for caching once, writing some of the
    exclusive lines as they come, so that every set overflows."""
    agent = env.host[host]
    rng = env.rng
    clock = env.dut.clk
    for index, shared in targets:
        while (
            len(agent.outstanding) >= SWEEP_OUTSTANDING
            or len(agent.queues["req"]) + len(agent.queues["rwd"]) > 8
        ):
            await RisingEdge(clock)
        addr = env.host_address(host, index, shared=shared)
        line = agent.dpa_line(addr)
        if agent.busy.get(line) or agent.state(line) != STATE_I:
            continue
        if rng.random() < SWEEP_EXCLUSIVE:
            agent.read_exclusive(addr)
        else:
            agent.read_shared(addr)
        if rng.random() < SWEEP_WRITE:
            held = [held for held in agent.cache.held() if agent.state(held) in (STATE_E, STATE_M)]
            if held:
                agent.modify(rng.choice(held))


@pyuvm.test()
class test_filter_capacity(DcohBaseTest):
    """A footprint of four times the filter, with cacheable reads, writes and
    atomics: victims are recalled and final memory matches the model."""

    watchdog_cycles = 1_500_000
    bench_options = {"coherent": True}

    async def scenario(self, env):
        env.require_commit_monitor()
        if env.filter_sets != CAPACITY_SETS:
            env.error(f"the capacity test needs FILTER_SETS = {CAPACITY_SETS}, the build has {env.filter_sets}")
            env.check()
        if env.two_hosts:
            for klass, mask in PARTITIONS_2H.items():
                await env.set_partition(klass, mask)
        cocotb.start_soon(env.log_drainer(512))

        sweeps = [cocotb.start_soon(sweep(env, host, footprint(env, host))) for host in range(env.hosts)]
        for task in sweeps:
            await task
        swept_recalls = env.recalls
        generators = []
        for host in range(env.hosts):
            private = [index for index, shared in footprint(env, host) if not shared]
            shared_lines = [index for index, shared in footprint(env, host) if shared]
            generators.append(
                traffic.CoherentTraffic(env, host, private, shared_lines, weights=MIX_WEIGHTS, max_outstanding=64)
            )
        senders = [cocotb.start_soon(generator.run(MIX_MESSAGES // env.hosts)) for generator in generators]
        for sender in senders:
            await sender
        await env.finish("filter_capacity")

        snoops = sum(len(agent.snoops) for agent in env.host)
        env.log.info(
            "capacity: %d snoops, %d recalls (%d in the sweep), most lines held in one set %d",
            snoops, env.recalls, swept_recalls, env.most_held,
        )  # fmt: skip
        if not env.recalls:
            env.error("no victim was recalled with a footprint of four times the filter")
        if env.most_held < spec.FILTER_WAYS:
            env.error(f"at most {env.most_held} lines of one set were held, so no set ever filled")
        env.check()
