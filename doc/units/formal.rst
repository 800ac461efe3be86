Formal proofs
=============

Three of the bridge's invariants are proved with SymbiYosys on single units at small sizes: one
atomic in flight per locked line (the lock stage), posted writes never blocked by other traffic
(the egress scheduler) and no crossing TLP outside its window's translated range (translation).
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

Run times are wall-clock times of ``make formal`` on a machine shared with other jobs.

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

The side-queue change survives because order within a line does not depend on which eligible slot
goes first. A parked request waits on the slots of its line ahead of it, so it cannot become
eligible before them. The change only alters the order between lines, which no property here
constrains.

The new assertions were run in simulation with the unit testbenches. The lock stage tests pass at
8, 32 and 64 entries on Verilator, and at 8 entries on the simulator of the make include with no
assertion reported. The egress tests pass on both simulators. The longest wait they produce is 8
counted beats (with the limit lowered to 7 the assertion fires 6 times, at 8 never), one short of
the 9-beat worst case that the prover found. Note that a cocotb test on
that simulator still passes when a concurrent assertion fails, so its log must be searched for the
failure.

What is not proved
------------------

* Every accepted non-posted request gets exactly one completion within the timeout bound. This
  belongs to the tracker, whose shortest timeout (1 us, 533 cycles) lies far beyond the depth of a
  bounded proof, and it has no proof. The unit and top-level tests check it.
* The lock stage is proved to a depth of 14 cycles only, at 8 entries, so the side queue holds
  at most 12 requests in the proof. Progress of parked requests is not proved.
* The egress proof covers the scheduler and split unit, not the head queues, credit unit and
  packer. It assumes completions no longer than 128 dwords, and counts beats offered to the
  packer, not cycles of controller ready.
