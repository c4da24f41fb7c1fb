"""Small helpers for reading and driving DUT signals."""

from cocotb._gpi_triggers import current_gpi_trigger
from cocotb.handle import LogicArrayObject, LogicObject, PackedObject, _GPISetAction, _schedule_write
from cocotb.triggers import ReadOnly
from cocotb.types._resolve import RESOLVE_X

# Logic signals are read and written through their simulator objects, which
# skips cocotb's value objects on the many accesses of every cycle. L and H
# resolve to 0 and 1 and any other non-binary value gives None, as in cocotb.
RAW_TYPES = (LogicObject, LogicArrayObject, PackedObject) if RESOLVE_X is None else ()
LEVELS = str.maketrans({"L": "0", "H": "1"})
BIT_TEXT = {0: "0", 1: "1"}
DEPOSIT = _GPISetAction.DEPOSIT


def value_of(handle):
    """Integer value of a signal, or None while it holds X or Z."""
    try:
        if type(handle) in RAW_TYPES:
            return int(handle._handle.get_signal_val_binstr().translate(LEVELS), 2)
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
        self.writers = {name: self._writer(handle) for name, handle in self.handles.items()}
        self.last = {}

    @staticmethod
    def _writer(handle):
        """A deposit of an integer, scheduled as cocotb schedules it."""
        if type(handle) not in RAW_TYPES:
            return None
        raw = handle._handle
        if type(handle) is LogicObject:

            def write(value):
                text = BIT_TEXT.get(value)
                if text is None:
                    handle.value = value
                else:
                    _schedule_write(handle, raw.set_signal_val_binstr, DEPOSIT, text)

            return write
        width = len(handle)
        low, high = handle._min_val, handle._max_val
        if width <= 32:

            def write(value):
                if not low <= value <= high:
                    raise ValueError(f"{value!r} out of range for the {width}-bit signal {handle._name}")
                _schedule_write(handle, raw.set_signal_val_int, DEPOSIT, value)

            return write

        def write(value):
            if not low <= value <= high:
                raise ValueError(f"{value!r} out of range for the {width}-bit signal {handle._name}")
            if value < 0:
                value += 1 << width
            _schedule_write(handle, raw.set_signal_val_binstr, DEPOSIT, f"{value:0{width}b}")

        return write

    def __getitem__(self, name):
        return self.handles[name]

    def drive(self, name, value):
        if self.last.get(name) != value:
            write = self.writers[name]
            if write is None or type(value) is not int or isinstance(current_gpi_trigger(), ReadOnly):
                self.handles[name].value = value
            else:
                write(value)
            self.last[name] = value

    def forget(self):
        self.last.clear()
