"""Atomic operations as the specification defines them."""

from .spec import AMO_ADD, AMO_AND, AMO_CAS, AMO_OPS, AMO_OR, AMO_SIZE_BITS
from .spec import AMO_SMAX, AMO_SMIN, AMO_SWAP, AMO_UMAX, AMO_UMIN, AMO_XOR
from .spec import CAS_COMPARE_BYTE


def _signed(value, width):
    if value >> (width - 1):
        return value - (1 << width)
    return value


def atomic_form_ok(op, size, offset):
    """True when op, size code and byte offset form a legal atomic."""
    if op not in AMO_OPS or size not in AMO_SIZE_BITS:
        return False
    width = AMO_SIZE_BITS[size]
    if width == 128 and op != AMO_CAS:
        return False
    return offset % (width // 8) == 0


def operand_fields(data, size):
    """Operand (or CAS swap value) and CAS compare value from RwD data."""
    width = AMO_SIZE_BITS[size]
    mask = (1 << width) - 1
    operand = data & mask
    compare = (data >> (8 * CAS_COMPARE_BYTE)) & mask
    return operand, compare


def execute_atomic(op, size, old, operand, compare):
    """Return (new value, writes) for one atomic on an old value."""
    width = AMO_SIZE_BITS[size]
    mask = (1 << width) - 1
    if op == AMO_ADD:
        return (old + operand) & mask, True
    if op == AMO_SWAP:
        return operand, True
    if op == AMO_AND:
        return old & operand, True
    if op == AMO_OR:
        return old | operand, True
    if op == AMO_XOR:
        return old ^ operand, True
    if op == AMO_SMIN:
        keep = _signed(old, width) <= _signed(operand, width)
        return (old if keep else operand), True
    if op == AMO_SMAX:
        keep = _signed(old, width) >= _signed(operand, width)
        return (old if keep else operand), True
    if op == AMO_UMIN:
        return min(old, operand), True
    if op == AMO_UMAX:
        return max(old, operand), True
    if op == AMO_CAS:
        if old == compare:
            return operand, True
        return old, False
    raise ValueError(f"reserved atomic op {op}")


def apply_to_line(line_data, op, size, offset, operand, compare):
    """Run an atomic on a 512-bit line; returns (old, new line, writes)."""
    width = AMO_SIZE_BITS[size]
    mask = (1 << width) - 1
    shift = 8 * offset
    old = (line_data >> shift) & mask
    new, writes = execute_atomic(op, size, old, operand, compare)
    if writes:
        line_data = (line_data & ~(mask << shift)) | (new << shift)
    return old, line_data, writes
