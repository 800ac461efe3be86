Atomic engine
=============

Each request path has one atomic engine (``edy_atomic``) inside ``edy_np_path``. It runs
the AtomicOps through a window that cannot go to the far host as AtomicOps, because the
window or lookup entry is marked fabric-only or the far side's AtomicOp Requester Enable
is clear. It reads the target through the tracker, computes the new value, writes it with a
posted write through the far egress and answers the requester with the old value through the
completion rewriter.

Where an atomic goes
--------------------

Every crossing non-posted request passes the lock stage (``edy_lock``) first. An atomic
leaves it holding a lock entry on its 64-byte line. Behind the lock stage we route each
request by what it is at that moment:

.. list-table::
   :header-rows: 1

   * - Request
     - Goes to
   * - read
     - tracker
   * - atomic with its lock, window not fabric-only, far ``atomic_req_en`` set
     - tracker, forwarded as a native AtomicOp
   * - atomic with its lock, otherwise
     - atomic engine
   * - atomic without a lock (expired while parked, or far side down)
     - tracker, which answers it with Completer Abort without a tag

The choice uses the far side's configuration as registered in ``edy_np_path``, so a change
of ``atomic_req_en`` applies to atomics that leave the lock stage a cycle later. An atomic
already in the engine or already forwarded finishes the way it started.

Native atomics
--------------

The tracker sends a native atomic as one piece with its operands, the bridge's requester
ID on the far side and a tag of its own. Its completion must carry exactly the operand
size in its length and byte count. The lower address is not checked. The rewriter takes
the operand from where the completion's lower address put it in the captured rows and
writes it at the dwords of the request's address, so the far host may send any lower
address. The requester gets the completion with a byte count equal to the operand size
and the lower address of the request. An atomic that ends with a status is answered with
a byte count of 4 and a lower address of 0, whichever path the answer takes.

A native atomic keeps its lock entry for as long as its tag is in use. The tag and the
lock entry are given back together once the completion was handed to the rewriter, or
after a timeout once the tag leaves quarantine, so a later atomic to the line cannot run
while the far host may still execute this one. Several tags can become free in one cycle,
so a picker over the tags holding locks sends one release per cycle on
``rel_lck_valid[0]``. An atomic that ends in the splitter without a tag releases at once.

Emulated atomics
----------------

The engine keeps one entry per lock entry, indexed by ``lock_idx``, so as many emulated
atomics run at once as there are lock entries. An entry goes through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves when
   * - ``ATM_ISSUE``
     - taken from the lock stage
     - its read is handed to the tracker (lowest entry first)
   * - ``ATM_READ``
     - read outstanding in the tracker
     - the read data arrives, or the tracker ends the read
   * - ``ATM_DATA``
     - old value held
     - it enters the ALU (lowest entry first)
   * - ``ATM_BUSY``
     - in the ALU stages
     - the write is numbered, or the atomic writes nothing
   * - ``ATM_IDLE``
     - free
     - the lock stage grants the entry again

Entries in RAM
~~~~~~~~~~~~~~

Each entry's request fields and old value are read at one index at a time, by the
read toward the tracker and by the ALU, so they sit in two one-port RAMs behind
``edy_ram_sp``, indexed by the lock entry. What the pickers and the age tick look at in
every entry and every cycle stays in flops.

.. list-table::
   :header-rows: 1

   * - Field
     - Kept in
     - Why
   * - state, age, orphan, poison and pending-release flags
     - flops
     - read or counted at every entry in every cycle
   * - dword offset (address bits 5 to 2)
     - flops, 4 bits per entry
     - picks the old value out of the row in the cycle the data arrives, when the
       entry RAM may be busy with an accept
   * - requester ID, tag, TC, attributes, address, operation, size, window, lookup flag,
       operand and compare value (360 bits)
     - entry RAM
     - read once for the tracker's read and once for the ALU
   * - old value (128 bits)
     - old-value RAM
     - written when the data arrives, read once for the ALU

The wrapper keeps an array of up to 4,096 bits in flops, so with 8 entries both RAMs
are flops, with 32 entries the entry RAM is built from macros and the old-value RAM
(exactly 4,096 bits) stays in flops, and with 64 entries both are macros.

Neither the accept nor the arriving data can wait, so each writes its RAM ahead of any
read in its cycle. A read is made only in a cycle its RAM is not written, and the ALU's
read goes ahead of the read for the tracker, because the ALU frees entries. The ALU reads
both RAMs in the same cycle. The data of a read lands in the read register or the ALU
register in the next cycle if that register is free then, and is otherwise dropped and
the entry read again later. An entry whose read is in flight is not picked again. The
ALU reads only while the ALU register or the result register is free, so a stalled
egress does not take every cycle of the entry RAM from the tracker's reads. Compared
with flops, the read toward the tracker and the ALU each take one more cycle, and a
collision costs the read one more.

The read is a memory read of the operand size at the translated address, with the
requester's ID and tag in its record, the request's TC, attributes and age, and a flag
that marks it as the engine's. It enters the splitter ahead of the lock stage's requests,
takes a tag from the common pool and is stamped when the splitter issues it. When the
read has landed, the tracker hands its piece to the rewriter as usual, and the rewriter
registers the row for the engine instead of sending it to the egress. The engine takes the
operand out of the registered row by the address bits 5 to 2 and registers only that value,
which it writes into the old-value RAM in the next cycle.

The computation takes three stages. The ALU stage holds the operands and the old value as
they come out of the RAMs. The sum stage registers the adds and the compare: each 16-bit part
of a FetchAdd sum, added both without and with a carry in, and the masked compare of a CAS.
The result stage picks each part by the carry of the part below, forms the new value as the
shared ALU (``edy_atomic_alu``) would, and registers it, placed in its row, with the write's
header, so the engine's outputs toward the far egress leave flops. A 32-bit add in one piece
takes most of a cycle at this clock, which is why the adds are cut into parts and the selects
wait for the next stage. Each stage moves when the one after it is free or leaving, so one
atomic per cycle can pass.

An atomic that times out before its write is numbered is not computed further. It leaves the
ALU, sum or result stage sideways through the abort exit, writes nothing and ends with
Completer Abort, so it never waits for the stage ahead of it. An entry that times out while it
holds its old value is read from the entry RAM into the late register in a cycle when the ALU
does not read, and leaves through the same exit, because the stages may be full of atomics
that wait for the egress. The exit takes one atomic per cycle, in the order result, sum, ALU
and late register, and hands the atomic's record to the completion queue, which answers it
without a slot. It waits for nothing but the queue's ready, because it does not use the lock
release. It marks the atomic's entry instead, and the release follows in a later cycle in which
no write is numbered, as for a read that ended. An atomic that writes nothing (a failed CAS or
poisoned data) and has timed out in the result stage also takes the exit.

Atomics that time out together must leave at one per cycle, because the specification lets
the n-th of them end only n cycles late. Every step of the exit therefore takes a new atomic in
the cycle in which the last one leaves. The completion queue keeps the exit's atomics in two
registers in front of its output stage, with a registered ready that says there is room for one
more after this cycle. The late register is read for in every cycle in which that ready is
high, also while it still holds an atomic. The data lands in the next cycle if the register is
free or its atomic leaves then, and is dropped and read again otherwise. Each timed-out entry
still goes through the ALU as well, whenever the stages have room, so with the egress held
the entries drain through the ALU and the late register together at one per cycle.

The result goes to the far egress's atomic port as a posted write of the operand size, every
byte enabled, with the bridge's requester ID on the far side, tag 0, the request's TC and
attributes, and a 3DW or 4DW header by address. The row is in address-aligned format. Its valid
is registered from the next state of the result stage, its age and the completion queue's
full flag, and only the far side's down input is gated in behind the flop. A write is offered
only while its atomic has not timed out. When the atomic times out first, the valid drops
and the atomic takes the abort exit, so no write follows a Completer Abort. In the cycle the egress takes
the write, ``atm_oq_seq_take`` tells the ordering queue to give it the number ``oq_atm_seq``,
which passes through the engine as a wire. The engine releases the lock entry on
``rel_lck_valid[1]`` one cycle later, from a flop. The release only has to come after the
numbering, because the next atomic of the line is stamped when its read issues, so the later
release costs that atomic a cycle and changes no order. A failed CAS and poisoned read data
write nothing and release in the same way, unless they have timed out.

After the release the atomic waits in the completion queue (``edy_atomic_cplq``), which
holds one entry per lock entry. Its order is the order of the write numbers, which is the
order in which the egress sends, so only the head compares its number with the far egress's
``tx_posted_sent``, as a modular difference. The head then goes to the rewriter, which
builds the completion with the old value and stamps it with the posted count toward the
requester's egress. The requester therefore never sees an old value whose write has not
left the bridge.

For example, host A sends two emulated FetchAdds of 1 to one line. The first takes lock
entry 3, reads 7 and writes 8 with number 41, and releases entry 3 in that cycle. The
second leaves the side queue, takes entry 3 again, and its read is stamped 41 or later, so
it reaches node B after the write and reads 8. The first completion (7) leaves once the
egress has sent number 41.

A slot can time out while the head ahead of it still waits for its write, because the
writes are numbered in the order the results are ready, not the order the atomics arrived.
The abort lane answers such a slot at once. It picks the lowest word that holds a timed-out
slot behind the head, neither orphaned nor aborted by the far side's drop, and reads the word
from the RAM, or takes its even slot from the even register if the partner has not come. The
read goes out only while the head's word is held. The head does not leave in that cycle or in
the next, when the word lands, so no head read is owed then, the port's select comes from
flops, and a slot that lands is never the head. The lane picks its next word as a read goes
out, so it can read a word in every cycle. A word lands in the lane's answer register if that
is empty after the cycle's answer, and is otherwise dropped and picked again later. The lane
sends a Completer Abort without data for each timed-out half of the word, one per cycle, so
timed-out slots are answered at one per cycle, also when every word holds only one of them
(timed-out slots alternating with live ones). Each slot is marked answered and stays in the queue,
so the order of the others is kept, and when it reaches the head it leaves without a
completion. The head does not leave while the lane holds an answer. A slot that becomes the
head before its word lands is left to the head, which answers it in the same way. The output
stage takes the engine's aborts first, then the lane, then the head.

For example, FetchAdd X reads its line slowly and FetchAdd Y, sent 250 cycles later to another
line, is answered at once. Y's write is numbered first and Y is the head. If the far egress
reports Y's write sent only after X's deadline, X is answered by the lane at its deadline, and
Y by the head at its own.

Completion queue in RAM
~~~~~~~~~~~~~~~~~~~~~~~

A queue entry is 245 bits wide, so a queue of 32 entries holds 7,840 bits and one of
64 entries 15,680. A slot's word is read only for the head and, for a timed-out slot, by
the abort lane, so the fields written once at the push sit in a one-port RAM behind
``edy_ram_sp``, and the fields that change in every entry at once stay in flops.

.. list-table::
   :header-rows: 1

   * - Field
     - Kept in
     - Why
   * - age, orphan and far-down flags, in use and answered (8 bits per slot)
     - flops
     - counted or set in every slot in every cycle, and read by the abort lane
   * - completion record, old value, poison flag, the flag that the atomic waits for
       its write, the write's number and whether the window counted the atomic (237 bits)
     - RAM
     - written at the push, read once when the slot's word reaches the head

A push cannot wait, and a queue that serves each push before a read of its next head lets a
steady run of pushes hold the head back by a cycle per push. At 64 entries that is up to about
64 cycles on the answer to a timed-out or aborted atomic. We therefore store two slots in one
RAM word, slot ``2k`` in the low half of word ``k`` and slot ``2k + 1`` in the high half. An
even push waits in a register until its odd partner comes, and the odd push writes both halves
in one access, so pushes use the RAM port at most every other cycle. A read of the head's word
that meets such a pair write goes out in the next cycle, where the push is even and writes
nothing.

The head register holds the whole word of the head, with a flag per half. When the head leaves
an even slot, the odd slot is already there and becomes the head in the next cycle without a
read. When it leaves an odd slot, the next word is taken from the RAM if both of its slots were
pushed earlier, from the even register if only its even slot was, and otherwise from the pushes
themselves: a push that falls in the head's word is written into the head register in the cycle
it arrives. The data of a read is in the head register one cycle after the read. The registered
compare of the head's number takes a cycle too, so a head that waits for its write leaves two
cycles after the one before it. A head that does not wait can leave in the cycle after the one
before it if it was already in the head register.

For example, with the head in slot 5 and slots 6 to 10 waiting, the head leaves in the cycle that
the engine pushes into slot 11. That push writes word 5 (slots 10 and 11), so the read of word 3
(slots 6 and 7) goes out in the next cycle, and slot 6 is the head in the cycle after. When slot 6
leaves, slot 7 is the head at once.

A new head is held at most three cycles after the one before it left, whatever the pushes do,
and so a full queue toward a side that went down is answered within about two cycles per entry.
The full flag of the queue is registered, so the engine's write valid can be made from flops.
The head's age, orphan and far-down flags are registered too, from the flags of the slot that
will be the head in the next cycle, so the decision to let the head leave reads no slot select.
The valid toward the rewriter is a flop, and in a cycle with the requester down the rewriter
takes nothing while the queue counts the completion as dropped.

At 8 entries the RAM (4 words of 474 bits) is kept in flops by the wrapper, and at 32 and 64
entries it is built from macros, two 64 by 256 macros side by side.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - What the engine does
   * - read ends with UR, CA or CRS, read times out, far side down before the data
     - the tracker answers the requester (UR or CA, CRS as UR) and sets the entry's bit in
       ``trk_atm_end``, and the engine releases the entry without a write
   * - poisoned read data
     - no write, completion with the old value and EP
   * - atomic times out after its data arrived, before its write is numbered
     - no write, the completion is Completer Abort (through the abort exit)
   * - atomic times out after its write was numbered
     - the write is sent, the completion is Completer Abort (from the head or the abort lane)
   * - far side down after the data arrived
     - no write is sent from then on, and every atomic still waiting in the completion queue
       is answered with Completer Abort
   * - requester side down
     - the atomic carries on and its write is sent, but its completion is dropped

An atomic keeps its age and its orphan mark wherever it is in the engine. The accept register,
the entry, the read register, the ALU, sum and result stages and the completion queue each add
the age tick and take ``err_atm_req_down`` in every cycle in which they hold the atomic, and
also in the cycle in which they hand it on, so the next register starts from the updated
values. A read that waits in the read register while the tracker is not ready therefore
reaches the splitter as old and as marked as it would be anywhere else, and the engine's own
timeout and its dropped completions use the same count.

``atm_flush_done`` is high when no entry, stage or queue slot is in use, and the path's
``trk_err_flush_done`` is the AND of the tracker's, the lock stage's and the engine's.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``lck_atm_valid``, ``lck_atm``
     - in
     - Emulated atomic leaving the lock stage. Always taken, because its entry is free. The
       engine registers it and takes it into its entry in the next cycle.
   * - ``atm_trk_rd_valid``, ``atm_trk_rd``, ``trk_atm_rd_ready``
     - out
     - Reads toward the splitter. A read is held until taken. Meanwhile its ``age`` field may
       count up and its ``orphan`` flag may rise.
   * - ``rw_atm_data_valid``, ``rw_atm_data``
     - in
     - Row of a read that has landed, with its lock entry and poison
   * - ``trk_atm_end``
     - in
     - One bit per entry whose read ended without data, answered by the tracker
   * - ``atm_tx_post_valid``, ``atm_tx_post_hdr``, ``atm_tx_post_row``, ``tx_atm_post_ready``
     - out
     - Writes toward the far egress
   * - ``atm_oq_seq_take``, ``oq_atm_seq``
     - out, in
     - Number of the write taken by the egress in this cycle
   * - ``tx_atm_posted_sent``
     - in
     - Posted count sent by the far egress
   * - ``atm_lck_rel_valid``, ``atm_lck_rel_idx``
     - out
     - Lock release, at most one per cycle, from flops
   * - ``atm_rw_cpl_valid``, ``atm_rw_cpl``, ``rw_atm_cpl_ready``
     - out
     - Completions toward the rewriter. The rewriter keeps two of them in flops, so its ready
       is a flop, and hands them on when the tracker has nothing for it, or every other time
       when both wait.
   * - ``atm_trk_done``, ``atm_trk_done_win``
     - out
     - An atomic finished toward its requester, for the window's in-flight count, from flops a
       cycle after it left the queue. An atomic through a lookup entry was never counted, so it
       raises nothing here, and its read carries the request's ``lut_hit`` for the same reason.
   * - ``atm_trk_done_lut``
     - out
     - An atomic through a lookup entry finished, in the same cycle ``atm_trk_done`` would have
       pulsed, for the tracker's count of open requests
   * - ``atm_trk_log``, ``trk_atm_log_ok``
     - out, in
     - Timeout of an atomic whose data had arrived, for the tracker's log, from flops a cycle
       after its completion left the queue. One log can be on its way when the engine reads
       ``trk_atm_log_ok``, so the tracker drops the flag one log before its count is full, and
       a timed-out atomic can leave in every cycle.

Verification
------------

Besides its handshake and lock checks, the bound checker ``edy_atomic_chk`` keeps its own
copy of every entry, taken from the lock stage's output when the engine accepts the atomic
and from the row when the read data arrives. It asserts that every read toward the tracker
carries the requester ID, tag, address, window and lookup flag of its entry, and that the
ALU register holds the entry's fields, operands and old value, so a wrong word from either
RAM is caught where it is used. It also keeps its own copy of the completion queue, written at
every push, and asserts that the head leaving the queue carries the record, old value,
poison flag, wait flag and write number pushed for it, in push order.

The checker also counts its own age and orphan mark for every entry, starting from the lock
stage's output and taking the tick and ``err_trk_req_down`` in every cycle. It asserts that the
entry while busy, the read toward the tracker, each ALU stage while valid and every push into
the completion queue carry exactly these (``a_entry_wait``, ``a_read_wait``, ``a_alu_wait``,
``a_sum_wait``, ``a_result_wait``, ``a_cplq_push_wait``), so a tick or a mark lost anywhere in
the engine fires in the cycle it is lost. A write toward the far egress may be offered only
while the result stage's atomic has not timed out (``a_post_in_time``), and it stays offered
until taken unless that atomic times out or the far side goes down (``a_post_hold``).

The atomic tests of the read-path testbench (``make -C dv/unit/np_track atomics``) and the
top-level atomics tests check the results against the far memory model. The same testbench is
also built with 64 lock entries (``make -C dv/unit/np_track locks64``), where it runs those
tests and the tests below, in which one emulated atomic per lock entry times out. They send
FetchAdds, Swaps and CASes that hit, two per cycle into the crossing queue at a 2 us timeout,
and answer every read 4 to 8 cycles after it leaves. Each test works out the bound of every
atomic from the cycle it entered the queue: 9T/8 + 64 cycles at the ports, less the 8 cycles
a request can take to reach the queue and the 5 that a completion takes from the rewriter to
the port. The k-th atomic to end must start its Completer Abort at most k cycles past its
bound.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``test_atomic_timeouts_together_in_engine``
     - the far egress takes no write, so all 64 time out in the entries and the stages,
       in bursts sent 1, 50 and 100 cycles after an age tick
   * - ``test_atomic_timeouts_together_in_queue``
     - the far egress takes every write once all reads have left but reports none sent, so
       all 64 time out in the completion queue, with the same bursts
   * - ``test_atomic_timeouts_together_behind_waiting_head``
     - 63 atomics sent right after an age tick and one right after the next, whose read is
       answered at once while the others wait 200 cycles, so its write heads the queue and
       the 63 time out together behind it and are answered by the abort lane
   * - ``test_atomic_timeouts_alternating_behind_waiting_head``
     - 32 atomics sent right after an age tick, 31 right after the next and one right after
       the tick after that, whose write heads the queue. The others' writes are numbered one
       of each tick in turn, so every word behind the head holds one slot of the first tick,
       and those 32 time out together behind the head and are answered by the abort lane
   * - ``test_atomic_and_read_timeouts_together``
     - an emulated atomic on every lock entry, each followed by a 64-byte read the far host
       never answers, in bursts 1, 44 and 88 cycles after an age tick. Once the atomics'
       reads have left, the far side takes no request and no write, so the engine's and the
       tracker's Completer Aborts of the 128 requests are mixed

The build
``make -C dv/unit/lock atomic`` runs the request path with 32 tags and 64 lock entries, so
both RAMs are macros. Two of its tests aim at the RAM ports. Each counts the cycles in which a
collision happened and fails if there was none, and checks every old value and the far
memory afterwards against the testbench's own AtomicOp model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``test_atomic_accept_beside_reads``
     - three bursts of 40 emulated atomics of every operation and size on lines of their
       own, failing CAS among them, so accepts write the entry RAM while earlier atomics
       want to read it
   * - ``test_atomic_data_beside_compute``
     - 60 such atomics with fast read data and a far egress that takes a write in 30% of
       the cycles, so data arrives beside the ALU's reads and reads are dropped and made
       again

Both tests also count the cycles in which a push meets a pop of the completion queue and
those in which a pair write delays the read of a head word. Both fail if no push met a pop,
and the first also fails if no pair write delayed a read.

The other tests of that build (``test_atomic_wait.py``) hold atomics in each of the engine's
registers and check ages and orphan marks at the ports. The testbench takes the age ticks from
the path's tick output and counts nine of them from the cycle in which an atomic was taken. An
atomic that times out must be answered with Completer Abort within 64 cycles of its ninth tick.
An atomic offered while the requester was down, or held when it went down, must never be
answered.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``test_atomic_read_wait_orphan``
     - the far egress takes no read, so a read waits in the read register while the requester
       is down for four cycles, then the far host ends every read with UR
   * - ``test_atomic_read_wait_age``
     - the far egress takes no read for 1,500 cycles with a 1 us timeout, so reads wait in the
       read register and the entries past their deadlines
   * - ``test_atomic_tick_sweep_read``
     - two atomics after the k-th tick, sent k + 1 and k + 2 cycles after it for k from 0 to
       71, whose reads the far host answers after the timeout, so an accept and a read build
       meet a tick
   * - ``test_atomic_tick_sweep_data``
     - 142 atomics, one per tick, the k-th read answered 1 + k mod 71 cycles after it is sent,
       with writes reported sent after the timeout, so each hand-off from the entry to the
       completion queue meets a tick
   * - ``test_atomic_stage_wait_age``
     - the far egress refuses writes for 450 cycles with the ALU, sum and result stages full,
       then the writes are reported sent after the timeout
   * - ``test_atomic_stage_wait_orphan``
     - the far egress refuses writes while the requester is down for four cycles with the
       three stages full
   * - ``test_atomic_random_down_pulses``
     - 551 atomics on 24 lines with random backpressure, late far answers, a 1 us timeout and
       111 single-cycle requester drops
   * - ``test_atomic_expired_behind_queue_head``
     - (``test_atomic_behind.py``) X's read answered after 300 cycles, one and then two atomics
       of other lines sent 250 cycles later and answered at once, writes reported sent 5,000
       cycles late, so X times out behind the head of the completion queue (its slot once in
       the RAM and once in the even register)
   * - ``test_atomic_expired_behind_refused_write``
     - (``test_atomic_behind.py``) six slow reads and then one fast one, the far egress refusing
       writes for 2,000 cycles, so older atomics time out in the ALU and sum stages and the
       entries behind a held result stage. None may write.

``test_atomic_lookup.py`` sends twelve emulated FetchAdds over four windows, every other one
through a lookup entry and two answered with UR. Each read toward the tracker must carry its
atomic's lookup flag, and ``atm_trk_done`` must pulse exactly once, with its window, for every
atomic that the engine answers and that came without one.

The completion queue also has a testbench of its own (``make -C dv/unit/lock cplq``, 64
entries). It drives pushes, the far egress's sent count, the rewriter's ready and both down
inputs directly, and checks every completion (record, old value, status, poison) or its drop
against its own copy of what was pushed. It also measures, after every head that leaves with
more queued, the cycles until the next head is held, and fails past three. The checker asserts
the same two rules at the request path: a head read waits at most one cycle for a pair write
(``a_cplq_fetch_wait``), and a new head is held within three cycles (``a_cplq_next_head``).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``test_cplq_back_to_back``
     - a push in every cycle and a rewriter that takes every completion, which must leave at
       one per cycle
   * - ``test_cplq_push_beside_last_pop``
     - pushes one to four cycles apart, so a push meets the pop of the only entry
   * - ``test_cplq_head_delay_under_push_run``
     - half the queue waiting for its writes, then a push in every cycle while the writes
       leave one per two cycles
   * - ``test_cplq_far_down_full_queue``
     - a full queue whose writes never leave, pushes going on, and the far side going down:
       every atomic queued at that moment is answered within ``2 * DEPTH + 16`` cycles
   * - ``test_cplq_backpressure_random``
     - random pushes, late writes and a rewriter that takes a third of the time
   * - ``test_cplq_requester_down_stage_full``
     - the requester going down while the output stage holds a completion and more wait

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Result
   * - request-path tests in ``dv/unit/lock`` (``make -C dv/unit/lock atomic``)
     - 9 of 9 pass. Timed-out atomics are answered 3 to 15 cycles after their ninth tick.
   * - completion queue tests (``make -C dv/unit/lock cplq``, 64 entries)
     - 6 of 6 pass. A new head is held at most 3 cycles after the one before it left, also
       with a push in every cycle. A full queue whose writes never leave is answered 96 cycles
       after the far side goes down (bound 144).
   * - the same queue tests on the queue that served a push before a head read
     - the push run test fails, with a head held back 34 cycles
   * - atomics that time out together in the engine, 64 entries
       (``test_atomic_timeouts_together_in_engine``)
     - pass. With the burst one cycle after a tick the 64th to end starts 15 cycles past its
       bound, and every atomic at least 48 cycles before its bound plus its place.
   * - the same test on the engine whose completion queue took an abort only every other
       cycle and whose late register took an entry every third cycle
     - fails. The 64th to end starts 78 cycles past its bound, and two atomics end 12 and 14
       cycles past their bound plus their place.
   * - atomics that time out together in the completion queue, 64 entries
       (``test_atomic_timeouts_together_in_queue``)
     - pass. The 64th to end starts 18 cycles past its bound, and every atomic at least 46
       cycles before its bound plus its place.
   * - the same test on the lane that answered one slot per read
     - passes, the 64th 47 cycles past its bound and every atomic at least 17 cycles inside
   * - atomics that time out together behind a waiting head, 64 entries
       (``test_atomic_timeouts_together_behind_waiting_head``)
     - pass, every atomic at least 46 cycles before its bound plus its place
   * - timed-out slots alternating with live ones behind a waiting head, 64 entries
       (``test_atomic_timeouts_alternating_behind_waiting_head``)
     - pass. The 32 slots that time out together are answered over 32 cycles, and every
       atomic ends at least 46 cycles before its bound plus its place.
   * - the same test on the lane that picked its next word only when a word landed
     - passes, with the 32 answered over 63 cycles and every atomic at least 30 cycles inside
   * - atomics and reads that time out together, 64 entries
       (``test_atomic_and_read_timeouts_together``)
     - pass, every request at least 48 cycles before its bound plus its place, and no checker
       fires
   * - the same test on the lane that answered one slot per read
     - fails, from the 20th atomic to end on, the worst 137 cycles past its bound plus its
       place, and ``a_completion_in_time`` stops the run when it is left in
   * - synthesis of ``edy_atomic`` alone, 32 entries, slow corner, worst slack with ideal
       clocks before repair (``make synth SYNTH_TOP=edy_atomic``), every port at the
       controllers' delay of 563 ps
     - -74.0 ps (29,511 cells, 8,609 flops, four 64 by 256 macros), -40 ps by the layout
       estimate
   * - the same on the engine whose exit fed one abort register and shared the lock release
       with the write
     - -27.3 ps (29,110 cells, 8,465 flops), -43 ps by the layout estimate
   * - the same before the changes of this section (sum stage, registered outputs, paired
       completion queue)
     - -6 ps, total -0.01 ns (24,500 cells, 6,850 flops, three macros), +2 ps by the layout
       estimate

By the layout estimate the latest path runs from ``oq_atm_seq`` to ``atm_tx_post_hdr``, where
the write's number passes through between two ports that this run times as controller ports.
With ideal clocks the worst path runs from the ALU read's index through the pickers into the
entries' state flops, through a net of 131 loads, and by the layout estimate, which counts the
buffers of that net, it misses the clock by 17.5 ps. The engine's
outputs leave flops except the write's number and requester ID, which pass through as
wires, and ``atm_oq_seq_take`` and the write valid, which gate flops with the egress's ready
and the far side's down input. The old worst path, from the read's row into the old-value
RAM, is gone, because the row now comes registered from the rewriter and the engine
registers only the value it takes out of it.
