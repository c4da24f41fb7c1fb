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

- host ingress with credited channels (request and writeback credits apart
  on Req and RwD), decode, every ingress check of the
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
| 1H read/write mix, 120 ns memory, every request making its filter pass | 0.9 messages per cycle | 0.999 | `make test` (`test_throughput`) |
| 2H read/write mix, both ports loaded | 0.9 per port | 0.984 and 0.985 | `make test` (`test_two_host`) |
| Read/write mix with the bias table over 64 MB | 0.9 per port | 0.9995 (1H), 0.9852 and 0.9847 (2H) | `make test` (`test_page_bias`) |
| Random-line atomics, 1H | 1 per cycle (test limit 0.98) | 0.997 accepted, 0.986 completed; 0.9990 with the bias table | `make test` (`test_throughput`, `test_page_bias`) |
| Same-line atomics, 1H | 1 per 2 cycles (test limit 0.49) | 0.500; 0.5000 with the bias table | `make test` (`test_throughput`, `test_page_bias`) |
| Atomic on a held line, host answering after 200 cycles | 240 cycles | worst 235 (1H), 239 (2H) | `make test` (`test_snoop`) |
| Accelerator reads and writes, 1H | one line a cycle (test limit 0.98) | 1.000 line requests a cycle | `make test` (`test_accel_port`) |
| Accelerator atomics, 1H | one line a cycle (test limit 0.98) | 0.996 line requests a cycle | `make test` (`test_accel_port`) |
| 2H private window beside a host that ignores its snoops | 0.9 per port | 0.988 and 0.983 | `make test` (`test_isolation`) |
| Lane 1 while host 0 flips pages with parked reads | 0.9 per cycle (2H), one line a cycle (1H, test limit 0.9) | 0.941 (2H), 0.949 (1H) | `make test` (`test_gap_lane_rate`) |
| 20,000-atomic mix over 64 lines | matches the model | matches | `make test` (`test_atomics`) |
| Filter capacity, 64 sets, footprint 4,096 lines | final memory matches the model | matches | `make test` (`test_capacity`) |
| Bad input, 1% mixed into coherent traffic, ten silent snoops, an uncorrectable filter error | no mismatch, every bad message logged, all entries drain | passes in both builds | `make test` (`test_acceptance`) |
| Line coverage of the design files, 64 trackers and 512 filter sets | 90% | 98.2% (6,565 of 6,686) | `make coverage` |
| Branch coverage of the design files, 64 trackers and 512 filter sets | 90% | 99.4% (7,549 of 7,597) | `make coverage` |
| Cover point bins of the test plan (covergroups) | every bin hit | 90 of 90 | `make coverage` |
| Sampled cover point bins of the testbench (cocotb-coverage) | every reachable bin hit | 138 of 138, none listed unreachable | `make coverage` |
| Mutants, one-line faults drawn across the units | 30 killed or proved, at most two waived | 29 killed, 1 bounded by a proof (m05), none waived | `make mutants` |
| Protocol model, message level | no violation | 3,596,864 states, no violation | `make model` |
| Protocol model, pipeline level | no violation | 2,588,044 states, no violation | `make model` |
| Tracker ordering, single response, one snoop per entry, no write of a line under an exclusive snoop, 4 entries, stand-ins free within their interfaces | proved | bounded to depth 11, drain to idle to depth 44, six reach covers hit, no failure | `make formal` |
| Egress sends each message once and makes progress within 4 cycles | proved | bounded to depth 12, no failure | `make formal` |
| Filter keeps at most one exclusive holder per line | proved | complete for one pass | `make formal` |
| Memory write side's AW-ahead count stays within 10 (mutant m05) | proved | unbounded, proved by k-induction (the count never passes 8) | `make formal` |
| Worst slack at 400 MHz, full size, slow corner, before placement | 0 ps or more | -160.1 ps (1H) and -113.0 ps (2H); see Known issues | `make synth` |
| Layout of every unit, 64 trackers and 512 filter sets, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | 19 of 20 pass; the 2H tracker fails setup by 38.6 ps; see Known issues | `make pnr` |

Rates are measured over 8,192 cycles with seed 1. `make synth` and `make model` run outside CI. The
unit figures are in the unit notes, and the synthesis notes in
`doc/implementation.rst`.

## Build and test

```
make lint      # Verilator -Wall and slang on both builds
make elab      # synthesis lint: no latch, loop, undriven or multiply driven net
make test      # cocotb tests of the block and the unit benches
make unit-sv   # self-checking SystemVerilog benches of the common library
make mutants   # the 30 mutant rows, each against its test
make formal    # formal checks of the tracker, egress, filter and memory write side
make model     # protocol models (outside CI)
make coverage  # the same tests under Verilator with line, branch and cover point figures
make synth     # full-size synthesis and timing of both builds (outside CI)
make pnr       # layout of every unit at the layout size (outside CI)
```

The test command is `make test`. `.ci/run` installs the system and Python
packages and runs every CI target on six cores or more. On fewer cores it runs
the lint, the synthesis lint, the SystemVerilog benches, every job of
`make test` at full size and the proofs, and prints `make coverage` and
`make mutants` as not run, with the reason, before its closing line; a target
left out that way is not counted. The tools that run each step, and their
versions, are listed in `tools/README.rst`. The test flow and its time table
are described in `doc/verification_flow.rst` and the test plan in
`doc/test_plan.rst`.

## Layout

`make pnr` lays out the block unit by unit at the layout size, 64 trackers
and 512 filter sets (an 8K-entry filter), because the whole block is about
940,000 cells (1H) and 860,000 (2H) at that size. `syn/units.mk` lists 20
layouts, every unit of both builds with its build's parameters, and a unit
that both builds instantiate alike once. Each unit is synthesized alone with
the block's `syn/ak_dcoh.sdc`, so its ports carry the block's port budgets,
then placed and routed with `syn/config.mk` and checked by
`syn/pnr_check.tcl`: every net routed, no violation left by the router, no
negative setup or hold slack at the slow and fast corners. The few gates of
glue between the units (no register) are not laid out, and the units are not
assembled. `make pnr` runs every unit, prints a table and fails if a unit
fails. It needs `FLOW_HOME` (the OpenROAD flow scripts), about 50 minutes
on eight cores and 45 GB of disk while it runs. The figures of each unit are in
`doc/implementation.rst`.

## Coverage

`make coverage` runs the jobs of the test list on Verilator and counts the
lines and branches of the design files in `rtl/`. It leaves out the checkers
(`*_chk.sv`), the bind files and the RAM macro models. The tops are built with
64 trackers and 512 filter sets, the size that `make pnr` lays out, so
this run is also the reduced-size run of every top-level test module. A test
stays out of it only where its figure needs the full size, with the reason
beside its job in `dv/tests/tests.toml`:

- the rates, which need 256 trackers in flight to cover the memory latency:
  every test of `test_throughput`, the rate groups of `test_page_bias`,
  `test_gap_lane_rate`, `test_two_host.test_read_write_mix_rate_two_hosts`,
  `test_accel_port.test_read_write_rate` and `test_atomic_rate`, and
  `test_isolation.test_silent_holder_isolated`;
- the full-size unit jobs `test_tracker[tracker-256]` and
  `test_filter[filter-4096]`, whose lines and branches are those of their
  reduced jobs, and `test_isolation[2h-trackers64]`, which at 512 sets would
  repeat the `test_isolation[2h]` job;
- `test_gap_isolation.test_set_invalidation_with_cap_nearly_full` (both
  builds), which holds the silent host's whole `INV` cap (28 in 2H, 60 in
  1H) beside the other lane's requests, more entries than 64 trackers leave
  to the lanes. At that size, with `QUOTA_MIN` at its reset value of 0, the
  2H run left host 1's requests without an entry until host 1's snoops
  timed out.

The run fails below 90% of lines or branches, on a covergroup bin of the test
plan that was not hit, or on a bin of the testbench's sampled cover points
(cocotb-coverage, merged over every job) that was not hit and is not listed
as unreachable in the test plan. No line is excluded.

Figures of the last `make coverage` run, per folder of `rtl/`:

| Unit | Lines | Branches |
|---|---|---|
| accel | 545 of 553 (98.6%) | 543 of 543 (100%) |
| amo | 328 of 328 (100%) | 393 of 393 (100%) |
| bias | 1,102 of 1,103 (99.9%) | 1,301 of 1,304 (99.8%) |
| buffer | 47 of 47 (100%) | 58 of 59 (98.3%) |
| common | 92 of 177 (52.0%) | 106 of 110 (96.4%) |
| core | 16 of 16 (100%) | 17 of 17 (100%) |
| egress | 97 of 97 (100%) | 127 of 127 (100%) |
| filter | 421 of 438 (96.1%) | 470 of 481 (97.7%) |
| ingress | 355 of 355 (100%) | 401 of 403 (99.5%) |
| mem | 263 of 263 (100%) | 323 of 323 (100%) |
| pkg | 4 of 4 (100%) | none |
| regs | 208 of 208 (100%) | 242 of 245 (98.8%) |
| snoop | 525 of 527 (99.6%) | 616 of 620 (99.4%) |
| tracker | 2,554 of 2,562 (99.7%) | 2,943 of 2,963 (99.3%) |
| all design files | 6,557 of 6,678 (98.2%) | 7,540 of 7,588 (99.4%) |

The lines of `rtl/common` that are never counted as run are functions that
only compute parameters. Two of the branches missed in `rtl/regs` are the
taken arms of the `INT_RESERVE` clamp, each of which holds only a `return`.
The coverage counter never counts such an arm, which a small module of the
same form showed. The read-back tests in the coverage run write 0 and values
above the pool, and they would fail without those arms.

## Known issues

- Neither build meets 400 MHz at the slow corner before placement
  (`make synth`): 1H has -160.1 ps worst and -47.9 ns total negative slack
  in 14 endpoint groups, and 2H -113.0 ps and -56.6 ns in 9 groups. The
  worst 1H groups are the bias unit's fill and lock registers from the bias
  cache's staged set, and the worst 2H groups the snoop engine's tag free
  lists from its response stage. Groups whose RTL did not change have moved
  by more than 100 ps between runs, mostly through the buffering of nets that
  reach every entry. `doc/implementation.rst` lists the groups.
- The tracker synthesized on its own at full size, with the script of
  `make synth`, had -354.2 ps worst slack before the layout mends, and was
  not run again since. Every failing path starts at an input port of the
  unit, and in the whole design (`make synth`) the tracker's groups fail by
  74.0 ps (2H) and 13.4 ps (1H) at worst. `doc/implementation.rst` holds
  the runs.
- `make pnr` fails on the 2H tracker, which misses setup at the slow corner
  by 38.6 ps (-119.9 ps total), from the input `filter.result` into the bias
  lists' members (`u_intake.u_bias.member_q`). The other 19 layouts pass, the
  1H tracker by 6.0 ps (`doc/implementation.rst`).
- The equivalence check of a routed netlist and the gate-level checks are
  not written.
- The unit benches (`dv/unit`) still start their clocks high and drive
  reset after the first evaluation, so under Verilator with some random start
  values they may see a clock edge before reset, as the top-level benches did
  before they drove reset and the clock low from time zero. They were not
  run under Verilator with seeds other than 1.
- The tests that flip bits of a filter word (the directed benches'
  `inject_filter_error`, `test_gap_set_invalidation`,
  `test_gap_isolation.test_silent_host_leaves_other_snoops`,
  `test_gap_coherence` and `test_review`) do not wait until no pass holds the
  set, as `test_acceptance` and
  `test_gap_isolation.test_set_invalidation_with_cap_nearly_full` do, so a
  pass in flight can write the word
  back clean. They pass because their timing is fixed and quiet.
- Up to four set invalidations run side by side, one for each set lock
  entry, and the response bound holds while at most eight sets with
  uncorrectable errors wait at once. Past eight, a request can wait one more
  snoop timeout for every four further sets. This is reasoned and tested up
  to eight sets only. Each host keeps four snoop places for `INV_SET`, so a
  host holds at most 28 `INV` in the 2H build and 60 in the 1H build. A
  top-level test holds a silent host at that limit while four `INV_SET` are
  sent to it. The protocol models still have one set invalidation at a
  time.
- The bias model allows a flip to device once the atomics that the bias unit
  may have counted within one window reach the threshold, because it cannot
  see when a flip starts. The exact threshold, window and detector capacity
  are checked by the directed tests of `test_page_bias` only.
- No test reaches a host's limit of parked writebacks (16 at full size), past
  which a writeback that would park is dropped and its target's line
  poisoned, nor a writeback judged kept after a writeback kept at its check
  replaced its data, which also poisons the line. Both need a host that
  writes back lines it does not own, and the first also 17 such lines
  waiting at once in sets with uncorrectable errors.
- A quarantined `INV_SET` tag stops covering its set at the first exclusive
  grant of any line of the set to its host, because a quarantine entry keeps
  no list of lines. An old copy of another line of that set is then caught
  only by the filter's holder check. If a further uncorrectable error in the
  same set comes before the tag is released, such a writeback is judged under
  set invalidation and can be kept. This needs a host that never took an
  `INV_SET` at all (it still holds the old copy), a later exclusive grant to
  it in the set and a second uncorrectable error in that set. The old data
  then lands only on a line that this host held and ignored the snoop for.
- The protocol models reach a regrant only through a host that never answers
  its timed-out snoop, and they do not model a host that takes an old `INV`
  after the grant that followed it, because each host's egress is one FIFO.
  Such a host would answer the old `INV` with its new modified copy, and
  that late answer is discarded. The models allow one `INV_SET` timeout per
  run and no second uncorrectable error in the set, so the case of the
  bullet above is outside their bounds.
- Lane 1 does not keep one line a cycle while host 0 flips pages with
  parked reads, because internal entries and released waiters share its
  allocation slot, and a waiter walk can take every other slot. The
  accelerator keeps 0.949 line requests per cycle (1H) and host 1's mix
  0.941 messages per cycle (2H) in `make test` (`test_gap_lane_rate`),
  against a test limit of 0.9.
- The top level reaches a second-place merge in the cycle of a pass that
  does not snoop its writer only with a stale writeback. A writeback that
  passes its check comes from the exclusive holder, whom the pass snoops,
  or has a live `INV` of the line, which only the target's own pass sends,
  or a live `INV_SET`, under which every pass of the set is refused.
- A table read still outstanding when `BIAS_BASE` or `BIAS_SIZE` is written
  fills the bias cache from the old table, and a fill buffer holding data
  answers lookups of its line until it is freed. The specification therefore
  lets software move the table only while `STATUS.IDLE` reads 1.
- The write-back of a bad table line leaves the bytes of pages flipped since
  the read out of its strobe. It clears the line's poison only because the
  memory stores the `WUSER` flag with every write, partial ones included, as
  the memory rules of the specification require. At the top level the
  flip's table write always followed the write-back in the tests, so the
  other order is tested only by the bias unit bench.
- The tracker proofs are bounded (depth 11, drain 44) at four entries. The
  filter, engine and bias stand-ins are free within their interface rules,
  but `WR_EVICT`, `EVICT`, victim recalls and flip probes and recalls are not
  in the proofs, and the cover of a landing followed by its write had no
  result within 15 minutes, so it is not run by `make formal`. Unbounded
  proofs of order and single response were not run on this harness. The
  harness assumes the bias unit's waiter rule for its one page, which the
  bias unit's waiter checker asserts in every simulation of the unit. The
  tracker properties that need the
  reference model run in the proofs only, not in the top-level tests. See
  `doc/formal.rst`.
- A snoop times out up to 128 cycles after `SNOOP_TIMEOUT`, because the engine
  checks one snoop a cycle (stated in the specification).
- The top-level bias tests preload a zeroed table instead of running
  `BIAS_CLEAR` first (except the clear test), to keep each job short. No test
  puts a table read on the AXI ID of outstanding tracker reads on purpose.
- The tracker's own bench at 256 entries (`test_tracker[tracker-256]`) took
  254 s in the six-core CI run and 90 s in the two-core run, against the
  3 minutes a job should take. Most of a full-size job's time is the
  simulator evaluating the tracker's loops over every entry (see the
  verification flow notes).
- `test_reset_idle.test_random_start_idle` starts every register from a
  random two-state value, so it cannot show an unknown select whose two arms
  are equal, as the tracker's `merge_rejected_q` had before its inputs were
  reset. That rule rests on the reset audit listed in the implementation
  notes (Reset), and no netlist was simulated from power-up.
- The engine's completion selects the owner's request over all 256 tracker
  entries before it writes the line poison flags.
- The tracker bench writes its inputs, and the top-level bench reads and
  drives its signals (`dv/env/signals.py`), through cocotb's internal handle
  calls, which holds only while cocotb stays at the version pinned in
  `dv/requirements.txt`.
- The memory agent's channels are still the testbench's own AXI4 slave, not
  cocotbext-axi. Its R and B sources cannot keep the reorder-at-handshake
  behaviour on cocotbext-axi's sources, and AW, W and AR were not moved.
- The scripts are longer than a few short files: the test runner has 479
  lines, the mutant runner and mutator 402, and the synthesis script 295.
- On fewer than six cores CI runs a subset and leaves out the reduced-size
  coverage run and the mutants, so a two-core CI does not run the tests at
  the layout size. On two cores (`taskset -c 0,1`, beside a six-core run)
  the subset took 34 minutes, where the whole run had taken 181 before the
  tests were made cheaper. The whole run on fewer than six cores was not
  timed again. See the time table in `doc/verification_flow.rst`.
