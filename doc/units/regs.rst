Register file and error log
===========================

BAR0 of each side is served by one register file (``edy_regfile``, both sides in one instance) and
the units that own the tables behind it. Translation owns ``CTRL``, the windows, the lookup
entries and the requester-ID table, the tracker owns ``WIN_INFLIGHT``, the error unit of the side
(``edy_err``) owns the error registers, and the register file itself holds ``ID``, ``CAPS``,
``STATUS`` and ``CPL_TIMEOUT``.

Register bus
------------

The register file talks to the owners over ``reg_req_t``. A request names a byte offset and
whether it covers one register or the 8-byte pair at that offset. Data is carried with the
register at the lower offset in the low dword, so a 32-bit access always uses bits [31:0]. Read
data returns exactly one cycle after the request, and an owner returns zero for any offset it does
not own. Translation and the tracker only receive reads. The error unit also receives writes.

Writes
------

Each side drains its local posted FIFO one TLP per cycle. We pop the rows of the head TLP, up to
two per cycle, and take the header together with its last row. A register write then does one of
the following:

* ``CPL_TIMEOUT`` is written here. The stored value reads back as written, and zero is passed to
  the tracker as one.
* An error register write goes out on the side's error bus in the next cycle.
* Translation offsets are ignored, because translation applied the write as it passed.
* Doorbell and scratchpad offsets are ignored, because the doorbell unit is not built yet.

Writes to the synchronization memory (``DEST_SYNC``) are popped and discarded. Every TLP taken
from the FIFO pulses ``regs_oq_post_done`` one cycle later, in the same cycle as its error bus write,
so a later read from the same host always sees it. A read from the local completer wins the error
bus, and an error register write waits in the FIFO for a free cycle.

Reads
-----

The local completer has no ready, so every read is taken. Reads go out on all three buses in the
cycle after they arrive, the answers are merged with the register file's own registers, and the
data returns on ``regs_lcq_rd_data`` three cycles after the request, in order. The bound checker
asserts that at most one owner answers for each dword. ``CAPS`` is built from the parameters
(``0x3508_0708`` in the default build), and the doorbell and scratchpad offsets read as zero.

Error unit
----------

The error unit of a side takes two events per cycle from each of the parser, translation and the
tracker, plus its own link-down event. Stage A registers the events with each header already
encoded, stage B counts them per type and picks the first-error candidate, and the registers
take the result in the cycle after, so an event shows in ``ERR_STATUS`` and ``ERR_COUNT`` three cycles
after it arrives. Several events of one type in one cycle add up, and a count saturates at
2^32 - 1. A 32-bit add does not fit the clock, so each count is kept as two 16-bit halves, and the
upper half takes the carry of the lower one a cycle later. The upper half also keeps its
successor, so a read picks the value with a pending carry included and is exact in every cycle. Register writes from the bus are decoded in the cycle
they arrive and applied in the next.

.. list-table::
   :header-rows: 1

   * - Register
     - Behaviour
   * - ``ERR_STATUS``
     - a bit is set by any event of its type and cleared by writing 1, and an event in the cycle of
       the clear leaves it set
   * - ``ERR_MASK``
     - masks the error MSI-X request, ``err_msix_req`` = any unmasked status bit, registered
   * - ``ERR_FIRST``, ``ERR_HDR_LOG``
     - the first event after the log is emptied stores its type and the header dwords of
       ``hdr_encode``; writing 1 to bit 31 empties the log, and an event in that cycle is stored
   * - ``ERR_COUNT``
     - any write clears the count, and events of that cycle are counted after the clear

Events of one cycle enter the first-error log in the order parser, translation, tracker, lower
slot first, and the link-down event last. The link-down event carries a zero header.

Down state
----------

A fall of ``cfg_err_link_up`` logs a link-down event and raises ``err_down`` in the next cycle. The
side leaves the down state once ``link_up`` is high again and the far ordering queue, the tracker
of the path into this side and this side's egress report that they have flushed. The state lasts
at least two cycles, so every unit sees ``err_down`` before its flush report is taken. A side whose
link is low out of reset is not in the down state, because no fall was seen.

Verification
------------

``make -C dv/unit/regs`` runs cocotb tests of the register file with both error units and simple
stand-ins for translation and the tracker on Verilator, with the bound checkers active. They read
every local register, merge owner answers in 64-bit reads, write ``CPL_TIMEOUT`` (including zero)
and drain synchronization-memory writes, check status, counters, masking, the first-error log
against an independent header encoder, the bus contention between an error write and reads, and
the down-state entry and exit. ``make -C dv/unit/regs_header`` compiles ``sw/edy_ntb_regs.h`` with
gcc and compares every value it defines with the RTL packages.
