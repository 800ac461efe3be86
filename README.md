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
  splitting, nullify of a cut-through write that proves bad.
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
| `make coverage` | the top-level suite again with line and branch coverage, checked against 90% of the RTL's lines and branches and the cover point goals of the test plan |
| `make -C dv targets` | the throughput, latency and rate measurements |
| `make -C dv params-ends` | the tests of `ENDS_TESTS` in `dv/Makefile` at both ends of every parameter range |
| `make model` | the Murphi models of the ordering protocol (outside CI) |
| `make synth` | synthesis of the default build at 533 MHz on ASAP7 (outside CI) |
| `make pnr` | synthesis, layout, sign-off checks and equivalence of each unit (outside CI, `syn/README.rst`) |
| `make netlist-test` | top-level tests of reads, writes and atomics on the synthesized netlist at the small end of every range (outside CI) |
| `make netlist-reset-x` | the same netlist from unknown flops and RAMs: every control output known after reset and through a first transfer (outside CI) |

`.ci/run` installs what the flow needs and runs `make lint`, `make test`,
`make elab`, `make mutants`, `make formal` and `make coverage` side by side,
each with a share of the cores, and prints the log of each step once all have
ended. Inside `make test` the targets run side by side too, the top-level
modules are simulated four at a time, and the two parameter ends are built at
the same time. The run therefore takes about as long as its longest step.

The steps of the last `.ci/run`, in a fresh clone with an empty HOME on an
8-core machine that other jobs were loading at its start, took the times
below, and the whole run took 34 minutes, set by `make coverage`. In that run
`make coverage` failed, because `test_atomics_link_bounce` fails in its body
and wrote no cover data, so the coverage check could not run for its module.
The testbench now writes a module's cover data also when a test fails in its
body, and `make coverage` was run again alone on the same clone (see
Measured results). The run of `.ci/run` on the final commit was not repeated.

| Step | Time |
|---|---|
| `make lint` | 436 s |
| `make test` | 1,348 s |
| `make elab` | 24 s |
| `make mutants` | 702 s |
| `make formal` | 1,174 s |
| `make coverage` | 2,011 s, failed as above |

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
| link-down containment, full tag table | within 400 cycles | 96 cycles at 32 tags, 208 at 256, 336 at 512 (64 queued reads and a posted backlog); 181 cycles with every tag, lock entry and side-queue slot in use | `make test` (`test_link_down_full_tags` at the default and both ends, `test_atomic_containment_full_tables`) |
| 64-byte reads through a window, 10,000 cycles | not specified | 0.666 completions per cycle, the TX line rate of 64-byte completions | `make -C dv targets` |
| one-dword register reads back to back, 10,000 cycles | not specified | 0.857 completions per cycle | `make -C dv targets` |
| line coverage of the RTL, top-level suite (RAM models and bound checkers left out, nothing excluded) | at least 90% | 98.4% (5,223 of 5,310 lines) | `make coverage` |
| branch coverage of the same files | at least 90% | 98.7% (4,131 of 4,184 branches) | `make coverage` |
| cover points named in the test plan | every bin with a goal hit | 23 points, every bin with a goal hit | `make coverage` |

### Synthesis

Synthesis of the default build (`make synth`, ASAP7 slow corner, 1.876 ns
clock, `syn/constraints.sdc`) gives 1,185,537 cells, of which 283,763 are
registers, and 144 RAM macros. Its worst setup slack with ideal clocks and
before any repair is -525 ps, and synthesis estimates that the layout (wires,
clock tree, port buffers) meets the clock with 65 ps to spare. The run, with
four threads, took 18 minutes and 8.9 GB of memory. It was made after the side
queue, the atomic engine's entries and the lookup table's resets had changed,
but before the atomic engine's completion queue moved into RAM, which takes
about 7,500 more registers out of each request path. The table compares it
by unit with the run before those changes, both sides or both request paths
together. Runs of nearly the same logic differ by 100 to 250 ps in these
slacks, because the worst paths are unbuffered fan-outs that placement
repairs.

| Unit | Registers before | Registers now | RAM macros before | RAM macros now | Worst slack now, ideal clocks |
|---|---|---|---|---|---|
| request paths (lock stage, tracker, atomic engine, rewriter) | 161,895 | 116,647 | 56 | 64 | -451 ps |
| ordering queues | 74,238 | 74,809 | 64 | 64 | -265 ps |
| translation | 34,756 | 35,236 | 0 | 0 | -112 ps |
| egress | 17,670 | 17,641 | 0 | 0 | -525 ps |
| local completers | 11,692 | 11,754 | 0 | 0 | -375 ps |
| ingress parsers | 9,814 | 9,818 | 0 | 0 | -99 ps |
| synchronization memory | 9,040 | 9,040 | 16 | 16 | -16 ps |
| error units | 4,476 | 4,474 | 0 | 0 | met |
| doorbell unit | 3,894 | 3,894 | 0 | 0 | -28 ps |
| register file | 448 | 444 | 0 | 0 | met |

The worst path of the run lies inside the egress, from its credit take into
the second packed TLP. Paths that cross units still fail in the whole design:
from the egress into the local completer (-375 ps), the request path
(-298 ps) and the ordering queue (-261 ps), from translation into the ordering
queue (-159 ps), from the register file into translation (-112 ps), and from
the request path and the ordering queue into the egress (-61 and -47 ps).

### Layout

`make pnr` lays out each unit alone with the stock OpenROAD flow on ASAP7
(`syn/README.rst`), with the port delays of `syn/constraints.sdc` on every
port, and proves each routed netlist equal to its RTL. Every unit is laid out
at the default build, except the request path, which is laid out with 32 tags
and 8 lock entries at 40% utilization, because at 55% it stopped in global
routing with congestion. No unit of the table has a router DRC or antenna
violation, an open net, or a slew or capacitance violation.

In the layout the port delays now count from the clock's arrival at one of
the unit's registers at each corner. Before, they referred to a virtual clock
with one latency for both corners, which took the BC tree's latency and made
every input miss hold at the WC corner. The ordering queue, the request path
and the synchronization memory, which missed hold that way, were laid out
again with the new constraints (`make pnr-unit PNR_TOP=<unit>`). The other
seven units were not run again, so their figures are from the old
constraints.

| Unit | Worst setup slack | Worst hold slack | Routed netlist equal to RTL |
|---|---|---|---|
| ingress parser | +717 ps | +12 ps | proved |
| translation | +295 ps | +10 ps | proved |
| ordering queue | +209 ps | +9 ps | proved |
| egress | +34 ps | +13 ps | proved |
| request path, 32 tags, 8 lock entries | +370 ps | +11 ps | undecided after 3,840 s |
| local completer | +307 ps | +9 ps | proved |
| synchronization memory | +228 ps | +10 ps | proved |
| error unit | +750 ps | +13 ps | proved |
| doorbell unit | +367 ps | +15 ps | proved |
| register file | +307 ps | +12 ps | proved |

### Verification

`make mutants` runs the 42 rows of `dv/mutants/table.tsv`: 39 are killed by
their tests, m04 is proved equivalent by eqy, and m34 and m56 are waived
because the reset value that each drops is never read. Three rows (m14, m50,
m51) left the table because the retiming of the ordering queue and the
synchronization memory removed their lines.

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
and timeout aborts waited for their logs), which are fixed. The protocol
model passed all 24 of its runs (`make model`, 18 minutes on one thread
under load) after the synchronization memory's full writes began to wait
behind any read-modify-write.

`make test` passed 696 test cases in the last `.ci/run`, with
`test_atomics_link_bounce`, listed in `dv/known_failures.txt`, failing on the
reference model fault given there. `make lint` and `make elab` are clean.
`make formal` passed all 13 proofs in that run, the longest (the lock stage
at depth 13) in 657 s of its 1,200 s limit on a loaded machine. Outside CI,
`test_random_long` was also run at ten further seeds (see Known issues). The
top-level tests ran on the simulator of `tools/` only for the modules of
`SIM_TESTS` in this release.

## Known issues

Each line gives the issue and its reason.

- The design misses 533 MHz in synthesis: -525 ps worst slack with ideal
  clocks before repair (`make synth`), though the layout estimate meets the
  clock by 65 ps. Paths that cross units miss by up to 375 ps in that run
  (Synthesis above), so the rule that every signal between units leaves or
  enters a flop is not met yet. By unit synthesis (`make synth
  SYNTH_TOP=...`) the ordering queue misses by 381 ps (runs of nearly the same
  logic ranged from 174 to 561 ps), the request path by 284 ps (the timeout
  log's pending count, then the splitter's loading of a new request at 246 ps
  and the atomic engine's ALU result at 187 ps), the egress by 65 ps on paths
  from the read pointers of its head queues, and the synchronization memory
  by 137 ps in its ALU add, though its layout estimate meets the clock by
  5 ps. Four attempts were made on the ordering queue and the egress, three on
  the splitter and the memory (16-bit carry-select blocks in the add gave
  -157 ps and were dropped), and two on the other units. The 32-bit add of the
  atomic ALU alone takes about a stage at this clock, so it has to be split
  over two cycles to close those paths. Every unit laid out meets setup after
  the layout's repair (`make pnr`), but the whole design has not been laid
  out.
- The layouts of seven units (all but the ordering queue, the request path
  and the synchronization memory) were not run again after the port delays
  moved from the virtual clock to a register's clock arrival, so their
  figures are from the old constraints. Every layout in the table was made
  before the last RTL changes of the egress, the local completer, the
  ordering queue, the request path, translation and the error unit, so those
  figures are of older RTL.
- The equivalence proof of the request path's routed netlist (32 tags, 8 lock
  entries) ended undecided again, after 3,840 s of a 4,200 s budget with four
  threads, so that layout is not proved equal to its RTL. The checker found
  no partner for 4,262 registers of the routed netlist and suggests naming
  the reset in the job, which has not been tried. `make pnr` now gives this
  proof 7,200 s.
- The synthesized netlist of the top level is simulated only at the small end
  of every parameter range, with cell models written from the libraries'
  functions and without delays (`make netlist-test`, `make netlist-reset-x`),
  because the default build's netlist needs more memory in the simulator
  than this machine can spare. At gate level only a smoke test, native
  FetchAdds from both hosts and the reset from X have run.
- The design is large: 1,185,537 cells and 283,763 registers in synthesis,
  116,647 of them in the request paths. The parked
  requests of the side queue, the atomic engine's request fields, old values
  and completion queue, and the requester fields of the tracker's records are
  in RAM.
- `test_random_long` passes at its own seed. Outside CI it also passes at
  seeds 3, 6, 8 and 9 on the RTL as it now stands, and passed at seeds 2, 4,
  5, 7 and 11 with the egress fix before the rest of this work was merged.
  It fails at seed 10, where the reference model gives the read and the
  write of an emulated atomic to an earlier atomic of the same line and size
  that the bridge had refused with Completer Abort while the far side was
  still in its down state. The bridge's outcome matches the interface
  specification, and `test_atomics_link_bounce` reproduces the model fault
  (`dv/known_failures.txt`). The model must keep both atomics as possible
  owners of the read until the write data or a completion settles it.
- The tracker's proofs are bounded. With the full environment they stop at
  depth 10 (safety) and 12 (time), short of the first end of a read cut into
  pieces in step 13. Only the runs cut down to two requests reach it, at
  depth 14. That every request gets at least one end is not proved, only that
  an expired one is never stalled for more than 3 cycles in a row.
- The lock-stage proofs are bounded, at depth 13 with up to 15 requests and
  at depth 14 with 3.
- A timeout abort waits for its log only once 65,535 timeout logs of one
  source are pending (stated in the interface specification).
- The local completer reports its flush after a link drop three cycles after
  the egress owes it no rows, which counts on the egress holding at most two
  local completion headers, so a deeper head queue in the egress needs a longer
  wait there.
- A write to `ERR_STATUS`, `ERR_FIRST` or `ERR_COUNT` takes effect when it
  leaves the local posted FIFO, so an error of a TLP that arrived just behind
  the write can be logged first and then cleared by it (stated in the
  interface specification).
- cocotbext-pcie's root complex cannot send an AtomicOp to the bridge, so the
  tests send AtomicOps as raw TLPs through the controller model.
- Two mutant rows (m34, m56) are waived, the most allowed. Each drops the
  reset of a data register whose reset value is never read, and the
  equivalence checker cannot decide them.
- The 64 ms end of the completion timeout is tested at its real cycle count
  only outside CI (`make -C dv/unit/np_track timeout64`, over ten minutes).
- Aborts after forwarded data, after a timeout or after a UR or CA from the
  far host use the single completion path, at one per cycle.
- A read longer than the split limit is cut at 128-byte boundaries, so it may
  take one tag more than cutting from its start.
- The atomic engine's completion queue serves a push before a read of its next
  head, so a steady run of pushes delays the head by up to one cycle per push.
  A timed-out head can therefore be answered up to about 64 cycles late at 64
  lock entries, which no test measures.
- The lookup table stays in flops (its fields now without reset), not behind
  the RAM wrapper: two entry writes can arrive in every beat, and one-port
  copies of the table cannot take them and still serve both lanes' lookups
  in arrival order (unit description Translation, section Lookup storage).
- The simulator of `tools/` runs six of the top-level test modules in CI,
  because the whole top-level suite takes over ten minutes there, most of it
  in `test_targets`. `make -C dv sim-test` runs all of them.
- Only a subset of the top-level tests runs at the ends of the parameter
  ranges (`ENDS_TESTS` in `dv/Makefile`), and the unit testbenches cover the
  tag, window, lock and memory ends of their own units.
