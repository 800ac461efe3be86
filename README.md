# Edayur-NTB

Edayur-NTB is a two-port PCIe Gen5 x8 non-transparent bridge. It joins two
compute nodes back to back, each through its own PCIe controller's transaction
layer, so that software on either host reaches the other node's memory through
ordinary BARs. The bridge has 512-bit transaction-layer datapaths with two TLP
starts per beat, runs on one 533 MHz clock shared with both controllers, and
is written in SystemVerilog for the ASAP7 reference flow.

```
              side A                                                    side B
 controller A ─RX─▶ parser ─▶ translation ─▶ ordering queues ──────────┐ crossing posted
                                          │   (posted, NP)             ▼
                                          │          ┌───────────▶ egress B ─TX─▶ controller B
                                          │          │  forwarded      ▲  ▲
                                          │  lock table + side queue   │  │ writes of
                                          │          │                 │  │ emulated atomics
                                          │   tracker A→B ─────────────┘  │
                                          │          ├── atomic engine ───┘
                                          │   reassembly + rewriter A→B ◀── completions from B
                                          │          │
 controller A ◀─TX─ egress A ◀────────────┼──────────┘ completions to host A
        ▲             ▲                   │
        │             │  local completer ◀┴▶ register file (BAR0), error log, doorbells
        │             └── local completions        │
        │                                 synchronization memory (BAR4, shared)
        └── MSI-X requests (doorbells, errors)

 The same units exist mirrored for traffic from host B into node A.
```

The ports, stream format, BAR map, registers and every rule that can be seen
from outside are in `doc/interface.rst`. The software register header is
`sw/edy_ntb_regs.h`. The unit descriptions are in `doc/units/`, the review of
the architecture in `doc/design_review.rst` and the model-checked ordering
protocol in `doc/protocol_model.rst`. The test plan is in `doc/testplan.rst`
and the testbench in `doc/testbench.rst`.

## Features

- Ingress parser per side: two TLP starts per beat, idle beats inside a TLP,
  framing from sop/eop only, format, length, max payload, 4 KiB, byte-enable
  and AtomicOp checks, bad TLPs dropped in line, link-down close.
- Translation per side: up to 8 direct windows and a lookup window of 16 to
  256 segments, each with a fabric-only flag, requester-ID check, writes to
  translation state applied in arrival order.
- Ordering queues per side: crossing and local posted FIFOs with cut-through,
  non-posted queues, posted sequence numbers given at enqueue and shared with
  the atomic engine's writes, stamps for the PCIe passing rules, local-order
  stamps, credit return.
- Egress per side: two TLPs per beat with one rotator each, two of one class
  where the first ends in segment 0, a start in every beat within the credits,
  posted writes in sequence order, modular credit checks, max-payload
  splitting, nullify of a cut-through write that proves bad, readies and row
  pops toward every source from registers, with a four-row fetch buffer per
  row source, and the far side's aborts ahead of posted writes during its
  flush.
- Read path per direction: tag allocation (32 to 512, 10-bit tags), splitting,
  completion checks on both lanes, reassembly buffer, completion rewriting and
  resplitting, completion timeout from 1 us to 65 ms, tag quarantine, orphaned
  requests after a requester's link drop, link-down aborts.
- Lock stage per direction: a lock table of 8 to 64 entries on 64-byte lines
  and a 32-entry side queue, same-line requests in arrival order, unrelated
  requests passing parked ones, restamping at exit, ageing and flush of parked
  requests.
- Atomics through a window: FetchAdd 32/64, Swap 32/64 and CAS 32/64/128,
  forwarded natively or emulated as a locked read-modify-write with as many
  atomics in flight as lock entries, the old value returned only after the
  write has left.
- Synchronization memory on BAR4: 16 to 256 KiB shared by both hosts, four
  banks on 16-byte words, four ports with round-robin arbiters, partial writes
  and AtomicOps as read-modify-writes with result bypass, one FetchAdd per two
  cycles on one word.
- Local completer per side: register reads, memory reads split to max payload
  size on the RCB, AtomicOp completions and error responses, in request order,
  with room reserved before each access, and the requests of a dropped link
  performed but never answered.
- Doorbells, scratchpads and MSI-X: 32 doorbell bits and 16 scratchpads each
  way, one pending flag per vector with merging, stamps so that a request never
  overtakes the writes before its ring, the error vector.
- Register file on BAR0 of both sides, error status, mask, first-error header
  log and a counter per error type.
- Timing between units: every signal between two units, and between the
  request path's sub-units, has a budget in `syn/constraints.sdc`, as a signal
  that leaves a flop, one that enters a flop, or a stated split of the period
  (`syn/README.rst`, "Port budgets").

## Build and test

The test command is `make test`. It runs every unit testbench, the reference
model's own checks, the top-level regression on Verilator and a subset of the
top-level tests at both ends of every parameter range. On the simulator of
`tools/` it runs every unit testbench with its bound checkers and the
top-level modules of `SIM_TESTS` in `dv/Makefile`. The runs start the design
from random values, and each top-level module and each unit testbench has a
start seed of its own, derived from its name, so that one regression covers
many start states (`doc/testbench.rst`, "Start state and seeds"). Every test
case is counted from its results file, and the closing line gives the number
passed and failed. The tests listed in `dv/known_failures.txt` run but are
counted apart, each with its reason. The top-level run also prints a table of
every test with its verdict and first failure message.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and at both ends of every parameter range |
| `make test` | unit testbenches and the top-level cocotb regression, assertions on |
| `make elab` | synthesis lint of the whole design: no latch, loop, undriven or multiply driven net |
| `make mutants` | the active rows of `dv/mutants/table.tsv`, each applied to a copy and run against its test |
| `make formal` | the SymbiYosys proofs of the lock stage, the egress, translation and the tracker at small sizes (`doc/units/formal.rst`) |
| `make coverage` | line and branch coverage of the top-level suite, checked against 90% of the RTL's lines and branches and the cover point goals of the test plan (with `COVERAGE_REUSE=1` on the data of the last `make test`) |
| `make -C dv targets` | the throughput, latency and rate measurements |
| `make -C dv params-ends` | the tests of `ENDS_TESTS` in `dv/Makefile` at both ends of every parameter range |
| `make model` | the Murphi models of the ordering protocol (outside CI) |
| `make synth` | synthesis of the default build at 533 MHz on ASAP7 (outside CI) |
| `make pnr` | synthesis, layout, sign-off checks and equivalence of each unit (outside CI, `syn/README.rst`) |
| `make netlist-test` | top-level tests of reads, writes and atomics on the synthesized netlist at the small end of every range (outside CI) |
| `make netlist-reset-x` | the same netlist from unknown flops and RAMs: every control output known after reset and through a first transfer (outside CI) |

`.ci/run` installs what the flow needs and runs `make lint`, `make test`,
`make elab`, `make mutants` and `make formal` side by side, and prints the log
of each step once all have ended. The top-level regression of `make test`
runs on the coverage build, so `make coverage COVERAGE_REUSE=1` only checks
the data of that run, and starts as soon as the suite has ended. The
top-level suite and the formal proofs run at normal priority and the other
work at a lower one, so that the longest chains get the cores first. The
top-level modules are simulated four at a time, longest first, and the two
parameter ends are built at the same time.

The last `.ci/run`, in a fresh clone of this release's RTL with an empty HOME
on an 8-core machine, took 26 minutes. Layouts and other simulations were
using most of the cores for the whole run, so the steps below ran slower
than they would alone. The commits after that run change only documents, the
layout notes and the port budgets of `syn/constraints.sdc`, which no CI step
reads.

| Step | Time |
|---|---|
| `make lint` | 1,314 s, at low priority |
| `make test` | 1,540 s, of which the top-level suite took 1,539 s |
| `make elab` | 129 s |
| `make mutants` | 790 s |
| `make formal` | 1,347 s, the longest proof 656 s |
| `make coverage` | 5 s, on the data of the top-level suite |

The testbench is cocotb 2.1 with pyuvm and cocotb-coverage. Two cocotbext-pcie
root complexes enumerate the bridge and hold host memory, and a Python
reference model in `dv/model/` predicts every TLP. The commands of the
simulator, synthesis and equivalence tools are kept in `tools/`, whose README
says which tool runs each step.

## Measured results

Figures from the runs of the current design, with the make target that
measured each. The share of offered beats counts the RX segments that carried
a TLP, so half a beat left idle because the next TLP had no credit counts as
refused.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| 512-byte posted writes both ways, 20,000 cycles | at least 95% of offered beats | 99.96% A to B, 99.96% B to A | `make -C dv targets` |
| 64-byte posted writes both ways on finite posted credits, 20,000 cycles | at least 95% of offered beats | 100.0% A to B, 100.0% B to A | `make -C dv targets` |
| posted-write header latency, translation hit | at most 12 cycles | 11 for a write starting in segment 0, 12 for one starting in segment 1, aligned and unaligned | `make -C dv targets` |
| hot address: 1024 64-bit FetchAdds to one BAR4 word | one per two cycles or better, distinct values, exact sum | 1.999 cycles each, values distinct, sum exact | `make -C dv test TESTS=test_sync_mem TESTCASE=test_sync_hot_address` |
| link-down containment, full tag table | within 400 cycles | 96 cycles at 32 tags, 208 at 256, 336 at 512 (64 queued reads and a posted backlog) | `make test` (`test_link_down_full_tags` at the default and both ends) |
| link-down containment, every tag, lock entry and side-queue slot in use | within 400 cycles | 69 cycles at the small end (32 tags, 8 lock entries), 181 at the default, 309 at the large end (512 tags, 64 lock entries) | `make test` (`test_atomic_containment_full_tables` at the default and both ends) |
| link-down containment, every lock entry held by an emulated FetchAdd, alone and behind a posted backlog of the other host | within 400 cycles | 69 and 72 cycles at the small end, 201 and 204 at the default, 362 and 365 at the large end | `make test` (`test_atomic_containment_pending_writes` and `..._backlog` at the default and both ends) |
| 64-byte reads through a window, 10,000 cycles | not specified | 0.666 completions per cycle, the TX line rate of 64-byte completions | `make -C dv targets` |
| one-dword register reads back to back, 10,000 cycles | not specified | 0.857 completions per cycle | `make -C dv targets` |
| line coverage of the RTL, top-level suite (RAM models and bound checkers left out, nothing excluded) | at least 90% | 98.4% (5,697 of 5,787 lines) | `make coverage` |
| branch coverage of the same files | at least 90% | 98.6% (4,654 of 4,719 branches) | `make coverage` |
| cover points named in the test plan | every bin with a goal hit | 23 points, every bin with a goal hit | `make coverage` |

### Synthesis

`make synth` of the whole default build was not run again on the current
RTL. Its last run, before the budgets between units and the registered
crossings, gave 1,185,537 cells, of which 283,763 are registers, and 144 RAM
macros, a worst setup slack of -525 ps with ideal clocks before any repair,
and a layout estimate that met the clock by 65 ps. Its worst paths crossed
units: from the egress into the local completer (-375 ps), the request path
(-298 ps) and the ordering queue (-261 ps), from translation into the
ordering queue (-159 ps) and from the register file into translation
(-112 ps). Those crossings are now registered or budgeted, and each unit is
timed against the budgets of its ports (`syn/README.rst`, "Port budgets").
The egress now holds about 6,100 more registers for its fetch buffers, and
each request path one more 64 by 256 RAM macro for the atomic engine's
completion queue.

### Layout

`make pnr` lays out each unit alone on ASAP7, with the port budgets of
`syn/constraints.sdc`, and proves each routed netlist equal to its RTL. The
request path is laid out as its four sub-units at the default build (256
tags, 32 lock entries), and their proofs start from reset. The figures below
are from `make pnr-unit PNR_TOP=<unit>` on the current RTL (details, the
constraints of each run and the run times in `syn/README.rst`, "Layouts of
the integrated RTL"). No unit has a router DRC or antenna violation, an open
net, or a slew or capacitance violation.

| Unit | Setup WC / BC (ps) | Hold WC / BC (ps) | Routed netlist equal to RTL |
|---|---|---|---|
| ingress parser | +65.6 / +150.1 | +21.3 / +11.0 | proved |
| translation | +47.7 / +141.8 | +25.3 / +10.5 | proved |
| ordering queue | -41.4 / -3.0 | -3.8 / +0.6 | proved |
| egress | -6.4 / +116.8 | +19.3 / +10.4 | proved |
| local completer | +89.0 / +165.9 | +18.8 / +11.4 | proved |
| synchronization memory | +22.2 / +122.3 | +20.3 / +9.8 | proved |
| doorbell unit | +84.0 / +161.8 | +26.7 / +11.9 | proved |
| error unit | +83.8 / +161.9 | +23.8 / +12.1 | proved |
| register file | +23.1 / +122.9 | +26.2 / +14.6 | proved |
| lock stage, 32 entries | +56.7 / +146.7 | +14.5 / +10.0 | proved from reset |
| tracker, 256 tags | -2.7 / +48.4 | +27.5 / +12.2 | proved from reset |
| atomic engine, 32 entries (third run) | +44.1 / +89.7 | +24.9 / +11.9 | proved from reset |
| completion rewriter, 256 tags | +1.2 / +109.1 | +26.2 / +3.6 | not decided (stopped after 12 minutes) |
| local posted split | not laid out | not laid out | not run |

The rewriter was laid out before its last fix (the discard of buffered
completions after a requester's drop), so its layout is of RTL one change
older than this release.

### Verification

`make mutants` runs the 41 rows of `dv/mutants/table.tsv`: 39 are killed by
their tests, m04 is proved equivalent by eqy, and m34 is waived because the
reset value that it drops is never read. Four rows (m14, m50, m51, m56) left
the table because retiming removed their lines. The rows whose lines moved
into the split egress scheduler, translation's package and the retimed
request path were kept with their lines updated.

`make formal` proves the lock stage's line ownership, same-line order and
that nothing is lost or duplicated to depth 13 at 8 entries, and to depth 14
with 3 requests (past the first drain), that a posted write waits at most 9
beats behind other classes at the egress (unbounded), and the translated range
of translation (unbounded, by induction). At the tracker with 32 tags and the
requester side free to go down, it proves to depth 10 that every accepted
request gets at most one end, only while it is open and never after its
requester went down, and to depth 12 that an expired request ends with no run
of more than 3 stalled cycles whatever the far egress, the completions and the
age tick do. Cut down to two requests and 128-byte pieces, both tracker
proofs reach depth 14, past the end of a read in two pieces. These tracker
proofs found three faults (a piece issued in an age-tick cycle missed that
tick, an expired request waited behind a request that the far egress held,
and timeout aborts waited for their logs), which are fixed. With reads of
one piece, a rewriter and abort path that never wait more than 2 cycles and
age ticks every 5 cycles, `make formal` also proves to depth 22 that a
request ends at most 8 cycles after the tick that expires it, so within
(9 - a) x 5 + 8 cycles of its acceptance with age a. Its cover run reaches
ends by timeout and a read answered in two completions. The same bound, 64
cycles after the expiring tick, is a concurrent assertion of the tracker's
bound checker in every simulation. The first run of that proof found that
the parser passed memory requests with holes in their byte enables, whose
pieces then did not add up to their byte count, so such a read never
completed. The parser now drops them as malformed, as the interface
specification requires. The protocol
model passed all 24 of its runs (`make model`, 18 minutes on one thread
under load) after the synchronization memory's full writes began to wait
behind any read-modify-write.

`make test` passed 747 test cases in the last `.ci/run`, with no known
failure listed in `dv/known_failures.txt`. `make lint` and `make elab` are
clean. `make formal` passed all 15 proofs in that run, the longest (the
tracker's time bound at depth 22) in 656 s of its 1,200 s limit on a loaded
machine. The top-level tests ran on the simulator of `tools/` only for the
modules of `SIM_TESTS`. Outside CI, `test_random_long` also passed at seeds 2
to 12 on the same RTL (`make -C dv test TESTS=test_random_long SEED=N`), and
at its own seed 1 in that run. Two reference-model faults that earlier seeds
showed (the far read of an emulated atomic given to a same-line atomic that
the bridge had refused in the down state, and a FetchAdd's write given to an
earlier CAS of the same line whose compare had failed) are fixed in the
model, and one bridge fault that seed 1 showed on the new rewriter (a
completion held in its buffers reached a requester after a short link drop)
is fixed in the RTL with a unit test.

## Known issues

Each line gives the issue and its reason.

- Timing sign-off is not complete, so this is not release 1.0. On the
  current RTL with the budgets between units (`make pnr-unit`), the ordering
  queue misses setup at WC by 41.4 ps (from the far side's down flag through
  one gate to its posted valid) and hold at WC by 3.8 ps, the egress misses
  setup at WC by 6.4 ps (row valids into its fetch buffers) and the tracker
  by 2.7 ps (the far side's down flag to its request valid). Each path's
  budget was widened after that run and not laid out again. The rewriter's
  routed netlist was not proved equal to its RTL (the proof was stopped
  undecided), and the local posted split could not be laid out, because
  hold repair ran out of buffers on its 3,000 pass-through bits, whose input
  and output get the same earliest time. Each is one attempt on these
  budgets.
- Unit synthesis still shows crossings that miss their budget: the ordering
  queue's row data toward the egress by 169 to 229 ps (the read select of
  the banked row queue), translation's slot toward the ordering queue by 0
  to 199 ps between runs, and the rewriter's fan-out of the egress's header
  ready and row pop by up to 214 ps. The egress's own worst path (its credit
  take) misses by 39 to 392 ps across runs, and the tracker's timeout-log
  count by 273 ps. The layout repairs most of these, but not all (above).
- `make synth` of the whole design was not run on the current RTL, so the
  whole design's worst slack and its worst path between units are known only
  from the run before these changes (Synthesis above).
- The synthesized netlist of the top level is simulated only at the small end
  of every parameter range, with cell models written from the libraries'
  functions and without delays (`make netlist-test`, `make netlist-reset-x`),
  because the default build's netlist needs more memory in the simulator
  than this machine can spare, and those runs were not repeated on the
  current RTL.
- The design is large: 1,185,537 cells and 283,763 registers in the last
  synthesis of the whole design, before the egress gained about 6,100
  registers a side for its fetch buffers.
- Local posted writes drain one per two cycles into the register file and
  into the synchronization memory's posted port, because both now pop from
  registers. No target is set for them, and the hot-address FetchAdd rate is
  unchanged.
- The rewriter discards the commands it holds for a requester whose side
  went down, but up to four completion headers already in its header queue
  rely on the egress dropping them during the down state, which lasts at
  least 16 cycles. A queue of long completions behind a slow row drain could
  outlast it. No test has shown it.
- The egress's abort run, which lets the far side's aborts pass a posted
  backlog, is also opened by the tracker's timeout aborts, so a run of
  timeouts delays posted writes for as long as it lasts. Such a run is
  bounded by the tag and lock tables.
- The tracker's proofs are bounded. With the full environment they stop at
  depth 10 (safety) and 12 (time), short of the first end of a read cut into
  pieces in step 13. Only the runs cut down to two requests reach it, at
  depth 14. The bound of 8 cycles after expiry is proved to depth 22 only for
  two reads of one piece each. With reads in two pieces a stay of 13 cycles
  after expiry was found and no bound was proved, and the proof by induction
  did not end.
- The lock-stage proofs are bounded, at depth 13 with up to 15 requests and
  at depth 14 with 3.
- A timeout abort waits for its log only once 65,535 timeout logs of one
  source are pending (stated in the interface specification).
- A write to `ERR_STATUS`, `ERR_FIRST` or `ERR_COUNT` takes effect when it
  leaves the local posted FIFO, so an error of a TLP that arrived just behind
  the write can be logged first and then cleared by it (stated in the
  interface specification).
- cocotbext-pcie's root complex cannot send an AtomicOp to the bridge, so the
  tests send AtomicOps as raw TLPs through the controller model.
- The reference model could give the far read of a refused native atomic to
  a later atomic of the same line with the same payload. The specification's
  rule covers the emulated case, and no run has shown the native one.
- One mutant row (m34) is waived. It drops the reset of a data register whose
  reset value is never read, and the equivalence checker cannot decide it.
- The 64 ms end of the completion timeout is tested at its real cycle count
  only outside CI (`make -C dv/unit/np_track timeout64`, over ten minutes).
- Aborts after forwarded data, after a timeout or after a UR or CA from the
  far host use the single completion path, at one per cycle.
- A read longer than the split limit is cut at 128-byte boundaries, so it may
  take one tag more than cutting from its start.
- The lookup table stays in flops (its fields without reset), not behind
  the RAM wrapper: two entry writes can arrive in every beat, and one-port
  copies of the table cannot take them and still serve both lanes' lookups
  in arrival order (unit description Translation, section Lookup storage).
- The simulator of `tools/` runs six of the top-level test modules in CI,
  because the whole top-level suite takes over ten minutes there, most of it
  in `test_targets`. `make -C dv sim-test` runs all of them.
- Only a subset of the top-level tests runs at the ends of the parameter
  ranges (`ENDS_TESTS` in `dv/Makefile`), and the unit testbenches cover the
  tag, window, lock and memory ends of their own units.
