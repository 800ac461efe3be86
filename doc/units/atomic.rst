Atomic engine
=============

Each request path has one atomic engine (``edy_atomic``) inside ``edy_np_path``. It runs
the AtomicOps through a window that cannot go to the far host as AtomicOps, because the
window or lookup entry is marked fabric-only or the far side's AtomicOp Requester Enable
is clear. It reads the target through the tracker, computes the new value with the shared
ALU (``edy_atomic_alu``), writes it with a posted write through the far egress and answers
the requester with the old value through the completion rewriter.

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
   * - requester ID, tag, TC, attributes, address, operation, size, window, operand
       and compare value (359 bits)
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
sends the row to the engine instead of the egress. The engine registers the row and takes
the operand out of it by the address bits 5 to 2.

The ALU has a register on each side. Its result goes to the far egress's atomic port as a
posted write of the operand size, every byte enabled, with the bridge's requester ID on the
far side, tag 0, the request's TC and attributes, and a 3DW or 4DW header by address. The
row is in address-aligned format. In the cycle the egress takes the write,
``atm_oq_seq_take`` tells the ordering queue to give it the number ``oq_atm_seq``, and the
engine releases the lock entry on ``rel_lck_valid[1]``. A failed CAS and poisoned read data
write nothing and release in the same way.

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

Completion queue in RAM
~~~~~~~~~~~~~~~~~~~~~~~

A queue entry is 242 bits wide, so a queue of 32 entries holds 7,744 bits and one of
64 entries 15,488. Only the head is read, so the fields written once at the push sit in
a one-port RAM behind ``edy_ram_sp``, indexed by the queue slot, and the fields that
change in every entry at once stay in flops.

.. list-table::
   :header-rows: 1

   * - Field
     - Kept in
     - Why
   * - age, orphan and far-down flags (6 bits per slot)
     - flops
     - counted or set in every slot in every cycle
   * - completion record, old value, poison flag, the flag that the atomic waits for
       its write, and the write's number (236 bits)
     - RAM
     - written at the push, read once when the slot becomes the head

The head's RAM word is read ahead into a staging register, and the head is valid only
while that register holds it. When the head leaves, the RAM is read at the next slot in
the same cycle and the new head is staged one cycle later. The registered compare of the
head's number also takes a cycle, so a head that waits for its write leaves two cycles
after the one before it, as with flops. A push cannot wait, so it takes the RAM port
first. A read of the next head that meets a push goes out one cycle later, so that head
leaves one cycle late. A push into a queue that is empty, or that empties in the same
cycle, is staged straight from the pushed data, because its RAM word is only being
written then.

For example, with the head in slot 5 and slots 6 and 7 waiting, the head leaves in the
cycle that the engine pushes into slot 0. The push writes slot 0, the read of slot 6 goes
out in the next cycle, and slot 6 is staged in the cycle after that.

At 8 entries the RAM (1,888 bits) is kept in flops by the wrapper, and at 32 and 64
entries it is built from macros.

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
   * - atomic times out after its data arrived
     - the write is still sent, the completion is Completer Abort
   * - atomic times out while the egress refuses its write
     - the Completer Abort is queued at once, and the write is sent once the egress takes it
   * - far side down after the data arrived
     - no write is sent from then on, and every atomic still waiting in the completion queue
       is answered with Completer Abort
   * - requester side down
     - the atomic carries on and its write is sent, but its completion is dropped

The engine's own timeout uses the request's age, which it keeps counting while the read is
out. ``atm_flush_done`` is high when no entry, stage or queue slot is in use, and the path's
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
     - Emulated atomic leaving the lock stage. Always taken, because its entry is free.
   * - ``atm_trk_rd_valid``, ``atm_trk_rd``, ``trk_atm_rd_ready``
     - out
     - Reads toward the splitter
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
     - Lock release, at most one per cycle
   * - ``atm_rw_cpl_valid``, ``atm_rw_cpl``, ``rw_atm_cpl_ready``
     - out
     - Completions toward the rewriter, which takes them when the tracker has nothing for it,
       or every other time when both wait
   * - ``atm_trk_done``, ``atm_trk_done_win``
     - out
     - An atomic finished toward its requester, for the window's in-flight count

Verification
------------

Besides its handshake and lock checks, the bound checker ``edy_atomic_chk`` keeps its own
copy of every entry, taken from the lock stage's output when the engine accepts the atomic
and from the row when the read data arrives. It asserts that every read toward the tracker
carries the requester ID, tag, address and window of its entry, and that the ALU register
holds the entry's fields, operands and old value, so a wrong word from either RAM is
caught where it is used. It also keeps its own copy of the completion queue, written at
every push, and asserts that the head leaving the queue carries the record, old value,
poison flag, wait flag and write number pushed for it, in push order.

The atomic tests of the read-path testbench (``make -C dv/unit/np_track atomics``) and the
top-level atomics tests check the results against the far memory model. Two tests in
``dv/unit/lock`` (``make -C dv/unit/lock atomic``, the request path with 32 tags and 64 lock
entries, so both RAMs are macros) aim at the RAM ports. Each counts the cycles in which a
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
those in which a push delays the read of the next head, and fail if either count is zero.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Result
   * - RAM tests in ``dv/unit/lock`` (``make -C dv/unit/lock atomic``)
     - 2 of 2 pass
   * - synthesis of ``edy_atomic`` alone, 32 entries, slow corner, worst slack with ideal
       clocks before repair (``make synth SYNTH_TOP=edy_atomic``)
     - -136 ps (42,000 cells, 13,470 flops, entry RAM in two 64 by 256 macros), +5 ps by
       the layout estimate
   * - the same before the entries moved into RAM
     - -9 ps (74,200 cells, 24,690 flops), +19 ps by the layout estimate

The worst path after the move runs from the result register's address bits through the
row shift to the ``atm_tx_post_row`` output, logic that the move did not change, so we
take the difference in slack for the spread between runs rather than a result of the
move. The engine's ALU register is the longest internal path. In unit synthesis of the
request path it missed by 23 to 138 ps in four runs with the same ALU logic.
