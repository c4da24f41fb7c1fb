"""Host port model with all six channels and credits both ways."""

import random
from collections import deque

from model import spec
from model.host_cache import HostCache

from .signals import Port, bit, value_of

INBOUND = ("req", "rwd", "birsp")
OUTBOUND = ("ndr", "drs", "bisnp")

FIELDS = {
    "req": ["valid", "ready", "opcode", "tag", "addr", "credit"],
    "rwd": [
        "valid",
        "ready",
        "opcode",
        "tag",
        "addr",
        "amo_op",
        "amo_size",
        "data",
        "poison",
        "last",
        "credit",
    ],
    "birsp": ["valid", "ready", "tag", "state", "data", "poison", "credit"],
    "ndr": ["valid", "ready", "opcode", "tag", "err_code", "credit"],
    "drs": ["valid", "ready", "tag", "data", "poison", "state", "credit"],
    "bisnp": ["valid", "ready", "opcode", "tag", "addr", "credit"],
}


class HostConfig:
    def __init__(self):
        self.send_probability = 1.0  # chance to start a message when able
        self.ready_probability = {ch: 1.0 for ch in OUTBOUND}
        self.credit_probability = {ch: 1.0 for ch in OUTBOUND}
        self.buffer_depth = {ch: 32 for ch in OUTBOUND}  # credits the host grants
        self.snoop_delay = 200
        self.snoop_silent = False


class Beat:
    def __init__(self, request, last, first):
        self.request = request
        self.last = last
        self.first = first


class HostAgent:
    def __init__(self, env, host):
        self.env = env
        self.dut = env.dut
        self.host = host
        self.rng = random.Random(env.seed * 31 + host)
        self.config = HostConfig()
        prefix = f"h{host}_"
        self.ports = {
            ch: Port(self.dut, f"{prefix}{ch}_", FIELDS[ch]) for ch in FIELDS
        }
        self.cache = HostCache()
        self.expect_ready = False
        self.reset_state()

    def reset_state(self):
        self.queues = {ch: deque() for ch in INBOUND}
        self.driving = {ch: None for ch in INBOUND}
        self.credits = {ch: 0 for ch in INBOUND}
        self.granted = {ch: 0 for ch in OUTBOUND}  # credits returned minus messages
        self.to_grant = {ch: self.config.buffer_depth[ch] for ch in OUTBOUND}
        self.ready = {ch: 0 for ch in OUTBOUND}
        self.snoops = []  # (due cycle, tag, opcode, addr)
        self.snooped_lines = {}
        self.accepted = {ch: 0 for ch in INBOUND}
        self.received = {ch: 0 for ch in OUTBOUND}
        self.outstanding = set()  # tags the host waits on
        for port in self.ports.values():
            port.forget()

    # STIMULUS
    def send(self, request):
        """Queue a request; malformed ones become several beats."""
        if request.channel == "req":
            self.queues["req"].append(Beat(request, 1, True))
            return
        beats = 1 + request.extra_beats
        for index in range(beats):
            last = 1 if index == beats - 1 else 0
            if request.extra_beats and index == 0:
                last = 0
            self.queues["rwd"].append(Beat(request, last, index == 0))

    def send_birsp(self, tag, state, data=0, poison=False):
        self.queues["birsp"].append((tag, state, data, poison))

    def idle(self):
        return not any(self.queues.values()) and not any(self.driving.values())

    def set_credit_return(self, enabled):
        for ch in OUTBOUND:
            self.config.credit_probability[ch] = 1.0 if enabled else 0.0

    # CYCLE
    def clock(self, cycle):
        self._sample_inbound(cycle)
        self._sample_outbound(cycle)
        self._drive_outbound_controls()
        self._release_snoops(cycle)
        self._drive_inbound(cycle)

    def _sample_inbound(self, cycle):
        for ch in INBOUND:
            port = self.ports[ch]
            if bit(port["credit"]):
                self.credits[ch] += 1
                if self.credits[ch] > spec.INBOUND_CREDITS:
                    self.env.error(f"h{self.host} {ch}: block returned more than {spec.INBOUND_CREDITS} credits")
            item = self.driving[ch]
            if item is None:
                continue
            if bit(port["ready"]):
                self.driving[ch] = None
                self.accepted[ch] += 1
                if ch == "birsp":
                    self.env.on_birsp_accepted(self.host, item, cycle)
                elif item.first:
                    self.env.on_request_accepted(self.host, item.request, cycle)
            elif self.expect_ready:
                self.env.error(f"h{self.host} {ch}: ready low while the host held a credit")

    def _sample_outbound(self, cycle):
        for ch in OUTBOUND:
            port = self.ports[ch]
            if not self.ready[ch]:
                continue
            valid = value_of(port["valid"])
            if valid is None:
                self.env.error(f"h{self.host} {ch}: valid is X")
                continue
            if not valid:
                continue
            self.received[ch] += 1
            self.granted[ch] -= 1
            if self.granted[ch] < 0:
                self.env.error(f"h{self.host} {ch}: message sent without a credit")
                self.granted[ch] = 0
            self.to_grant[ch] += 1
            if ch == "ndr":
                self.env.on_response(
                    self.host,
                    "ndr",
                    {
                        "tag": value_of(port["tag"]),
                        "opcode": value_of(port["opcode"]),
                        "err_code": value_of(port["err_code"]),
                    },
                    cycle,
                )
            elif ch == "drs":
                self.env.on_response(
                    self.host,
                    "drs",
                    {
                        "tag": value_of(port["tag"]),
                        "data": value_of(port["data"]),
                        "poison": value_of(port["poison"]),
                        "state": value_of(port["state"]),
                    },
                    cycle,
                )
            else:
                self._take_snoop(port, cycle)

    def _take_snoop(self, port, cycle):
        tag = value_of(port["tag"])
        opcode = value_of(port["opcode"])
        addr = value_of(port["addr"])
        self.env.on_snoop(self.host, opcode, tag, addr, cycle)
        if opcode == spec.SNP_INV:
            dpa = self.env.model.windows.translate(self.host, addr)
            if dpa is not None:
                line = dpa >> 6
                self.snooped_lines[line] = self.snooped_lines.get(line, 0) + 1
        if not self.config.snoop_silent:
            self.snoops.append((cycle + self.config.snoop_delay, tag, opcode, addr))

    def _release_snoops(self, cycle):
        while self.snoops and self.snoops[0][0] <= cycle:
            _, tag, opcode, addr = self.snoops.pop(0)
            if opcode == spec.SNP_INV:
                state, data, poison = self.cache.invalidate(addr >> 6)
                dpa = self.env.model.windows.translate(self.host, addr)
                if dpa is not None:
                    self._snoop_answered(dpa >> 6)
            else:
                state, data, poison = spec.RSP_I, 0, False
            self.send_birsp(tag, state, data, poison)

    def _snoop_answered(self, line):
        count = self.snooped_lines.get(line, 0) - 1
        if count > 0:
            self.snooped_lines[line] = count
        else:
            self.snooped_lines.pop(line, None)

    def check_device_write(self, line):
        if line in self.snooped_lines:
            self.env.error(
                f"h{self.host}: device wrote line {line:#x} before the host answered its snoop"
            )

    def _drive_outbound_controls(self):
        for ch in OUTBOUND:
            port = self.ports[ch]
            ready = int(self.rng.random() < self.config.ready_probability[ch])
            self.ready[ch] = ready
            port.drive("ready", ready)
            give = (
                self.to_grant[ch] > 0
                and self.granted[ch] < spec.OUTBOUND_CREDIT_MAX
                and self.rng.random() < self.config.credit_probability[ch]
            )
            if give:
                self.to_grant[ch] -= 1
                self.granted[ch] += 1
            port.drive("credit", int(give))

    def _drive_inbound(self, cycle):
        for ch in INBOUND:
            port = self.ports[ch]
            if self.driving[ch] is not None:
                continue
            queue = self.queues[ch]
            start = (
                queue
                and self.credits[ch] > 0
                and (ch == "birsp" or self.rng.random() < self.config.send_probability)
            )
            if not start:
                port.drive("valid", 0)
                continue
            item = queue.popleft()
            self.credits[ch] -= 1
            self.driving[ch] = item
            port.drive("valid", 1)
            if ch == "birsp":
                tag, state, data, poison = item
                port.drive("tag", tag)
                port.drive("state", state)
                port.drive("data", data)
                port.drive("poison", int(poison))
                continue
            request = item.request
            port.drive("opcode", request.opcode)
            port.drive("tag", request.tag)
            port.drive("addr", request.addr)
            if ch == "rwd":
                port.drive("amo_op", request.amo_op)
                port.drive("amo_size", request.amo_size)
                port.drive("data", request.data)
                port.drive("poison", int(request.poison))
                port.drive("last", item.last)

    def drive_reset(self):
        """Quiet inbound valids and clear credits while the block is in reset."""
        for ch in INBOUND:
            self.ports[ch].drive("valid", 0)
        for ch in OUTBOUND:
            self.ports[ch].drive("ready", 0)
            self.ports[ch].drive("credit", 0)
        self.reset_state()
