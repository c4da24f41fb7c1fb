from dataclasses import dataclass

LINE_BYTES = 64
OPERAND_BYTES = 32
COMPARE_OFFSET = 16

ADD, SWAP, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX, CAS = range(10)
OP_NAMES = ["ADD", "SWAP", "AND", "OR", "XOR", "SMIN", "SMAX", "UMIN", "UMAX", "CAS"]
SIZE_BYTES = {0: 4, 1: 8, 2: 16}


@dataclass
class Outcome:
    old: int
    line: bytes
    wrote: bool
    poison: bool


def legal(op, size, offset):
    """True for the op, size and offset combinations ingress lets through."""
    if size not in SIZE_BYTES:
        return False
    if size == 2 and op != CAS:
        return False
    return offset % SIZE_BYTES[size] == 0 and 0 <= offset < LINE_BYTES


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def execute(op, size, offset, line, operand, poison):
    """Apply one atomic to a 64-byte line and return the outcome."""
    assert legal(op, size, offset)
    assert len(line) == LINE_BYTES and len(operand) == OPERAND_BYTES
    if poison:
        return Outcome(old=0, line=bytes(line), wrote=False, poison=True)

    width = SIZE_BYTES[size]
    bits = 8 * width
    mask = (1 << bits) - 1
    old = int.from_bytes(line[offset:offset + width], "little")
    value = int.from_bytes(operand[0:width], "little")

    if op == ADD:
        new = (old + value) & mask
    elif op == SWAP:
        new = value
    elif op == AND:
        new = old & value
    elif op == OR:
        new = old | value
    elif op == XOR:
        new = old ^ value
    elif op == SMIN:
        new = old if to_signed(old, bits) <= to_signed(value, bits) else value
    elif op == SMAX:
        new = old if to_signed(old, bits) >= to_signed(value, bits) else value
    elif op == UMIN:
        new = min(old, value)
    elif op == UMAX:
        new = max(old, value)
    elif op == CAS:
        compare = int.from_bytes(operand[COMPARE_OFFSET:COMPARE_OFFSET + width], "little")
        if old != compare:
            return Outcome(old=old, line=bytes(line), wrote=False, poison=False)
        new = value
    else:
        raise ValueError(f"reserved atomic op {op}")

    result = line[:offset] + new.to_bytes(width, "little") + line[offset + width:]
    return Outcome(old=old, line=bytes(result), wrote=True, poison=False)
