from dataclasses import dataclass
from pathlib import Path

import pyuvm
import yaml
from cocotb.triggers import ClockCycles, RisingEdge

from env.directed_host import GRANT_NAMES, DirectedBench, atomic_fields, shared_line
from env.env import SHARED_WINDOW_BASE, SHARED_WINDOW_DPA, SHARED_WINDOW_MB
from env.uvm_env import BenchBaseTest, ModelOnlyTest
from model import spec
from model.atomics import apply_to_line, operand_fields
from model.windows import Window, WindowSet

CASES = Path(__file__).resolve().parent / "cases"
CASE_NAMES = (
    "dirty_mark",
    "evict_reserve",
    "grant_after_set_timeout",
    "lock_waiter_linked",
    "lock_waiter_overtaken",
    "read_after_write_retired",
    "set_inv_overtakes_grant",
    "victim_link_race",
    "victim_with_waiting_request",
    "writeback_after_timeout",
    "writeback_before_pass",
    "writeback_reserve",
    "writeback_under_set_inv",
)

# FILE FORMAT
TOP_KEYS = {"name", "build", "config", "initial", "steps", "expect"}
CONFIG_KEYS = {"snoop_timeout"}
SEND_KINDS = {"RD", "RD_S", "RD_E", "WR", "ATOMIC", "CAS_FAIL", "WR_EVICT", "EVICT"}
FILL_KINDS = {"RD", "RD_S", "RD_E", "ATOMIC"}
HELD_STATES = {"S", "E", "M"}
CACHE_STATES = {"I", "S", "E", "M"}
WAIT_EVENTS = {"response", "snoop", "timeout", "flip_done", "idle"}
RESPONSE_KINDS = {"DRS", "CMP"}
SNOOP_KINDS = {"INV", "INV_SET"}
GRANTS = {"I": spec.GRANT_I, "S": spec.GRANT_S, "E": spec.GRANT_E}
LOG_CLASSES = {"writeback_discarded": spec.ELOG_STALE_WRITEBACK}
CASE_LINES = {0, 1}
HOSTS = {0, 1}

# REPLAY SETTINGS
# The models behind the cases have a filter of one way in which line 0 and
# line 1 of page 0 share the set. Here a set has 16 ways indexed by the low
# line bits, so the two lines are placed FILTER_SETS lines apart in the shared
# window and the shared partition is cut to one way. The flip cases keep both
# lines in one page instead. writeback_reserve keeps them in separate sets,
# because with one shared way its read of line 1 is refused until the recall
# of line 0 retires, which waits on the held snoop, so the case's wait for
# that read could never end before the release.
PAGE_CASES = {"lock_waiter_linked", "lock_waiter_overtaken"}
SEPARATE_SET_CASES = {"writeback_reserve"}
FIRST_LINE = 0x1000
SLOT_LINES = 64
ONE_WAY = 0x0001

# A case value v is the line whose integer value is v, so a 64-bit add of one
# at offset 0 adds one to the case value.
FLIP_ATOMICS = 4
FLIP_FIRST_LINE = 2
PASS_OFFSETS = range(20)
WAIT_LIMIT = 6_000
IDLE_LIMIT = 20_000
FILL_STALL_CYCLES = 64
WRITE_HOLD_CYCLES = 1_000
LOG_POLL_CYCLES = 32


class CaseFileError(Exception):
    pass


@dataclass
class Case:
    name: str
    config: dict
    initial: list
    steps: list
    expect: list

    def has_step(self, action):
        return any(action in step for step in self.steps)

    def placement(self):
        if self.name in PAGE_CASES:
            return "page"
        if self.name in SEPARATE_SET_CASES:
            return "separate"
        return "set"


# LOADER
def _require(condition, where, text):
    if not condition:
        raise CaseFileError(f"{where}: {text}")


def _check_fields(item, where, required, optional=()):
    _require(isinstance(item, dict), where, "is not a mapping")
    missing = set(required) - set(item)
    unknown = set(item) - set(required) - set(optional)
    _require(not missing, where, f"lacks {sorted(missing)}")
    _require(not unknown, where, f"has unknown keys {sorted(unknown)}")
    if "host" in item:
        _require(item["host"] in HOSTS, where, f"host {item['host']!r}")
    if "line" in item:
        _require(item["line"] in CASE_LINES, where, f"line {item['line']!r}")
    if "value" in item:
        _require(isinstance(item["value"], int) and item["value"] >= 0, where,
                 f"value {item['value']!r}")
    if "poison" in item:
        _require(isinstance(item["poison"], bool), where, f"poison {item['poison']!r}")


def _action(item, where, keys):
    _require(isinstance(item, dict), where, "is not a mapping")
    found = [key for key in keys if key in item]
    _require(len(found) == 1, where, f"needs exactly one of {sorted(keys)}")
    return found[0]


def _check_step(step, where):
    action = _action(step, where, {"send", "store", "hold_snoops", "release_snoops", "wait",
                                   "inject", "flip", "fill_tracker", "memory_delay"})
    if action == "send":
        _require(step["send"] in SEND_KINDS, where, f"message {step['send']!r}")
        required = {"send", "host", "line"} | ({"value"} if step["send"] == "WR" else set())
        _check_fields(step, where, required, {"during_pass_of"})
        if "during_pass_of" in step:
            _check_fields(step["during_pass_of"], where + " during_pass_of", {"host", "line"})
    elif action == "store":
        _require(step["store"] is True, where, "store must be true")
        _check_fields(step, where, {"store", "host", "line"})
    elif action in ("hold_snoops", "release_snoops"):
        _check_fields(step, where, {action})
        _require(step[action] in HOSTS, where, f"host {step[action]!r}")
    elif action == "wait":
        event = step["wait"]
        _require(event in WAIT_EVENTS, where, f"event {event!r}")
        if event in ("response", "snoop"):
            _check_fields(step, where, {"wait", "host", "kind", "line"})
            kinds = RESPONSE_KINDS if event == "response" else SNOOP_KINDS
            _require(step["kind"] in kinds, where, f"kind {step['kind']!r}")
        else:
            _check_fields(step, where, {"wait"})
    elif action == "inject":
        _check_fields(step, where, {"inject", "line"})
        _require(step["inject"] == "double_bit_error", where, f"inject {step['inject']!r}")
    elif action == "flip":
        _check_fields(step, where, {"flip"})
        _require(step["flip"] == "to_device", where, f"flip {step['flip']!r}")
    elif action == "fill_tracker":
        _check_fields(step, where, {"fill_tracker"})
        _check_fields(step["fill_tracker"], where + " fill_tracker", {"host", "line", "send"})
        _require(step["fill_tracker"]["send"] in FILL_KINDS, where, "fill message")
    else:
        _check_fields(step, where, {"memory_delay"})
        _require(step["memory_delay"] in CASE_LINES, where, f"line {step['memory_delay']!r}")


def _check_expect(item, where):
    action = _action(item, where, {"memory", "host", "response", "no_timeout", "log", "order"})
    _require(len(item) == 1, where, "has more than one key")
    body = item[action]
    if action == "memory":
        _check_fields(body, where, {"line", "value", "poison"})
    elif action == "host":
        _check_fields(body, where, {"host", "line", "state"}, {"value"})
        _require(body["state"] in CACHE_STATES, where, f"state {body['state']!r}")
    elif action == "response":
        _check_fields(body, where, {"host", "kind", "line"}, {"value", "grant", "poison"})
        _require(body["kind"] in RESPONSE_KINDS, where, f"kind {body['kind']!r}")
        _require(body.get("grant", "I") in GRANTS, where, f"grant {body.get('grant')!r}")
    elif action == "no_timeout":
        _require(body is True, where, "no_timeout must be true")
    elif action == "log":
        _require(body in LOG_CLASSES, where, f"log class {body!r}")
    else:
        _require(isinstance(body, list) and body, where, "order must be a list")
        for index, entry in enumerate(body):
            _check_fields(entry, f"{where} order {index}", {"host", "line"})


def load_case(path):
    where = path.name
    with open(path) as handle:
        document = yaml.safe_load(handle)
    _require(isinstance(document, dict), where, "is not a mapping")
    _require(not set(document) - TOP_KEYS, where, f"unknown keys {sorted(set(document) - TOP_KEYS)}")
    for key in ("name", "build", "steps", "expect"):
        _require(key in document, where, f"lacks {key}")
    name = document["name"]
    _require(path.name == f"protocol_{name}.yaml", where, f"name {name!r} differs from the file name")
    _require(document["build"] == "2h", where, f"build {document['build']!r}")
    config = document.get("config") or {}
    _require(isinstance(config, dict) and not set(config) - CONFIG_KEYS, where, "config keys")
    if "snoop_timeout" in config:
        _require(isinstance(config["snoop_timeout"], int) and config["snoop_timeout"] > 0,
                 where, "snoop_timeout")
    initial = document.get("initial") or []
    for index, entry in enumerate(initial):
        _check_fields(entry, f"{where} initial {index}", {"host", "line", "state", "value"})
        _require(entry["state"] in HELD_STATES, where, f"initial state {entry['state']!r}")
    _require(isinstance(document["steps"], list) and document["steps"], where, "no steps")
    for index, step in enumerate(document["steps"]):
        _check_step(step, f"{where} step {index + 1}")
    _require(isinstance(document["expect"], list) and document["expect"], where, "no expect")
    for index, item in enumerate(document["expect"]):
        _check_expect(item, f"{where} expect {index + 1}")
    return Case(name, config, initial, document["steps"], document["expect"])


def case_path(name):
    return CASES / f"protocol_{name}.yaml"


def case_lines(case, slot, filter_sets):
    """DPA line of each case line in one replay slot."""
    base = FIRST_LINE + slot * SLOT_LINES
    stride = filter_sets if case.placement() == "set" else 1
    return {line: shared_line(base + line * stride) for line in sorted(CASE_LINES)}


def flip_lines(case, slot):
    base = FIRST_LINE + slot * SLOT_LINES + FLIP_FIRST_LINE
    return [shared_line(base + index) for index in range(FLIP_ATOMICS)]


def case_settings(case):
    settings = {}
    if case.placement() == "set":
        settings["part_ways_shared"] = ONE_WAY
    if "snoop_timeout" in case.config:
        settings["snoop_timeout"] = case.config["snoop_timeout"]
    if case.has_step("flip"):
        settings["flip_threshold"] = FLIP_ATOMICS
        settings["bias_table"] = True
    return settings


def allowed_log_classes(case):
    """Classes a correct block may log during the case."""
    allowed = set()
    if "snoop_timeout" in case.config:
        allowed |= {spec.ELOG_SNOOP_TIMEOUT, spec.ELOG_SNOOP_LATE, spec.ELOG_STALE_WRITEBACK,
                    spec.ELOG_MEM_POISON}
    if case.has_step("inject"):
        allowed.add(spec.ELOG_FILTER_ECC)
    return allowed


# REPLAY
class CaseReplay:
    def __init__(self, bench, case, slot, pass_offset=None):
        self.bench = bench
        self.case = case
        self.where = case.name if pass_offset is None else f"{case.name} at pass offset {pass_offset}"
        self.pass_offset = pass_offset
        self.lines = case_lines(case, slot, bench.filter_sets)
        self.flip_lines = flip_lines(case, slot)
        self.requests = []
        self.consumed = set()
        self.flip_write = 0

    def error(self, text):
        self.bench.error(f"{self.where}: {text}")

    async def run(self):
        """Set up, replay the steps and check the outcome. Stops at the first error."""
        bench = self.bench
        await self.set_up()
        if bench.errors:
            return
        self.first_commit = len(bench.commits)
        self.first_log = len(bench.log_seen)
        self.first_snoop = [len(host.snoops) for host in bench.host]
        for number, step in enumerate(self.case.steps, 1):
            await self.do_step(step)
            if bench.errors:
                self.error(f"stopped at step {number} ({step})")
                return
        await bench.collect_log()
        self.check_outcome()
        self.check_log_classes()
        await bench.clear_irq_status()

    async def set_up(self):
        """Every case line starts at its initial value in memory, then the
        initial holders read it. A modified holder stores its value after."""
        bench = self.bench
        values = {line: 0 for line in self.lines}
        for entry in self.case.initial:
            if entry["state"] != "M":
                values[entry["line"]] = entry["value"]
        for line, dpa in self.lines.items():
            bench.host[1].send("WR", dpa, value=values[line])
        await bench.wait_idle(IDLE_LIMIT)
        reads = []
        for entry in self.case.initial:
            kind = "RD_S" if entry["state"] == "S" else "RD_E"
            reads.append((entry, bench.host[entry["host"]].send(kind, self.lines[entry["line"]])))
        await bench.wait_idle(IDLE_LIMIT)
        for entry, request in reads:
            response = request.response
            if response is None or response.kind != "DRS":
                self.error(f"set-up {request.describe()} got no data, so the initial state "
                           f"{entry} cannot be reached")
                continue
            if response.data != values[entry["line"]]:
                self.error(f"set-up {request.describe()} read {response.data:#x}, "
                           f"expected {values[entry['line']]:#x}")
            if entry["state"] == "M":
                bench.host[entry["host"]].store(request.line, entry["value"])

    # STEPS
    async def do_step(self, step):
        bench = self.bench
        if "send" in step:
            await self.send(step)
        elif "store" in step:
            bench.host[step["host"]].store(self.lines[step["line"]])
        elif "hold_snoops" in step:
            bench.host[step["hold_snoops"]].hold_snoops()
        elif "release_snoops" in step:
            bench.host[step["release_snoops"]].release_snoops()
        elif "wait" in step:
            await self.wait(step)
        elif "inject" in step:
            bench.inject_filter_error(self.lines[step["line"]])
        elif "flip" in step:
            self.flip_write = len(bench.writes)
            for line in self.flip_lines:
                self.requests.append(bench.host[1].send("ATOMIC", line))
        elif "fill_tracker" in step:
            await self.fill_tracker(step["fill_tracker"])
        else:
            bench.hold_writes(self.lines[step["memory_delay"]], WRITE_HOLD_CYCLES)

    async def send(self, step):
        bench = self.bench
        if "during_pass_of" in step:
            # The message is allocated pass_offset cycles after the one named
            reference = self.last_request(step["during_pass_of"])
            if reference is None:
                self.error(f"no request matches during_pass_of {step['during_pass_of']}")
                return
            await bench.wait_until(lambda: reference.accept_cycle >= 0, WAIT_LIMIT,
                                   f"the handshake of {reference.describe()}")
            while bench.cycle < reference.accept_cycle + self.pass_offset:
                await RisingEdge(bench.dut.clk)
        host = bench.host[step["host"]]
        self.requests.append(host.send(step["send"], self.lines[step["line"]], value=step.get("value", 0)))

    def last_request(self, where):
        line = self.lines[where["line"]]
        matches = [request for request in self.requests
                   if (request.host, request.line) == (where["host"], line)]
        return matches[-1] if matches else None

    async def wait(self, step):
        bench = self.bench
        event = step["wait"]
        if event == "idle":
            await bench.wait_idle(IDLE_LIMIT)
        elif event == "response":
            await self.wait_response(step)
        elif event == "snoop":
            await self.wait_snoop(step)
        elif event == "timeout":
            await self.wait_log(spec.ELOG_SNOOP_TIMEOUT, "a snoop timeout in the error log")
        else:
            table_line = bench.bias_line(self.lines[0])
            await bench.wait_until(
                lambda: any(write[1] == table_line for write in bench.writes[self.flip_write:]),
                WAIT_LIMIT, f"the bias table write of line {table_line:#x}")

    async def wait_response(self, step):
        host, kind, line = step["host"], step["kind"], self.lines[step["line"]]
        candidates = [request for request in self.requests if (request.host, request.line) == (host, line)]
        found = []

        def arrived():
            for request in candidates:
                response = request.response
                if response is not None and id(request) not in self.consumed and response.kind == kind:
                    found.append(request)
                    return True
            # Every candidate answered, none of this kind
            return bool(candidates) and all(request.response is not None for request in candidates)

        what = f"a {kind} to h{host} for line {step['line']}"
        await self.bench.wait_until(arrived, WAIT_LIMIT, what)
        if found:
            self.consumed.add(id(found[0]))
        elif candidates and all(request.response is not None for request in candidates):
            got = ", ".join(request.response.describe() for request in candidates)
            self.error(f"waited for {what}, got {got}")

    async def wait_snoop(self, step):
        host = self.bench.host[step["host"]]
        line = self.lines[step["line"]]
        opcode = spec.SNP_INV if step["kind"] == "INV" else spec.SNP_INV_SET
        first = self.first_snoop[step["host"]]
        found = []

        def arrived():
            for snoop in host.snoops[first:]:
                if (id(snoop) not in self.consumed and snoop.opcode == opcode
                        and snoop.covers(line, self.bench.filter_sets)):
                    found.append(snoop)
                    return True
            return False

        await self.bench.wait_until(arrived, WAIT_LIMIT,
                                    f"a {step['kind']} to h{step['host']} for line {step['line']}")
        if found:
            self.consumed.add(id(found[0]))

    async def wait_log(self, klass, what):
        bench = self.bench
        for _ in range(WAIT_LIMIT // LOG_POLL_CYCLES):
            await bench.collect_log()
            if any(entry.klass == klass for entry in bench.log_seen[self.first_log:]):
                return
            await ClockCycles(bench.dut.clk, LOG_POLL_CYCLES)
        self.error(f"{what} did not happen within {WAIT_LIMIT} cycles")

    async def fill_tracker(self, fill):
        """Send until a request stays accepted and unallocated, so the tracker
        has no entry left for it."""
        bench = self.bench
        host = bench.host[fill["host"]]
        line = self.lines[fill["line"]]
        channel = "rwd" if fill["send"] == "ATOMIC" else "req"
        limit = bench.trackers + 2 * spec.INBOUND_CREDITS
        sent = []
        while len(sent) < limit:
            if host.credits[channel] > 0 and not host.queues[channel]:
                sent.append(host.send(fill["send"], line))
            waiting = [request.accept_cycle for request in sent
                       if request.accept_cycle >= 0 and request.commit_cycle < 0 and request.response is None]
            if waiting and bench.cycle - min(waiting) > FILL_STALL_CYCLES:
                break
            await RisingEdge(bench.dut.clk)
        else:
            self.error(f"the tracker took all {limit} requests of fill_tracker")
        self.requests += sent
        bench.log.info("%s: tracker full after %d requests", self.where, len(sent))

    # OUTCOME
    def check_outcome(self):
        bench = self.bench
        for item in self.case.expect:
            if "memory" in item:
                body = item["memory"]
                data, poison = bench.memory_line(self.lines[body["line"]])
                if poison != body["poison"] or (not poison and data != body["value"]):
                    self.error(f"memory line {body['line']} holds {data:#x} poison {int(poison)}, "
                               f"expected {body['value']:#x} poison {int(body['poison'])}")
            elif "host" in item:
                body = item["host"]
                line = self.lines[body["line"]]
                host = bench.host[body["host"]]
                state = host.state(line)
                if state != body["state"]:
                    self.error(f"h{body['host']} holds line {body['line']} in {state}, expected {body['state']}")
                elif "value" in body and host.cache[line].data != body["value"]:
                    self.error(f"h{body['host']} holds line {body['line']} as {host.cache[line].data:#x}, "
                               f"expected {body['value']:#x}")
            elif "response" in item:
                self.check_responses(item["response"])
            elif "no_timeout" in item:
                if any(entry.klass == spec.ELOG_SNOOP_TIMEOUT for entry in bench.log_seen[self.first_log:]):
                    self.error("a snoop timed out")
            elif "log" in item:
                klass = LOG_CLASSES[item["log"]]
                if not any(entry.klass == klass for entry in bench.log_seen[self.first_log:]):
                    self.error(f"the error log has no {item['log']} entry (class {klass})")
            else:
                self.check_order(item["order"])

    def check_responses(self, body):
        line = self.lines[body["line"]]
        matching = [request for request in self.requests
                    if (request.host, request.line) == (body["host"], line)
                    and request.response is not None and request.response.kind == body["kind"]]
        what = f"{body['kind']} to h{body['host']} for line {body['line']}"
        if not matching:
            self.error(f"no {what}")
        for request in matching:
            response = request.response
            if "value" in body and response.data != body["value"]:
                self.error(f"{what} carries {response.data:#x}, expected {body['value']:#x}")
            if "grant" in body and response.state != GRANTS[body["grant"]]:
                self.error(f"{what} grants {GRANT_NAMES.get(response.state, response.state)}, "
                           f"expected Grant{body['grant']}")
            if "poison" in body and response.poison != body["poison"]:
                self.error(f"{what} has poison {int(response.poison)}, expected {int(body['poison'])}")

    def check_order(self, order):
        lines = {self.lines[entry["line"]] for entry in order}
        reverse = {dpa: index for index, dpa in self.lines.items()}
        seen = [(source, reverse[line]) for _, _, source, _, line in self.bench.commits[self.first_commit:]
                if line in lines]
        want = [(entry["host"], entry["line"]) for entry in order]
        if seen != want:
            self.error(f"same-line commits (host, line) {seen}, expected {want}")

    def check_log_classes(self):
        allowed = allowed_log_classes(self.case)
        for entry in self.bench.log_seen[self.first_log:]:
            if entry.klass not in allowed:
                self.error(f"unexpected error log entry of class {entry.klass} (source {entry.source}, "
                           f"tag {entry.tag:#x})")


class CaseTest(BenchBaseTest):
    """Each case brings the block up with the settings of its own file."""

    start_options = None
    bench_class = DirectedBench


async def replay(bench, name):
    case = load_case(case_path(name))
    await bench.start_up(**case_settings(case))
    sweep = any("during_pass_of" in step for step in case.steps)
    offsets = PASS_OFFSETS if sweep else [None]
    for slot, offset in enumerate(offsets):
        await CaseReplay(bench, case, slot, offset).run()
        bench.check()
    await bench.finish()


# HARNESS
@pyuvm.test()
class test_case_files(ModelOnlyTest):
    """Every case file loads and has its test, and the replay encodings do what the cases mean."""

    async def scenario(self, bench):
        errors = []
        files = {path.name[len("protocol_"):-len(".yaml")] for path in CASES.glob("protocol_*.yaml")}
        if files != set(CASE_NAMES):
            errors.append(f"case files {sorted(files)} differ from the replayed cases {sorted(CASE_NAMES)}")
        cases = {}
        for name in sorted(files):
            try:
                cases[name] = load_case(case_path(name))
            except CaseFileError as problem:
                errors.append(str(problem))
            if f"test_{name}" not in globals():
                errors.append(f"case {name} has no test_{name}")

        # The loader refuses a step it does not know
        try:
            _check_step({"send": "RD_X", "host": 0, "line": 0}, "probe")
            errors.append("the loader took an unknown message")
        except CaseFileError:
            pass

        # Values
        for value in range(4):
            op, size, data = atomic_fields("ATOMIC")
            operand, compare = operand_fields(data, size)
            old, new, writes = apply_to_line(value, op, size, 0, operand, compare)
            if (old, new, writes) != (value, value + 1, True):
                errors.append(f"ATOMIC on value {value} gives old {old} new {new}")
            op, size, data = atomic_fields("CAS_FAIL")
            operand, compare = operand_fields(data, size)
            old, new, writes = apply_to_line(value, op, size, 0, operand, compare)
            if writes or old != value:
                errors.append(f"CAS_FAIL on value {value} writes {writes}")

        # Placement
        windows = WindowSet(True)
        windows.windows[2] = Window(True, SHARED_WINDOW_BASE, SHARED_WINDOW_MB, SHARED_WINDOW_DPA)
        filter_sets = 4096
        for name, case in cases.items():
            for slot in PASS_OFFSETS:
                lines = case_lines(case, slot, filter_sets)
                zero, one = lines[0], lines[1]
                same_set = zero % filter_sets == one % filter_sets
                same_page = zero >> 6 == one >> 6
                placement = case.placement()
                if zero == one or same_set != (placement == "set") or (placement == "page" and not same_page):
                    errors.append(f"{name} slot {slot}: lines {zero:#x} and {one:#x} placed wrongly")
                if placement == "page" and any(line >> 6 != zero >> 6 for line in flip_lines(case, slot)):
                    errors.append(f"{name} slot {slot}: flip lines leave the page")
                for line in lines.values():
                    address = (SHARED_WINDOW_BASE << 20) + ((line - shared_line(0)) << 6)
                    for host in HOSTS:
                        if windows.translate(host, address) != line << 6:
                            errors.append(f"{name}: line {line:#x} is not in the shared window of h{host}")
        assert not errors, "; ".join(errors)


# CASES
@pyuvm.test()
class test_dirty_mark(CaseTest):
    """A modified line recalled by a shared read reaches memory before the reader retires (R4)."""

    async def scenario(self, bench):
        await replay(bench, "dirty_mark")


@pyuvm.test()
class test_evict_reserve(CaseTest):
    """An EVICT that crosses its own recall is answered at once and takes no entry (S6)."""

    async def scenario(self, bench):
        await replay(bench, "evict_reserve")


@pyuvm.test()
class test_grant_after_set_timeout(CaseTest):
    """A writeback of a line granted exclusive after the host's INV_SET timed out reaches memory (G16)."""

    async def scenario(self, bench):
        await replay(bench, "grant_after_set_timeout")


@pyuvm.test()
class test_lock_waiter_linked(CaseTest):
    """An atomic that meets a locked page waits unlinked and runs after the flip (R1)."""

    async def scenario(self, bench):
        await replay(bench, "lock_waiter_linked")


@pyuvm.test()
class test_lock_waiter_overtaken(CaseTest):
    """A write arriving while lock waiters are linked stays behind them (S5)."""

    async def scenario(self, bench):
        await replay(bench, "lock_waiter_overtaken")


@pyuvm.test()
class test_read_after_write_retired(CaseTest):
    """A shared read after a write whose response was held returns the written line (S1)."""

    async def scenario(self, bench):
        await replay(bench, "read_after_write_retired")


@pyuvm.test()
class test_set_inv_overtakes_grant(CaseTest):
    """A set invalidation never overtakes a grant decided for its set (R5)."""

    async def scenario(self, bench):
        await replay(bench, "set_inv_overtakes_grant")


@pyuvm.test()
class test_victim_link_race(CaseTest):
    """A write to the victim line allocated during the victim's pass waits for the recall (M1)."""

    watchdog_cycles = 400_000

    async def scenario(self, bench):
        await replay(bench, "victim_link_race")


@pyuvm.test()
class test_victim_with_waiting_request(CaseTest):
    """A write waiting on the victim line still finds the holder and snoops it (R3)."""

    async def scenario(self, bench):
        await replay(bench, "victim_with_waiting_request")


@pyuvm.test()
class test_writeback_after_timeout(CaseTest):
    """A writeback from a host whose snoop timed out is discarded and logged (S4)."""

    async def scenario(self, bench):
        await replay(bench, "writeback_after_timeout")


@pyuvm.test()
class test_writeback_before_pass(CaseTest):
    """A dirty writeback merges into the read waiting on its snoop (S2)."""

    async def scenario(self, bench):
        await replay(bench, "writeback_before_pass")


@pyuvm.test()
class test_writeback_reserve(CaseTest):
    """A clean eviction takes the writeback reserve while the tracker is full (R2)."""

    async def scenario(self, bench):
        await replay(bench, "writeback_reserve")


@pyuvm.test()
class test_writeback_under_set_inv(CaseTest):
    """A writeback with a quarantined snoop is discarded even under a live INV_SET (M2)."""

    async def scenario(self, bench):
        await replay(bench, "writeback_under_set_inv")
