import cocotb
import pyuvm

from env import traffic
from env.uvm_env import DcohBaseTest
from test_throughput import READ_WRITE_TARGET, read_write_mix


@pyuvm.test()
class test_read_write_mix_rate_two_hosts(DcohBaseTest):
    """Both ports loaded at once, each must reach the read/write target."""

    watchdog_cycles = 60_000

    async def scenario(self, env):
        env.require_commit_monitor()
        rates = await read_write_mix(env, [0, 1])
        for host, rate in enumerate(rates):
            env.log.info("two hosts: host %d accepted %.3f messages per cycle", host, rate)
            if rate < READ_WRITE_TARGET:
                env.error(f"host {host} ran at {rate:.3f} messages per cycle, target {READ_WRITE_TARGET}")
        await env.finish("read_write_mix_rate_two_hosts")


@pyuvm.test()
class test_shared_window_contention(DcohBaseTest):
    """Both hosts hammer a few shared lines, checked in commit order across lanes."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(512))
        shared = range(8)
        senders = [
            cocotb.start_soon(
                traffic.RandomTraffic(env, host, range(64), mix=(1, 1, 2), shared_lines=shared).run(4000)
            )
            for host in (0, 1)
        ]
        for sender in senders:
            await sender
        await env.finish("shared_window_contention")


@pyuvm.test()
class test_two_host_faults_isolated(DcohBaseTest):
    """Faults from host 1 at 1% leave host 0 traffic unaffected."""

    watchdog_cycles = 400_000

    async def scenario(self, env):
        env.require_commit_monitor()
        cocotb.start_soon(env.log_drainer(128))
        good = cocotb.start_soon(traffic.RandomTraffic(env, 0, range(256), mix=(2, 2, 1)).run(4000))
        bad = cocotb.start_soon(traffic.RandomTraffic(env, 1, range(256), mix=(2, 2, 1), fault_rate=0.01).run(4000))
        await good
        await bad
        await env.finish("two_host_faults_isolated")
