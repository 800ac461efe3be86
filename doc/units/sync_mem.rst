Synchronization memory and local completer
==========================================

The synchronization memory (``edy_sync_mem``) is one memory of ``SYNC_KIB`` KiB that both hosts
reach through BAR4. We build it from four banks of ``edy_ram_sp``, 128 bits wide, and interleave
them on 16-byte words, so word *w* of a 64-byte row lives in bank *w* at the row's index. A posted
row or a read of a row therefore touches each bank at most once, and the four banks work in
parallel.

Each side reaches every bank through two ports: a posted port fed from its local posted FIFO head,
and a non-posted port fed from its local completer (``edy_lcq``). The four ports are numbered
posted A, non-posted A, posted B and non-posted B, and each bank grants one of them per cycle round
robin. The pointer moves to the port after the one granted.

Bank pipeline
-------------

A bank (``edy_sync_bank``) has three stages.

====================  ======================================================================
Stage                 Work
====================  ======================================================================
grant                 arbitration, then the RAM access (a read, or the write of a full word)
data (``_d``)         RAM data or the word being written back, byte merge of a partial
                      write, operand alignment of an AtomicOp, read data to the port
write-back (``_w``)   AtomicOp ALU (``edy_atomic_alu``) and the RAM write of the new word
====================  ======================================================================

A full-word write takes one bank cycle. A partial write or an AtomicOp reads the word in its grant
cycle, computes in the next two, and writes the word back two cycles after its grant. In that
cycle the RAM port belongs to the write-back, so the bank grants nothing.

Two rules of the protocol model (see the Protocol model page, pipeline rules P5 and P6) keep the
pipeline equal to a memory that executes accesses one at a time in grant order:

* The data stage takes the word that the write-back stage is writing in the same cycle, instead of
  the RAM data, when both are the same word. A read-modify-write granted in the cycle after another
  one to the same word reads the RAM before that write lands, and this bypass gives it the new
  value.
* A full write waits while a read-modify-write sits in the data stage, because a write-back of its
  word would otherwise land on top of it one cycle later.

A stream of FetchAdds to one word from any mix of ports is granted two in a row, then the bank is
busy with their two write-backs, so two complete every four cycles. The second of each pair
always takes its old value from the bypass.

The bank applies the second rule to every word, not only to the word of the read-modify-write,
because the row compare sat on the grant path ahead of the RAM pins. A held full write loses one
cycle at most, since the next cycle belongs to the write-back and grants nothing anyway. The bank
then behaves as if the write's port had raised valid one cycle later, which the protocol model
already covers, so the model was not run again for this change.

For timing the ALU has the write-back stage to itself. Its 64-bit add or 128-bit compare starts from
flops, and the add takes the upper half both ways and picks one by the carry of the lower half. An
AtomicOp is carried with its operand at bit 0 and a lane (address bits 3 to 2). The data stage
decodes, into flops for the write-back stage, which result dword each dword of the word takes, so
the result goes back into place through one AND-OR instead of a shift by the lane. For the same
reason the data stage aligns a bypassed word straight from the ALU result, with these selects
moved by its own lane, and only the bypass multiplexer follows. A CAS that fails writes nothing in
its write-back cycle and is not bypassed, because the RAM still holds the word it read. Its compare
therefore only gates the RAM write enable and the bypass, and never selects result bits.

The RAM port is driven by its own copies of the arbiter decision: the granted port in binary, and
the winner between the two posted ports for the write data. Each may differ from the one-hot grant
where the RAM ignores it, so synthesis keeps them apart, and the fan-out of the grant over the
whole request stays off the RAM pins. Each port's request states up front whether its word is needed and
whether all 16 bytes are written, so the arbiter starts from flops.

Ports
-----

The posted port (``edy_sync_post_port``) takes a row from the FIFO head into an input register,
and from there into a two-row buffer (``edy_sync_queue2``, whose front entry sits in its own
register so that the bank requests leave flops). The input register keeps the FIFO head away from
the byte-enable logic. The pop of a row leaves a flop in the cycle after the row was taken, while
the FIFO still shows the row, so the port takes nothing in that cycle and takes at most one row
every two cycles. A pop that followed the FIFO's valid within the cycle closed a loop through the
ordering queue, the split and the port that did not fit the clock. A row reaches the buffer in the
cycle its pop is out. The port
works out the byte enables of the row between the two: the first dword of the write uses First DW
BE, the last one Last DW BE, and dwords outside the write are off. Each word of the front row with
an enabled byte is offered to its bank, as a full write when all 16 bytes are on and as a partial
write otherwise. The row leaves the buffer when its last word is granted. When that row is the last
of its write, the port reports the write performed in the next cycle (``sync_split_done``).

The non-posted port (``edy_sync_np_port``) holds two accesses from the local completer. A read
names a row and a mask of its words, and an AtomicOp names one word with its operation, size, lane
and operands. The words come back from the data stages one cycle after their grants and are
gathered into a row, which goes back to the local completer in access order, one cycle after the
last word arrived. The port has no back-pressure on this return, because the local completer
reserves the room first.

======================  =========  ============================================================
Port of edy_sync_mem    Direction  Meaning (one of each per side)
======================  =========  ============================================================
``split_sync_valid``    in         a row of a memory write is offered at the local posted head
``split_sync_post``     in         the write's header (``local_post_t``)
``split_sync_row``      in         the row, in address-aligned format
``split_sync_last``     in         the row is the last of its write
``sync_split_pop``      out        the row shown is taken, from a flop
``sync_split_done``     out        a write was performed (its last bank write was granted)
``lcq_sync_valid``      in         an access from the local completer (``sync_np_t``)
``lcq_sync_access``     in         the access
``sync_lcq_ready``      out        the non-posted port has room
``sync_lcq_rd_valid``   out        the row of the oldest read or AtomicOp is returned
``sync_lcq_rd_row``     out        the row, with each word read at its place
======================  =========  ============================================================

Local writes in order
---------------------

The local posted FIFO head serves the register file and the memory, and
``edy_local_post_split`` gives each head to one of them by its destination. The register file
is held off while a write taken by the memory has not been reported performed. Both pop from
flops, one cycle after they decide, and the split takes the last flag of the row that the
memory pops from a flop of its own, so the readies toward the ordering queue come from flops. The
register file reports a write with its pop and the memory in the cycle after its last grant, so
the two reports never meet in one cycle and the ordering queue's performed count
(``regs_oq_post_done``) rises in arrival order.

A local read or AtomicOp leaves the ordering queue only when the performed count has reached its
stamp (rule P7). For example, host A posts a partial write to a word that waits behind host B's
writes to the same bank, then sends a FetchAdd to that word. The FetchAdd leaves the ordering queue
only after the write's grant, and a grant is enough because the bypass hands the FetchAdd the
written value even when it is granted in the very next cycle.

The order holds in one direction only. A write that arrives after a read or AtomicOp of the same
host goes through the local posted FIFO while the read waits in the non-posted queue, so it may be
performed first and show in the read's data, as the PCIe ordering table allows. Holding the write
back would make posted traffic wait on non-posted requests, and through the reservation of
completion room, on the egress.

Local completer
---------------

``edy_lcq`` takes one request per cycle from the local non-posted queue into an input register,
classifies it in the next cycle and keeps two classified requests. It registers the Max_Payload_Size
and RCB of its side, so a change of either applies from the cycle after. A walker then makes one
step per cycle:

* a reject (Unsupported Request or Completer Abort) makes its data-less completion;
* a register read is sent to the register file and makes its completion;
* an AtomicOp to BAR4 is sent to the non-posted port and makes its completion;
* a memory read takes one step per 64-byte row it covers, sends each row's read to the
  non-posted port with the mask of the words it needs, and makes a completion at each row where
  a piece starts.

A memory read is split into pieces that end on the requester side's Read Completion Boundary (64
bytes, or 128 with ``rcb_128``) and carry at most its Max_Payload_Size. The first piece runs from
the start of the read to the last RCB boundary within one Max_Payload_Size of it, and every later
piece is one Max_Payload_Size long, so all inner boundaries fall on rows. Classification works out
the length of the first piece, and each step keeps the dwords and bytes left from the next row in
flops, so a step takes a piece's length and byte count without an add, compare and subtract in a
row. For example, a 300-byte
read at 0x1030 with a Max_Payload_Size of 128 bytes and a 64-byte RCB gives pieces of 80, 128 and 92
bytes, with byte counts 300, 220 and 92 and lower addresses 0x30, 0x00 and 0x00.

Every step that reads data first reserves a row in the eight-row queue toward the egress, so read
data always has room and the memory and the register file never wait on the egress. Data from the
register file and from the memory enters that queue in step order, because a step of one source
waits until the other source has nothing in flight. Register reads are rare, so this costs
nothing. Every completion with data is stamped with the posted count toward the requester's side
when its header is made.

The egress takes the headers from a four-entry queue and the rows from the row queue, up to two
per cycle. A completion with data has ((lower address mod 64, rounded down to a dword) + 4 x
Length + 63) / 64 rows, and a data-less one has none. Rows may follow after the header was taken.

Link drops
----------

When a host's link drops, its requests to BAR0 and BAR4 that were already received must still be
performed in order, so that an AtomicOp among them changes the memory, but none of them may be
answered, even after the link has come back. We let the walker perform them as usual and drop their
completions in the completer, which also frees the header and row room they took.

A request belongs to the old link when it entered the local non-posted queue of the ordering queue
in or before the last cycle with ``err_lcq_down`` high. The ordering queue flags every request that
enters that queue (``oq_lcq_np_enq``), and from there to the step that ends it the requests stay in
order. The orphans are therefore always the oldest ones, and, as in the lock stage, a count of them
is enough. ``open_q`` counts the requests between their entry and their last step. In every cycle
with ``err_lcq_down`` high the orphan count is set to ``open_q`` (with this cycle's entries and
ends), and each end of a request lowers it by one. A step is an orphan when the count is not zero
or the side is down in that cycle. The queue never holds more than ``NPH_ADV`` requests and three
more wait in the completer, so both counts are 7 bits wide.

The header queue keeps a count of its own orphans at its front. A header takes the mark of the step
that made it, and every queued header is marked in a down cycle. An orphan header is never offered
to the egress. We drop it ourselves, once the egress has taken every row of the headers it was
given, because the rows of the dropped header come next in the row queue. Its row count, by the
formula above, then goes into a drop count, and rows leave the front of the row queue at up to two
per cycle while the egress sees none. Headers given after a drop have their rows behind the
dropped ones, so only the drop waits.

The egress drops the completions it was given before the fall while its side is down, and it may
wait for their rows. ``lcq_err_flush_done`` tells the error unit that the egress owes us no rows,
and it stays low for three cycles after that so that the egress can drop its two data-less heads.
The side leaves its down state only with it high, so no completion of the old link is left in the
egress when new requests are answered.

For example, host B has 12 register reads, 8 memory reads of 512 bytes and 20 FetchAdds to one
word outstanding, the egress has stalled, and link B drops for 16 cycles. The header queue is
marked at once and the 40 requests are counted as orphans. The walker goes on with them, and their
headers and rows are dropped as fast as they are made. A register read that host B sends in the
first cycle after the down state is not counted and is answered, the word has grown by exactly 20,
and the completer takes four headers and eight rows again when the egress stalls.

================================  =========  ===================================================
Port of edy_lcq                   Direction  Meaning
================================  =========  ===================================================
``oq_lcq_np_valid``, ``_np``      in         local non-posted request and its operands
``lcq_oq_np_ready``               out        request taken
``lcq_regs_rd_*``                 out        register read (address, two dwords)
``regs_lcq_rd_valid``, ``_data``  in         register data, in order
``lcq_sync_valid``, ``_access``   out        memory access, offered only with ``sync_lcq_ready``
``sync_lcq_rd_valid``, ``_row``   in         memory row, in order
``lcq_tx_cpl_valid``, ``_cpl``    out        completion header (``cpl_out_t``)
``tx_lcq_cpl_ready``              in         header taken
``lcq_tx_row_valid[1:0]``         out        payload rows at the front of the row queue
``lcq_tx_row[1:0]``               out        the rows, row 0 first
``tx_lcq_row_pop[1:0]``           in         rows taken, ``[1]`` only with ``[0]``
``oq_lcq_np_enq[1:0]``            in         requests entering the local non-posted queue
``err_lcq_down``                  in         the side is in its down state
``lcq_err_flush_done``            out        nothing of the old link is left in the egress
================================  =========  ===================================================

Verification
------------

``dv/unit/sync_mem`` runs the memory at 16, 128 and 256 KiB against a serial model. The model
follows the bank grants and applies every access to a byte memory in grant order, then checks every
returned word, every performed report and its cycle, and the memory contents at the end. Its bytes
are unknown until written, as the memory is not cleared. The bound checkers check one grant per
bank, grants only to requesting ports, no grant in a write-back cycle, the full-write hold, the
bypass, requests held until granted and granted within 24 cycles, and the port handshakes. The
``sim-test`` goal runs the same tests at the default size on the four-state simulator, where an
unknown RAM word that reached a returned byte would fail the test.

=================================  ===========================================================
Test                               What it shows
=================================  ===========================================================
random_mix                         full and partial writes, reads and AtomicOps of every size
                                   from all four ports on five rows, with gaps in the offers
one_word_contention                all four ports on one word
hot_fetchadd_one_side              400 FetchAdds to one word from one port, with the rate
hot_fetchadd_both_sides            300 from each side to one word, distinct results, exact sum
p5_partial_write_then_fetchadd     rule P5 with the two offers 0 to 5 cycles apart
p6_partial_and_full_write          rule P6 with both writes in one cycle
p7_fetchadd_after_performed_write  rule P7, the FetchAdd released by the performed report
reset_in_traffic                   reset in mid-traffic, accesses in the first cycle after it
read_every_mask                    reads of every word span of a row
=================================  ===========================================================

``dv/unit/tx_arb/test_lcq.py`` runs the local completer against stand-ins for the register file,
the memory and the egress. It checks the header of every completion, the piece rules (byte
count, lower address, Max_Payload_Size and RCB) at four size and RCB settings, the row data, the
operands that reach the memory for every AtomicOp, and the old values against a serial replay.

The ``lcq`` configuration of ``dv/unit/sync_mem`` puts both local completers on the memory, with
stand-ins for the ordering queue, the register file and the egress, and holds a side down for 16
cycles or more as the error unit does. It first writes known bytes into the rows it reads through
side A's posted port, so it also runs on the four-state simulator (``sim-test``). The stand-in egress takes rows only for headers it was
given and drops those while its side is down. The test marks every request that entered the queue
in a down cycle and fails on any completion of such a request, on a request after the bounce that
is not answered, and on any room of the completer left taken once it is empty. The bound checker
keeps a scoreboard of the accepted requests with its own orphan marks and checks that each ends
exactly once, at the egress when it is new and dropped when it is an orphan, that no request is
open while the completer is empty, and that a header is dropped only when the egress owes nothing.

=============================  ======================================================================
Test (``lcq``)                 What it shows
=============================  ======================================================================
orphan_bounce_minimum          12 register reads, 8 reads of 512 bytes and 20 FetchAdds outstanding
                               at a 16-cycle bounce: none answered, the request of the first cycle
                               after is, the word grows by 20, four headers and eight rows again
orphan_bounce_in_flight        24 bounces of 16 to 40 cycles in a mixed stream with the egress
                               stalling, completions given with rows still owed, the other side busy
orphan_every_cycle_of_a_walk   a bounce starting in each of 24 cycles of three long reads
=============================  ======================================================================

==============================================  ==================================
Measurement (``make -C dv/unit/sync_mem``)       Result
==============================================  ==================================
FetchAdds to one word, one port                 400 in 801 cycles, 2.00 per FetchAdd
FetchAdds to one word, both sides               600 in 1201 cycles, 2.00 per FetchAdd
==============================================  ==================================

With the port budgets of the synthesis constraints (the synthesis notes, section Port budgets),
the memory missed on its posted ports before their pops were registered: the path from
``split_sync_valid`` to ``sync_split_pop`` ran through the unit and missed by 1,014 ps. With the
registered pop every port of the memory meets its budget, and the worst internal path (-281 ps)
runs from a bank's write stage into the address of its RAM.

Synthesis of each unit alone at the default size (``make synth SYNTH_TOP=...``), with the
controller port delays of the block's constraints on the unit's ports:

================  ======  =========  =================  ==========================================
Unit              Cells   Registers  Worst slack, ps    Worst slack with the layout estimate, ps
================  ======  =========  =================  ==========================================
``edy_sync_mem``  34,099  9,044      -137               +5
``edy_lcq``       19,715  5,882      +75                +5
================  ======  =========  =================  ==========================================

The first slack is taken with ideal clocks and wires before any repair, and the second from the
synthesis estimate of the placed design. Every failing path of the memory starts at the write-back
stage and runs through the ALU add into the RAM write data, the data-stage flops or the gathered
row of a non-posted port. Synthesis builds the add as a chain of adder cells that just meets its
own layout estimate, so runs of nearly the same logic move this slack by some 100 ps either
way. An earlier run gave -59 ps. Splitting the add into 16-bit
carry-select blocks gave -157 ps, the worst path still starting at bit 32 of the old value, so
the ALU keeps its 32-bit halves. Synthesis reports the clock as loose for both units and trades
the time its layout estimate leaves for area, which may explain why the structure of the add in
the RTL changes little. The local completer went from +28 ps to -93 ps with its orphan logic, on
the walk's piece boundary (logic the change did not touch), and to +75 ps once the piece compare
and the boundary took the row from ``row_q`` past the first step. The arbiter paths into the RAM pins met in the last run. The input registers of the posted
ports and the lane selects take the memory from 8,256 to 9,044 registers, and the input register
of the local completer takes it from 5,476 to 5,849, and the orphan counts to 5,882. Nothing was placed or routed.
