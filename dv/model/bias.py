"""Page bias: the table in device memory, the hot-page detector and flips."""

from dataclasses import dataclass

from . import spec

PAGE_SHIFT = 12
LINE_SHIFT = 6
MB_SHIFT = 20
PAGES_PER_TABLE_LINE = 64
TABLE_LIMIT_MB = 256
DETECTOR_PAGES = 16
FILL_BUFFERS = 8
THRESHOLD_RESET = 16
WINDOW_RESET = 4096
HOST_BIAS = 0
DEVICE_BIAS = 1


def page_of_line(line):
    return line >> (PAGE_SHIFT - LINE_SHIFT)


def lines_of_page(page):
    first = page << (PAGE_SHIFT - LINE_SHIFT)
    return range(first, first + (1 << (PAGE_SHIFT - LINE_SHIFT)))


@dataclass
class HotCount:
    first: int  # allocation cycle of the first atomic of the count
    count: int


@dataclass
class Flip:
    page: int
    to_device: bool
    cycle: int
    cause: object = None  # the RD_S or RD_E that made a flip to host necessary


class BiasModel:
    """Bias state as the specification defines it.

    The unit's bias cache is not modelled line by line, because its set
    mapping and replacement are not specified. Pages are therefore taken as
    the table holds them, except for table lines whose read came back
    poisoned, which stay host-biased until the cache is emptied (but for
    pages that flip to device bias afterwards). Such a line is written back
    to the table as host bias, with every byte zero but those of pages that
    flipped while the write back waited. It goes to the line its read used,
    even when BIAS_BASE or BIAS_SIZE changes before it is issued.

    The hot-page count is kept twice. The exact count takes the atomics
    allocated on host-biased pages. The bound also takes those that the unit
    may have counted without the model knowing: atomics on a device-biased
    page, which count when its table line misses the cache or the page is
    locked for a flip to host, and atomics allocated while a flip to device
    runs, which start a new count because the flip took the old one when it
    started. The model sees a flip only at its table write, so the bound
    keeps every atomic after the first that could have started it. A flip
    to device is allowed once the bound has reached the threshold.
    """

    def __init__(self, memory):
        self.memory = memory  # reads and writes table lines: read_line, write_line
        self.base_mb = 0
        self.size_mb = 0
        self.threshold = THRESHOLD_RESET
        self.window = WINDOW_RESET
        self.cleared = range(0)  # table lines the last clear zeroed
        self.device = set()  # pages whose table byte is 1
        self.unreadable = set()  # table lines read back poisoned, held host-biased
        self.repairs_due = set()  # table lines to be written back as host bias after a failed read
        self.repair_base = {}  # table line whose write back is due -> BIAS_BASE its read used
        self.repaired = []  # (cycle, table line, strobe) of each write-back seen
        self.flipped_since_failure = {}  # table line read back poisoned -> pages flipped since
        self.counts = {}  # page -> HotCount
        self.recent = {}  # page -> allocation cycles of atomics the unit may have counted
        self.may_ask = {}  # page -> cycle the bound first reached the threshold
        self.uncounted = {}  # page -> atomics left out while the detector was full
        self.asked = {}  # page -> cycle its count reached the threshold
        self.readers = {}  # page -> cacheable reads allocated and not yet answered
        self.flips = []  # every flip seen at the table, in order
        self.expected_host_flips = {}  # page -> RD_S or RD_E that needs a flip to host
        self.cleared_device = set()  # pages that were device-biased when the last clear ran

    # TABLE
    def table_lines(self):
        return (min(self.size_mb, TABLE_LIMIT_MB) << MB_SHIFT) >> LINE_SHIFT

    def first_table_line(self):
        return (self.base_mb << MB_SHIFT) >> LINE_SHIFT

    def in_table(self, page):
        return page < self.table_lines() * PAGES_PER_TABLE_LINE

    def is_table_line(self, line):
        first = self.first_table_line()
        return first <= line < first + self.table_lines()

    def table_line(self, page):
        return ((self.base_mb << MB_SHIFT) + page) >> LINE_SHIFT

    def page_of_table_byte(self, line, offset, base_mb=None):
        if base_mb is None:
            base_mb = self.base_mb
        return ((line << LINE_SHIFT) + offset) - (base_mb << MB_SHIFT)

    def table_byte(self, page):
        data, _ = self.memory.read_line(self.table_line(page))
        return (data >> (8 * (page % PAGES_PER_TABLE_LINE))) & 0xFF

    def _write_byte(self, page, value):
        line = self.table_line(page)
        data, _ = self.memory.read_line(line)
        shift = 8 * (page % PAGES_PER_TABLE_LINE)
        data = (data & ~(0xFF << shift)) | (value << shift)
        self.memory.write_line(line, data, False)

    def configure(self, base_mb=None, size_mb=None, threshold=None, window=None):
        """A changed table base or size empties the bias cache."""
        moved = (base_mb is not None and base_mb != self.base_mb) or (
            size_mb is not None and size_mb != self.size_mb
        )
        if base_mb is not None:
            self.base_mb = base_mb
        if size_mb is not None:
            self.size_mb = size_mb
        if threshold is not None:
            self.threshold = threshold
        if window is not None:
            self.window = window
        if moved:
            self.empty_cache()
            self._reload()

    def _reload(self):
        """Device pages are what the table bytes in memory say."""
        self.device = {
            page
            for page in self.device | self._written_pages()
            if self.in_table(page) and self.table_byte(page) & 1
        }

    def _written_pages(self):
        pages = set()
        first = self.first_table_line()
        for line in self.memory.lines_written():
            if first <= line < first + self.table_lines():
                data, _ = self.memory.read_line(line)
                for offset in range(PAGES_PER_TABLE_LINE):
                    if data >> (8 * offset) & 1:
                        pages.add(self.page_of_table_byte(line, offset))
        return pages

    def empty_cache(self):
        """A line whose write back is still due keeps the flips made since
        its read failed, because the write back leaves their bytes out."""
        self.unreadable.clear()
        for line in list(self.flipped_since_failure):
            if line not in self.repairs_due:
                del self.flipped_since_failure[line]

    def clear(self):
        """The table reads zero and every page is host-biased."""
        first = self.first_table_line()
        self.cleared = range(first, first + self.table_lines())
        for line in self.cleared:
            self.memory.forget_line(line)
        # A read that waited for a flip to host across the clear may still
        # have it, writing 0 again
        self.cleared_device = set(self.device)
        self.device.clear()
        self.empty_cache()
        self.expected_host_flips.clear()

    # BIAS
    def is_device(self, page):
        if not self.in_table(page) or page not in self.device:
            return False
        line = self.table_line(page)
        if line not in self.unreadable and line not in self.repairs_due:
            return True
        return page in self.flipped_since_failure.get(line, ())

    def read_failed(self, table_line):
        """The fill of a table line returned poison or an error. The line is
        then written back with every page host-biased."""
        self.unreadable.add(table_line)
        self.repairs_due.add(table_line)
        self.repair_base[table_line] = self.base_mb

    def may_leave_out(self, line, offset):
        """Whether a write back of the line may leave out the byte at the
        offset: only that of a page that flipped, or may be flipping, since
        the line's read failed."""
        page = self.page_of_table_byte(line, offset, self.repair_base.get(line))
        return (
            page in self.flipped_since_failure.get(line, ())
            or self._may_count(page)
            or page in self.expected_host_flips
        )

    def repair_strobe_allowed(self, line, strb):
        """A partial write of a table line whose write back is due: every
        byte it leaves out belongs to a page that may have flipped."""
        if line not in self.repairs_due:
            return False
        return all(
            strb >> offset & 1 or self.may_leave_out(line, offset) for offset in range(PAGES_PER_TABLE_LINE)
        )

    def repair_problem(self, line, data, poison, strb):
        """Why a write of a line whose write back is due is not that write
        back, or None. The data is the line as memory holds it after the
        write, so a byte left out holds what memory held."""
        if poison:
            return f"write back of table line {line:#x} carries the poison flag"
        base_mb = self.repair_base.get(line)
        flipped = self.flipped_since_failure.get(line, ())
        for offset in range(PAGES_PER_TABLE_LINE):
            byte = (data >> (8 * offset)) & 0xFF
            page = self.page_of_table_byte(line, offset, base_mb)
            if strb >> offset & 1:
                if byte:
                    return f"write back of table line {line:#x} writes {byte:#x} to byte {offset}, expected 0"
                # The flip's byte was written first, so the write back must leave it out
                if page in flipped:
                    return (
                        f"write back of table line {line:#x} overwrites byte {offset} of page {page:#x}, "
                        "which flipped to device bias after the read failed"
                    )
            elif not self.may_leave_out(line, offset):
                return f"write back of table line {line:#x} leaves out byte {offset}, whose page {page:#x} did not flip"
        return None

    def take_repair(self, line, data, poison, cycle, strb=(1 << PAGES_PER_TABLE_LINE) - 1):
        """Match a table write against a due write back of a failed read; True
        when it is one. The pages of the bytes it writes are host-biased from
        then on, and those it leaves out keep the bias of their flip."""
        if line not in self.repairs_due or self.repair_problem(line, data, poison, strb) is not None:
            return False
        self.repairs_due.discard(line)
        self.repaired.append((cycle, line, strb))
        # A write back to a table that has since moved changes no page's bias
        if self.repair_base.pop(line, None) == self.base_mb:
            for offset in range(PAGES_PER_TABLE_LINE):
                if strb >> offset & 1:
                    self.device.discard(self.page_of_table_byte(line, offset))
        self.memory.write_line(line, data, False)
        return True

    # HOT-PAGE DETECTOR
    def count_atomic(self, page, cycle):
        """Count an allocated atomic; True when the page asks for a flip."""
        if not self.in_table(page):
            return False
        if self.is_device(page):
            self._bound(page, cycle)
            return False
        entry = self.counts.get(page)
        if entry is None:
            young = [other for other, count in self.counts.items() if cycle - count.first < self.window]
            if len(young) >= DETECTOR_PAGES:
                self.uncounted[page] = self.uncounted.get(page, 0) + 1
                # A page whose flip may have started has left the unit's detector
                if len([other for other in young if other not in self.may_ask]) < DETECTOR_PAGES:
                    self._bound(page, cycle)
                return False
        self._bound(page, cycle)
        restarted = self._count(self.counts, page, cycle)
        if restarted:
            self.asked.pop(page, None)
        if self.threshold and self.counts[page].count >= self.threshold:
            self.asked.setdefault(page, cycle)
            return True
        return False

    def _count(self, counts, page, cycle):
        """Add one to the page's count; True when a new count started."""
        entry = counts.get(page)
        if entry is None or cycle - entry.first >= self.window:
            for key in [key for key, value in counts.items() if cycle - value.first >= self.window]:
                del counts[key]
            counts[page] = HotCount(cycle, 1)
            return True
        entry.count += 1
        return False

    def _bound(self, page, cycle):
        """Note an atomic the unit may have counted. A count ends a window
        after its first atomic, so no count exceeds the atomics allocated
        within one window."""
        recent = [first for first in self.recent.get(page, []) if cycle - first < self.window]
        recent.append(cycle)
        self.recent[page] = recent
        if self.threshold and len(recent) >= self.threshold:
            self.may_ask.setdefault(page, cycle)

    def count_of(self, page):
        entry = self.counts.get(page)
        return 0 if entry is None else entry.count

    # REQUESTS
    def allocated(self, req, cycle):
        """A request was allocated; returns the flip it makes necessary, if any."""
        page = page_of_line(req.line)
        if req.opcode == spec.OP_ATOMIC:
            self.count_atomic(page, cycle)
            return None
        if req.opcode in (spec.OP_RD_S, spec.OP_RD_E):
            self.readers.setdefault(page, []).append(req)
            if self.is_device(page):
                flip = Flip(page, False, cycle, req)
                self.expected_host_flips.setdefault(page, flip)
                return flip
        return None

    def answered(self, req):
        if req.line < 0:
            return
        readers = self.readers.get(page_of_line(req.line))
        if readers and req in readers:
            readers.remove(req)

    # FLIPS
    def classify_write(self, line, data, poison):
        """Match a table write against the flips the specification allows.

        Returns (flip, problem). A flip changes exactly its own byte, to 1 for
        device bias and 0 for host bias. A write that changes nothing is a
        flip that wrote its old value again."""
        if poison:
            return None, f"table line {line:#x} written with the poison flag"
        old, _ = self.memory.read_line(line)
        changed = [
            offset
            for offset in range(PAGES_PER_TABLE_LINE)
            if (old >> (8 * offset)) & 0xFF != (data >> (8 * offset)) & 0xFF
        ]
        for offset in range(PAGES_PER_TABLE_LINE):
            if (data >> (8 * offset)) & 0xFE:
                return None, f"table line {line:#x} byte {offset} written {(data >> (8 * offset)) & 0xFF:#x}"
        if len(changed) > 1:
            return None, f"table write of line {line:#x} changed {len(changed)} bytes {changed}"
        if changed:
            offset = changed[0]
            page = self.page_of_table_byte(line, offset)
            return Flip(page, bool(data >> (8 * offset) & 1), -1), None
        candidates = [
            self.page_of_table_byte(line, offset) for offset in range(PAGES_PER_TABLE_LINE)
        ]
        for page in candidates:
            if self.table_byte(page) == 1 and self._may_count(page):
                return Flip(page, True, -1), None
            if self.table_byte(page) == 0 and (
                page in self.expected_host_flips
                or (page in self.cleared_device and self._reader_waits(page))
            ):
                return Flip(page, False, -1), None
        return None, f"table write of line {line:#x} changed no byte and no flip of its pages was due"

    def _may_count(self, page):
        return page in self.asked or page in self.may_ask

    def _reader_waits(self, page):
        return any(req.response_cycle < 0 for req in self.readers.get(page, []))

    def flip_problem(self, flip):
        """Why a flip seen at the table is not allowed, or None."""
        page = flip.page
        if not self.in_table(page):
            return f"flip of page {page:#x}, which lies past the table"
        if flip.to_device:
            if not self._may_count(page):
                return (
                    f"flip of page {page:#x} to device bias after {self.count_of(page)} atomics "
                    f"within the window, at most {len(self.recent.get(page, []))} with those the unit "
                    f"may have counted, threshold {self.threshold}, with "
                    f"{self.uncounted.get(page, 0)} more left out while {DETECTOR_PAGES} pages held young counts"
                )
            return None
        if page in self.expected_host_flips:
            return None
        if (page in self.device or page in self.cleared_device) and self._reader_waits(page):
            return None
        return f"flip of page {page:#x} to host bias with no RD_S or RD_E waiting on a device-biased page"

    def apply_flip(self, flip, cycle):
        page = flip.page
        flip.cycle = cycle
        self.flips.append(flip)
        if flip.to_device:
            self.device.add(page)
            line = self.table_line(page)
            if line in self.unreadable:
                self.flipped_since_failure.setdefault(line, set()).add(page)
            # The flip started at the earliest after the first atomic that
            # could have asked for it, and later atomics count anew
            starts = [ask for ask in (self.asked.get(page), self.may_ask.get(page)) if ask is not None]
            start = min(starts) if starts else cycle
            later = [first for first in self.recent.pop(page, []) if first > start]
            self.may_ask.pop(page, None)
            for first in later:
                self._bound(page, first)
            self.counts.pop(page, None)
            self.asked.pop(page, None)
            self.uncounted.pop(page, None)
            self._write_byte(page, DEVICE_BIAS)
        else:
            self.device.discard(page)
            self.expected_host_flips.pop(page, None)
            self._write_byte(page, HOST_BIAS)

    def missing_flips(self):
        return list(self.expected_host_flips.values())

    def reset(self):
        """Registers go back to their reset values and the cache and detector
        are emptied. The table stays in memory."""
        self.base_mb = 0
        self.size_mb = 0
        self.threshold = THRESHOLD_RESET
        self.window = WINDOW_RESET
        self.device.clear()
        self.counts.clear()
        self.recent.clear()
        self.may_ask.clear()
        self.uncounted.clear()
        self.asked.clear()
        self.readers.clear()
        self.expected_host_flips.clear()
        self.repairs_due.clear()
        self.repair_base.clear()
        self.empty_cache()
