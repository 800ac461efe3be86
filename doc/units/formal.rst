Formal proofs
=============

Each of the bridge's four invariants has SymbiYosys proofs on a single unit at small sizes: one
atomic in flight per locked line (the lock stage), posted writes never blocked by other traffic
(the egress scheduler), no crossing TLP outside its window's translated range (translation), and
one completion per accepted non-posted request within the timeout (the tracker).
Each unit has a folder ``dv/unit/<unit>/formal`` with a wrapper that drives the unit from free
inputs under a few assumptions, a checker bound into the unit that holds the properties as
immediate assertions, and a ``.sby`` file whose first line says whether the proof is bounded and to
what depth. The same properties are written as concurrent SVA in the unit's bound checker in
``rtl/bind``, so every simulation of the unit checks them too.

``make formal`` runs every ``.sby`` file it finds in those folders, ``FORMAL_JOBS`` (3) at a time,
and prints one line per proof in name order once all have ended. It fails when a proof fails, is
undecided, runs past ``FORMAL_TIMEOUT`` (3600 s) or cannot start because a tool is missing. A
proof listed in ``dv/known_failures.txt`` as ``formal/<unit>/<name>`` is reported but does not
fail the target, as long as it fails with a counterexample. Logs and
counterexample traces go to ``build/formal/<unit>``.

Lock stage
----------

The wrapper instantiates ``edy_lock`` with ``N_LOCK = 8``, the smallest size the module accepts.
The side queue keeps its 32 slots, because its size is fixed in the package. Requests are drawn
from three lines (0, 1 and 2^57, so the line compare is exercised at both ends of the line
number) and any of the four kinds (read, FetchAdd, Swap, CAS). Their age is free up to expiry.
The age tick, the far-side-down input, the requester-down input and the tracker's ready are free
in every cycle. Requests enter the crossing queue ahead of the stage, up to two per cycle and at
least a cycle before they are offered, at free times. The tag of each request is its arrival
number, which lets the checker tell arrival order from the tag. Because the queue keeps its order,
the arrival number is also the request's place in the order of entry.

Releases come from a free environment with two rules. An entry may be released only while an
atomic that left the stage with it has not been released yet, or in the very cycle that atomic
leaves (the unit testbench does this too). The two release ports name different entries when
both are used.

The checker ``edy_lock_order_chk`` keeps the requests inside the stage by arrival number and the
atomics in flight by entry, and asserts:

.. list-table::
   :header-rows: 1

   * - property
     - SVA in ``edy_lock_chk``
   * - no two valid entries hold one line
     - ``a_line_locked_once``
   * - no grant goes to a line that a valid entry holds, including an entry released in that cycle
     - ``a_grant_line_free``
   * - an atomic leaves with an entry that is valid, holds its line and is not held by an atomic already in flight
     - ``a_locked_entry_line``
   * - no atomic leaves locked while another atomic on its line is in flight
     - ``a_one_atomic_per_line``
   * - every request that leaves was accepted and has not left before (nothing duplicated)
     - ``a_out_known``
   * - a request that leaves live (not expired, far side not down since it arrived) has no earlier request of its line still inside
     - ``a_same_line_order``
   * - when the stage reports itself empty, no accepted request is inside (nothing lost)
     - ``a_flush_nothing_inside``
   * - a request leaves marked as an orphan exactly when it entered the crossing queue in or before a cycle with the requester down, or was inside the stage in such a cycle
     - ``a_orphan_exact``

Expired requests and requests while the far side is down pass without a lock, as the
specification allows, so only the order property exempts them.

The proof (``lock``) is bounded at 13 cycles from reset. The stage takes requests from the third
cycle on, so up to 11 requests arrive. A second proof (``lock_reach``) lets only 3 requests enter
the crossing queue, the same wrapper with ``ARRIVALS = 3``, and goes to 14 cycles. A cover run
(``lock_cover``, 3 requests, cover mode, 16 cycles) shows that 3 requests are enough for the side
queue to work. A parked read leaves (first in cycle 8), a parked atomic leaves with a new lock
(cycle 9), a request that entered after the requester went down leaves while an orphan is still
parked (cycle 8), and the stage drains after both exits (cycle 13). The full proof therefore
reaches both exits of the side queue, and the cut-down one reaches one cycle past the first full
drain.

Each further cycle makes the full proof three to four times longer. At 14 cycles it finished at
its 900 s limit in a CI run, so it now stops at 13. With 4 requests the cut-down proof took 4
minutes at 14 cycles under load and with 3 requests 2 minutes, against about a quarter of an hour
estimated for 15 requests.
Both proofs run on abc's bmc3, which reached these depths sooner than smtbmc with yices or
bitwuzla. They are not inductive. An inductive form would need invariants that tie the side
queue's slots, the lock table and the checker's records of the requests inside together, and
those structures are being moved into RAM, so the proofs stay bounded for now.

Egress scheduler
----------------

The egress is too large to prove whole, so the wrapper takes ``edy_tx_sched`` with the split unit
in front of it and builds every source head from a free header. Heads stay in place until the
scheduler pops them, the two posted heads carry different sequence numbers, and each source keeps
to the shapes it really sends: crossing writes of any length, atomic-engine writes of one operand
inside one row, requests with at most 8 dwords of operand, rewritten completions of at most 128
dwords, local completions of any length, and no data in the UR and CA completions that the bridge makes. Row fronts, credits, stamps, the
packer's room, the far side going down and the max payload size are free (the size holds still).
The abort path is left idle in ``tx_sched`` and free in ``tx_sched_aborts`` (see below).

A posted head is ready when it could start in segment 0 if nothing were open, that is, in order,
with credit, with the rows of its first beat present and, for a write that must be split, shown
whole. While the far side is down nothing starts and the far queue flushes the head, so a head is
not ready then. The property counts the beats in which the packer has room, a posted head is ready,
no posted TLP is open and no posted TLP starts. Three kinds of beat are not counted, because the
design lets them go ahead of posted writes on purpose: a beat with an abort, a beat whose segment 0
goes to a data-less completion of the rewriter (it skips the turn), and a cycle in which an open
completion waits for its rows. The count restarts when a posted TLP starts or no posted head is
ready.

A ready posted head waits at most 65 counted beats. The proof is unbounded. With a limit of 64
the prover finds the worst case. A request takes a beat alone while the posted head is ready,
then a local completion of 1020 dwords starts in segment 0 and fills the next 64 beats. In the
66th beat the posted head starts. The bound follows the longest local completion, which is the
requester's Max_Payload_Size of up to 4096 bytes.

Both egress proofs run abc pdr twice side by side, with and without its anytime schedule, and
take the first answer. The anytime schedule gives the prover time slices, so its run length
depends on the load of the machine: ``tx_sched_aborts`` took 420 s in one run and passed the
3,600 s limit in another, while the same proof without the schedule took 330 s and ``tx_sched``
without it took 840 s against 229 s with it.

The SVA ``a_posted_not_blocked`` in ``edy_tx_arb_chk`` counts the same beats with the same bound.
The older ``a_posted_progress`` counts cycles of controller ready with a bound of 160 (the rest
of an open 4096-byte write, the 65 beats and the packer's four beats). It counts neither a write
that must be split before it has been received whole nor a cycle in which the open TLP waits for
rows of its source.

With aborts arriving, ``tx_sched_aborts`` proves the same bound of 65 beats, also unbounded.
Beside a lone abort, segment 1 goes to a TLP that ends there, with the posted class asked first.
A posted write too long for segment 1 cannot take it, so a request may start there instead. That
start leaves the class turn where it was, and the write still has the turn in the next beat. When
such a start passed the turn on, the prover found, at the earlier bound of 9 beats for
completions of at most 512 bytes, a write that waited 10 counted beats after one abort (a request
beside the abort, then a completion of about 500 bytes), and aborts arriving
whenever no TLP was open kept the posted class from its turn until they stopped.

Translation
-----------

The translation proof (``edy_xlate_range_chk``) runs ``edy_xlate`` with 2 windows, 16 lookup
segments and a 1 MiB BAR2 and checks that no crossing TLP leaves with its first or last dword
outside the translated range of the window or segment it hit. The slots from the parser are free,
except that a good header has an extent of 1 to 1024 dwords, and so are the register writes and
the far side's state.

The proof is unbounded, by k-induction of depth 7 with smtbmc and bitwuzla. Induction needs one
more property, which the checker asserts as well: in both copies of the window state that the
lanes compare with (the registers, and the registers with lane 0's write applied), a window of
legal size has its page mask equal to its size, and the size lies between 2^12 bytes and half of
BAR2. The mask decides whether a TLP hits the window and the size decides how many address bits
the translation keeps, so from a state with the two apart the induction step lets a TLP reach past
its window. The base case covers 7 cycles rather than the 4 that induction needs, so that the
mask fault below still fails with a counterexample in the base case and not only in the induction
step.

A second run (``xlate_cover``, same checker, cover mode, 8 cycles) shows that the assumptions leave
the interesting traffic in. Crossing TLPs leave through a window and through a lookup segment,
each also with more than one dword and its last dword the last of the range, in steps 5 and 6.

The checker reads the lanes' copies of the window state and lookup entry
(``state_lane_win_s1``, ``state_lane_lut_s1``) and, of the window state, its size, page mask and
size check (``size_log2``, ``size_mask``, ``size_ok``).

Non-posted tracker
------------------

The tracker proofs check, at the tracker's own outputs, that every request it accepts gets
exactly one end toward its requester, and how soon. A request enters from the lock stage or as a
read of the atomic engine. Its end is one of three things the rewriter takes from the tracker:
the command that finishes it (a status end, the forwarded piece that carries the rest of the
read's bytes or its tail abort, or the data of an engine read), or an abort on the abort path.
A drop command answers nothing, so it counts as an end for no request.

The wrapper ``edy_np_track_formal`` instantiates ``edy_np_track`` with 32 tags, 2 windows and 8
lock entries, the smallest sizes, and a quarantine of 2^4 cycles instead of 2^27, so that a
quarantined tag comes back inside the proof. Each request carries its arrival number as its tag,
which tells apart up to 15 requests from the lock stage and 15 engine reads. The environment is
free within the shapes that the units around the tracker produce:

* Reads from the lock stage have any length that does not cross 4 KiB and any byte enables the
  parser passes. Native AtomicOps have a legal operand size and natural alignment and hold lock
  entries 0 to 3. An atomic comes without its entry only when it has expired or the far side is
  down. The age at acceptance is free up to ``AGE_EXPIRED``.
* Engine reads are 1, 2 or 4 dwords on 16-byte addresses and hold lock entries 4 to 7. An entry
  is taken again only after the tracker has released it.
* Completions arrive on both lanes with free headers (tag, requester ID, status, length, byte
  count, lower address, poison) and a bad end, framed as the parser frames them. A lane 1
  completion ends in its beat with at most 5 dwords or goes on in lane 0, and lane 0 starts a
  completion only when none is open.
* The far egress ready, the far side going down, the read request size and the RCB are free. A
  down far side sends nothing and comes back only after the tracker has flushed.
* The requester side may go down and come back in any cycle after reset. Once it has been down,
  a request of either source may arrive marked as an orphan, as the requests do that entered the
  crossing queue before the drop.
* The rewriter is a model. It takes one command at a time, is busy after anything but a drop
  until a free input ends the piece, and then reports the rows of a forwarded piece as read.
  The abort path's ready is free.

The age tick of the design comes from a counter of 2^16 eighths of a microsecond, which no
bounded proof can reach. The ``.sby`` files cut it with yosys ``cutpoint`` on the timer's
``age_tick_next``, which loads both the tracker's own tick flop and the one that drives
``trk_oq_age_tick``, so the tick becomes a free input, one cycle later, and the wrapper sees the
tick that the tracker uses. The wrapper keeps ticks at least 5 cycles
apart (the design spaces them 66 cycles or more) and none in the reset cycle.

The checker ``edy_np_end_chk`` follows every request by its arrival number, with its age in
ticks counted from the age it was accepted with, as the tracker counts it. A request is an orphan
when it arrives marked as one, or when the requester side is down in the cycle it is accepted or
in any cycle while it is open. An orphan is owed nothing, so nothing may go toward its requester
any more, while the data of an orphaned engine read still goes to the engine and ends that read.
Defines select the safety properties, the stall property or the time bound, so each proof
asserts only its own.

.. list-table::
   :header-rows: 1

   * - property
     - SVA in ``edy_np_track_chk``
   * - a forwarded piece belongs to an accepted request that has not ended
     - ``a_trk_data_live``
   * - a status end only for an accepted request that has not ended
     - ``a_trk_end_once``
   * - an abort only for an accepted request that has not ended and is not an orphan
     - ``a_trk_abort_once``, ``a_abort_has_request``
   * - nothing but a drop or an engine read's data for an orphan, and nothing toward the
       requester while its side is down
     - ``a_final_has_request``, ``a_abort_has_request``
   * - a drop only after its request has ended, or for an orphan
     - ``a_trk_drop_after_end``
   * - no two ends of one request in one cycle
     - ``a_trk_ends_differ``
   * - a live request that has expired ends with no run of more than 3 stalled cycles
     - ``a_trk_end_in_time``
   * - a live request ends within a fixed number of cycles after the tick that expires it
       (8 and 16 in the proofs, 37 in the SVA)
     - ``a_trk_end_by_bound``

The SVA of the orphan rule sits at the rewriter's outputs in ``edy_np_track_chk``, where an
orphan's completion would fail to match an open request.

A stalled cycle is one in which the rewriter is ready for a command and the abort path for an
abort, yet the tracker offers neither, and no piece leaves toward the far egress and no timeout
log toward the error unit. Anything handed on ends a run of stalls. The worst run of 3 is the
service path's own latency. A piece that times out with a tick is marked in the next cycle, and
the service picker and look stage take two more before the command is offered. Counting runs
keeps the bound apart from how busy the rewriter is and from how much work lies ahead of the
request.

At real scale, suppose the rewriter and the abort path are ready together at least once in
every K cycles and W things are handed on ahead of the request after it expires. It then ends
within K (W + 1) (3 + 1) cycles of its expiry. The request expires at its ninth age tick after
the ordering queue accepted it, and ticks come every eighth of the period T, so it ends within
9T/8 + 4K (W + 1) cycles. For example, a lone request with the shortest timeout (533 cycles)
and a rewriter that is always ready ends within 604 cycles. The proof does not bound W. The
tracker bounds it by the other requests that expired no later (see At real scale below).

Full and cut-down runs
~~~~~~~~~~~~~~~~~~~~~~

Every cycle of depth makes a run with the full environment four to sixteen times longer, and
the first read in pieces to end with both of its completions does so in step 13. The full
environment stops at depth 10 for the safety properties and 12 for the time property. With the
requester side free to go down, the safety proof took 5 minutes 30 seconds at depth 11 on a
loaded machine, 4 minutes of it in the last step, which leaves too little headroom in CI. To
reach the end of a read in pieces, the same wrapper runs again with smaller sizes, set by its
parameters in the ``.sby`` file:

.. list-table::
   :header-rows: 1

   * - parameter
     - full runs
     - cut-down runs (``_reach``)
   * - requests from the lock stage (``LCK_MAX``)
     - 15
     - 2
   * - engine reads (``ATM_MAX``)
     - 15
     - none
   * - largest read request size (``READ_REQ_MAX``)
     - free up to 4096 bytes
     - 128 bytes, so pieces are 128 bytes at most
   * - longest read (``READ_DW_MAX``)
     - 1024 dwords
     - 64 dwords, so at most three pieces
   * - tag bits of a completion (``CPL_TAG_W``)
     - all, tags 0 to 33
     - 3, tags 0 to 7
   * - length bits of a completion (``CPL_LEN_W``)
     - all
     - 6, so 1 to 63 dwords, or 1024
   * - byte count bits of a completion (``CPL_COUNT_W``)
     - all
     - 9, so up to 511 bytes, or 4096

With two requests of at most three pieces the tracker never takes a tag above 5, because it
always takes the lowest free tag, so a completion on tag 6 or 7 stands for a completion on any
tag that is not in use. Everything else, the requester and far sides going down, both completion
lanes, the age tick and the rewriter, stays as free as in the full runs. The number of
requests is what makes the runs long. With two requests from the lock stage the safety proof
spends 52 seconds in the solver to reach depth 14. With an engine read as a third request the
solver time grew four times with each step and was at 25 seconds after step 10 already, on
course for more than half an hour at depth 14, while narrowing the completions or turning off
lane 1 or the far side's drop changed it little.

The cover runs show what each depth reaches. ``np_end_cover`` uses the full environment to the
safety proof's depth of 10 cycles, and ``np_end_reach_cover`` the cut-down one to 14 cycles. Every
cover of both runs is reached, in the step given below.

.. list-table::
   :header-rows: 1

   * - cover
     - full, step
     - cut-down, step
   * - an abort of a request that arrived expired
     - 3
     - 3
   * - an end after a run of stalls
     - 3
     - 3
   * - a status end, and a drop
     - 7
     - 7
   * - a drop of a request that the requester's drop caught while open
     - 7
     - 7
   * - two aborts in one cycle
     - 8
     - not run
   * - the end of a forwarded read, and of an engine read
     - 9
     - 9, reads only
   * - the data of an orphaned engine read
     - 9
     - not run
   * - the end of a read that forwarded data before
     - beyond the depth (12)
     - 12
   * - the end of a read in two pieces, both forwarded whole with their completions
     - beyond the depth (13)
     - 13
   * - a drop of a read's later piece after the requester's drop, once an earlier piece was
       forwarded whole
     - beyond the depth (13)
     - 13

Time bound
~~~~~~~~~~

The stall property does not bound the work handed on ahead of a request, so a third run
(``np_end_bound``) bounds the time itself. The checker keeps the age of every request in ticks,
starting from the age it was accepted with and counting ticks as the tracker does, and from the
cycle in which that age reaches ``AGE_EXPIRED`` it counts the cycles the request stays open. A
request that is still owed an end may stay open for at most 8 cycles after it expired
(``NP_END_DRAIN``). Orphans are exempt, as in the other properties.

For this run the wrapper holds its environment to three more rules:

* An age tick comes every 5 cycles, the first in one of the first 6 cycles. A request accepted
  with age ``a`` therefore expires at most (9 - ``a``) x 5 cycles after it was accepted, and the
  proof bounds its whole stay by (9 - ``a``) x 5 + 8 cycles, or 53 cycles for a request that
  arrives with age 0.
* The rewriter takes a command, and the abort path an abort, at least once in every 3 cycles.
  Every end of a request, an expired one included, waits for the rewriter or the abort path,
  so without such a rule nothing bounds the time.
* Reads have contiguous byte enables, as the PCIe rules and the interface specification ask for
  every read but one of one dword or a quadword-aligned one of two dwords (see below).

The run uses the cut-down sizes of the ``_reach`` runs with reads of at most 32 dwords. The
pieces are 128 bytes, and a read no longer than a piece goes whole, so every read is one piece
here and two reads make at most two pieces. A completion may still come in parts, since the
far side can end it on any RCB.

The proof is bounded at 22 cycles. With a bound of 7 cycles it fails in step 13, and with 8 it
holds through the last step, so the longest stay after expiry that the run can reach is 8 cycles.
It is first reached in step 13, 8 steps before the last step of the proof, and every request that
expires by step 12 is followed for its whole bound. In the worst case two requests expire with the
same tick, one of them an orphan whose requester went down in the cycle it arrived. The orphan's
piece has landed, so the service path takes it first and drops it, and the expired read's Completer
Abort follows. Each of the two commands waits 2 cycles for the rewriter, so the abort is taken 8
cycles after the expiry.

The cover run ``np_end_bound_cover`` (12 cycles, smtbmc with yices) reaches:

.. list-table::
   :header-rows: 1

   * - cover
     - step
   * - a request that arrived young ends with a Completer Abort after its expiry, far side up
     - 3
   * - the same on the service path, after its piece went to the far side
     - 7
   * - a read ends with its data, forwarded whole after it came back in two completions
     - 9

Reads of two pieces
~~~~~~~~~~~~~~~~~~~

A second time-bound run (``np_end_bound_split``) lets each of the two reads be up to 64 dwords
long, touching at most two 128-byte lines (``READ_SPAN_DW``), so a read is one or two pieces and
the two reads hold up to four tags. To reach the depth this needs, the run leaves out what cannot
add to the stay of a read in pieces. Native atomics are left out (``ATOMICS``), because an atomic
is always one piece. Completions come only on tags 0 to 3 (``CPL_TAG_W`` of 2) and only with the
bridge's requester ID (``CPL_FOREIGN``), because the others are just dropped and logged. The
checker follows 4 arrivals instead of 32 (``NP_END_ARRIVALS``). Everything else is as free as in
``np_end_bound``, including the far side going down and the requester side dropping.

The longest stay after expiry is 16 cycles. With a bound of 15 the run fails in step 25, and with
16 it holds through step 26, the last step of the proof at depth 27. In the worst case the first
read (42 dwords at 0x234) takes tags 0 and 1 and the second read (36 dwords at 0x70) tags 2 and 3.
The tick of step 8 expires the second read just as its second piece issues, so that piece ends at
once, while the first pieces of both reads have landed. The service path takes the lowest tag
first, so it hands on the first pieces of the first read and then of the second. The first
read's second piece ends when the far side goes down, and as the lower tag it goes ahead of the
expired read's Completer Abort. Each of the four commands waits 2 cycles for the rewriter, and the
abort is taken in step 25, 16 cycles after the expiry. Every request that expires by step 8 is
followed for its whole bound, the worst case included.

The stay in both runs is the work that the service path hands on ahead of the expired request:
its own earlier piece, which must go first, and any piece of another request on a lower tag
that is ready by then. With two requests that is at most three commands, which is why the stay
stops at 16, well inside the tracker's share of the specification's drain (37 cycles, see
below).

The cover run ``np_end_bound_split_cover`` (16 cycles, smtbmc with yices) reaches the three
covers of ``np_end_bound_cover`` in the same steps (3, 7 and 9) and one more in step 12, a read
of two pieces whose first piece was forwarded and whose rest ends with a Completer Abort after
its expiry, with the far side up.

The first run with reads of up to 64 dwords allowed any non-zero byte enables, and failed on a
read of 33 dwords at 0x1FC with First BE 0011b and Last BE 0001b. Its byte count is 129 (first
to last enabled byte), but its first piece, a single dword, is counted as a one-dword read of 2
bytes, so its two pieces carry 2 and 125 bytes. The forward of its last piece leaves 2 bytes owed,
and the read never ends toward its requester. The interface specification makes such a request
malformed (Classification and errors), and the parser now refuses it, so both time-bound runs
hand the tracker only the enables the parser passes. The safety runs still take any enables.

At real scale
~~~~~~~~~~~~~

The specification counts its 9T/8 + 64 cycles at the ports, from a read's last dword to the
first beat of its Completer Abort, so the tracker may only use what the units around it leave.
A read starts to age when it is pushed into the crossing queue, up to 8 cycles after its last
dword arrives, and a tick in those cycles is not counted. In the rewriter an end can wait for up
to 9 rows of the piece before it and for up to 4 engine completions (``ENGINE_END_RUN``), and it
leaves the TX port 5 cycles after the rewriter takes it. Counted from the cycle after the
expiring tick, that leaves the tracker 64 - 8 - 1 - 9 - 4 - 5 = 37 cycles. The bound checker
``edy_np_track_chk`` holds ``a_trk_end_by_bound`` with this ``DRAIN_MAX``, for requests of every
shape.

The latencies were read in ``test_timeout`` with a probe that only prints, bound into the top
level of a scratch build. The expiring tick came at most 6.75 cycles past 9T/8 after the read's
last dword, and the first beat of the Completer Abort left 5 cycles after the rewriter took the
end on the service path and 4 cycles on the abort path. All those reads were one piece, so the
9 rows of an earlier piece (one row per cycle for a 512-byte piece) come from the rewriter's
description, not from a run.

The split run found that the tracker did not keep an expired request within that share. A
timed-out piece was answered on the service path, whose picker took the lowest tag first, so
every piece on a lower tag that landed while the expired request waited went ahead of it. In a
read path unit run (32 tags, a 1 us timeout), 28 reads of 512 bytes whose last completions
arrived just before a two-piece read's expiring tick held that read's Completer Abort until 127
cycles after the tick. Ended pieces now have a picker of their own ahead of the landed ones, and
a landed read piece keeps ageing until the service picks it, so it ends at its expiry like any
other. The same case is now a test of the tracker's unit testbench, and ends within the share.
The worst cases and run times given in this description were measured before this change, and
the proofs pass on the changed tracker (``make formal``).

Requests that expire with one tick still end one per cycle (12 of them in ``test_timeout`` end
3 to 14 cycles after it), which the interface specification allows (Completion timeout). The
checker keeps the tick at which each request expired, and does not count a cycle in which a
request that expired at the same or an earlier tick ends. A request that expired at a later tick
gives no such credit, so a run of late ends cannot hide a request starved behind it. Each such
end counts from the tick on, also before the share has begun, because the specification grants
the n-th of the requests that expire together n cycles whenever they end.

The checker logs the cycle and the tick count of every entry into the crossing queue, which
starts a request's age at 0 and counts the ticks after the cycle it entered. A request that
reaches the tracker already expired gets the tick at which it expired in the queue, counting the
tick of the entry cycle in, which can only make that tick later. The share of a request whose age
agrees with the ticks since its entry starts at the later of its expiring tick and 9T/8 after the
entry, because the specification's window runs from the request's arrival and the tick can come
up to an eighth of the period earlier. Any other request (the unit testbench can hand over aged
requests) starts its share at its tick. For example, with ``N_TAG`` + 68 unanswered reads the
reads that find no tag expire in the queue a tick after the timed-out reads that hold tags, and
their aborts, which the egress sends ahead of other completions, hold those reads back for up to
40 cycles. The reads still end inside the specification's window (``test_tag_wait_timeouts`` at
the top level, ``test_timeouts_waiting_for_tags`` in the unit testbench).

What is proved of the invariant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker carries the invariant that every accepted non-posted request gets exactly one
completion within the timeout bound. The proofs establish the following parts of it, each only
for the steps within its depth, counted from reset.

* At most one end. No request gets a second end, an end before it was accepted, or data after
  its end, whatever the far side sends. This is proved for up to 15 requests from the lock stage
  and 15 engine reads in the first 10 cycles (``np_end``), and for two requests from the lock
  stage, reads of up to three 128-byte pieces, in the first 14 cycles (``np_end_reach``), which
  takes in the end of a read in two pieces with both completions and a requester drop before,
  during or after it.
* No end for an orphan. Once the requester side has gone down, its requests get no completion
  and no abort, even after the side comes back. The data of an orphaned engine read still goes
  to the engine. Same runs and depths as above.
* At least one end within the bound. Once a request has expired, the tracker never stalls for
  more than 3 cycles in a row before the request has ended (``np_end_time`` to 12 cycles with
  the full environment, ``np_end_time_reach`` to 14 cycles with the cut-down one). With a
  rewriter and an abort path that are never held back for more than 2 cycles in a row, ticks
  every 5 cycles and two reads of one piece each, a request ends at most 8 cycles after it
  expired (``np_end_bound`` to 22 cycles), so within (9 - ``a``) x 5 + 8 cycles of its
  acceptance with age ``a``. With reads of up to two pieces and no native atomic it ends at
  most 16 cycles after it expired (``np_end_bound_split`` to 27 cycles). At real scale no bound
  is proved (see At real scale above). The SVA
  ``a_trk_end_by_bound`` checks the tracker's share of 37 cycles, and
  ``a_completion_in_time`` 9T/8 + 51 cycles from the cycle a request entered the crossing queue
  to the rewriter's output (the 64 cycles at the ports, less the 8 a request can take to reach
  the queue and the 5 from the rewriter to the port), in every simulation. Both give a request
  one cycle for every request that expired at the same or an earlier tick and ended after it
  expired, whether the tracker or the atomic engine ended it, as the specification lets requests
  that expire together end one per cycle.

The time proof leaves everything around the tracker free. The far egress may hold requests
back for the whole proof, completions may arrive on both lanes in every beat, and an age tick
may fall in any cycle, including one that issues a piece. Earlier forms of the proof each held
one of these back, and each found a fault of the tracker that has since been mended:

* A piece issued in the cycle of an age tick took its age from before the tick and expired one
  tick late, so its Completer Abort came up to 10T/8 after acceptance.
* A request that expired in the input buffer, behind one whose pieces the far egress did not
  take, was answered only when the request ahead expired, up to a whole period later.
* The abort of an expired request waited until the timeout log of the one before it had left,
  and completions logged on both lanes in every beat kept that log out for as long as they went
  on.

The tracker takes its first request in cycle 1, so up to 9 requests arrive in the full safety
proof. None of the tracker's properties has been made inductive. abc pdr ran for 8 minutes on the
safety properties, cut down to two requests and an engine read, and proved none of them, and smtbmc
with yices needed longer per step than abc bmc3 on both environments, so all runs are bounded and
use bmc3. abc pdr also ran on the time bound's model for 16 minutes outside CI and stopped in frame
9 without a proof, and on the two-piece model for 25 minutes (about 10 minutes of its own time
under load), where it stopped in frame 11. Induction by hand would first need every open request
of the checker tied to where it sits in the tracker (input buffer, splitter, or tags whose record
in the RAM carries its tag), and then a measure of the work left ahead of it (its pieces, chain
links, service stages and the rewriter's ready gap) tied to the checker's count. That is more
than a few invariants in the wrapper, and it was not tried.

Results
-------

.. list-table::
   :header-rows: 1

   * - proof
     - unit and sizes
     - engine
     - depth
     - result
     - run time
   * - ``lock``, the eight lock properties
     - ``edy_lock``, 8 entries, 32 side-queue slots, three lines, up to 15 requests (11 arrive
       within the depth)
     - abc bmc3
     - 13 cycles
     - pass
     - 299 s
   * - ``lock_reach``, the same
     - as above, 3 requests
     - abc bmc3
     - 14 cycles
     - pass
     - 167 s
   * - ``lock_cover``, side-queue exits, a new request past an orphan, and drain reached
     - as above, 3 requests
     - smtbmc yices
     - 16 cycles
     - all four covers reached
     - 139 s
   * - ``tx_sched``, posted waits at most 65 beats
     - ``edy_tx_sched`` and ``edy_tx_split``, all five sources
     - abc pdr, two runs side by side
     - unbounded
     - pass
     - 1,008 s
   * - ``tx_sched_aborts``, the same with aborts
     - as above, abort path free
     - abc pdr, two runs side by side
     - unbounded
     - pass
     - 970 s
   * - ``xlate``, translated range
     - ``edy_xlate``, 2 windows, 16 segments
     - smtbmc bitwuzla
     - unbounded, k-induction of depth 7
     - pass
     - 40 s
   * - ``xlate_cover``, crossing TLPs through windows and segments
     - as above
     - smtbmc yices
     - 8 cycles
     - all four covers reached
     - 33 s
   * - ``np_end``, one end per request
     - ``edy_np_track``, 32 tags, 8 lock entries, full environment
     - abc bmc3
     - 10 cycles
     - pass
     - 169 s
   * - ``np_end_time``, stalls after expiry
     - as above
     - abc bmc3
     - 12 cycles
     - pass
     - 138 s
   * - ``np_end_cover``, every kind of end within the safety proof's depth
     - as above
     - smtbmc yices
     - 10 cycles
     - all nine covers reached
     - 168 s
   * - ``np_end_reach``, one end per request
     - as above, cut down to two requests and 128-byte pieces
     - abc bmc3
     - 14 cycles
     - pass
     - 217 s
   * - ``np_end_time_reach``, stalls after expiry
     - as above, cut down
     - abc bmc3
     - 14 cycles
     - pass
     - 128 s
   * - ``np_end_reach_cover``, the end of a read in two pieces and a requester drop
     - as above, cut down
     - smtbmc yices
     - 14 cycles
     - all nine covers reached
     - 347 s
   * - ``np_end_bound``, an expired request ends within 8 cycles
     - as above, cut down, reads of one piece, the three rules of the time bound
     - abc bmc3
     - 22 cycles
     - pass
     - 512 s
   * - ``np_end_bound_cover``, ends by timeout and the end of a read in two completions
     - as above
     - smtbmc yices
     - 12 cycles
     - all three covers reached
     - 122 s
   * - ``np_end_bound_split``, an expired request ends within 16 cycles
     - as above, reads of up to two pieces, no native atomic, completions on tags 0 to 3 with the
       bridge's requester ID
     - abc bmc3
     - 27 cycles
     - pass
     - 619 s
   * - ``np_end_bound_split_cover``, also a read of two pieces that ends by timeout after its
       first piece was forwarded
     - as above
     - smtbmc yices
     - 16 cycles
     - all four covers reached
     - 146 s

The run times are those of ``make formal FORMAL_JOBS=2`` on the shared 8-core machine, under a
load of about 20 from other jobs, and include yosys's preparation of each model. The whole target
took 18 minutes 6 seconds. The proofs add up to 35 minutes, so three at a time they take about
12 minutes under that load, and the longest proof uses 29% of its limit. On the quieter machine
of earlier runs the same egress proofs took 32 s, a fifth of these times.

The two time-bound runs were added later and timed with the tracker's eight proofs alone
(``make formal FORMAL_PROOFS="<the eight .sby files>" FORMAL_JOBS=3``), under a load of about
22. The other six tracker proofs passed again in that run, in 117 to 364 s, so the figures are
comparable with the rest of the table. The new proofs add about 11 minutes of proof time, and
``np_end_bound`` uses 43% of its limit.

The two runs with reads of two pieces came last and were timed one at a time
(``make formal FORMAL_PROOFS=<the .sby file> FORMAL_JOBS=1``) under a load of about 16.
``np_end_bound_split`` uses 52% of its limit, and its last step alone took about 4 minutes, so a
deeper run would not fit in CI.

Every proof was also made to fail. Each change below was made in a scratch copy of the
repository, and all but one made the proof fail with a counterexample.

.. list-table::
   :header-rows: 1

   * - proof
     - change
     - result
   * - ``lock``
     - ``dec_to_grant`` in ``edy_lock`` no longer checks ``dec_lock_hit``
     - fails in step 6, a grant on a locked line
   * - ``lock``
     - ``dec_to_park`` no longer checks ``dec_park_hit``, so a request can pass a parked one of its line
     - fails in step 8, same-line order
   * - ``lock``
     - ``out_push`` leaves out ``exit_leave``, so requests leaving the side queue vanish
     - fails in step 9, an empty stage with a request inside
   * - ``lock``
     - a popped entry of ``edy_lock_buf`` stays valid
     - fails in step 8, a request leaves twice and a second atomic on its line
   * - ``lock``
     - the release environment may release any entry
     - fails in step 7, an atomic leaves with an entry that is not valid
   * - ``lock``
     - the side queue picks the youngest eligible slot instead of the oldest
     - passes (see below)
   * - ``tx_sched``
     - limit of 64 beats instead of 65
     - fails in step 68, the worst case above
   * - ``tx_sched``
     - the class that started keeps the turn (``rr_class <= second_class``)
     - fails in step 93
   * - ``tx_sched_aborts``
     - limit of 8 beats instead of 9, with completions of at most 128 dwords (run before local
       completions of any length were allowed)
     - fails in step 12
   * - ``tx_sched_aborts``
     - a TLP that starts beside a lone abort moves the turn on like any other (run at the earlier
       bound, not rerun)
     - fails in step 17, the 10-beat wait above
   * - ``xlate``
     - the window mask in ``edy_xlate_lane`` one bit too wide (``<=`` for ``<``)
     - fails in the base case in step 6 (with a base case of 4 cycles, the induction step fails)
   * - ``np_end_reach``
     - the service picker no longer skips a tag held in a service stage (``!in_service[t]``)
     - fails in step 9, a second status end for one request
   * - ``np_end``
     - the abort stages no longer hide their tags from the pickers
     - fails in step 9, a second abort for one request
   * - ``np_end_reach``
     - the look stage no longer drops the rest of a chain after its end (``tag_head_discard_q``)
     - fails in step 12, a piece forwarded after its read has ended
   * - ``np_end_reach``
     - the look stage no longer turns an orphan's command into a drop (``tag_orphan_q`` left out)
     - fails in step 7, a command toward a requester that went down
   * - ``np_end_reach``
     - the abort lanes no longer drop an orphan's abort (``abt_drop`` without ``tag_orphan_q``)
     - fails in step 7, an abort for an orphan
   * - ``np_end_time``
     - the splitter no longer sees a request's own expiry (``split_expired`` only on far down)
     - fails in step 6
   * - ``np_end_time``
     - a piece takes the splitter's age without the tick of its issue cycle (``tag_age_q`` loaded
       from ``split_age``)
     - fails in step 8
   * - ``np_end_time``
     - an expired request in the input buffer waits for the splitter (``pass_valid`` held low)
     - fails in step 7
   * - ``np_end_time``
     - the splitter's abort waits until its previous timeout log has left (``split_log_ok`` only
       with no log pending)
     - fails in step 8
   * - ``np_end_bound``
     - a bound of 7 cycles instead of 8
     - fails in step 13, the worst case above
   * - ``np_end_bound``
     - reads of up to 64 dwords, any non-zero byte enables, a bound of 16 cycles and 26 steps
     - fails in step 25, the read with holes in its enables above
   * - ``np_end_bound_split``
     - a bound of 15 cycles instead of 16
     - fails in step 25, the worst case above

The side-queue change survives because order within a line does not depend on which eligible slot
goes first. A parked request waits on the slots of its line ahead of it, so it cannot become
eligible before them. The change only alters the order between lines, which no property here
constrains.

The change to the rest of a chain survived the earlier tracker proof, which stopped at 11 cycles,
because the first drop after an end comes in step 12. The cut-down run reaches it. The rows of
the lock stage, the egress, the abort stages and the time proof were run before this round of
changes, each at a depth no smaller than today's, and each fails in a step that today's depth
still checks. They were not run again.

The new assertions were run in simulation with the unit testbenches. The lock stage tests pass at
8, 32 and 64 entries on Verilator, and at 8 entries on the simulator of the make include with no
assertion reported. The egress tests pass on both simulators. The longest wait they produce is 8
counted beats (with the limit lowered to 7 the assertion fires 6 times, at 8 never), one short of
the 9-beat worst case that the prover found. The tracker's assertions passed in the read path
unit tests at 32, 256 and 512 tags on Verilator and at 256 tags on the simulator of the make
include (``make -C dv/unit/np_track sim-test``), the latter before ``a_trk_end_by_bound`` took
its share of the drain. With the stall limit lowered to 0, ``a_trk_end_in_time`` fires in
``test_timeout_short`` on both. With the share of 37 cycles and the exemption limited to ends of
the same or an earlier tick, ``a_trk_end_by_bound`` passes in the read path unit tests at 32, 256
and 512 tags on Verilator (``make -C dv/unit/np_track``, 12, 29 and 14 tests) and in the
top-level modules ``test_timeout`` (5 tests) and ``test_reads`` (14 tests) (``make -C dv test``). In ``test_timeout`` the longest stay after expiry of host A's
reads is 14 cycles, and in ``test_reads`` none of them times out. With its limit lowered to 2
cycles the assertion fired in ``test_timeout_short``, in a run made before the share and not
repeated. At the top level ``a_trk_end_in_time`` fired in ``test_dr4_timeout_from_acceptance``
and ``test_m4_late_completion_at_1us``, where a read was issued in the cycle of an age tick and
timed out a tick late, until a piece counted the tick of its issue cycle. Note that a cocotb test on
that simulator still passes when a concurrent assertion fails, so its log must be searched for
the failure.

What is not proved
------------------

* The tracker proofs stop at the tracker's outputs, so the rewriter's cut of a piece into
  completions is checked only by the unit and top-level tests. They run at 32 tags and never
  fill the tag table. With the full environment they reach about 9 requests in 10 cycles and
  stop short of the first end of a read cut into pieces. Only the cut-down runs, with two
  requests from the lock stage, no engine read and pieces of 128 bytes, reach that end.
* The time bound is proved only for two requests from the lock stage, no engine read, ticks
  every 5 cycles and a rewriter and abort path that never wait more than 2 cycles: 8 cycles after
  expiry to 22 cycles from reset with reads of one piece, and 16 cycles to 27 cycles with reads of
  up to two pieces and no native atomic. Neither run is inductive, so a longer run could still
  find a longer stay.
* At real scale no bound after expiry is proved. The simulations check the tracker's share of
  37 cycles, less the cycles that end requests that expired at the same or an earlier tick, only
  for the traffic they make.
* The time-bound runs take only contiguous byte enables, as the parser passes them. The safety
  runs take any.
* The lock stage is proved to 13 cycles with up to 11 requests and to 14 cycles with 3, at 8
  entries. Progress of parked requests is not proved.
* The egress proof covers the scheduler and split unit, not the head queues, credit unit and
  packer. It assumes rewritten completions no longer than 128 dwords, and counts beats offered to the
  packer, not cycles of controller ready.
