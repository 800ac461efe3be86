Ordering queues
===============

The ordering queues (``edy_ord_queue``, one per ingress side) take the translated slots of one
side and hold every TLP that has to wait: posted writes for the far egress or for the local
registers, and non-posted requests for the tracker or for the local completer. The unit has no
ready toward translation. Every queue is sized for the credits the bridge advertised, and credits
go back to the controller only when a TLP leaves its queue or is dropped, so the controller can
never overrun a queue.

Each side has four queues.

================================  ======================================  ========================
Queue                             Holds                                   Consumer
================================  ======================================  ========================
Crossing posted FIFO              writes that hit a window (cut-through)  far egress arbiter
Local posted FIFO                 writes to BAR0 and BAR4 (whole TLPs)    register file
Crossing non-posted queue         requests that hit a window              request tracker
Local non-posted queue            BAR0 and BAR4 requests, rejects         local completion queue
================================  ======================================  ========================

Steering
--------

We split the unit in two stages. The steering stage (``edy_oq_steer``) looks at the slots as they
come from translation, follows the one TLP that stays open across beats, and works out per slot
what the queues must do: which rows to write, which row is the TLP's last, which header to push
and which credits to give back for a dropped TLP. Its decisions are registered, and the queues
act on them in the next cycle.

The class comes from Fmt and Type: memory writes and messages are posted, Cpl and CplD are
completions, and everything else is non-posted. The destination from translation then picks the
queue. Translation does this decode in its last stage and passes the queue, the class, the data
credits and the row counts on ``xl_oq_steer`` (the translation description, section Steering for
the ordering queue), so the steering stage starts from flops and only follows the open TLP.

=================  ===========================  ===========================
Destination        posted                       non-posted
=================  ===========================  ===========================
DEST_CROSS         crossing posted FIFO         crossing non-posted queue
DEST_REG, SYNC     local posted FIFO            local non-posted queue
DEST_REJECT        dropped                      local non-posted queue
DEST_DROP          dropped                      dropped
DEST_CPL           ignored (no credits)         ignored (no credits)
=================  ===========================  ===========================

A crossing write cuts through. Its header is pushed when it arrives and its rows as they arrive,
so the egress can start it before its end. A local write and every non-posted request are pushed
only at their end and only if they ended good. A bad one is dropped there and its credits go back
at once. The local FIFO writes rows as they come and discards them again if the end is bad.

AtomicOp operands are picked out of the first two rows of the request while it passes, so a
request entry carries its payload in TLP byte order (at most 32 bytes).

Posted FIFOs
------------

A posted FIFO (``edy_oq_post_fifo``) has a header queue of 64 entries and a row buffer of
POST_ROWS = 384 rows, both built on ``edy_bank_queue``. The row buffer spreads row *r* over bank
*r* mod 4. Up to four rows arrive per cycle (two slots of two rows each) and the writes always win
their banks. The reader prefetches the rows that have been written, in order, into a six-row output
FIFO and offers two rows per cycle. When the reader has caught up, a row written in a cycle goes
straight to the output FIFO as well, so it never waits for a RAM read.

The consumer's row pop is a ready. It may be high for rows that are not shown, and it takes only
the rows shown under it, so both the egress and the register file can drive it from a flop a cycle
after their decision. The pops only enter registers. The output FIFO, the queue counts and the end
queue (below) take them one cycle later, and until then the outputs step over the rows already taken:
the front four rows are selected from the registers, and the registered pop count picks the two
that are offered. The consumer therefore sees the same rows in every cycle as if the pops had been
applied at once, while no logic of ours lies between its pop and a flop. The header queues and the
non-posted queues apply their pops late in the same way (``LATE_POP`` of ``edy_bank_queue``). For
example, if the egress pops both rows in cycle *t*, the rows offered in *t* + 1 are rows 2 and 3 of
the stored output FIFO, and the FIFO drops rows 0 and 1 at the end of *t* + 1.

The header leaves through a head register that holds it until its local-order stamp is met (see
below). A header that finds the queue and the head register empty is loaded into the head
register directly. The offer has a flop of its own, loaded with the head's next valid and stamp
state together, so the local FIFO's ``post_valid`` comes straight from a flop and the crossing
FIFO's passes only the flush gate. A crossing write that arrives at the unit in cycle *t* is therefore offered to
the egress, header and first row, in cycle *t* + 2.

Each TLP's last row carries a flag. The flag is a side bit of the row's queue entry, kept in a
flop array beside the banks, and it travels with the row through the output FIFO, so the egress
reads ``row_last`` from flops together with the row. A small end queue keeps, per TLP whose rows
are all written, whether it ended bad and its data credits. ``row_tlp_done`` and ``row_tlp_bad``
show the head of that end queue, which is the TLP at the front of the row stream, and
``row_next_bad`` shows whether the TLP after it ended bad. The end queue learns of a last row's pop
from the registered pops and last flags, so these outputs select the entry after the ends popped
in the cycle before. The egress needs the second flag when
a write starts in row 1 beside the last row of the head. A crossing TLP that ends bad still goes
out whole, and the egress nullifies it.

Sequence numbers
~~~~~~~~~~~~~~~~

Every posted TLP toward the far egress takes a number from one counter, whether it is a crossing
write of this queue or a write of the atomic engine of the same request path. A crossing write
gets its number as its header is queued and carries it in the header queue entry. The atomic
engine takes a number in the cycle its write is pushed into the egress (``atm_oq_seq_take``), and
``oq_atm_seq`` gives that number. The counter therefore moves by up to three per cycle.

``oq_seq_count`` is driven from a register and includes a crossing write from the cycle after it
arrives, and an atomic write from the cycle after its take. Within a cycle the numbers go first to
the crossing headers being queued (slot 0 before slot 1) and then to the atomic write, so
``oq_atm_seq`` is always ``oq_seq_count + 1``. That puts the atomic write above every crossing
write already counted and below every one counted later.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``atm_oq_seq_take``
     - 1
     - the atomic engine's posted write toward the far egress is pushed into the egress in this cycle (``atm_tx_post_valid`` and ``tx_atm_post_ready``)
   * - ``oq_atm_seq``
     - 32
     - the number that write gets in this cycle, driven every cycle and valid with the take
   * - ``oq_seq_count``
     - 32
     - posted TLPs numbered so far, from the cycle after each one
   * - ``oq_tx_seq_next``, ``oq_tx_seq_after``
     - 32, 32
     - ``oq_seq_count + 1`` and ``oq_seq_count + 2``, which the far egress loads while the side is down

For example, with ``oq_seq_count`` at 40, two crossing writes queued in a cycle get 41 and 42, and
an atomic take in the same cycle gets 43. In the next cycle ``oq_seq_count`` is 43.

The steps of a cycle are registered before they are counted, so no carry chain lies between the
take and the count. The counter offers look-ahead values (``edy_oq_counter``, the count minus two
to plus eight). One cycle ahead, two of them are picked and registered for the crossing headers
queued in the next cycle: the count of that cycle before its crossing headers, plus one and plus
two. The pick adds this cycle's atomic take and takes off its flush. The outputs ``oq_seq_count``,
``oq_atm_seq`` and ``oq_tx_seq_after`` have registers of their own. Their values for zero, one and
two crossing headers in the next cycle are picked in parallel, and the number of crossing headers
that steering reports in this cycle picks one of the three. Every number therefore leaves the unit
straight from a flop.
Only the low byte is added in a cycle. The upper bits keep
their neighbours plus and minus one in registers and take one of them when the low byte wraps.
Whether each look-ahead value wraps is kept in a flop loaded from the next low byte, because it
selects every upper bit.
After a wrap up, the old count becomes the lower neighbour, and after a wrap down the old count
becomes the upper one, so the neighbour that can be needed next is exact at once. The far
neighbour is stepped again in a three-stage pipeline, one byte per stage, and loaded once the
count has stood still for three cycles. It is needed only when the low byte has come most of the
way round, at least 80 cycles later.
Every consumer takes its stamp at least one cycle after the item that must follow the write
arrived, so a completion that translation delivers behind a write in the same beat is still
stamped after it.

Row count limit
~~~~~~~~~~~~~~~

A TLP never writes more rows than its header promises, ((addr mod 64) + 4 x length + 63) / 64,
so the buffer bound of D/4 + 2H rows holds whatever the payload does. A row that reaches that
count before the end of the TLP is held in a register rather than written, because only the end
tells whether it is the last one. Rows past the count are dropped, and the end writes the held row
with the last flag. A TLP that ends without a row in its last cycle (a truncated write) writes one
filler row with the last flag, so the egress always sees an end of the row stream.

Non-posted queues
-----------------

A non-posted queue (``edy_oq_np_queue``) holds 64 entries of ``np_req_t`` and its stamp in four RAM
banks, with the same head register. The crossing queue counts completion-timeout ticks
(``trk_oq_age_tick``) for every entry, saturating at AGE_EXPIRED, and the count leaves in the
``age`` field. Entries leave in arrival order, so the head is always the oldest. A request that the
crossing queue accepts raises ``oq_trk_inflight_inc`` for its window one cycle after its end. In
the same cycle ``oq_trk_np_enq`` flags it, lookup hits included, and the lock stage counts these
flags to find the requests of a link that went down.

Local-order stamps
------------------

The unit counts the local writes it has enqueued and the ones the register file reports performed
(``regs_oq_post_done``, counted one cycle late). Every crossing write, crossing request and local
request records the enqueued count when it is queued, and its head register offers it only when
the performed count has reached that stamp (a crossing request toward a down far side does not
wait, section Far side down). Both counts are 32 bits wide and compared modulo
2^32, and the counters add only their low byte within a cycle (``edy_oq_counter``). A request in slot 1 sees a local write that ends in slot 0 of the same
beat. The register file must report every local write it takes, also the ones it discards, or the
later requests wait forever.

For example, a host writes a doorbell register and then reads a flag through a window. The write
is local write number 12 and the read records 12, so the tracker gets the read only after the
register file has performed the write.

Credits
-------

Posted data credits go back when the last row of a posted TLP leaves its FIFO, and its header
credit once its header has left as well. Non-posted credits go back when a request leaves its
queue. Dropped TLPs give theirs back at their end. Data credits follow the header's length field
(``data_credits``). The frees of a cycle are summed and held in an accumulator that hands out at
most 3 headers and 1023 data credits per cycle, three cycles after the free. A posted TLP's data
credits are freed one cycle after its last row leaves, because the end queue sees the pop a cycle
late, and its header credit in the same cycle or, if the header leaves later, one cycle after the
header. ``oq_ctl_init_done`` rises one cycle after reset.

The header credit waits for both because the consumer may take rows ahead of the header it
takes. The egress fetches up to four rows ahead, so with short writes it holds the last rows of
TLPs whose headers are still queued, and a credit returned then would let the controller send a
65th header. The FIFO keeps the number of ends popped less the number of headers taken. A header
that leaves frees a credit only if its end has gone, and an end only if its header has gone. For
example, with the egress holding its header ready low, 64 one-row writes fill the header queue
and all their rows are taken, but no header credit goes back until the egress takes headers.

The request path of the same side can hold the non-posted header credits back
(``trk_oq_np_hold``, high while 448 or more of the side's crossing requests are open, the
tracker description, section Open requests). While the input is high the non-posted accumulator
returns no header credit and keeps every freed one pending, local requests and dropped TLPs
included. The input comes from a flop and acts on the return register directly, so the return
port shows zero from the cycle after the hold. Once the hold falls, the pending credits leave at
3 per cycle. Non-posted data credits and all posted credits are never held. For example, if 20
requests leave the crossing queue during a hold of 100 cycles, nothing goes back for them until
the hold falls, and then 3, 3, 3, 3, 3, 3 and 2 headers in seven cycles.

Far side down
-------------

While ``err_oq_far_down`` is high the crossing FIFO offers nothing to the egress and drops its
head header and front rows every cycle, giving their credits back. Writes that are still arriving
are dropped the same way. The crossing non-posted queue offers its head without waiting for its
local-order stamp, so its requests leave at the tracker's rate, one per cycle. The lock stage and
the tracker end every request they take while the far side is down with Completer Abort, which
carries no data and may pass the local writes. For example, 40 reads queued behind 30 register
writes that are not yet performed leave in about 40 cycles once the far side goes down.

``oq_err_flush_done`` rises when the crossing FIFO is empty, no crossing write is open and none is
in the steering stage, and the crossing non-posted queue is empty, takes no request and has no
request still arriving. The flag leaves a flop, so nothing is offered to the lock stage in a cycle
in which it is high. The lock stage and the tracker report their flush from the cycle before as
well, so they still hold every request that left the queue earlier, and no request queued while
the far side was down can reach its new link.

Translation sends a TLP toward the far side only if it saw the far side up three cycles before its
header reaches us, and the down state lasts at least 16 cycles. Every crossing TLP that reaches
the queues while the far side is down was therefore translated before the drop, and a request of
the returned link never skips its stamp. The checker assertion ``a_cross_translated_up`` holds
translation to this.

A flushed header gives its number back, so ``oq_seq_count`` drops by one for every flushed
header. Numbers that are in the queue while the far side is down can repeat, but every one of
those writes is flushed, and the egress follows ``oq_seq_count`` until the side is back, so the
two agree again when traffic resumes.

Timing
------

Every port of the unit has a budget in the synthesis constraints, by the form of its interface
(the synthesis notes, section Port budgets). We synthesized the unit alone with those budgets
(``make synth SYNTH_TOP=edy_ord_queue``, slow corner, 1.876 ns, ideal clocks, before repair), on
the RTL before the changes below and four times while they went in, all with the same
constraints. The table gives the first run and the last.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Worst slack
     - Total negative slack
     - Ports that miss
   * - before
     - 201,750
     - 47,561
     - -354 ps
     - -531.4 ns
     - 12
   * - after
     - 203,760
     - 47,583
     - -169 ps
     - -87.8 ns
     - 3

Runs of nearly the same logic differ by 100 to 300 ps in these figures, because the worst paths
are nets with tens of loads that nothing buffers before repair. The RAM macros are the same 32 in
both runs.

The worst path classes of the earlier runs had structural causes, which the RTL now avoids.

.. list-table::
   :header-rows: 1

   * - Path class
     - Cause
     - Change
   * - end queue writes (-367 ps)
     - a slot flag of the steering register picked the lanes and drove 64 entry enables
     - lane pushes and end entries laned and registered in the steering stage
   * - front row flags to the egress and the credit return
     - a 384-way read of the flag array by the head pointer
     - the flag is a side bit of the row entry, read with the RAM read, and leaves from the
       output flops
   * - counter neighbours
     - synthesis maps a 24-bit step to a ripple chain whatever its form
     - far neighbour stepped in a three-stage pipeline
   * - bank and output FIFO pointers
     - late pushes and pops ahead of pointer adds and wide selects
     - bank lane and row from the pointer registers, pointer and count picked from tables, wide
       data selects on registers of their own
   * - crossing header numbers and the counts at the outputs (-409 ps)
     - picks of the counter's look-ahead values drove the header writes and the output ports,
       and each look-ahead value took its wrap from an incrementer
     - numbers of the next cycle picked a cycle ahead and registered, the pick index decoded a
       cycle ahead with one copy per pick, and the wraps kept in flops
   * - crossing end count (-296 ps)
     - the end pushes, which drive every entry of the end queue, fed the count adder
     - the count reads a kept copy of the pushes and picks from a table
   * - head stamp checks (-296 ps)
     - a header or request going straight to its head register compared its stamp after the
       late lane select
     - the stamp is checked against the counters per slot, and the lane select steers one bit

Paths between units
~~~~~~~~~~~~~~~~~~~

Every signal toward a neighbour leaves one of our flops, apart from the crossing head's valid and
the two row streams. The inputs come from flops of their drivers, apart from the request path's
and the local completer's readies and the atomic engine's number take, which are splits.

.. list-table::
   :header-rows: 1

   * - Signals
     - Form
     - Our side
   * - ``oq_tx_post_hdr``, ``oq_trk_np``, ``oq_lcq_np``, ``oq_regs_post``, the ``_enq`` flags,
       the credit returns, ``oq_err_flush_done``
     - leave a flop
     - head, steering and credit registers
   * - ``oq_trk_np_valid``, ``oq_lcq_np_valid``, ``oq_regs_post_valid``
     - leave a flop
     - offer flops loaded with the head's next valid and stamp state
   * - ``oq_trk_inflight_inc``, ``oq_trk_inflight_win``
     - leave a flop
     - registered in the steering stage
   * - ``oq_seq_count``, ``oq_atm_seq``, ``oq_tx_seq_next``, ``oq_tx_seq_after``
     - leave a flop
     - registered numbers (section Sequence numbers)
   * - ``oq_tx_post_valid``
     - split
     - offer flop gated by the flush
   * - ``oq_tx_row``, ``oq_tx_row_valid``, ``oq_tx_row_last``, ``oq_regs_row``,
       ``oq_regs_row_valid``, ``oq_regs_row_last``
     - split
     - output FIFO read select and the late pop select
   * - ``oq_tx_row_tlp_done``, ``oq_tx_row_tlp_bad``, ``oq_tx_row_next_bad``
     - split
     - a select among registered end flags by the late end pop count
   * - ``xl_oq_slot``, ``xl_oq_steer``, ``tx_oq_post_ready``, ``tx_oq_row_pop``,
       ``regs_oq_post_ready``, ``regs_oq_row_pop``, ``regs_oq_post_done``, ``err_oq_far_down``,
       ``trk_oq_age_tick``, ``trk_oq_np_hold``
     - driven from flops
     - steering, head takes, late pop registers
   * - ``trk_oq_np_ready``, ``lcq_oq_np_ready``, ``atm_oq_seq_take``
     - split
     - head takes, number picks

The changes that brought the unit's ports to these forms are the following.

* Translation decodes the queue, class, credits and row counts of each header (``xl_oq_steer``),
  so steering starts from flops. ``xl_oq_slot`` missed by 54 ps before.
* The register file and the memory's posted port pop from flops, and the split takes the
  memory's last flag from a flop (the register file description, section Writes). The loop from
  our local row outputs through the split and the register file back to our head take missed by
  up to 1.4 ns in the register file before.
* The consumer's row pop is a ready, so the egress drives it from a flop.
* The non-posted and local posted offers, the in-flight counts and the numbers leave flops
  (-102 ps to -235 ps before).
* The end flags toward the egress are registered from the next read position and the entries as
  the pushes leave them, so the outputs only select among flops (-29 ps before).
* A header leaving the queue has its stamp checked on the queue's data, and the egress's take
  only picks the result.

Some ports still miss, and which ones changes from run to run. We ran the unit four times while
the changes went in, with the same port forms in all four. The row outputs come from the output
FIFO of ``edy_bank_queue`` through its read select and the late pop select. ``oq_tx_row`` missed
by 169 to 229 ps in every run (285 ps before), ``oq_tx_row_last`` by 70 ps in two runs, and
``oq_regs_row`` by 26 to 52 ps in two (80 ps before). The egress copies every row it takes into
flops of its fetch buffer, so the row data is close to a signal that enters a flop there.
``xl_oq_slot`` met its budget in two runs and missed by 104 and 199 ps in the others, each time
on a different path from a header's valid (the open TLP's row count, the sequence counter's
carry). ``regs_oq_post_ready`` missed by 66 ps in the last run, because the split between the
register file and this unit is still timed as logic on both sides. The flush from the error unit
passes our offer gate into the egress, so ``err_oq_far_down`` and ``oq_tx_post_valid`` share one
budget, and they missed by 4 ps in one run. The table above gives the last run.

Primitives
----------

==================  ==========================================================================
Module              Use
==================  ==========================================================================
``edy_ram_sp``      One-port RAM, read data in the cycle after a read access only
``edy_bank_queue``  Queue in four one-port banks, several writes and reads per cycle, side bits
``edy_fifo``        Flop FIFO, first-word fall-through
==================  ==========================================================================

``edy_ram_sp`` keeps arrays of up to 4,096 bits in flops. Larger ones are tiled in width and depth
from the PDK's one-port macros. The wrapper picks the macro with the smallest total footprint,
counting a 2 um halo and a fixed charge per macro, so a 96 x 512 bank uses two 256 x 256 macros and a
16 x 474 bank two 64 x 256 macros. The simulation models in ``rtl/sim`` drive X on the read port
after a write or an idle cycle, as the macros do not hold their output. Defining
``EDY_RAM_BEHAVIOURAL`` turns every RAM into a plain array, for simulators or flows without the
models.

Verification
------------

The unit test in ``dv/unit/ord_queue`` drives random slots against a TLP-level Python model and
checks every output: headers and sequence numbers, row contents, last flags and end state, request
operands and ages, local-order stamps, window increments, ``oq_seq_count``, ``oq_atm_seq`` against a random stream
of atomic takes and the credit returns. The bound checkers check the queue bounds, credits never
returned ahead of use, sequence numbers rising with every crossing write, offers held until taken,
crossing headers offered regardless of non-posted state, no crossing request offered while the
flush is reported done and no non-posted header credit returned in the cycle after a hold.

=====================================  ==============================================================
Test                                   What it shows
=====================================  ==============================================================
random_mix                             all destinations, bad ends, backpressure, every credit back
slow_consumers                         every queue filled to its credit limit
dr8_unaligned_fill                     60 writes of 272 bytes at offset 0x3C fill 360 rows, all come
                                       out intact
local_order_stamps                     local writes performed late hold back later requests and
                                       writes
far_down_flush                         flush empties the FIFO, credits return, numbering resumes
atomic_numbers                         atomic takes in 60% of cycles between writes, up to three
                                       numbers a cycle
cut_through_latency                    header and first row offered two cycles after arrival
np_offer_timing                        a request into an empty queue offered two cycles after its
                                       end, 200 requests back to back taken at one per cycle, then
                                       under backpressure
tx_pop_as_ready                        the egress's pop held high as a ready: a row taken the cycle
                                       it is shown, 64 writes of 512 bytes passing with the last row
                                       taken at most six cycles after it arrived, backpressure, and a
                                       far-side drop with the ready high
far_down_requests_behind_local_writes  40 crossing requests behind 30 local writes never performed
                                       leave within 48 cycles of a far-side drop, the flush is done
                                       only after the last one, and requests sent once the far side
                                       is back wait for their local writes again
posted_header_room                     rows of 80 one-row writes taken with no header taken: 64
                                       headers held and no more sent until the egress takes headers
np_credit_hold                         non-posted header credits stop in the cycle after the hold
                                       rises while data and posted credits flow, every freed header
                                       comes back within 26 cycles of its fall, and a hold toggled
                                       every few cycles loses or repeats none
=====================================  ==============================================================
