import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import traffic
from env.env import DcohEnv
from env.signals import Port, bit, value_of
from env.uvm_env import DcohBaseTest
from model import spec
from model.reference import Request

REQUEST_CHANNELS = {"RD": "req", "WR": "rwd"}
RESPONSE_CHANNELS = {"RD": "drs", "WR": "ndr"}
FIRST_KINDS = ("WR", "RD")  # answered on NDR and on DRS
NEW_KINDS = ("RD", "WR")
ANSWER_SLACK = 64
SETTLE_CYCLES = 64
LINES_PER_CASE = 2


# PORT WATCH
class HandshakeWatch:
    """Handshakes of one host's Req, RwD, NDR and DRS, read from the ports
    with a cycle count of its own."""

    CHANNELS = ("req", "rwd", "ndr", "drs")

    def __init__(self, dut, host):
        self.clock = dut.clk
        self.ports = {ch: Port(dut, f"h{host}_{ch}_", ["valid", "ready", "tag"]) for ch in self.CHANNELS}
        self.cycle = 0
        self.seen = []  # (cycle, channel, tag)

    async def run(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            for ch, port in self.ports.items():
                if bit(port["valid"]) and bit(port["ready"]):
                    self.seen.append((self.cycle, ch, value_of(port["tag"])))

    def cycles(self, channels, tag, after=0):
        return [cycle for cycle, ch, seen_tag in self.seen
                if ch in channels and seen_tag == tag and cycle > after]  # fmt: skip


# BENCH
class TurnaroundBench(DcohEnv):
    """Sends a planned request a set number of cycles after the response
    handshake of the tag it takes over, and keeps the fields of every
    response."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.follow = {}  # (host, tag) -> (request, cycles after the response)
        # Keyed by id, with the request kept alive so that its id is never
        # reused by a later request
        self.answers = {}  # id of a request -> (request, fields of its responses)

    def on_response(self, host, channel, fields, cycle):
        request = self.scoreboard.pending.get((host, fields["tag"]))
        super().on_response(host, channel, fields, cycle)
        if request is not None:
            self.answers.setdefault(id(request), (request, []))[1].append(dict(fields, channel=channel))
        plan = self.follow.pop((host, fields["tag"]), None)
        if plan is None:
            return
        request, gap = plan

        # The agent drives the queued message right after this edge, which
        # is a handshake at cycle + 1, so only a longer gap needs a hold.
        self.host[host].hold_inbound(request.channel, cycle + gap - 1)
        self.send(request)


def give_up(env, request):
    """Forget a request that the block never answered, so that the next
    cases can drain. The missing response is reported before this."""
    key = (request.host, request.tag)
    env.scoreboard.pending.pop(key, None)
    env.model.in_flight[request.host].pop(request.tag, None)
    env.model.awaiting_commit.pop(key, None)
    agent = env.host[request.host]
    agent.outstanding.discard(request.tag)
    agent.in_flight.pop(request.tag, None)


def describe_data(values):
    """Low 32 bits of each line, enough to tell the values of a case apart."""
    if not values:
        return "no response"
    return ", ".join("X" if value is None else f"...{value & 0xFFFF_FFFF:08x}" for value in values)


async def wait_for(env, condition, limit):
    for _ in range(limit):
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    return condition()


# CASE
async def run_case(env, watch, host, first_kind, new_kind, gap, line):
    name = (f"h{host} {new_kind} sent {gap} cycle(s) after the "
            f"{RESPONSE_CHANNELS[first_kind].upper()} of a {first_kind}")  # fmt: skip
    first_line, new_line = line, line + 1

    # The new read finds a value of its own
    old_value = env.rng.getrandbits(spec.LINE_BITS)
    if new_kind == "RD":
        env.send(traffic.write(env, host, new_line, old_value))
        await env.wait_quiet()

    if first_kind == "WR":
        first = traffic.write(env, host, first_line, env.rng.getrandbits(spec.LINE_BITS))
    else:
        first = traffic.read(env, host, first_line)
    new_value = env.rng.getrandbits(spec.LINE_BITS)
    new = Request(host, REQUEST_CHANNELS[new_kind], spec.OP_RD if new_kind == "RD" else spec.OP_WR,
                  first.tag, env.host_address(host, new_line),
                  data=new_value if new_kind == "WR" else 0)  # fmt: skip
    env.follow[(host, first.tag)] = (new, gap)
    start = watch.cycle
    env.send(first)

    # RESPONSE OF THE NEW REQUEST
    limit = env.model.bound(first) + env.model.bound(new) + ANSWER_SLACK
    if not await wait_for(env, lambda: new.accept_cycle >= 0, limit):
        env.error(f"{name}: the new request was never sent or never taken")
        env.follow.pop((host, first.tag), None)
        give_up(env, first)
        give_up(env, new)
        return
    if not await wait_for(env, lambda: new.response_cycle >= 0, env.model.bound(new) + ANSWER_SLACK):
        env.error(f"{name}: tag {new.tag:#x} taken at cycle {new.accept_cycle} got no response")
        give_up(env, new)

    # HANDSHAKE CYCLES FROM THE PORTS
    responses = watch.cycles((RESPONSE_CHANNELS[first_kind],), first.tag, after=start)
    sends = watch.cycles((new.channel,), new.tag, after=responses[0] if responses else start)
    if not responses or not sends:
        env.error(f"{name}: the ports show no response handshake of tag {first.tag:#x} "
                  f"or no new request after it")  # fmt: skip
    elif sends[0] - responses[0] != gap:
        env.error(f"{name}: response handshake at cycle {responses[0]} and new request at "
                  f"{sends[0]}, {sends[0] - responses[0]} cycles apart, not {gap}")  # fmt: skip

    # A written line reads back its new value
    check = traffic.read(env, host, new_line)
    while check.tag == new.tag:
        check = traffic.read(env, host, new_line)
    env.send(check)
    await wait_for(env, lambda: check.response_cycle >= 0, env.model.bound(check) + ANSWER_SLACK)
    want = old_value if new_kind == "RD" else new_value
    got = [fields.get("data") for fields in env.answers.get(id(check), (check, []))[1]]
    if got != [want]:
        env.error(f"{name}: a read of line {new_line:#x} afterwards returned "
                  f"{describe_data(got)}, expected {describe_data([want])}")  # fmt: skip
    if new_kind == "RD":
        got = [fields.get("data") for fields in env.answers.get(id(new), (new, []))[1]]
        if got and got != [want]:
            env.error(f"{name}: the new RD returned {describe_data(got)}, expected {describe_data([want])}")

    await env.wait_quiet(limit=4 * env.model.bound(check))
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)

    # EXACTLY ONE RESPONSE, NOTHING LOGGED
    answers = watch.cycles(("ndr", "drs"), new.tag, after=sends[0] if sends else start)
    if sends and len(answers) != 1:
        env.error(f"{name}: {len(answers)} responses of tag {new.tag:#x} after the new request, expected 1")
    status = await env.registers.read(spec.REG_ELOG_STATUS)
    if status:
        env.error(f"{name}: ELOG_STATUS {status:#x}, expected 0")
        await env.drain_log()
    env.log.info("%s: response at %s, new request at %s", name, responses[:1], sends[:1])


class TurnaroundTest(DcohBaseTest):
    bench_class = TurnaroundBench
    watchdog_cycles = 200_000
    gap = None

    async def scenario(self, env):
        env.require_commit_monitor()
        line = 0
        for host in range(env.hosts):
            watch = HandshakeWatch(env.dut, host)
            cocotb.start_soon(watch.run())
            for first_kind in FIRST_KINDS:
                for new_kind in NEW_KINDS:
                    await run_case(env, watch, host, first_kind, new_kind, self.gap, line)
                    line += LINES_PER_CASE
        await env.finish(type(self).__name__)


@pyuvm.test()
class test_request_in_cycle_after_response(TurnaroundTest):
    """A request sent in the cycle after its tag's NDR or DRS handshake is a
    new request, on Req and RwD and on every host."""

    gap = 1


@pyuvm.test()
class test_request_two_cycles_after_response(TurnaroundTest):
    """The same requests one cycle later."""

    gap = 2
