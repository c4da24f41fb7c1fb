"""Reads the tracker's bound commit monitor, which gives the allocation order."""

from .signals import value_of

# Hierarchy below the top of both builds.
COMMIT_MONITOR_PATH = ("u_core", "u_tracker", "u_commit_mon")
LANES = 2
TAG_BITS = 10
SOURCE_BITS = 2
LINE_BITS = 34


def find_commit_monitor(dut):
    handle = dut
    try:
        for name in COMMIT_MONITOR_PATH:
            handle = getattr(handle, name)
        return handle
    except AttributeError:
        return None


def _lane_value(handle, lane, width):
    """Lane field of a packed [1:0][W] vector or of an unpacked array."""
    try:
        return value_of(handle[lane])
    except (IndexError, TypeError, AttributeError):
        whole = value_of(handle)
        if whole is None:
            return None
        return (whole >> (lane * width)) & ((1 << width) - 1)


class CommitMonitor:
    def __init__(self, env):
        self.env = env
        self.handle = find_commit_monitor(env.dut)
        if self.handle is not None:
            self.valid = self.handle.commit_valid
            self.source = self.handle.commit_source
            self.tag = self.handle.commit_tag
            self.line = self.handle.commit_line
        self.count = 0

    @property
    def present(self):
        return self.handle is not None

    def path(self):
        return ".".join(COMMIT_MONITOR_PATH)

    def clock(self, cycle):
        if self.handle is None:
            return
        valid = value_of(self.valid)
        if not valid:
            if valid is None:
                self.env.error("commit_valid is X")
            return
        for lane in range(LANES):
            if valid >> lane & 1:
                source = _lane_value(self.source, lane, SOURCE_BITS)
                tag = _lane_value(self.tag, lane, TAG_BITS)
                line = _lane_value(self.line, lane, LINE_BITS)
                self.count += 1
                self.env.on_commit(lane, source, tag, line, cycle)
