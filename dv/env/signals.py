"""Small helpers for reading and driving DUT signals."""


def value_of(handle):
    """Integer value of a signal, or None while it holds X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return None


def bit(handle):
    """1 only for a resolved high bit."""
    return 1 if value_of(handle) == 1 else 0


class Port:
    """Signals sharing one name prefix, looked up once."""

    def __init__(self, dut, prefix, names):
        self.handles = {name: getattr(dut, f"{prefix}{name}") for name in names}
        self.last = {}

    def __getitem__(self, name):
        return self.handles[name]

    def drive(self, name, value):
        if self.last.get(name) != value:
            self.handles[name].value = value
            self.last[name] = value

    def forget(self):
        self.last.clear()
