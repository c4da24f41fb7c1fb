# Akaroa-DCOH

Akaroa-DCOH is the device coherency and atomics engine of a CXL-class memory
expander. It takes host requests from transaction-level host ports, tracks up
to 256 of them, keeps host caches coherent with an inclusive snoop filter and
back-invalidate snoops, executes far atomics next to memory and drives two
AXI4 memory channels. Two builds come from one source tree: `ak_dcoh_1h` (one
host port and an AXI5 accelerator port on lane 1) and `ak_dcoh_2h` (two host
ports).

```
        host port 0                  host port 1 (2H) or AXI5 accelerator (1H)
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
   bias unit beside the tracker: bias cache, fill buffers, page locks,
   hot pages, flips and table clear, with table reads and writes through
   the memory channels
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
  that keep allocation order, queues towards every resource, including a
  filter pass queue per bank, and `QUOTA_MAX` and `QUOTA_MIN` per lane;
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
- page bias: a bias table in device memory read and written through the
  memory channels, a bias cache of 1,024 table lines with eight fill buffers,
  waiter lists in allocation order, a four-entry page lock table, a 16-entry
  hot-page detector, the flip sequencer in both directions and `BIAS_CLEAR`;
- the accelerator AXI5 port of the 1H build: bursts split into line requests,
  per-ID response order, `AWATOP` atomics, every refusal of the
  specification, poison, and coherence with the host through lane 1;
- both top levels with their final ports, the 2H build running host 1 on its
  own lane, with per-host windows, quotas, partitions and snoop queues.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 1H read/write mix, 120 ns memory, every request making its filter pass | 0.9 messages per cycle | 0.998 | `make test` (`test_throughput`) |
| 2H read/write mix, both ports loaded | 0.9 per port | 0.985 and 0.985 | `make test` (`test_two_host`) |
| Read/write mix with the bias table over 64 MB | 0.9 per port | 0.9996 (1H), 0.9869 and 0.9833 (2H) | `make test` (`test_page_bias`) |
| Random-line atomics, 1H | 1 per cycle (test limit 0.98) | 0.999 accepted, 0.988 completed; 0.9989 with the bias table | `make test` (`test_throughput`, `test_page_bias`) |
| Same-line atomics, 1H | 1 per 2 cycles (test limit 0.49) | 0.500; 0.5000 with the bias table | `make test` (`test_throughput`, `test_page_bias`) |
| Atomic on a held line, host answering after 200 cycles | 240 cycles | worst 234 (1H), 238 (2H) | `make test` (`test_snoop`) |
| Accelerator reads and writes, 1H | one line a cycle | 1.000 line requests a cycle | `make test` (`test_accel_port`) |
| Accelerator atomics, 1H | one line a cycle (test limit 0.98) | 1.000 line requests a cycle | `make test` (`test_accel_port`) |
| 2H private window beside a host that ignores its snoops | 0.9 per port | 0.985 and 0.988 | `make test` (`test_isolation`) |
| 20,000-atomic mix over 64 lines | matches the model | matches | `make test` (`test_atomics`) |
| Filter capacity, 64 sets, footprint 4,096 lines | final memory matches the model | matches | `make test` (`test_capacity`) |
| Bad input, 1% mixed into coherent traffic, ten silent snoops, an uncorrectable filter error | no mismatch, every bad message logged, all entries drain | passes in both builds | `make test` (`test_acceptance`) |
| Protocol model, message level | no violation | 2,079,000 states, no violation | `make model` |
| Protocol model, pipeline level | no violation | 2,588,044 states, no violation | `make model` |
| Tracker ordering, single response and drain, 4 entries | proved | bounded to depth 11 (drain 44), no failure | `make formal` |
| Worst slack at 400 MHz, full size, slow corner, before placement | 0 ps or more | -344.4 ps (1H, 1,255,384 cells, 203,543 registers, 139 RAM macros), -364.4 ps (2H, 1,162,910 cells, 174,571 registers, 158 RAM macros) | `make synth` |

Rates are measured over 8,192 cycles with seed 1 (the accelerator's over
2,048). `make synth`, `make model` and `make coverage` run outside CI. The
unit figures are in the unit notes, and the synthesis notes in
`doc/implementation.rst`.

## Build and test

```
make lint      # Verilator -Wall and slang on both builds
make elab      # synthesis lint: no latch, loop, undriven or multiply driven net
make test      # cocotb tests of the block and the unit benches
make unit-sv   # self-checking SystemVerilog benches of the common library
make mutants   # mutant rows of the units whose own tests pass
make formal    # formal checks of the tracker at four entries
make model     # protocol models (outside CI)
make coverage  # the same tests under Verilator with line, branch and cover point figures (outside CI)
make synth     # full-size synthesis and timing of both builds (outside CI)
```

The test command is `make test`. `.ci/run` installs the system and Python
packages and runs every CI target. The tools that run each step, and their
versions, are listed in `tools/README.rst`. The test flow is described in
`doc/verification_flow.rst` and the test plan in `doc/test_plan.rst`.

## Known issues

- Neither build meets 400 MHz at the slow corner before placement. The last
  run of the whole design gave -344.4 ps (1H), from the bias cache's answer
  through the tracker's link decision into its pass registers (75 logic
  levels), and -364.4 ps (2H), from the tracker's released entries into its
  allocation limit flags, with the bias cache path next at -317.2 ps. The
  run before, with the hot-page detector still in one stage, gave -276.1 ps
  and -493.0 ps, both in that detector, which now meets the clock. The runs
  before the bias unit was wired in also left the tracker's coherence flags,
  allocation counts, pass registers and writeback route failing, by up to
  358 ps, and the slack of a path moves by up to 370 ps between runs whose
  changes do not touch it. See `doc/implementation.rst`.
- The coverage target (`make coverage`) runs the tests under Verilator,
  merges line and branch coverage and the cover points, and checks them
  against 90%. It is not in CI and has no figure yet. The one Verilator
  build of the 1H top timed here took 28 minutes on a loaded machine, a
  coverage run hit the runner's limit of 30 minutes a build, and the jobs
  need 28 distinct builds.
- The layout target (`make pnr`) and the equivalence check of a routed
  netlist are not written.
- The formal checks of the tracker are bounded (depth 11, and 44 for the
  drain), at four entries, and the stand-ins for the filter, the engine and
  the bias unit never start a snoop, a writeback or a bias wait, so those
  paths are covered by simulation only.
- A table read that returns poison leaves the pages of that table line
  host-biased while the line stays in the bias cache, so hosts may take lines
  of a page whose byte in memory says device. If the line is later evicted
  and read again without poison, the page is treated as device-biased while
  a host may still hold one of its lines. The specification does not yet
  say how such a page returns to a safe state.
- Every resolve of a bias waiter holds lane 1's allocation slot in the next
  cycle, so while waiter lists are walked (parked reads retrying during a
  flip, for example) lane 1 (host 1 or the accelerator) is held back. One
  list releases at most one waiter every two cycles.
- The tracker mirrors the engine's per-host snoop cap but leaves out the
  engine's `INV_SET` slots, so during a set invalidation one snoop per host
  can wait in the engine's request queue for that host. Snoops to the other
  host are not held up by it. More than four snoop requests waiting for one
  set of targets can still hold up the engine's request port.
- Victim recalls can take tracker entries that `QUOTA_MIN` keeps for a lane.
- A host that breaks the protocol with a `WR_EVICT` of a line it does not own
  can take the one merge place of an entry that waits for its pass, so a
  legitimate writeback of the other host then chains instead of merging and
  its data is lost.
- An `EVICT` is answered at once when any entry is on its line, not only an
  active one. The host's presence bit then stays in the filter and costs one
  extra snoop later.
- The engine's quarantine table holds 32 tags per host in the 2H build and 64
  in the 1H build. A `QUARANTINE` value above that depth releases the oldest
  quarantined tag early, and its late response is then logged as an unknown
  tag.
- A snoop times out up to 128 cycles after `SNOOP_TIMEOUT`, because the engine
  checks one snoop a cycle (stated in the specification).
- The top-level bias tests preload a zeroed table instead of running
  `BIAS_CLEAR` first (except the clear test), to keep each job short. No test
  puts a table read on the AXI ID of outstanding tracker reads on purpose,
  and a table event counted in the same cycle as an `EVENT_CLEAR` is lost.
- The engine bench never has a snoop response arrive in the cycle its slot's
  timeout is checked. A trial fault in that forwarding path survived the
  engine bench. The engine's checker has an assertion for it that no test
  reaches.
- The tracker's own bench at 256 entries takes about 4 minutes on a loaded
  machine, over the 3 minutes a job should take.
