"""Synchronization memory as the reference model sees it."""

from __future__ import annotations

import collections
import dataclasses

from .tlp import CPL_SC, Kind, Tlp, atomic_operand_bytes

WORD_BYTES = 16
UNKNOWN = -1


@dataclasses.dataclass
class WordOp:
    """One host's access to one 16-byte word, in that host's order."""
    host: int
    serial: int
    kind: Kind
    # written bytes (None where not enabled), or the touched bytes of a read
    data: tuple = ()
    offset: int = 0
    size: int = 0
    operand: bytes = b""
    # non-posted: completion data per byte of the word, once it has been seen
    seen: dict | None = None
    resolved: bool = False
    maybe: bool = False
    # stores (or other accesses) of the same host that arrived before this one
    before: int = 0


def atomic_result(kind: Kind, old: int, operand: bytes, size: int) -> int:
    mask = (1 << (8 * size)) - 1
    if kind == Kind.FETCHADD:
        return (old + int.from_bytes(operand, "little")) & mask
    if kind == Kind.SWAP:
        return int.from_bytes(operand, "little")
    compare = int.from_bytes(operand[:size], "little")
    swap = int.from_bytes(operand[size:], "little")
    return swap if old == compare else old


class Word:
    """Possible contents of one word under the accesses of both hosts.

    A state is (accesses of host A applied, accesses of host B applied, contents). Each host's
    accesses apply in its own order and the two hosts interleave freely. Posted writes are
    resolved when they arrive and reads and atomics when their completion is seen, so a state
    only ever applies resolved accesses and is checked against what they returned. We keep the
    states on the edge of the resolved region, because every later path leaves through it.
    """

    def __init__(self, contents=None):
        self.ops = [[], []]
        self.base = [0, 0]
        self.states = {(0, 0, tuple(contents) if contents else (UNKNOWN,) * WORD_BYTES)}
        self.failed = None

    def add(self, op: WordOp) -> int:
        self.ops[op.host].append(op)
        op.resolved = op.kind == Kind.MWR
        self._advance()
        return self.base[op.host] + len(self.ops[op.host]) - 1

    def frontier(self, host: int) -> int:
        ops = self.ops[host]
        for index, op in enumerate(ops):
            if not op.resolved:
                return self.base[host] + index
        return self.base[host] + len(ops)

    def settled(self) -> bool:
        return all(self.frontier(host) == self.base[host] + len(self.ops[host]) for host in (0, 1))

    def _successors(self, op: WordOp, contents: tuple):
        if op.kind == Kind.MWR:
            new = list(contents)
            for index, value in enumerate(op.data):
                if value is not None:
                    new[index] = value
            yield tuple(new)
            return
        learned = list(contents)
        if op.seen is not None:
            for index, value in op.seen.items():
                if learned[index] not in (UNKNOWN, value):
                    return
                learned[index] = value
        if op.kind == Kind.MRD:
            yield tuple(learned)
            return
        span = range(op.offset, op.offset + op.size)
        # an atomic that may or may not have run leaves its operand unknown, which covers both
        if op.maybe or any(learned[index] == UNKNOWN for index in span):
            for index in span:
                learned[index] = UNKNOWN
            yield tuple(learned)
            return
        old = int.from_bytes(bytes(learned[index] for index in span), "little")
        new = atomic_result(op.kind, old, op.operand, op.size).to_bytes(op.size, "little")
        learned[op.offset:op.offset + op.size] = new
        yield tuple(learned)

    def _advance(self):
        limit = [self.frontier(0), self.frontier(1)]
        work = list(self.states)
        states = set(self.states)
        while work:
            state = work.pop()
            for host in (0, 1):
                position = state[host]
                if position >= limit[host]:
                    continue
                op = self.ops[host][position - self.base[host]]
                for contents in self._successors(op, state[2]):
                    after = (position + 1, state[1], contents) if host == 0 else (state[0], position + 1, contents)
                    if after not in states:
                        states.add(after)
                        work.append(after)
        self.states = {state for state in states if state[0] == limit[0] or state[1] == limit[1]}
        for host in (0, 1):
            low = min((state[host] for state in self.states), default=limit[host])
            drop = low - self.base[host]
            if drop > 0:
                del self.ops[host][:drop]
                self.base[host] = low

    def resolve(self, op: WordOp, seen: dict | None, performed: bool = False):
        """The completion of a read or atomic was seen (seen is None when it never will be). An
        atomic whose completion is never seen may or may not have run, unless it is `performed`."""
        op.seen = seen
        op.resolved = True
        if seen is None and op.kind != Kind.MRD and not performed:
            op.maybe = True
        self._advance()

    def consistent(self) -> bool:
        """False once every access is resolved and no order of them explains what was returned."""
        if not self.settled():
            return True
        corner = (self.frontier(0), self.frontier(1))
        return any(state[:2] == corner for state in self.states)

    def values(self) -> list[tuple]:
        corner = (self.frontier(0), self.frontier(1))
        return sorted({state[2] for state in self.states if state[:2] == corner})

    def collapse(self):
        """Contents after a reset: a byte stays known only if no access still in flight can change it."""
        candidates = [state[2] for state in self.states]
        touched = set()
        for host in (0, 1):
            for op in self.ops[host]:
                if op.kind == Kind.MWR:
                    touched.update(index for index, value in enumerate(op.data) if value is not None)
                elif op.kind != Kind.MRD:
                    touched.update(range(op.offset, op.offset + op.size))
        contents = []
        for index in range(WORD_BYTES):
            seen = {state[index] for state in candidates}
            contents.append(seen.pop() if len(seen) == 1 and index not in touched else UNKNOWN)
        self.__init__(contents)

    def force(self, contents: tuple):
        """Start again from known contents after a reported failure, so one fault is reported once."""
        corner = (self.frontier(0), self.frontier(1))
        self.states = {(corner[0], corner[1], tuple(contents))}
        for host in (0, 1):
            del self.ops[host][:corner[host] - self.base[host]]
            self.base[host] = corner[host]


class PassingWord(Word):
    """The same word for the reading in which a host's store may pass its own earlier reads and
    atomics. A state then holds, per host, the stores and the other accesses applied so far, and
    an access still waits for every earlier store of its host."""

    def __init__(self, contents=None):
        self.writes = [[], []]
        self.others = [[], []]
        self.write_base = [0, 0]
        self.other_base = [0, 0]
        self.states = {((0, 0), (0, 0), tuple(contents) if contents else (UNKNOWN,) * WORD_BYTES)}
        self.failed = None

    def add(self, op: WordOp):
        host = op.host
        op.resolved = op.kind == Kind.MWR
        if op.kind == Kind.MWR:
            op.before = self.other_base[host] + len(self.others[host])
            self.writes[host].append(op)
        else:
            op.before = self.write_base[host] + len(self.writes[host])
            self.others[host].append(op)
        self._advance()

    def frontier(self, host: int) -> int:
        for index, op in enumerate(self.others[host]):
            if not op.resolved:
                return self.other_base[host] + index
        return self.other_base[host] + len(self.others[host])

    def settled(self) -> bool:
        return all(self.frontier(host) == self.other_base[host] + len(self.others[host]) for host in (0, 1))

    def _advance(self):
        limit = [self.frontier(0), self.frontier(1)]
        ends = [self.write_base[host] + len(self.writes[host]) for host in (0, 1)]
        work = list(self.states)
        states = set(self.states)
        while work:
            state = work.pop()
            for host in (0, 1):
                stores, others = state[host]
                moves = []
                if stores < ends[host]:
                    moves.append((self.writes[host][stores - self.write_base[host]], (stores + 1, others)))
                if others < limit[host]:
                    op = self.others[host][others - self.other_base[host]]
                    if stores >= op.before:
                        moves.append((op, (stores, others + 1)))
                for op, progress in moves:
                    for contents in self._successors(op, state[2]):
                        after = (progress, state[1], contents) if host == 0 else (state[0], progress, contents)
                        if after not in states:
                            states.add(after)
                            work.append(after)
        # every later path leaves through a state where some host waits for an unresolved access
        # or has applied all its stores so far
        self.states = {state for state in states
                       if any(state[host][1] == limit[host] or state[host][0] == ends[host] for host in (0, 1))}
        for host in (0, 1):
            low_stores = min(state[host][0] for state in self.states)
            low_others = min(state[host][1] for state in self.states)
            del self.writes[host][:low_stores - self.write_base[host]]
            del self.others[host][:low_others - self.other_base[host]]
            self.write_base[host] = low_stores
            self.other_base[host] = low_others

    def consistent(self) -> bool:
        if not self.settled():
            return True
        return any(self._at_corner(state) for state in self.states)

    def _at_corner(self, state) -> bool:
        return all(state[host] == (self.write_base[host] + len(self.writes[host]),
                                   self.other_base[host] + len(self.others[host])) for host in (0, 1))

    def values(self) -> list[tuple]:
        return sorted({state[2] for state in self.states if self._at_corner(state)})

    def collapse(self):
        touched = set()
        for host in (0, 1):
            for op in self.writes[host]:
                touched.update(index for index, value in enumerate(op.data) if value is not None)
            for op in self.others[host]:
                if op.kind != Kind.MRD:
                    touched.update(range(op.offset, op.offset + op.size))
        contents = []
        for index in range(WORD_BYTES):
            seen = {state[2][index] for state in self.states}
            contents.append(seen.pop() if len(seen) == 1 and index not in touched else UNKNOWN)
        self.__init__(contents)

    def force(self, contents: tuple):
        self.__init__(contents)


@dataclasses.dataclass
class SyncRequest:
    side: int
    tlp: Tlp
    serial: int
    cycle: int
    stamp: int
    start: int
    total: int
    words: list
    delivered: int = 0
    zero_length: bool = False
    optional: bool = False

    @property
    def key(self):
        return (self.tlp.req_id, self.tlp.tag)


def write_bytes(tlp: Tlp, start: int) -> dict:
    """Memory offset of every enabled byte of a write, with its value."""
    data = bytes(tlp.data)
    out = {}
    for index in range(tlp.len_dw * 4):
        dword, lane = divmod(index, 4)
        if tlp.len_dw == 1 or dword == 0:
            enables = tlp.first_be
        elif dword == tlp.len_dw - 1:
            enables = tlp.last_be
        else:
            enables = 0xF
        if enables >> lane & 1 and index < len(data):
            out[start + index] = data[index]
    return out


class SyncMemory:
    """The memory behind BAR4 of both sides, with the completions it owes each host."""

    def __init__(self, size_bytes: int, fail, posted_passes: bool = False):
        self.size = size_bytes
        self.fail = fail
        self.word_class = PassingWord if posted_passes else Word
        self.words: dict[int, Word] = {}
        self.pending = [collections.deque(), collections.deque()]
        self.seen = collections.Counter()

    def word(self, index: int) -> Word:
        if index not in self.words:
            self.words[index] = self.word_class()
        return self.words[index]

    def offset(self, address: int) -> int:
        return address & (self.size - 1)

    # Requests
    def request(self, side: int, tlp: Tlp, serial: int, cycle: int, stamp: int, optional: bool = False):
        """A BAR4 access. An optional one may go unanswered, and then an atomic may or may not run."""
        kind = tlp.kind
        base = self.offset(tlp.addr & ~3)
        if kind == Kind.MWR:
            by_word = collections.defaultdict(dict)
            for where, value in write_bytes(tlp, base).items():
                by_word[where // WORD_BYTES][where % WORD_BYTES] = value
            for index, values in sorted(by_word.items()):
                data = tuple(values.get(lane) for lane in range(WORD_BYTES))
                self.word(index).add(WordOp(side, serial, kind, data=data))
            self.seen["write"] += 1
            return
        if kind == Kind.MRD:
            start = self.offset(tlp.byte_addr)
            total = tlp.read_bytes
            zero = tlp.len_dw == 1 and tlp.first_be == 0
            words = []
            if not zero:
                for index in range(start // WORD_BYTES, (start + total - 1) // WORD_BYTES + 1):
                    op = WordOp(side, serial, kind)
                    self.word(index).add(op)
                    words.append((index, op))
            self.pending[side].append(SyncRequest(side, tlp, serial, cycle, stamp, start, total, words,
                                                  zero_length=zero, optional=optional))
            self.seen["read"] += 1
            return
        size = atomic_operand_bytes(tlp)
        index = base // WORD_BYTES
        op = WordOp(side, serial, kind, offset=base % WORD_BYTES, size=size, operand=bytes(tlp.data[:tlp.len_dw * 4]))
        self.word(index).add(op)
        self.pending[side].append(SyncRequest(side, tlp, serial, cycle, stamp, base, size, [(index, op)],
                                              optional=optional))
        self.seen[f"{kind.name.lower()}{8 * size}"] += 1

    def owns(self, side: int, key) -> bool:
        return any(req.key == key for req in self.pending[side])

    # Completions
    def completion(self, side: int, cpl: Tlp, bdf: int, mps: int, rcb: int, sent: int) -> int:
        """Check a completion of a BAR4 request and return the arrival serial of that request."""
        queue = self.pending[side]
        index = next(index for index, req in enumerate(queue) if req.key == (cpl.req_id, cpl.tag))
        req = queue[index]
        name = f"TX {'AB'[side]}: BAR4 completion {cpl}"
        if index and all(queue[earlier].optional and not queue[earlier].delivered for earlier in range(index)):
            # earlier requests that may go unanswered were not answered
            for _ in range(index):
                self._abandon(queue.popleft())
            index = 0
        if index:
            self.fail(f"{name} passed the completion of an earlier request of the same host {queue[0].tlp}")
        if cpl.status != CPL_SC or cpl.ep or not cpl.has_data:
            self.fail(f"{name}: expected a successful completion with data for {req.tlp}")
            self._abandon(req)
            del queue[index]
            return req.serial
        if cpl.cpl_id != bdf:
            self.fail(f"{name}: completer ID {cpl.cpl_id:04x}, bridge is {bdf:04x}")
        if cpl.tc != req.tlp.tc or cpl.attr != req.tlp.attr:
            self.fail(f"{name}: traffic class or attributes differ from the request")
        if sent < req.stamp:
            self.fail(f"{name} passed a posted write toward its host (sent {sent}, stamp {req.stamp})")
        if req.tlp.kind == Kind.MRD:
            done = self._read_completion(req, cpl, name, mps, rcb)
        else:
            done = self._atomic_completion(req, cpl, name)
        if done:
            del queue[index]
        return req.serial

    def _read_completion(self, req: SyncRequest, cpl: Tlp, name: str, mps: int, rcb: int) -> bool:
        remaining = req.total - req.delivered
        begin = req.start + req.delivered
        if cpl.byte_count != remaining & 0xFFF:
            self.fail(f"{name}: byte count {cpl.byte_count}, {remaining} bytes are still to come")
        if cpl.lower_addr != (req.tlp.byte_addr + req.delivered) & 0x7F:
            self.fail(f"{name}: lower address 0x{cpl.lower_addr:x}, expected "
                      f"0x{(req.tlp.byte_addr + req.delivered) & 0x7F:x}")
        if cpl.len_dw * 4 > mps:
            self.fail(f"{name}: {cpl.len_dw} dwords over the requester's max payload {mps}")
        first = cpl.lower_addr & 3
        count = min(remaining, cpl.len_dw * 4 - first)
        if count < remaining and (req.tlp.byte_addr + req.delivered + count) % rcb:
            self.fail(f"{name}: ends at 0x{begin + count:x}, not on the completion boundary of {rcb}")
        if count == remaining and cpl.len_dw != (first + remaining + 3) // 4:
            self.fail(f"{name}: length {cpl.len_dw} for the last {remaining} bytes")
        if not req.zero_length:
            data = bytes(cpl.data[first:first + count])
            by_word = collections.defaultdict(dict)
            for position, value in enumerate(data):
                where = begin + position
                by_word[where // WORD_BYTES][where % WORD_BYTES] = value
            for index, op in req.words:
                if index in by_word:
                    previous = op.seen or {}
                    previous.update(by_word[index])
                    if (index + 1) * WORD_BYTES <= begin + count or req.delivered + count >= req.total:
                        self._resolve(index, op, previous, name, req)
                    else:
                        op.seen = previous
        req.delivered += count
        self.seen["read completion"] += 1
        return req.delivered >= req.total

    def _atomic_completion(self, req: SyncRequest, cpl: Tlp, name: str) -> bool:
        size = req.total
        if cpl.len_dw != max(1, size // 4):
            self.fail(f"{name}: {cpl.len_dw} dwords for an operand of {size} bytes")
        if cpl.byte_count != size:
            self.fail(f"{name}: byte count {cpl.byte_count}, operand is {size} bytes")
        if cpl.lower_addr != req.tlp.addr & 0x7F:
            self.fail(f"{name}: lower address 0x{cpl.lower_addr:x}, expected 0x{req.tlp.addr & 0x7F:x}")
        index, op = req.words[0]
        old = bytes(cpl.data[:size]).ljust(size, b"\0")
        self._resolve(index, op, {op.offset + k: old[k] for k in range(size)}, name, req)
        return True

    def _resolve(self, index: int, op: WordOp, seen: dict, name: str, req: SyncRequest):
        word = self.words[index]
        lanes = sorted(seen)
        options = sorted({"".join("--" if state[2][k] == UNKNOWN else f"{state[2][k]:02x}" for k in lanes)
                          for state in word.states})
        word.resolve(op, seen)
        if word.consistent():
            return
        got = bytes(seen[k] for k in lanes).hex()
        self.fail(f"{name}: word 0x{index * WORD_BYTES:x} bytes {lanes[0]}..{lanes[-1]} returned {got}, which no "
                  f"order of the two hosts' accesses explains (request {req.tlp}; the model allows "
                  f"{', '.join(options[:3]) or 'nothing'}{' and more' if len(options) > 3 else ''})")
        contents = [UNKNOWN] * WORD_BYTES
        for lane, value in seen.items():
            contents[lane] = value
        word.force(tuple(contents))

    def _abandon(self, req: SyncRequest):
        for index, op in req.words:
            if not op.resolved:
                self.words[index].resolve(op, None)

    def drop_side(self, side: int):
        """Completions of the side are never sent, and its accesses may or may not have run."""
        for req in self.pending[side]:
            self._abandon(req)
        self.pending[side].clear()

    def orphan_side(self, side: int):
        """The requester's link dropped: its accesses still run in their order, unanswered."""
        for req in self.pending[side]:
            for index, op in req.words:
                if not op.resolved:
                    self.words[index].resolve(op, None, performed=not req.optional)
        self.pending[side].clear()

    def reset(self):
        for side in (0, 1):
            self.drop_side(side)
        for word in self.words.values():
            word.collapse()

    # Checks
    def check_all(self):
        for side in (0, 1):
            for req in [req for req in self.pending[side] if req.optional and not req.delivered]:
                self.pending[side].remove(req)
                self._abandon(req)
        for index, word in sorted(self.words.items()):
            if not word.consistent():
                self.fail(f"synchronization word 0x{index * WORD_BYTES:x}: no order of the two hosts' accesses "
                          f"explains the values returned")
                word.force((UNKNOWN,) * WORD_BYTES)

    def left(self) -> list[str]:
        return [f"TX {'AB'[side]}: completion of BAR4 request {req.tlp} not sent "
                f"({req.delivered}/{req.total} bytes)" for side in (0, 1) for req in self.pending[side]
                if not (req.optional and not req.delivered)]

    def contents(self, offset: int, count: int) -> list[int]:
        """Bytes the model is sure of once every access has settled (UNKNOWN elsewhere)."""
        out = []
        for where in range(offset, offset + count):
            word = self.words.get(where // WORD_BYTES)
            if word is None:
                out.append(UNKNOWN)
                continue
            values = {contents[where % WORD_BYTES] for contents in word.values()}
            out.append(values.pop() if len(values) == 1 else UNKNOWN)
        return out
