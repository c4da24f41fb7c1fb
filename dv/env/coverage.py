"""Cover points counted by the coverage run."""

import os

import cocotb._shutdown
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model import spec


def _depth_bucket(depth):
    if depth >= 8:
        return "8+"
    if depth >= 2:
        return "2-7"
    return str(depth)


@CoverPoint(
    "top.request.opcode",
    xf=lambda req: req.opcode,
    bins=list(range(16)),
)
@CoverPoint(
    "top.request.outcome",
    xf=lambda req: req.outcome,
    bins=["drop", "error", "alloc"],
)
@CoverPoint(
    "top.request.error",
    xf=lambda req: req.expect.err_code if req.expect is not None else -1,
    bins=[
        spec.ERR_UNSUPPORTED,
        spec.ERR_BEAT_COUNT,
        spec.ERR_ATOMIC_FORM,
        spec.ERR_WINDOW,
        spec.ERR_CONTAINED,
    ],
)
def sample_accept(req):
    pass


@CoverPoint("top.atomic.op", xf=lambda req, wrote: req.amo_op, bins=list(spec.AMO_OPS))
@CoverPoint("top.atomic.size", xf=lambda req, wrote: req.amo_size, bins=[0, 1, 2])
@CoverPoint("top.atomic.cas_result", xf=lambda req, wrote: (req.amo_size, wrote) if req.amo_op == spec.AMO_CAS else None, bins=[(s, w) for s in (0, 1, 2) for w in (False, True)])
@CoverPoint("top.atomic.offset_slot", xf=lambda req, wrote: (req.addr & 0x3F) // 16, bins=[0, 1, 2, 3])
@CoverCross("top.atomic.op_x_size", items=["top.atomic.op", "top.atomic.size"], ign_bins=[(op, 2) for op in range(9)])
def sample_atomic(req, wrote):
    pass


@CoverPoint("top.commit.chain_depth", xf=lambda req: _depth_bucket(req.predecessors), bins=["0", "1", "2-7", "8+"])
@CoverPoint("top.commit.opcode", xf=lambda req: req.opcode, bins=sorted(spec.OPCODE_NAMES))
@CoverPoint("top.commit.lane", xf=lambda req: req.host, bins=[0, 1])
def sample_commit(req):
    pass


@CoverPoint(
    "top.response.poison",
    xf=lambda req, poison: (req.opcode, bool(poison)),
    bins=[(op, p) for op in (spec.OP_RD, spec.OP_ATOMIC) for p in (False, True)],
)
def sample_response(req, poison):
    pass


@CoverPoint(
    "top.cache.grant",
    xf=lambda opcode, grant: (opcode, grant),
    bins=[(spec.OP_RD_S, spec.GRANT_S), (spec.OP_RD_E, spec.GRANT_E), (spec.OP_RD_S, spec.GRANT_I), (spec.OP_RD_E, spec.GRANT_I)],
)
def sample_grant(opcode, grant):
    pass


@CoverPoint("top.snoop.answer", xf=lambda kind: kind, bins=["RspI", "RspIDirty", "crossed", "set", "silent", "late"])
def sample_snoop(kind):
    pass


@CoverPoint(
    "top.writeback.path",
    xf=lambda opcode, took_entry: (opcode, took_entry),
    bins=[(op, took) for op in (spec.OP_WR_EVICT, spec.OP_EVICT) for took in (False, True)],
)
def sample_writeback(opcode, took_entry):
    pass


@CoverPoint("top.log.class", xf=lambda entry: entry.klass, bins=list(range(spec.ELOG_CLASSES)))
def sample_log(entry):
    pass


@CoverPoint("top.memory.fault", xf=lambda kind: kind, bins=["poison", "slverr", "decerr", "write_slverr", "write_decerr"])
def sample_memory_fault(kind):
    pass


@CoverPoint("top.stress.kind", xf=lambda kind: kind, bins=[
    "ndr_ready", "drs_ready", "bisnp_ready", "ndr_credit", "drs_credit", "bisnp_credit",
    "req_send", "rwd_send", "aw_ready", "w_ready", "ar_ready", "r_stall", "b_stall",
    "reset_traffic", "reset_first_cycle",
])  # fmt: skip
def sample_stress(kind):
    pass


def export():
    """Write the coverage database of the module run beside its results. The
    database holds every test of the run so far, so each call replaces the
    file."""
    coverage_db.export_to_xml(filename=os.environ.get("AK_COVERAGE_FILE", "coverage.xml"))


# The last export is made when cocotb shuts down, after the last test, even
# one that failed. The shutdown hook is cocotb's own and not public API.
cocotb._shutdown.register(export)
