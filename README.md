# Akaroa-DCOH

Akaroa-DCOH is the device coherency and atomics engine of a CXL-class memory
expander. It takes host requests from transaction-level host ports, tracks up
to 256 of them, keeps host caches coherent with an inclusive snoop filter and
back-invalidate snoops, executes far atomics next to memory and drives two
AXI4 memory channels. Two builds come from one source tree: `ak_dcoh_1h` (one
host port, with an AXI5 accelerator port planned on lane 1) and `ak_dcoh_2h`
(two host ports).

```
        host port 0                                 host port 1 (2H)
  Req RwD BIRsp   NDR DRS BISnp              Req RwD BIRsp   NDR DRS BISnp
    |              ^                           |              ^
 +--v-------+  +---+------+                 +--v-------+  +---+------+
 | ingress  |  |  egress  |<--+         +-->|  egress  |  | ingress  |
 +--+----+--+  +---^---^--+   |         |   +--^---^---+  +--+----+--+
    |    |BIRsp    |   |BISnp |old values|      |   |         |    |
    |    +---------|---|------+----+-----+------|---|---------+    |
    |              |   +------ back-invalidate engine ----+        |
    | lane 0       |          64 snoops, tags, timeouts            | lane 1
 +--v--------------+----------+---------+-------+------------------v-+
 |   request tracker: 256 entries, line CAM, chains, pass queues,    |
 |   dirty landings, recalls, writeback merges and reserves          |
 +---+-------------+----------------+----------------+---------------+
     |             |                |                |
 +---v--------+ +--v-------+ +------v------+ +-------v--------+
 | snoop      | | line and | | atomic unit | | memory channel |==> AXI4 m0
 | filter     | | operand  | | 4 stages    | | memory channel |==> AXI4 m1
 | 4096 x 16  | | buffers  | +-------------+ +----------------+
 +------------+ +----------+
               APB --> registers, error log, containment --> irq
```

## Features

The behaviour at the ports and registers is specified in
`doc/interface.rst`, and the internal structure in `doc/architecture.rst`
with one note per large unit (`doc/filter.rst`, `doc/snoop_engine.rst`,
`doc/bias.rst`, `doc/accelerator.rst`). Built and tested at the top level:

- host ingress with credited channels, decode, every ingress check of the
  bad-input table, a 1,024-tag in-use check and window translation, and a
  writeback path of its own for `WR_EVICT` and `EVICT` that never waits behind
  requests, with snoop responses held behind earlier writebacks;
- a 256-entry request tracker with a two-stage line CAM, same-line chains
  that keep allocation order, and queues towards every resource, including a
  filter pass queue per bank;
- the snoop filter: 4,096 sets of 16 ways in 8 single-port banks of SRAM
  macros, SECDED per way, tree pseudo-LRU, partitions, a four-stage pass
  pipeline at two passes a cycle, victim recalls through entries that make
  their own pass, and set invalidation on an uncorrectable error;
- the back-invalidate engine: 64 snoops outstanding, 8-bit tags per host,
  timeouts with poison, quarantine of late tags, checks of every response,
  dirty landings that win over memory data, and the writeback check;
- cacheable reads `RD_S` and `RD_E`, clean and dirty evictions, writeback
  merges into an entry that still waits for its pass or snoop, stale
  writebacks discarded and logged;
- uncached reads, full-line writes and the far atomics (ADD, SWAP, AND, OR,
  XOR, SMIN, SMAX, UMIN, UMAX on 32 and 64 bits, CAS on 32, 64 and 128 bits),
  with same-line atomics forwarded at one every two cycles;
- two AXI4 512-bit memory channels with a 256-byte interleave, per-ID read
  and write lists, poison on `RUSER` and `WUSER`, and `SLVERR` and `DECERR`;
- response egress with credits, grants, poison marking and the
  snoop-after-response hold;
- APB registers with windows, quotas, partitions, snoop timeout and
  quarantine, a 32-entry error log, containment, the interrupt and event
  counters, and a C register header in `include/ak_dcoh_regs.h`;
- both top levels with their final ports, the 2H build running host 1 on its
  own lane.

Built and tested as units with their own testbenches, not yet wired into
either top: the page bias unit (bias cache, fill buffers, hot-page detector,
flip sequencer, page lock table, table clear) in `rtl/bias`, and the
accelerator AXI5 port in `rtl/accel`. Until they are wired in, every page is
host-biased, `BIAS_CLEAR` does nothing, and the accelerator port keeps every
ready low.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 1H read/write mix, 120 ns memory, every request making its filter pass | 0.9 messages per cycle | 0.998 | `make test` (`test_throughput`) |
| 2H read/write mix, both ports loaded | 0.9 per port | 0.981 and 0.982 | `make test` (`test_two_host`) |
| Random-line atomics, 1H | 1 per cycle (test limit 0.98) | 0.997 accepted, 0.985 completed | `make test` (`test_throughput`) |
| Same-line atomics, 1H | 1 per 2 cycles (test limit 0.49) | 0.500 | `make test` (`test_throughput`) |
| Atomic on a held line, host answering after 200 cycles | 240 cycles | worst 234 (1H), 238 (2H) | `make test` (`test_snoop`) |
| 20,000-atomic mix over 64 lines | matches the model | matches | `make test` (`test_atomics`) |
| Filter capacity, 64 sets, footprint 4,096 lines | final memory matches the model | matches, 3,646 recalls (1H) | `make test` (`test_capacity`) |
| Bad input, 1% mixed into coherent traffic, ten silent snoops, an uncorrectable filter error | no mismatch, every bad message logged, all entries drain | passes in both builds | `make test` (`test_acceptance`) |
| Protocol model, message level | no violation | 2,079,000 states, no violation | `make model` |
| Protocol model, pipeline level | no violation | 2,588,044 states, no violation | `make model` |
| Tracker ordering and single response, 4 entries | proved | bounded to depth 11, no failure (tracker before its coherence logic) | `make formal` |
| Worst slack at 400 MHz, full size, slow corner, before placement, with the filter and engine, without the bias unit and accelerator port | 0 ps or more | -357.8 ps (1H, 850,652 cells, 126,710 registers, 91 RAM macros), -448.5 ps (2H, 1,045,159 cells, 158,154 registers, 126 RAM macros) | `make synth` |

Rates are measured over 8,192 cycles with seed 1. `make synth` and
`make model` run outside CI. The synthesis figures were taken on the whole
design with the snoop filter and the engine, before the bias unit and the
accelerator port were wired in (see Implementation, Results). The unit
figures are in the unit notes.

## Build and test

```
make lint      # Verilator -Wall and slang on both builds
make elab      # synthesis lint: no latch, loop, undriven or multiply driven net
make test      # cocotb tests of the block and the unit benches
make unit-sv   # self-checking SystemVerilog benches of the common library
make mutants   # mutant rows of the units whose own tests pass
make model     # protocol models (outside CI)
make formal    # formal checks of the tracker (outside CI)
make synth     # full-size synthesis and timing of both builds (outside CI)
```

The test command is `make test`. `.ci/run` installs the system and Python
packages and runs every CI target. The tools that run each step, and their
versions, are listed in `tools/README.rst`. The test flow is described in
`doc/verification_flow.rst` and the test plan in `doc/test_plan.rst`.

## Known issues

- The bias unit and the accelerator port are built and tested as units but
  not wired into either top, so use case 3 (bias flips), the accelerator
  parts of use cases 1 and 4, and the bias and accelerator rows of the review
  table are not covered at the top level.
- `test_protocol_cases.test_lock_waiter_linked`: needs the bias unit in the
  top, because the case starts with a host-to-device flip.
- `test_protocol_cases.test_lock_waiter_overtaken`: needs the bias unit in the
  top, because the case waits for a flip's table write.
- `test_registers.test_bias_clear`: `BIAS_CLEAR` does nothing until the bias
  unit is wired in.
- `test_accel_port`: the accelerator port is not wired into the 1H top, so
  its ready outputs stay low and every test but `test_port_rules` stops with
  no progress. No accelerator rate has been measured.
- The tracker mirrors the engine's per-host snoop cap but leaves out the
  engine's `INV_SET` slots, so during a set invalidation one snoop per host
  can wait in the engine's request queue for that host. Snoops to the other
  host are no longer held up by it.
- A host that breaks the protocol with a `WR_EVICT` of a line it does not own
  can take the one merge place of an entry that waits for its pass, so a
  legitimate writeback of the other host then chains instead of merging and
  its data is lost.
- An `EVICT` is answered at once when any entry is on its line, not only an
  active one. The host's presence bit then stays in the filter and costs one
  extra snoop later.
- The tracker's own bench at 256 entries takes about 4 minutes on a loaded
  machine, over the 3 minutes a job should take.
- The engine's quarantine table holds 32 tags per host in the 2H build and 64
  in the 1H build. A `QUARANTINE` value above that depth releases the oldest
  quarantined tag early, and its late response is then logged as an unknown
  tag.
- A snoop times out up to 128 cycles after `SNOOP_TIMEOUT`, because the engine
  checks one snoop a cycle (stated in the specification).
- Neither build meets 400 MHz at the slow corner before placement. The last
  run of the whole design with the snoop filter and the engine gave
  -357.8 ps (1H), in the tracker's coherence flags, and -448.5 ps (2H), in
  the APB read decode of the register block. Other failing paths are in the
  tracker's allocation counts, pass registers and writeback route, and in the
  engine's slot state after a timeout check. The slack of these paths moves
  by up to 370 ps between runs whose changes do not touch them. The bias
  unit and the accelerator port have not been synthesized yet, and
  `rtl/tracker/ak_tracker.sv` is still over 600 lines with its wiring.
- The formal checks of the tracker are bounded at depth 11, the unbounded
  proof did not converge, and they were not rerun after the tracker gained its
  coherence logic.
- The targets `make pnr` and `make coverage`, and the equivalence check of a
  routed netlist, are not written yet.
