"""Encodings and numbers from the interface specification."""

# CLOCK AND SIZES
CLOCK_PERIOD_PS = 2500
LINE_BYTES = 64
LINE_BITS = 512
LINE_MASK = (1 << LINE_BITS) - 1
TAGS_PER_HOST = 1024
INBOUND_CREDITS = 16
OUTBOUND_CREDIT_MAX = 255
MEMORY_LATENCY = 48
INIT_DONE_LIMIT = 1024
REUSE_AMBIGUITY = 32

# RESPONSE BOUND
BOUND_BASE = 2000
BOUND_PER_PREDECESSOR = 128
BOUND_SNOOP_TIMEOUTS = 2
BOUND_SNOOP_EXTRA = 256
BOUND_PER_QUEUED = 200  # per earlier unanswered request of the host, for a lane held below TRACKERS / 4

# SNOOPS AND FILTER
SNOOP_TAGS = 256
SNOOPS_OUTSTANDING = 64
SNOOPS_PER_HOST_2H = 32
SNOOP_TIMEOUT_RESET = 8192
SNOOP_TIMEOUT_SCAN = 128  # a timeout may fire this much after SNOOP_TIMEOUT
QUARANTINE_RESET = 16
FILTER_SETS = 4096
FILTER_WAYS = 16
HELD_LINE_SNOOP_DELAY = 200
HELD_LINE_ATOMIC_LIMIT = 240

# REQ AND RWD OPCODES
OP_RD = 0x0
OP_RD_S = 0x1
OP_RD_E = 0x2
OP_EVICT = 0x3
OP_WR = 0x8
OP_WR_EVICT = 0x9
OP_ATOMIC = 0xA
REQ_OPCODES = (OP_RD, OP_RD_S, OP_RD_E, OP_EVICT)
RWD_OPCODES = (OP_WR, OP_WR_EVICT, OP_ATOMIC)
OPCODE_NAMES = {
    OP_RD: "RD",
    OP_RD_S: "RD_S",
    OP_RD_E: "RD_E",
    OP_EVICT: "EVICT",
    OP_WR: "WR",
    OP_WR_EVICT: "WR_EVICT",
    OP_ATOMIC: "ATOMIC",
}

# NDR, DRS, BISNP, BIRSP
NDR_CMP = 0
NDR_ERR = 1
GRANT_I = 0
GRANT_S = 1
GRANT_E = 2
SNP_INV = 0
SNP_INV_SET = 1
RSP_I = 0
RSP_I_DIRTY = 1

# ERROR CODES
ERR_NONE = 0
ERR_UNSUPPORTED = 1
ERR_BEAT_COUNT = 2
ERR_ATOMIC_FORM = 3
ERR_WINDOW = 4
ERR_POISON = 5
ERR_CONTAINED = 6

# ATOMIC OPS AND SIZES
AMO_ADD = 0
AMO_SWAP = 1
AMO_AND = 2
AMO_OR = 3
AMO_XOR = 4
AMO_SMIN = 5
AMO_SMAX = 6
AMO_UMIN = 7
AMO_UMAX = 8
AMO_CAS = 9
AMO_OPS = tuple(range(10))
AMO_NAMES = ["ADD", "SWAP", "AND", "OR", "XOR", "SMIN", "SMAX", "UMIN", "UMAX", "CAS"]
AMO_SIZE_BITS = {0: 32, 1: 64, 2: 128}
CAS_COMPARE_BYTE = 16

# ERROR LOG CLASSES
ELOG_OPCODE = 0
ELOG_BEAT_COUNT = 1
ELOG_ATOMIC_FORM = 2
ELOG_WINDOW = 3
ELOG_TAG_REUSE = 4
ELOG_WRITE_POISON = 5
ELOG_CONTAINED = 6
ELOG_MEM_POISON = 7
ELOG_MEM_READ_ERR = 8
ELOG_MEM_WRITE_ERR = 9
ELOG_SNOOP_TAG = 10
ELOG_SNOOP_STATE = 11
ELOG_SNOOP_TIMEOUT = 12
ELOG_SNOOP_LATE = 13
ELOG_FILTER_ECC = 14
ELOG_STALE_WRITEBACK = 15
ELOG_ACC_SLVERR = 16
ELOG_ACC_DECERR = 17
ELOG_BIAS_READ = 18
ELOG_CLASSES = 19
ELOG_DEPTH = 32

# SOURCES
SRC_HOST0 = 0
SRC_HOST1 = 1
SRC_ACCEL = 2
SRC_INTERNAL = 3

# AXI
AXI_OKAY = 0
AXI_EXOKAY = 1
AXI_SLVERR = 2
AXI_DECERR = 3
AXI_BURST_INCR = 1
AXI_SIZE_LINE = 6
MEM_ID_BITS = 6

# REGISTERS
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_QUOTA_MAX_0 = 0x060
REG_QUOTA_MAX_1 = 0x064
REG_QUOTA_MIN_0 = 0x068
REG_QUOTA_MIN_1 = 0x06C
REG_INT_RESERVE = 0x070
REG_SNOOP_TIMEOUT = 0x080
REG_QUARANTINE = 0x084
REG_FLIP_THRESHOLD = 0x088
REG_FLIP_WINDOW = 0x08C
REG_BIAS_BASE = 0x090
REG_BIAS_SIZE = 0x094
REG_BIAS_CLEAR = 0x098
REG_PART_WAYS_0 = 0x0A0
REG_PART_WAYS_1 = 0x0A4
REG_PART_WAYS_SHARED = 0x0A8
REG_CONTAIN = 0x0C0
REG_CONTAIN_MASK = 0x0C4
REG_ELOG_STATUS = 0x100
REG_ELOG_HEAD0 = 0x104
REG_ELOG_ADDR_LO = 0x108
REG_ELOG_ADDR_HI = 0x10C
REG_ELOG_CYCLE = 0x110
REG_ELOG_POP = 0x114
REG_ELOG_STICKY = 0x118
REG_EVENT_COUNT = 0x200
REG_EVENT_CLEAR = 0x280
INT_RESERVE_MASK = 0x1FF
INT_RESERVE_MIN = 1  # a write of 0 is stored as 1
INT_RESERVE_RESET = 8  # or the internal pool where that is smaller
INTERNAL_POOL_SHARE = 16  # TRACKERS / 16 internal entries held at once
INTERNAL_POOL_SMALL = 4  # the pool below 64 entries
INTERNAL_POOL_SMALL_BELOW = 64
WRITEBACK_RESERVE_SHARE = 8  # TRACKERS / 8 entries per host
ID_VALUE = 0x414B4443
VERSION_MINOR = 1
VERSION_MAJOR = 0

STATUS_INIT_DONE = 1 << 0
STATUS_ENABLED = 1 << 1
STATUS_IDLE = 1 << 2
IRQ_ERROR_LOGGED = 1 << 0
IRQ_ELOG_OVERFLOW = 1 << 1
IRQ_SNOOP_TIMEOUT = 1 << 2
IRQ_CONTAINED = 1 << 3

# EVENT COUNTERS
EVENT_HOST0_REQUEST = 0
EVENT_LANE1_REQUEST = 1
EVENT_ATOMIC = 2
EVENT_MEMORY_READ = 3
EVENT_MEMORY_WRITE = 4
EVENT_SNOOP_SENT = 5
EVENT_SNOOP_TIMEOUT = 6
EVENT_BIAS_FLIP = 7


def win_reg(window, offset):
    """Address of a window register (offset 0 HBASE, 4 SIZE, 8 DBASE, 12 CTRL)."""
    return 0x020 + 0x10 * window + offset


def reset_values(trackers, two_hosts, has_accel):
    """Register reset values as the specification lists them."""
    values = {
        REG_ID: ID_VALUE,
        REG_VERSION: VERSION_MINOR
        | (VERSION_MAJOR << 8)
        | (int(two_hosts) << 16)
        | (int(has_accel) << 17),
        REG_CTRL: 0,
        REG_IRQ_STATUS: 0,
        REG_IRQ_ENABLE: 0,
        REG_QUOTA_MAX_0: trackers,
        REG_QUOTA_MAX_1: trackers,
        REG_QUOTA_MIN_0: 0,
        REG_QUOTA_MIN_1: 0,
        REG_INT_RESERVE: int_reserve_reset(trackers),
        REG_SNOOP_TIMEOUT: SNOOP_TIMEOUT_RESET,
        REG_QUARANTINE: QUARANTINE_RESET,
        REG_FLIP_THRESHOLD: 16,
        REG_FLIP_WINDOW: 4096,
        REG_BIAS_BASE: 0,
        REG_BIAS_SIZE: 0,
        REG_PART_WAYS_0: 0xFFFF,
        REG_PART_WAYS_1: 0xFFFF,
        REG_PART_WAYS_SHARED: 0xFFFF,
        REG_CONTAIN: 0,
        REG_CONTAIN_MASK: 0,
        REG_ELOG_STATUS: 0,
        REG_ELOG_HEAD0: 0,
        REG_ELOG_ADDR_LO: 0,
        REG_ELOG_ADDR_HI: 0,
        REG_ELOG_STICKY: 0,
    }
    for window in range(3):
        for offset in (0, 4, 8, 12):
            values[win_reg(window, offset)] = 0
    return values


def internal_pool(trackers):
    """The most internal entries held at once, the top of INT_RESERVE."""
    if trackers < INTERNAL_POOL_SMALL_BELOW:
        return INTERNAL_POOL_SMALL
    return trackers // INTERNAL_POOL_SHARE


def int_reserve_reset(trackers):
    """INT_RESERVE out of reset: 8, or the internal pool where that is smaller."""
    return min(INT_RESERVE_RESET, internal_pool(trackers))


def int_reserve_read_back(value, trackers):
    """INT_RESERVE after a write: bits 8:0, with 0 stored as 1 and a value
    above the internal pool clamped to the pool."""
    return min(max(value & INT_RESERVE_MASK, INT_RESERVE_MIN), internal_pool(trackers))


def writeback_reserves(trackers, hosts):
    """Entries kept for the writebacks of all hosts together."""
    return hosts * (trackers // WRITEBACK_RESERVE_SHARE)


def mem_id(line):
    """AXI ID of a line address (DPA bits 39:6)."""
    mask = (1 << MEM_ID_BITS) - 1
    return ((line >> 3) ^ (line >> 9) ^ (line >> 15)) & mask


def mem_channel(line):
    return (line >> 2) & 1


def event_reg(event):
    return REG_EVENT_COUNT + 4 * event
