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

``make formal`` runs every ``.sby`` file it finds in those folders, one after the other, and fails
when a proof fails, is undecided, runs past ``FORMAL_TIMEOUT`` (900 s) or cannot start because a
tool is missing. A proof listed in ``dv/known_failures.txt`` as ``formal/<unit>/<name>`` is
reported but does not fail the target, as long as it fails with a counterexample. Logs and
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

The proof is bounded at 14 cycles from reset. The stage takes requests from the third cycle on,
so up to 12 requests arrive. That is enough for the side queue to work, and a second run
(``lock_cover``, same wrapper, cover mode, 16 cycles) shows it. A parked read leaves (first in
cycle 8), a parked atomic leaves with a new lock (cycle 9), and the stage drains after both (cycle
13), so the proof reaches one cycle past the first full drain. A request that entered after the
requester went down leaves while an orphan is still parked in cycle 8. Each further cycle makes the proof
about three times longer. The proof runs on abc's bmc3, which reached this depth sooner than
smtbmc with yices or bitwuzla.

Egress scheduler
----------------

The egress is too large to prove whole, so the wrapper takes ``edy_tx_sched`` with the split unit
in front of it and builds every source head from a free header. Heads stay in place until the
scheduler pops them, the two posted heads carry different sequence numbers, and each source keeps
to the shapes it really sends: crossing writes of any length, atomic-engine writes of one operand
inside one row, requests with at most 8 dwords of operand, completions of at most 128 dwords, and
no data in the UR and CA completions that the bridge makes. Row fronts, credits, stamps, the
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

A ready posted head waits at most 9 counted beats. The proof is unbounded. With a limit of 8 the
prover finds the worst case. A posted head becomes ready while an AtomicOp request started in
segment 1 spills into the next beat. In that beat the completion class has the turn for segment
1, and a 512-byte completion starts there and holds the 8 beats after it. In the tenth beat the
posted head starts.

The SVA ``a_posted_not_blocked`` in ``edy_tx_arb_chk`` counts the same beats with the same bound.
The older ``a_posted_progress`` (64 cycles of controller ready) stays as it was.

With aborts arriving, ``tx_sched_aborts`` proves the same bound of 9 beats, also unbounded.
Beside a lone abort, segment 1 goes to a TLP that ends there, with the posted class asked first.
A posted write too long for segment 1 cannot take it, so a request may start there instead. That
start leaves the class turn where it was, and the write still has the turn in the next beat. When
such a start passed the turn on, the prover found a write that waited 10 counted beats after one
abort (a request beside the abort, then a completion of about 500 bytes), and aborts arriving
whenever no TLP was open kept the posted class from its turn until they stopped.

Translation
-----------

The translation proof (``edy_xlate_range_chk``) is described with the unit. It runs
``edy_xlate`` with 2 windows, 16 lookup segments and a 1 MiB BAR2 and checks that no crossing TLP
leaves with its first or last dword outside the translated range of the window or segment it hit.
It is bounded at 10 cycles.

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
* The rewriter is a model. It takes one command at a time, is busy after anything but a drop
  until a free input ends the piece, and then reports the rows of a forwarded piece as read.
  The abort path's ready is free.

The requester side never goes down in the proof, so it has no orphans. The age tick of the
design comes from a counter of 2^16 eighths of a microsecond, which no bounded proof can reach.
The ``.sby`` files cut it with yosys ``cutpoint`` on ``trk_oq_age_tick``, so the tick becomes a
free input. The wrapper keeps ticks at least 5 cycles apart (the design spaces them 66 cycles or
more) and none in the reset cycle.

The checker ``edy_np_end_chk`` follows every request by its arrival number, with its age in
ticks counted from the age it was accepted with, as the tracker counts it. One define selects
the safety properties or the time property, so each proof asserts only its own.

.. list-table::
   :header-rows: 1

   * - property
     - SVA in ``edy_np_track_chk``
   * - a forwarded piece belongs to an accepted request that has not ended
     - ``a_trk_data_live``
   * - a status end only for an accepted request that has not ended
     - ``a_trk_end_once``
   * - an abort only for an accepted request that has not ended
     - ``a_trk_abort_once``
   * - a drop only after its request has ended
     - ``a_trk_drop_after_end``
   * - no two ends of one request in one cycle
     - ``a_trk_ends_differ``
   * - an expired request ends with no run of more than 3 stalled cycles
     - ``a_trk_end_in_time``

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
and a rewriter that is always ready ends within 604 cycles, inside the specification's
9T/8 + 64. The proof does not bound W.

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

The time proof is bounded at 12 cycles and the safety proof at 11. The tracker takes its first
request in cycle 1, so up to 11 requests arrive. A third run (``np_end_cover``, same wrapper, cover mode, 13 cycles)
reaches an abort of a request that arrived expired in step 3, a status end in step 8, the end of
a forwarded read and of an engine read in step 9, and a drop and the end of a read of several
pieces in step 12. The time proof therefore stops one cycle short of the first split read's
end, and the safety proof two. The safety proof takes about a minute at 11 cycles and between a
minute and a half and nine minutes at 12 cycles, depending on the load, which ran past the
900 s limit of ``make formal`` in CI, so CI proves it at 11. Each further cycle makes it about
five times longer. Runs of ``np_end`` at 12 and 13 cycles, outside CI, passed in 520 s and 8
minutes. abc pdr had not converged on the safety properties after five minutes, so they are
bounded as well.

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
     - ``edy_lock``, 8 entries, 32 side-queue slots, three lines
     - abc bmc3
     - 14 cycles
     - pass
     - 303 s
   * - ``lock_cover``, side-queue exits, a new request past an orphan, and drain reached
     - as above
     - smtbmc yices
     - 16 cycles
     - all four covers reached
     - 46 s
   * - ``tx_sched``, posted waits at most 9 beats
     - ``edy_tx_sched`` and ``edy_tx_split``, all five sources
     - abc pdr
     - unbounded
     - pass
     - 32 s
   * - ``tx_sched_aborts``, the same with aborts
     - as above, abort path free
     - abc pdr
     - unbounded
     - pass
     - 32 s
   * - ``xlate``, translated range
     - ``edy_xlate``, 2 windows, 16 segments
     - smtbmc bitwuzla
     - 10 cycles
     - pass
     - 8 s
   * - ``np_end``, one end per request
     - ``edy_np_track``, 32 tags, 8 lock entries
     - abc bmc3
     - 11 cycles
     - pass
     - 69 s
   * - ``np_end_time``, stalls after expiry
     - as above, far egress, completions and age tick free
     - abc bmc3
     - 12 cycles
     - pass
     - 46 s
   * - ``np_end_cover``, every kind of end reached
     - as above
     - smtbmc yices
     - 13 cycles
     - all eight covers reached
     - 58 s

Run times are wall-clock times on a machine shared with other jobs, of ``make formal`` or, for
the tracker, of each ``.sby`` file run alone while other proofs and builds ran beside it.

Every proof was also made to fail. Each change below was made in a scratch copy of the
repository, and all but two made the proof fail with a counterexample.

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
     - limit of 8 beats instead of 9
     - fails in step 13, the worst case above
   * - ``tx_sched``
     - the class that started keeps the turn (``rr_class <= second_class``)
     - fails in step 16
   * - ``tx_sched``
     - completions of up to 256 dwords allowed
     - fails in step 14
   * - ``tx_sched_aborts``
     - limit of 8 beats instead of 9
     - fails in step 12
   * - ``tx_sched_aborts``
     - a TLP that starts beside a lone abort moves the turn on like any other
     - fails in step 17, the 10-beat wait above
   * - ``xlate``
     - the window mask in ``edy_xlate_lane`` one bit too wide (``<=`` for ``<``)
     - fails in step 6
   * - ``np_end``
     - the service picker no longer skips a tag held in a service stage (``!in_service[t]``)
     - fails in step 10, a second status end for one request
   * - ``np_end``
     - the abort stages no longer hide their tags from the pickers
     - fails in step 9, a second abort for one request
   * - ``np_end``
     - the look stage no longer drops the rest of a chain after its end (``tag_head_discard_q``)
     - passes (see below)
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

The side-queue change survives because order within a line does not depend on which eligible slot
goes first. A parked request waits on the slots of its line ahead of it, so it cannot become
eligible before them. The change only alters the order between lines, which no property here
constrains.

The change to the rest of a chain survives because of the depth. The first drop after an end
comes in step 12, so the command that the change sends in its place would come after the
last step the proof checks.

The new assertions were run in simulation with the unit testbenches. The lock stage tests pass at
8, 32 and 64 entries on Verilator, and at 8 entries on the simulator of the make include with no
assertion reported. The egress tests pass on both simulators. The longest wait they produce is 8
counted beats (with the limit lowered to 7 the assertion fires 6 times, at 8 never), one short of
the 9-beat worst case that the prover found. The tracker's assertions pass in the read path unit
tests at 32, 256 and 512 tags on Verilator and at 256 tags on the simulator of the make include
(``make -C dv/unit/np_track sim-test``). With the stall limit lowered to 0, ``a_trk_end_in_time``
fires in ``test_timeout_short`` on both. At the top level it fired in
``test_dr4_timeout_from_acceptance`` and ``test_m4_late_completion_at_1us``, where a read was
issued in the cycle of an age tick and timed out a tick late, until a piece counted the tick of
its issue cycle. Note that a cocotb test on
that simulator still passes when a concurrent assertion fails, so its log must be searched for the
failure.

What is not proved
------------------

* The tracker proofs stop at the tracker's outputs, so the rewriter's cut of a piece into
  completions is checked only by the unit and top-level tests. They run at 32 tags with the
  requester side up, reach about 11 requests in 12 cycles, never fill the tag table, and stop
  one cycle short of the first end of a read cut into pieces. They
  bound the runs of stalled cycles after a request expires, not the work handed on ahead of it.
* The lock stage is proved to a depth of 14 cycles only, at 8 entries, so the side queue holds
  at most 12 requests in the proof. Progress of parked requests is not proved.
* The egress proof covers the scheduler and split unit, not the head queues, credit unit and
  packer. It assumes completions no longer than 128 dwords, and counts beats offered to the
  packer, not cycles of controller ready.
