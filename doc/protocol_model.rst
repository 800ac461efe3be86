==============
Protocol model
==============

The lock table, the side queue, the atomic engine, the posted stamps and the
tracker's timeout and link-down handling together form the ordering protocol
of the bridge. We checked it with two small Murphi models before the lock and
atomic RTL was written. ``model/ntb_msgs.m`` follows the messages of one
request path (host A into node B) and ``model/ntb_pipe.m`` follows the lock
stage and the synchronization-memory pipeline cycle by cycle. Both are
explicit-state models run by Rumur, and each is kept at the smallest size at
which requests collide.

Every rule that a model relies on is a constant in the model. ``model/run.sh``
checks each model with all rules in place, then clears each rule in turn and
expects a counterexample, so we know that every rule below is needed and that
the checks can fail.

Message model
=============

Host A issues a native FetchAdd (``NAT``) and an emulated FetchAdd (``EMU``)
to the same 64-byte line of node B memory, a read (``RD``) of that line, a
posted write of a flag word in node B, and a local write to a
synchronization-memory word. Node B may post one write toward host A, and it
FetchAdds the synchronization word once it sees the flag. After link A has
dropped and returned, host A may issue the read again with the same requester
ID and tag (``RD2``). ``NAT`` and ``RD`` come from one requester of host A and
``EMU`` from another, and host A tracks each request by its requester ID and
tag. The bridge has one lock entry, two tags, a side queue
and one posted sequence counter per egress. Egress B merges its two posted
sources (the crossing FIFO and the atomic engine) by sequence number.

Node B applies a posted write when egress B sends it and executes non-posted
requests later in any order, which is what the PCIe passing rules allow. It
may also never answer. A timeout may end any request at any step between
acceptance and its completion, and each link may drop and return once at any
step.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Meaning
   * - ownership
     - At most one atomic owns the line. An atomic owns it from the lock stage until its effect is applied or can no longer happen.
   * - data
     - The line always equals the number of FetchAdds applied, so no update is lost. Old values returned with a successful completion are distinct. An atomic that completed successfully has taken effect.
   * - order
     - A request reaches node B only after every posted write that host A sent before it. A successful completion reaches host A only after node B's write that reached the bridge before it. A read returns no value older than an atomic that had completed before the read was sent. Node B's FetchAdd after the flag sees host A's earlier local write. Same-line requests pass the lock stage behind every earlier atomic.
   * - unexpected message
     - A completion on a free tag, a completion that matches another request's tag, and a completion that host A is not waiting for are errors.
   * - progress
     - From every state, a state is reachable in which every request has finished and every queue, tag and lock is empty. Host A gets exactly one completion per request, or none for a request it lost with its link.

The full product of these actors did not finish in five minutes, so
``run.sh`` checks the message model in five scenarios. The progress scenario
has no timeouts and a node B that always answers, because a timeout would
otherwise end every stuck request and hide a deadlock.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Scenario
     - Contents
   * - atomics
     - ``NAT``, ``EMU``, ``RD``, the flag write, node B's write, timeouts, link B drop
   * - requester link
     - ``NAT``, ``RD``, ``RD2``, node B's write, timeouts, both link drops
   * - local order
     - ``EMU``, the local write, the flag write, node B's FetchAdd, timeouts, link B drop
   * - local and link
     - ``NAT``, ``RD``, ``RD2``, the local write, the flag write, node B's FetchAdd, timeouts, both link drops
   * - progress
     - ``NAT``, ``EMU``, ``RD``, ``RD2``, the flag write, both link drops, no timeouts

Pipeline model
==============

The lock stage has a compare stage and an update stage. The compare stage
matches the request's line against the lock table and the side queue and
decides to grant or to park. The update stage writes the lock entry or pushes
the request into the side queue at the end of its cycle. A release by the
tracker or the atomic engine frees its entry at the end of the cycle and
numbers the atomic's write. Parked requests enter the compare stage ahead of
the crossing queue head. The model has five requests, each an atomic or a
read to one of three lines, two lock entries, a three-entry side queue and a
two-entry crossing queue, with arrivals and releases in any cycle.

The synchronization memory is one bank with two words and four ports (posted
and non-posted of each side), granted round robin. A granted access reads the
RAM, or writes it if it is a full write. One cycle later the data stage takes
the RAM data, or the result that is being written back to the same word in
that cycle, and computes the new value. A read-modify-write result is written
back two cycles after its grant, and that cycle the RAM port belongs to the
write-back, so nothing is granted. A stream of FetchAdds to one word
therefore completes two in four cycles. A full write waits while any
read-modify-write is in the data stage, whatever its word, as the RTL does
(rule P6). Each host runs a fixed program. In the mixed program host A posts
a partial write to word 0 and then FetchAdds and reads it, while host B
FetchAdds word 0, writes it whole and FetchAdds word 1. The cross-word program
is the same with host A's partial write and FetchAdd on word 1, so host B's
full write of word 0 meets read-modify-writes of the other word. In the
FetchAdd program each host sends two FetchAdds to word 0 and a read. Ports
raise valid in any cycle and hold it until granted.

Accesses are checked against a serial memory updated in grant order. Every
returned value must equal the serial value, the RAM must equal the serial
memory whenever the pipeline is empty, and a FetchAdd stream must return
distinct values and end at the exact sum. A non-posted access must not be
granted before its host's earlier posted writes. The lock stage checks
ownership, same-line order, the stamp of every granted request against the
write of the atomic it follows, and that the compare stage never stalls.

Rules for the RTL
=================

The models hold with the rules below. The ones marked new are not in the
plan as reviewed. M3 and M6 change what a host can see (a later atomic to the
line waits for a timed-out native atomic, and an emulated atomic completes
only once its write has left), so the interface specification must state
them.

.. list-table::
   :header-rows: 1
   :widths: 6 64 10 20

   * - Id
     - Rule
     - Source
     - Constant
   * - M1
     - A crossing non-posted request takes its stamp when it leaves the lock stage, whether from the crossing queue or the side queue, and the atomic engine stamps its read again at issue. A stamp taken at dispatch alone is too early.
     - new
     - ``STAMP_AT_LOCK_EXIT``
   * - M2
     - Egress B sends posted TLPs of both sources strictly in sequence order.
     - DR1
     - ``POSTED_IN_SEQ_ORDER``
   * - M3
     - A native atomic that times out after it was sent keeps its lock entry until its tag leaves quarantine.
     - new
     - ``NATIVE_LOCK_UNTIL_QUIET``
   * - M4
     - A tag that timed out after its request was sent is quarantined until the late completion arrives, the far link drops, or the fixed quarantine ends.
     - R2-3
     - ``TAG_QUARANTINE``
   * - M5
     - At link-down every request of that side's host still in the bridge is marked orphaned, and its completion, Completer Abort included, is dropped even after the link returns.
     - R2-4
     - ``ORPHAN_AT_LINK_DOWN``
   * - M6
     - The atomic engine releases the line when its write has a sequence number, but it sends the old value to the requester only after the write has left egress B. If the far link drops first, the atomic ends with Completer Abort.
     - new
     - ``ATOMIC_CPL_AFTER_WRITE``
   * - M7
     - A crossing posted write or request waits until its host's earlier local writes are performed.
     - R2-2
     - ``CROSSING_AFTER_LOCAL``
   * - M8
     - When a link-down flush drops posted TLPs toward a side, that egress's sent count is set to its enqueued count.
     - new
     - ``FLUSH_ADVANCES_SENT``
   * - P1
     - The compare stage also matches the line of an atomic granted in the update stage.
     - new
     - ``COMPARE_SEES_UPDATE``
   * - P2
     - A request from the crossing queue parks when any request of its line is parked or being parked, even if the line is unlocked.
     - new
     - ``PARK_BEHIND_PARKED``
   * - P3
     - A parked request leaves only when its line is unlocked, no atomic of its line is in the compare or update stage and no older request of its line is still parked, so a request never parks twice.
     - new
     - ``EXIT_WAITS_FOR_LINE``
   * - P4
     - The crossing queue head enters the lock stage only when the side queue has room for it after the parks in flight, and, for an atomic whose line is free, when a lock entry is left after the grants in flight. A parked atomic leaves only when such an entry is left. The compare stage never stalls.
     - new
     - ``ADMIT_BEFORE_COMPARE``
   * - P5
     - The data stage takes the result being written back to the same word instead of the RAM data.
     - plan
     - ``RESULT_BYPASS``
   * - P6
     - A full write is not granted while a read-modify-write of any word is in the data stage.
     - new
     - ``FULL_WRITE_WAITS_RMW``
   * - P7
     - A local non-posted access is granted only after its host's earlier local writes were granted. Grant is enough because of P5, so the access need not wait for the write-back.
     - DR7
     - ``NP_AFTER_LOCAL_WRITES``

Choices we made
===============

The plan left these open, and the models fix them as follows.

* The atomic engine takes the tag for its read from the tracker's pool, so the
  quarantine rules apply to it.
* Once the read data has reached the engine, the atomic commits. A timeout
  after that still ends the request with Completer Abort, but the write is
  sent. A requester that gets Completer Abort for an atomic cannot tell
  whether it took effect, the same as for a native atomic whose completion
  is lost.
* Reads take no lock. A read to a locked line parks like an atomic.
* A request that arrives while the far side is in its down state gets
  Completer Abort at once, without a stamp.
* A lock release and a lock-entry write are seen by the compare stage in the
  cycle after, with no bypass of the release.
* Parked requests have priority over the crossing queue head at the compare
  stage, and the oldest parked request whose line is free leaves first.
* In the synchronization memory a full write writes the RAM in its grant
  cycle, a partial write or atomic writes it two cycles later, and the
  round-robin pointer moves past the granted port.

Counterexamples for tests
=========================

Each row is a counterexample that a model found with the rule removed, and
each should become a test. The message cases are top-level tests and the
pipeline cases are unit tests of the lock stage and the synchronization
memory.

.. list-table::
   :header-rows: 1
   :widths: 5 45 32 8

   * - Rule
     - Stimulus
     - What went wrong
     - Check
   * - M1
     - Host A sends an emulated FetchAdd and then a native FetchAdd to the same line. The crossing queue head is held (by a full lock table or by the tracker) until the emulated one's read returns, and the engine's write gets its number and releases the line.
     - The native FetchAdd passes the lock stage with its dispatch stamp, reaches node B before the engine's write and is overwritten. Both return 0 and the line ends at 1.
     - data
   * - M2
     - The engine's write gets number 1 and a native FetchAdd to the line leaves the lock stage with stamp 1. Host A then posts the flag write (number 2), and the engine's write waits for credit while the flag write is sent.
     - The sent count reaches 1, the FetchAdd leaves before the engine's write and its increment is lost.
     - data
   * - M3
     - A native FetchAdd is sent and node B is slow. It times out, and an emulated FetchAdd to the same line is waiting.
     - The emulated one takes the line while the native one can still execute at node B, so two atomics own the line.
     - ownership
   * - M4
     - A native FetchAdd on tag 0 times out after node B has executed it, and a read takes tag 0 before the late completion arrives.
     - The late completion is matched to the read and returned as its data (or, with no read waiting, arrives on a free tag).
     - unexpected message
   * - M5
     - A native FetchAdd and a read are outstanding when link A drops. The link returns, and the FetchAdd then times out (or its completion arrives).
     - The Completer Abort or the data goes to host A, which no longer waits for it and may have reused the tag.
     - unexpected message
   * - M6
     - An emulated FetchAdd gets its read data and the old value is sent to host A. Link B drops before the engine's write has left egress B.
     - Host A has a successful FetchAdd that never reached node B memory.
     - data
   * - M7
     - Host A writes a synchronization word while the local FIFO is slow, then writes a flag to node B through an empty crossing FIFO. Host B sees the flag and FetchAdds the word.
     - The FetchAdd returns the old value.
     - order
   * - M8
     - An emulated FetchAdd's write is queued (number 1) when link B drops. After the link returns, host A posts the flag write (number 2) and sends a read.
     - The flag write waits for number 1, which was dropped, and the read waits for the flag write, so nothing toward node B moves again.
     - progress
   * - P1
     - Two atomics to one line arrive in consecutive cycles with the line free.
     - The second is compared before the first's entry is written and both are granted, or with the other entry in use the compare stage stalls for want of an entry.
     - ownership
   * - P2
     - Atomics A0 and A1 and then A3 to one line (with a read to the other line between them). A1 parks behind A0. A0 releases in the cycle that A3 enters the compare stage.
     - A3 finds the line free and is granted ahead of the older A1.
     - order
   * - P3
     - A0 holds a line, A1 and A2 of that line park behind it, and later requests of the line follow. A0 releases.
     - A1 and A2 leave in consecutive cycles. A2 finds A1 in the update stage, parks again behind younger requests and runs after them.
     - order
   * - P4
     - A0 holds a line, the side queue fills with requests of that line, and the next request of that line is held in the compare stage for side-queue room.
     - After A0 releases, the parked requests cannot enter the occupied compare stage and nothing moves again.
     - progress
   * - P4
     - A1 holds line 1 and A2 of line 1 parks behind it. A1 releases while atomics to lines 0 and 2 follow in the crossing queue and take both entries.
     - A2 leaves the side queue with no entry left and stalls the compare stage, and the crossing queue with it, until some atomic finishes.
     - stall
   * - P5
     - Host A posts a partial write to a word and then FetchAdds it, each port raising valid one cycle after the other.
     - The FetchAdd is granted in the cycle after the partial write and reads the RAM before the write-back.
     - data
   * - P6
     - Host A posts a partial write and host B a full write to one word in the same cycle.
     - The full write is granted the cycle after the partial write, and the partial write's write-back then overwrites it.
     - data
   * - P7
     - Host A posts a partial write that waits at its local FIFO head, then FetchAdds the same word.
     - The FetchAdd wins the bank and reads the word before the write.
     - order

Second review cases
===================

Three cases of the second review of the plan were put to the message model.
A local write followed by a crossing flag write and the far host's FetchAdd
(R2-2) returns the new value with M7 and the old value without it. A
timed-out tag is never reused while its late completion is in flight with M4,
and without it the late completion reaches the tag's next owner. A
requester's link that drops and returns while its request is outstanding
never gets that request's completion with M5, and without it gets a
Completer Abort or data it is not waiting for. The same model found that a
timed-out native atomic must keep its line for as long as its tag (M3).

Running the models
==================

``make model`` runs ``model/run.sh``, which generates each verifier with
Rumur, compiles it with ``gcc -O2 -mcx16`` and runs it. The script exits
non-zero if a run fails to build, runs past five minutes, finds a violation
with the rules in place, or finds none with a rule removed. Generated files
and logs go to ``build/model``, and the log of a run holds its
counterexample trace. ``MODEL_THREADS`` sets the verifier's threads
and ``MODEL_TIME_LIMIT`` the limit in seconds.

.. list-table::
   :header-rows: 1
   :widths: 34 22 14 30

   * - Run
     - States
     - Time
     - Result
   * - message model, atomics
     - 1,260,342
     - 111 s
     - no violation
   * - message model, requester link
     - 173,590
     - 6 s
     - no violation
   * - message model, local order
     - 2,463
     - 0 s
     - no violation
   * - message model, local and link
     - 1,902,192
     - 112 s
     - no violation
   * - message model, progress
     - 789,576
     - 70 s
     - no violation
   * - pipeline model, lock stage
     - 714,202
     - 79 s
     - no violation
   * - pipeline model, mixed accesses
     - 821
     - 1 s
     - no violation
   * - pipeline model, FetchAdd streams
     - 282
     - 0 s
     - no violation
   * - pipeline model, cross-word accesses
     - 621
     - 1 s
     - no violation
   * - 15 runs with one rule removed
     - 40 to 725,902
     - 0 to 73 s
     - counterexample each

These are the results of ``make model`` with ``MODEL_THREADS=1`` and ``MODEL_JOBS=1`` on a
shared 8-core machine under a load of about 20, after P6 became the stricter rule above. The
whole script took 17 minutes 43 seconds, of which 9 minutes went to running the 24 verifiers and
the rest to generating and compiling them. No run came near the five-minute limit. The stricter
P6 left the state count of the mixed program unchanged, because in that program a full write only
ever waits behind an access to its own word. The cross-word program was added for that reason,
and it holds with the stricter rule. The run without P6 still fails in the mixed program, as
before, so no new counterexample came out of this run.

What the models leave out
=========================

* Only the request path from host A into node B is modelled. The other path
  is the same with the sides swapped.
* Atomics are FetchAdd only. Swap, CAS and a failed CAS (which writes
  nothing) are not modelled, and neither are AtomicOp operands or sizes.
* A request has one completion. Split reads, completions split at the RCB,
  reassembly and completion checks other than the tag are left out.
* Host A's own posted write to a locked line, which may land between the
  emulated read and write and be overwritten, is not modelled.
* Credits, Max_Payload_Size splitting, cut-through and ``nullify`` are left
  out. A posted write that egress B has sent is taken as delivered, so a
  link drop after the write left egress B but before node B received it is
  not covered. That window remains for M6.
* Each link drops at most once, the flush is one step rather than up to 400
  cycles, and a side leaves its down state as soon as its link returns.
* A timeout may fire at any step, which covers every timeout value but says
  nothing about the timeout bound itself.
* The message model runs in five scenarios rather than as one product. No run
  has both atomics together with the local write, the emulated atomic meets a
  link A drop only without timeouts, and node B's write never meets the local
  write.
* The lock stage model stops at the grant. Tag allocation and side-queue
  timeouts are left out.
* The synchronization memory is one bank with two words and fixed programs.
  Bank interleaving, completion-room reservation and the FetchAdd rate of
  one per two cycles are not checked by the model.
