Lock stage
==========

Each request path has one lock stage (``edy_lock``) between the crossing
non-posted queue and the issue stage (the tracker for reads and native
atomics, the atomic engine for emulated ones). It keeps the lock table of
``N_LOCK`` entries, one 64-byte line of far memory each, and the
side queue of 32 parked requests. Its job is that requests of one line leave
in arrival order and that at most one atomic per line is in flight, while
requests to other lines go past the parked ones.

A request is an atomic when its kind is FetchAdd, Swap or CAS, and everything
else the queue carries counts as a read here. Its line is the translated
address with bits 5 to 0 cleared (``hdr.addr[63:LINE_LSB]``).

The stage is built of four parts:

* the input ring (``edy_lock_in``), four entries in which a request stays
  from its arrival until it leaves the decision stage,
* the decision stage, which parks, grants or passes one request per cycle,
* the side queue with its exit stage (``edy_lock_park``),
* a two-entry output buffer (``edy_lock_buf``) toward the issue stage, whose
  head drives the outputs from flops.

Normal operation
----------------

A request that meets nothing of its line goes through in three cycles: it is
the head of the input ring in the cycle after it was taken, it is in the
decision stage in the next, and it is at the output in the cycle after that.
One request per cycle passes when nothing parks.

While a request is the head of the ring, its line is compared with every
valid lock entry and every parked request at once. The two match vectors
(``N_LOCK`` and 32 bits) are registered with the request as it moves into
the decision stage, so the decision reads only flops. The vectors are kept
exact while the tables change under them:

* a release clears the entry's bit at the end of its cycle,
* the request that leaves the decision stage in the cycle the head moves in
  adds its new lock entry or side-queue slot to the vectors of the head when
  the two share a line. Each ring entry records at its push whether its line
  is that of the entry pushed before it, so this needs no compare in the
  cycle itself,
* a parked request that leaves while a request waits in the decision stage
  has its slot bit cleared and, if it took a lock entry, the request gets
  that entry's bit instead. Whether the lines match is read from the slot
  bit itself, so no compare is needed.

The decision stage then does the first of these that applies.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - the far side is down, or the age is ``AGE_EXPIRED``
     - leaves with ``locked`` = 0, whatever its line
   * - a lock entry or a parked request of its line exists
     - parks, when the side queue has a free slot
   * - an atomic
     - takes a lock entry and leaves with ``locked`` = 1 and ``lock_idx``
   * - otherwise
     - leaves with ``locked`` = 0

A request that cannot do what the table says waits in the decision stage,
and the input ring behind it fills. ``lck_oq_np_ready`` is a flop output,
registered from the number of ring entries that will be in use in the next
cycle, and it is low when three entries are in use, so a full side queue or a
full lock table for an atomic of a free line holds only the crossing queue
head. Parked requests never pass through the decision stage, so nothing that
waits there can stop them.

Lock entries
------------

The entry for the next grant is picked a cycle ahead and kept in a one-hot
register, and the other free entries are kept in a register of their own. A
grant moves the pick to the lowest of those, so the choice of the next entry
never reads the pick register, whose bits each enable 58 line flops. When
the table is full, an entry released in cycle ``t`` is picked at the end of
``t + 1`` and can be granted from ``t + 2``, one cycle later than a released
entry in a table with room. The
picked entry is free, so its line register is written in every cycle and a
grant only sets the valid bit. ``rel_lck_valid[k]`` frees entry
``rel_lck_idx[k]`` at the end of its cycle. Both ports may release in one
cycle, but never the same entry, and only an entry that is held.

Side queue
----------

A parking request takes the lowest free slot. With it we store:

* a wait mask, the slots of its line that were parked or parking when it
  parked, which are all older than it,
* the lock entry that held its line, if any, as a blocked flag and an index.

A slot whose mask has emptied and that is not blocked is the oldest request
of an unlocked line. It may leave when it is a read, or when it is an atomic
and a lock entry is left for it. A release clears the blocked flag of every
slot that waits on that entry at the end of the next cycle, to keep the
release inputs off the 32 slot compares. The entry cannot be granted again
before then, because a grant comes at least two cycles after the release. When a slot leaves, its bit is cleared from
every mask. If it took a lock entry, every slot that was waiting on it becomes
blocked by that entry, so the next atomic of the line waits for it.

For example, atomic A0 holds line L in entry 5 while atomic A1 and read R2
of L park. A1 parks blocked by entry 5 with an empty mask, and R2 parks
blocked by entry 5 with A1's slot in its mask. When entry 5 is released, A1
may leave. It takes entry 2, say, and R2 is then blocked by entry 2 with an
empty mask, so it leaves after A1's release.

Each cycle the oldest slot that may leave is picked through a 32 by 32 age
matrix. Whether a slot may leave, as a read and as an atomic with an entry,
is registered from the state the slot will have in the next cycle, because
the pick addresses the side queue's RAM (see below) and has to start at
flops. The pick is registered in the exit stage, which sends the slot's
request to the output buffer in the next cycle, writes its lock entry if it is
an atomic, and frees the slot. A new pick is made in the cycle the exit stage
sends, so parked requests leave at one per cycle. The exit stage has priority
over the decision stage for the output, so parked requests leave ahead of
new ones. A request may still leave the decision stage in the cycle a parked
request of another line is picked, and the pick then counts that grant when
it asks for an entry.

Parked requests in RAM
~~~~~~~~~~~~~~~~~~~~~~

A parked request is only read back once, when it leaves, so most of it sits
in a one-port RAM behind ``edy_ram_sp``, one word per slot. Only what is
compared or updated at every slot in every cycle stays in flops.

.. list-table::
   :header-rows: 1

   * - Field
     - Kept in
     - Why
   * - line (``hdr.addr[63:6]``)
     - flops, 58 bits per slot
     - compared with the head of the input ring in every cycle, and written
       into the lock table by an exit-stage grant
   * - age, valid, atomic, wait mask, blocked flag and entry, orphan flag, age matrix
     - flops
     - counted, cleared or compared at every slot in every cycle
   * - rest of the header, the lower address bits, kind, destination, window,
       lookup fields and the 256-bit operand
     - RAM, 380 bits by 32 words
     - read once, by the exit stage

The side queue thus takes 12,160 bits out of flops in each lock stage. The
RAM is larger than 4,096 bits, so the wrapper builds it from macros at every
entry count.

A park writes the word of its slot. In every other cycle in which the exit
stage will hold a request, the RAM reads that request's slot, which is the
new pick or the slot the exit stage keeps while the output buffer is full.
The exit stage may send only in a cycle after such a read (``exit_ready``),
because read data of the RAM is valid for one cycle only. The decision
stage parks only while the exit stage is empty, so a park and a read meet
only when a park and a new pick fall in the same cycle. The park is written
and the pick is read in the next cycle, and that parked request leaves a
cycle later than it would have. Nothing else changes, because the exit
stage already waits whenever the output buffer is full.

Every grant is checked against the entries left. A parked atomic is picked
only when an entry is left after any grant of the decision stage or the exit
stage in that cycle. While a parked atomic of an unlocked line waits for an
entry, the decision stage grants nothing. The flag that says so is
registered from the state the slots will have in the next cycle, so it is up
in the first cycle in which the atomic may leave, and an atomic that arrived
later cannot take the entry first. Reads and parks go on.

Rules of the protocol model
---------------------------

The rules P1 to P4 of the protocol model (Rules for the RTL) hold as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Rule
     - How the stage meets it
   * - P1
     - The vectors of the head take the entry granted in the cycle it moves
       into the decision stage, and the vectors in the decision stage take
       the entry of an exit-stage grant of the same line, so two atomics of
       one line in consecutive cycles see each other.
   * - P2
     - A request parks when its side-queue vector is not empty, including the
       slot of a request parking in the cycle it moves in and a slot that has
       been picked but not yet sent.
   * - P3
     - A slot leaves only with an empty wait mask and no blocking entry. The
       followers of a picked atomic keep its slot in their masks until the
       exit stage writes its entry, and are then blocked by that entry.
   * - P4
     - Parked requests leave through the exit stage, never through the
       decision stage, and a parked atomic is picked only with an entry
       left. The decision stage may wait, but nothing it waits for needs it
       to move.

Ages, expiry and the far side
-----------------------------

Each entry of the input ring, the side queue and the output buffer counts
``trk_lck_age_tick`` up to ``AGE_EXPIRED``, and the count leaves with the
request in its ``age`` field. A parked request whose age reaches
``AGE_EXPIRED`` may leave at once without a lock and without waiting for its
line. Its slot is cleared from the masks of the others like any slot that
leaves, so the others keep their order and their blocking entries. An
expired request in the decision stage passes without a lock. The tracker
answers both with Completer Abort.

``err_lck_far_down`` is registered on entry. While it is high, any parked
request may leave without waiting and without a lock, and the decision stage
passes every request without a lock. The exit stage sends one request per
cycle, so a full side queue is empty about 35 cycles after the far side
goes down. ``lck_flush_done`` comes from a flop and is high in the cycle
after one in which the input ring, the side queue, the exit stage and the
output buffer were all empty and no request was taken.

The far side's down state ends only when ``lck_flush_done`` is high together
with the flush flags of the tracker and the atomic engine. Every request that
is inside the stage when the far side goes down, or reaches it during the down
state, has therefore left before the far side can return, and the tracker or
the atomic engine ends it with Completer Abort. A request stops counting
toward ``lck_flush_done`` once the issue stage has taken it, so the issue
stage must count it in its own flag from the next cycle on. An atomic that the
exit stage picked with an entry in the cycle before ``err_lck_far_down`` rose
still leaves with ``locked`` = 1 and is ended downstream like the others.

Requester link down
-------------------

When the requester's link drops, the requests it had sent must never be
answered, even after the link is back and the host has sent new requests
that pass the old ones in the side queue. We mark each old request as an
orphan and carry the mark to the issue stage in ``lck_trk_np.orphan``. A
request is an orphan when it entered the crossing queue in or before the
last cycle in which ``err_lck_req_down`` was high.

The crossing queue keeps its requests in RAM and in order, so there we only
count. ``oq_lck_np_enq`` flags each request that enters the queue, and the
stage counts the requests between their entry and the input ring. In every
cycle with ``err_lck_req_down`` high the orphan count is set to the number of
requests in the queue, and the next that many requests taken from the queue
are orphans. The queue never holds more than ``NPH_ADV`` (64) requests,
because each one keeps its header credit until it leaves, so both counts are
7 bits wide.

Inside the stage every entry of the input ring, every side-queue slot and
both entries of the output buffer have an orphan flop with reset. The mark
moves with its request from one place to the next, and every one of these
flops is set in each cycle with ``err_lck_req_down`` high. The mark is
therefore right whatever order the requests leave in. It reaches the output
from a flop, so it lags the down input by a cycle, and the tracker and the
atomic engine OR in ``err_trk_req_down`` of the same cycle.

For example, atomic A0 of host A holds line L while atomic A1 and read R2 of
L are parked and read R3 of another line waits in the crossing queue. Link A
drops for three cycles. A1, R2 and R3 are marked, and R3 leaves as an orphan.
After the link returns host A sends read R4 to a third line, and R4 passes A1
and R2 and leaves unmarked. A1 and R2 leave marked once A0 is released.

Reset clears the lock table, the side queue, the orphan counts and the
control state of the input ring and the output buffer. Payloads and ages are
written before any use and are not reset.
``lck_oq_np_ready`` is low in reset and in the first cycle after it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``oq_lck_np_valid``, ``oq_lck_np``, ``lck_oq_np_ready``
     - in, in, out
     - Head of the crossing non-posted queue, ``np_req_t``.
   * - ``oq_lck_np_enq[1:0]``
     - in
     - Requests entering the crossing non-posted queue in this cycle, lane 0
       first. A request enters at least a cycle before it is at the head.
   * - ``lck_trk_np_valid``, ``lck_trk_np``, ``trk_lck_np_ready``
     - out, out, in
     - Request toward the issue stage, ``lck_req_t``. The request is held
       until taken. Meanwhile its ``age`` field may count up and its
       ``orphan`` flag may rise.
   * - ``rel_lck_valid[1:0]``, ``rel_lck_idx[1:0]``
     - in
     - Lock releases: port 0 from the tracker, port 1 from the atomic engine.
   * - ``trk_lck_age_tick``
     - in
     - Completion-timeout age tick, one eighth of the period.
   * - ``err_lck_far_down``
     - in
     - The far side of this path is in its down state.
   * - ``err_lck_req_down``
     - in
     - The requester side of this path is in its down state.
   * - ``lck_flush_done``
     - out
     - No request is inside the stage.

Verification
------------

A request is called live below when it leaves with an age under
``AGE_EXPIRED`` and the far side was not down at any time while it was
inside. The bound checker ``edy_lock_chk`` asserts that:

* no two valid entries hold one line, a release names a held entry, and the
  two ports never release the same one,
* the pick and spare registers and the slot count agree with the tables,
* a live request that leaves is the oldest of its line inside, tracked by
  requester ID and tag, which the bridge takes as unique among the requests
  inside,
* a request parks at most once, and a parked atomic never leaves without an
  entry,
* the output is held until taken, and ready is low in the first cycle after
  reset and while the ring is full, and high in every other cycle
  (``a_ready_registered``),
* the request that the exit stage sends is the one that parked in its slot,
  field by field except the age, against a copy the checker keeps per slot,
  and the exit stage sends only after the read of its slot,
* the registered answers of which slots may leave equal those of the slots'
  current wait masks, blocked flags, kinds and expiry,
* a request leaves marked as an orphan exactly when it entered the crossing
  queue in or before a cycle with the requester down, or was inside the stage
  in such a cycle. The checker numbers the requests as they enter the queue
  and as they are taken, and matches the two, so it needs no copy of the
  queue.

The testbench in ``dv/unit/lock`` runs at 8, 32 and 64 entries. Its model
(``lock_model.py``) checks every request that leaves. The request must have
entered and not left before, and carry its fields unchanged and the age that
its ticks give it. It may hold a lock only if it is an atomic, and then only
on an entry and a line that nobody holds, and never if it arrived expired or
the far side was down for its whole stay. A live atomic must hold a lock. A
live request must leave after every older request of its line and after the
release of every atomic of its line that left before it. The orphan flag of a
request must be set exactly when the requester was down in a cycle from the
one in which it entered the crossing queue to the one before it left. A
downstream model holds each granted entry for a random time and releases it
on a random port. The testbench enters each request into its crossing queue
in the cycle it first offers it, or in the two requester-down tests some
cycles ahead, up to two per cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Stimulus
   * - ``test_no_park_throughput``
     - 400 reads and atomics to distinct lines, checked for one request per
       cycle on both sides
   * - ``test_random_mix``
     - atomics and reads on four hot lines and unrelated lines, random
       backpressure, hold times up to four times the table size, age ticks
   * - ``test_random_down_and_expiry``
     - random traffic with short down periods of the far side and frequent
       age ticks, so requests expire and drain in every part of the stage
   * - ``test_unrelated_pass``
     - requests to other lines pass requests parked behind a held atomic
   * - ``test_full_table_holds_head``
     - every entry held: an atomic of a free line holds the head and the
       reads behind it, an atomic of a held line still parks
   * - ``test_p1_back_to_back_atomics``
     - two atomics to one free line in consecutive cycles, with one and with
       three entries free
   * - ``test_p2_release_meets_new_atomic``
     - the release of A0 placed at each of nine cycles around the arrival of
       A3, with room in the table and with a full table, where a read A3
       meets the line free while A1 waits for an entry
   * - ``test_p3_parked_leave_in_order``
     - A1 and A2 parked behind A0, more requests of the line behind them
   * - ``test_p4_full_side_queue_drains``
     - the side queue full of one line and more of it at the head, then the
       release
   * - ``test_p4_exit_without_entry``
     - A2 parked behind A1, A1 released while atomics of two other lines
       compete for the two entries left, at six offsets
   * - ``test_parked_atomic_first``
     - every entry held, A1 parked behind A0 and atomics of other lines at the
       head: A1 takes the entry that A0 frees, at five offsets
   * - ``test_expiry_while_parked``
     - parked requests expire behind a held atomic
   * - ``test_park_beside_leave``
     - reads parked behind a held atomic are freed at four offsets while
       requests of another held line park, so a park and a pick fall in one
       cycle and the pick leaves a cycle late
   * - ``test_far_down_full_side_queue``
     - far side down with a full side queue, held entries and arriving traffic
   * - ``test_requester_down_orphans``
     - requester down for three cycles with requests of one line parked behind
       a held atomic and more in the crossing queue, then requests of other
       lines that pass the parked ones
   * - ``test_random_requester_down``
     - random traffic through a crossing queue filled ahead of the stage, with
       short down periods of the requester and of the far side and expiry
   * - ``test_reset_mid_traffic``
     - reset with parked requests and held entries, then a request in the
       first cycle after reset

The proofs of the lock stage (line ownership, one atomic per line, same-line
order, nothing lost or duplicated) are run by ``make formal`` and described,
with their sizes and depths, in the formal proofs document. ``make -C dv/unit/lock
sim-test`` runs the 32-entry tests on the simulator of the make include,
with the lock stage started from random values, and ``make test`` runs it
too.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Result
   * - unit tests at 8, 32 and 64 entries
     - 17 of 17 pass in each build
   * - far side down with 35 requests inside and 20 arriving, last one out
     - 60 cycles after ``err_lck_far_down`` rose
   * - synthesis of ``edy_lock`` alone, 32 entries, slow corner, worst slack with
       ideal clocks before repair (``make synth SYNTH_TOP=edy_lock``)
     - +94 ps (36,400 cells, 9,230 flops, side queue in two 64 by 256 macros),
       +1 ps by the layout estimate
   * - the same before the ready was registered
     - +6 ps (36,200 cells), +9 ps by the layout estimate
   * - the same with 64 entries (``SYNTH_PARAMS='N_LOCK=64'``), before the ready was
       registered, not run again
     - -43 ps (45,500 cells, 11,250 flops), +4 ps by the layout estimate
   * - the proofs of ``dv/unit/lock/formal`` (``lock.sby``, ``lock_reach.sby``,
       ``lock_cover.sby``) with the registered ready
     - all three pass

Runs of nearly the same logic differ by up to 300 ps before repair, mostly
through the high fan-out of a few flops. Before the side queue moved into RAM
the same flow gave +57 ps with 21,300 flops at 32 entries and -222 ps with
23,300 flops at 64. The worst path now ends at the address of the side
queue's RAM. At 64 entries it runs from the slot valid bits through the
choice of the lowest free slot, which a park writes, and registering that
choice from the next state of the valid bits would take it off the path.
