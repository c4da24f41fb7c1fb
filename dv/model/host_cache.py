"""Host cache model used to answer snoops."""

from . import spec

STATE_I = "I"
STATE_S = "S"
STATE_E = "E"
STATE_M = "M"


class HostCache:
    def __init__(self):
        self.lines = {}  # host line address -> [state, data, poison]

    def state(self, line):
        entry = self.lines.get(line)
        return entry[0] if entry else STATE_I

    def grant(self, line, grant, data, poison=False):
        state = {spec.GRANT_S: STATE_S, spec.GRANT_E: STATE_E}.get(grant)
        if state is not None:
            self.lines[line] = [state, data, poison]

    def modify(self, line, data):
        """Silent write of an exclusive line; refused on a shared or absent one."""
        entry = self.lines.get(line)
        if entry is None or entry[0] not in (STATE_E, STATE_M):
            return False
        entry[0] = STATE_M
        entry[1] = data
        return True

    def invalidate(self, line):
        """Answer an INV: (response state, data, poison)."""
        entry = self.lines.pop(line, None)
        if entry is not None and entry[0] == STATE_M:
            return spec.RSP_I_DIRTY, entry[1], entry[2]
        return spec.RSP_I, 0, False

    def lines_in_set(self, set_index, set_bits):
        mask = (1 << set_bits) - 1
        return [line for line in self.lines if line & mask == set_index]

    def evict(self, line):
        """Opcode and data that drop a line, or None when it is not held."""
        entry = self.lines.pop(line, None)
        if entry is None:
            return None
        if entry[0] == STATE_M:
            return spec.OP_WR_EVICT, entry[1], entry[2]
        return spec.OP_EVICT, 0, False
