"""Bias rules of the interface specification: the table, the hot-page count
and the answers a lookup or a waiter release may get."""

from dataclasses import dataclass, field

# Lookup and release answers
HOST, DEVICE, MISS, LOCKED = 0, 1, 2, 3
ANSWER_NAMES = {HOST: "host", DEVICE: "device", MISS: "miss", LOCKED: "locked"}

PAGE_BITS = 28
LINE_ADDR_BITS = 34
PAGES_PER_TABLE_LINE = 64
LINES_PER_PAGE = 64
PAGES_PER_MB_SHIFT = 20
LINES_PER_MB_SHIFT = 14
TABLE_MB_MAX = 256
CACHE_SETS = 256
CACHE_WAYS = 4
HOT_PAGES = 16
FLIP_SNOOPS_MAX = 32
FILL_BUFFERS = 8
LOCKS = 4

ELOG_BIAS_READ = 18
ELOG_MEM_WRITE_ERR = 9
SOURCE_INTERNAL = 3


def table_line(page):
    """Table line holding a page's byte, also the bias cache key."""
    return page >> 6


def page_index(page):
    return page & (PAGES_PER_TABLE_LINE - 1)


def cache_set(line):
    return line & (CACHE_SETS - 1)


def in_table(size_mb, page):
    return (page >> PAGES_PER_MB_SHIFT) < size_mb


def table_address(base_mb, line):
    """Memory line (DPA bits 39:6) of a table line."""
    return ((base_mb << LINES_PER_MB_SHIFT) + line) & ((1 << LINE_ADDR_BITS) - 1)


# Table writes a write-back of a bad read may wait for: the write-backs ahead
# of it and one flip write before each of them and before itself
REWRITE_WAIT_WRITES = 2 * FILL_BUFFERS - 1


def table_lines(size_mb):
    """Lines a clear writes."""
    return min(size_mb, TABLE_MB_MAX) << LINES_PER_MB_SHIFT


class Memory:
    """Device memory as 64-byte lines, with a poison flag per line."""

    def __init__(self, fill=None):
        self.lines = {}
        self.poison = set()
        self.errors = set()   # lines whose reads and writes answer SLVERR
        self.fill = fill or (lambda address: bytes(64))

    def read(self, address):
        if address not in self.lines:
            self.lines[address] = bytearray(self.fill(address))
        return bytes(self.lines[address]), address in self.poison

    def write(self, address, strobe, value):
        current = bytearray(self.read(address)[0])
        for byte in range(64):
            if (strobe >> byte) & 1:
                current[byte] = value
        self.lines[address] = current
        # The memory stores the write's poison flag, clear for every table
        # write, with the line, whatever the strobe
        self.poison.discard(address)


class Table:
    """The bias of a page as the specification defines it."""

    def __init__(self, memory, base_mb, size_mb):
        self.memory = memory
        self.base_mb = base_mb
        self.size_mb = size_mb

    def address(self, page):
        return table_address(self.base_mb, table_line(page))

    def byte(self, page):
        data, _ = self.memory.read(self.address(page))
        return data[page_index(page)]

    def bias(self, page):
        """Bias a read of the table gives now: poison reads as host."""
        if not in_table(self.size_mb, page):
            return 0
        address = self.address(page)
        data, poisoned = self.memory.read(address)
        if poisoned or address in self.memory.errors:
            return 0
        return data[page_index(page)] & 1


@dataclass
class HotCount:
    count: int
    first: int
    cycles: list = field(default_factory=list)


class HotPages:
    """Per-page atomic counts over a window, up to 16 pages."""

    def __init__(self, threshold, window):
        self.threshold = threshold
        self.window = window
        self.counts = {}
        self.requests = []  # (cycle, page) of every flip request
        self.started = {}   # page -> cycle its last flip was seen to start

    def live(self, entry, cycle):
        return cycle - entry.first < self.window

    def atomic(self, page, cycle):
        """Count an atomic allocated in this cycle. True when it asks for a flip."""
        entry = self.counts.get(page)
        if entry is None or not self.live(entry, cycle):
            if entry is None:
                live_pages = sum(1 for other in self.counts.values() if self.live(other, cycle))
                if live_pages >= HOT_PAGES:
                    return False
            entry = HotCount(count=1, first=cycle, cycles=[cycle])
            self.counts[page] = entry
        else:
            entry.count += 1
            entry.cycles.append(cycle)
        for stale in [other for other, value in self.counts.items()
                      if other != page and not self.live(value, cycle)]:
            del self.counts[stale]
        if self.threshold and entry.count >= self.threshold:
            self.requests.append((cycle, page))
            return True
        return False

    def may_flip(self, page):
        """The page asked for a flip since its last flip started."""
        since = self.started.get(page, -1)
        return any(asked_page == page and at > since for at, asked_page in self.requests)

    def flip_started(self, page, cycle):
        """A flip of the page was seen to start. Which of its requests since the
        last flip was taken depends on when the sequencer was free, so the
        count keeps every atomic after the first of them. That can only
        overcount, by the atomics allocated while the flip was still asked for."""
        since = self.started.get(page, -1)
        asked = [at for at, asked_page in self.requests if asked_page == page and since < at <= cycle]
        self.started[page] = cycle
        entry = self.counts.get(page)
        if entry is None:
            return
        start = min(asked) if asked else cycle
        later = [at for at in entry.cycles if at > start + 1]
        if later:
            self.counts[page] = HotCount(count=len(later), first=later[0], cycles=later)
        else:
            del self.counts[page]


def lookup_answers(bias, cacheable, known, page_is_in_table, locks_full=False):
    """Answers a lookup may get on a page that is neither locked nor waited on.

    bias: the page's bias from the table. known: the page's table line is held
    by the bias unit for sure (None when it may or may not be). locks_full:
    every lock entry may be taken, so a read that needs a flip may wait on a
    fill buffer instead. Returns a set of (answer, new resource) pairs, where
    the new resource is "fill" or "lock" when the answer opens one."""
    if not page_is_in_table:
        return {(HOST, None)}
    answers = set()
    if cacheable and known is not True:
        answers.add((MISS, "fill"))
    if known is not False:
        if cacheable and bias:
            answers.add((LOCKED, "lock"))
            if locks_full:
                answers.add((MISS, "fill"))
        elif cacheable:
            answers.add((HOST, None))
        else:
            answers.add((DEVICE, None) if bias else (HOST, None))
    if not cacheable and known is not True:
        answers.add((HOST, None))
    return answers


def release_answers(bias, cacheable, locked):
    """Answers a fill buffer waiter may get when its turn comes."""
    if locked:
        return {(LOCKED, "existing")}
    if cacheable and bias:
        return {(LOCKED, "lock"), (MISS, None)}
    return {(DEVICE if bias else HOST, None)}


def unlock_answers(bias, cacheable):
    """Answers a lock waiter gets after its page's flip."""
    if cacheable and bias:
        return {(LOCKED, "stay")}
    return {(DEVICE if bias else HOST, None)}
