"""Atomics through the windows: native or emulated execution, line order and far memory."""

from __future__ import annotations

import dataclasses
import enum

from .regs import Err
from .tlp import (CPL_CA, CPL_SC, CPL_UR, FMT_3DW_DATA, FMT_3DW_NODATA, FMT_4DW_DATA, FMT_4DW_NODATA, TYPE_MEM,
                  Kind, Tlp, atomic_operand_bytes, mem_write)

LINE_BYTES = 64
CYCLES_PER_US = 533
CONTAINMENT_CYCLES = 400
QUARANTINE_CYCLES = 1 << 27
# A TLP toward a side may still start up to three cycles after the cycle in which its link fell
SOP_SLACK_CYCLES = 3


class Mode(enum.Enum):
    NATIVE = "native"
    EMULATED = "emulated"


READ_ENDS = ("completion status", "bad completion", "link down")
WRITE_FIELDS = ("fmt", "typ", "tc", "attr", "th", "td", "ep", "length", "req_id", "tag", "first_be", "last_be",
                "addr")


def line_of(address: int) -> int:
    return address & ~(LINE_BYTES - 1)


def operate(kind: Kind, old: bytes, operands: bytes) -> tuple[bytes, bool]:
    """New value of the target and whether it is written."""
    size = len(old)
    value = int.from_bytes(old, "little")
    if kind == Kind.FETCHADD:
        total = (value + int.from_bytes(operands, "little")) % (1 << 8 * size)
        return total.to_bytes(size, "little"), True
    if kind == Kind.SWAP:
        return bytes(operands[:size]), True
    if bytes(operands[:size]) == bytes(old):
        return bytes(operands[size:2 * size]), True
    return bytes(old), False


def _differs(expected: Tlp, seen: Tlp, fields) -> str | None:
    for name in fields:
        if getattr(expected, name) != getattr(seen, name):
            return f"{name} {getattr(seen, name):#x}, expected {getattr(expected, name):#x}"
    return None


class FarMemory:
    """The bytes of one host's memory that the model knows, with every value each line has held."""

    def __init__(self):
        self.lines = {}
        self.history = {}
        self.volatile = set()

    def _line(self, line: int):
        if line not in self.lines:
            self.lines[line] = (bytearray(LINE_BYTES), bytearray(LINE_BYTES))
            self.history[line] = []
        return self.lines[line]

    def write(self, address: int, data: bytes, known: bool = True):
        touched = set()
        for index, value in enumerate(data):
            line = line_of(address + index)
            content, mask = self._line(line)
            content[(address + index) % LINE_BYTES] = value
            mask[(address + index) % LINE_BYTES] = int(known and address + index not in self.volatile)
            touched.add(line)
        for line in touched:
            content, mask = self.lines[line]
            self.history[line].append((bytes(content), bytes(mask)))

    def preset(self, address: int, data: bytes):
        self.write(address, data)

    def forget(self, address: int, size: int):
        """Bytes that the host also changes on its own, so the model never knows them."""
        self.volatile.update(range(address, address + size))
        self.write(address, bytes(size), known=False)

    def get(self, address: int, size: int) -> tuple[bytes, bytes]:
        """Value and known mask of an operand, which never crosses a line."""
        line = line_of(address)
        if line not in self.lines:
            return bytes(size), bytes(size)
        content, mask = self.lines[line]
        start = address - line
        return bytes(content[start:start + size]), bytes(mask[start:start + size])

    def version(self, address: int) -> int:
        return len(self.history.get(line_of(address), [])) - 1

    def held_since(self, address: int, seen: bytes, version: int) -> bool:
        """Whether the operand at address held `seen` (on its known bytes) at some version from `version` on."""
        line = line_of(address)
        start = address - line
        snapshots = self.history.get(line, [])[max(version, 0):]
        if not snapshots:
            return True
        return any(matches(content[start:start + len(seen)], mask[start:start + len(seen)], seen)
                   for content, mask in snapshots)

    def differences(self, address: int, actual: bytes) -> list[int]:
        """Offsets where `actual`, read from the host at `address`, disagrees with a known byte."""
        wrong = []
        for index, value in enumerate(actual):
            line = line_of(address + index)
            if line in self.lines:
                content, mask = self.lines[line]
                offset = (address + index) % LINE_BYTES
                if mask[offset] and content[offset] != value:
                    wrong.append(index)
        return wrong


def same_write(write: Tlp | None, tlp: Tlp) -> bool:
    return write is not None and _differs(write, tlp, WRITE_FIELDS) is None and bytes(write.data) == bytes(tlp.data)


def matches(value: bytes, mask: bytes, seen: bytes) -> bool:
    return all(not known or a == b for a, known, b in zip(value, mask, seen))


@dataclasses.dataclass
class AtomicRequest:
    side: int
    tlp: Tlp
    window: int | None
    fabric_only: bool
    out_addr: int
    size: int
    modes: set
    accept_cycle: int
    serial: int
    stamp: int
    cpl_stamp: int | None = None
    mode: Mode | None = None
    tag: int | None = None
    tag_held: bool = False
    issued_cycle: int | None = None
    candidates: list = dataclasses.field(default_factory=list)
    rivals: list = dataclasses.field(default_factory=list)
    expected_old: bytes | None = None
    old: bytes | None = None
    poisoned: bool = False
    write: Tlp | None = None
    write_sent: bool = False
    write_dropped: bool = False
    # a timeout seen after the read data may have come before it inside the bridge
    write_optional: bool = False
    data_cycle: int | None = None
    finished: bool = False
    version: int | None = None
    terminal: int | None = None
    terminal_cause: str = ""
    deadline: int | None = None
    quiet_until: int | None = None
    orphan: bool = False
    optional: bool = False
    peer_down_ok: bool = False
    either: bool = False
    link_abort: bool = False
    done: bool = False
    late_reported: bool = False
    flushed_cycle: int | None = None

    @property
    def key(self):
        return (self.tlp.req_id, self.tlp.tag)

    @property
    def line(self) -> int:
        return line_of(self.out_addr)

    @property
    def issued(self) -> bool:
        return self.issued_cycle is not None

    @property
    def skippable(self) -> bool:
        """It may end without being sent, so a later atomic of its line may go first."""
        return self.peer_down_ok or self.orphan or self.optional or self.terminal is not None

    @property
    def dropped_unsent(self) -> bool:
        """The far link's drop ended it before it left, so it must never be sent."""
        return not self.issued and self.terminal_cause == "link down"

    @property
    def settled(self) -> bool:
        """Later requests of the line may leave: the lock is free and any write has left."""
        return self.finished and (self.write is None or self.write_sent or self.write_dropped or self.write_optional)

    def overlaps(self, begin: int, end: int) -> bool:
        return self.out_addr < end and begin < self.out_addr + self.size

    def __str__(self) -> str:
        return f"{self.tlp.kind.name}-{8 * self.size} tag {self.tlp.tag} at 0x{self.out_addr:x}"


class AtomicModel:
    """Part of the bridge model that follows AtomicOps through the windows.

    `requests[s]` holds the atomics of host s in arrival order and `memory[s]` what we know of
    host s memory. The bridge model calls the hooks below from its own handlers."""

    def __init__(self, model):
        self.model = model
        self.requests = [[], []]
        self.memory = [FarMemory(), FarMemory()]
        self.read_serial = {}
        self.read_blockers = {}
        self.serial = 0
        self.observer = None

    # Helpers
    @property
    def now(self) -> int:
        return self.model.now

    def fail(self, text: str):
        self.model.fail(text)

    def _name(self, side: int) -> str:
        return "AB"[side]

    def _next_serial(self) -> int:
        self.serial += 1
        return self.serial

    def _observe(self, request: AtomicRequest, outcome: str):
        if self.observer is not None:
            self.observer(request, outcome)

    def fabric_only(self, side: int, tlp: Tlp, window: int | None) -> bool:
        regs = self.model.regs[side]
        if window is not None:
            return regs.windows[window].fabric_only
        params = self.model.params
        half = 1 << (params.bar2_log2 - 1)
        offset = tlp.addr & ((1 << params.bar2_log2) - 1)
        return regs.lut_entry((offset - half) // (half // params.n_lut))[1]

    def mode_now(self, request: AtomicRequest) -> Mode:
        far = 1 - request.side
        if request.fabric_only or not self.model.cfg[far].atomic_en:
            return Mode.EMULATED
        return Mode.NATIVE

    def flushed(self, request: AtomicRequest) -> bool:
        """The far link drop ended it before it was sent, so no TLP that starts later is its own."""
        return (request.flushed_cycle is not None
                and self.model.tx_start - request.flushed_cycle > SOP_SLACK_CYCLES)

    def held_tags(self, side: int) -> dict:
        """Bridge tags of side `side` held by atomics of the other host."""
        return {request.tag: request for request in self.requests[1 - side] if request.tag_held}

    def find(self, side: int, key) -> AtomicRequest | None:
        for request in reversed(self.requests[side]):
            if request.key == key and not request.done:
                return request
        return None

    def inflight(self, side: int, window: int) -> int:
        return sum(1 for request in self.requests[side] if request.window == window and not request.done)

    def blockers(self, side: int, serial: int, begin: int, end: int) -> list[AtomicRequest]:
        """Earlier atomics of host `side` on the lines of [begin, end) that are not settled."""
        first, last = line_of(begin), line_of(end - 1)
        return [request for request in self.requests[side]
                if request.serial < serial and first <= request.line <= last and not request.settled
                and (request.issued or not (request.orphan or request.peer_down_ok))]

    # Received requests
    def accept(self, side: int, tlp: Tlp, verdict, optional: bool = False, peer_down_ok: bool = False):
        far = 1 - side
        size = atomic_operand_bytes(tlp)
        fabric = self.fabric_only(side, tlp, verdict.window)
        request = AtomicRequest(side=side, tlp=tlp, window=verdict.window, fabric_only=fabric,
                                out_addr=verdict.out_addr, size=size, modes=set(), accept_cycle=self.now,
                                serial=self._next_serial(), stamp=self.model.posted_enq[far], optional=optional,
                                peer_down_ok=peer_down_ok)
        request.modes.add(self.mode_now(request))
        self.model.accepted_at[side].append(self.now)
        old = self.find(side, request.key)
        if old is not None and not (old.orphan or old.optional):
            self.fail(f"host {self._name(side)} reused tag {tlp.tag} while its atomic is outstanding")
        self.requests[side].append(request)
        self.model.seen[("atomic", request.tlp.kind.name, next(iter(request.modes)).value)] += 1

    def read_accepted(self, side: int, tlp: Tlp, verdict):
        request = self.model.requests[side].get((tlp.req_id, tlp.tag))
        if request is None:
            return
        serial = self._next_serial()
        self.read_serial[id(request)] = serial
        # a read is ordered by the line of its first byte only
        line = line_of(verdict.out_addr)
        earlier = self.blockers(side, serial, line, line + LINE_BYTES)
        if earlier:
            self.read_blockers[id(request)] = earlier

    # Sent TLPs
    def native_tlp(self, request: AtomicRequest, side: int) -> Tlp:
        tlp = request.tlp
        wide = request.out_addr >= 1 << 32
        return tlp.copy(fmt=FMT_4DW_DATA if wide else FMT_3DW_DATA, td=0, ep=0, req_id=self.model.cfg[side].bdf,
                        addr=request.out_addr, tail=b"")

    def read_tlp(self, request: AtomicRequest, side: int) -> Tlp:
        tlp = request.tlp
        dwords = request.size // 4
        wide = request.out_addr >= 1 << 32
        return Tlp(fmt=FMT_4DW_NODATA if wide else FMT_3DW_NODATA, typ=TYPE_MEM, tc=tlp.tc, attr=tlp.attr,
                   length=dwords, req_id=self.model.cfg[side].bdf, first_be=0xF, last_be=0xF if dwords > 1 else 0,
                   addr=request.out_addr)

    def _issue_problems(self, request: AtomicRequest, side: int, tlp: Tlp) -> list[str]:
        model = self.model
        problems = []
        if tlp.tag in model.tags_out[side] or tlp.tag in self.held_tags(side):
            problems.append(f"tag {tlp.tag} reused while outstanding")
        if tlp.tag >= 256 and not model.cfg[side].ext_tag:
            problems.append(f"10-bit tag {tlp.tag} while 10-bit tags are disabled")
        if model.posted_sent[side] < request.stamp:
            problems.append(f"passed a posted write (sent {model.posted_sent[side]}, stamp {request.stamp})")
        for earlier in self.blockers(request.side, request.serial, request.out_addr, request.out_addr + request.size):
            problems.append(f"sent while the earlier {earlier} on its line is not finished")
        active = [other for other in self.requests[request.side] if other.issued and not other.finished]
        if len(active) >= model.params.n_lock:
            problems.append(f"{len(active)} atomics already hold lock entries, the table has {model.params.n_lock}")
        return problems

    def _check_issue(self, request: AtomicRequest, side: int, tlp: Tlp, what: str):
        for problem in self._issue_problems(request, side, tlp):
            self.fail(f"TX {self._name(side)}: {what} of {request}: {problem}")

    def _issue(self, request: AtomicRequest, mode: Mode, tag: int):
        request.mode = mode
        request.tag = tag
        request.tag_held = True
        request.issued_cycle = self.now
        # an emulated atomic whose read leaves after its timeout has already ended without a write,
        # so it holds no lock entry
        request.finished = mode == Mode.EMULATED and request.terminal_cause == "timeout"

    def tx_atomic(self, side: int, tlp: Tlp):
        """An AtomicOp sent on `side`, which must be the native form of an atomic of the other host."""
        requester = 1 - side
        dropped = None
        for request in self.requests[requester]:
            if (request.issued or request.terminal_cause == "peer down"
                    or Mode.NATIVE not in request.modes | {self.mode_now(request)}):
                continue
            expected = self.native_tlp(request, side)
            problem = _differs(expected, tlp, ("fmt", "typ", "tc", "attr", "td", "ep", "length", "req_id", "first_be",
                                               "last_be", "addr"))
            if problem is None and bytes(tlp.data) == bytes(expected.data):
                # One that the drop ended may still start within the TX slack after it
                if not request.dropped_unsent or not self.flushed(request):
                    break
                dropped = dropped or request
        else:
            if dropped is None:
                self.fail(f"TX {self._name(side)}: AtomicOp with none expected: {tlp}")
                return
            # followed as sent from here, so the far memory stays known
            request = dropped
            self._fail_dropped(request, side, "AtomicOp")
        self._check_issue(request, side, tlp, "native AtomicOp")
        self._issue(request, Mode.NATIVE, tlp.tag)
        memory = self.memory[side]
        old, known = memory.get(request.out_addr, request.size)
        if all(known):
            request.expected_old = old
            new, written = operate(tlp.kind, old, bytes(tlp.data))
            if written:
                memory.write(request.out_addr, new)
        else:
            memory.write(request.out_addr, bytes(request.size), known=False)
        request.version = memory.version(request.out_addr)
        self.model.seen[("tx", "native atomic")] += 1

    def tx_read(self, side: int, tlp: Tlp) -> bool:
        """A read sent on `side`: the read of an emulated atomic (True), or a host read we check for
        line order (False, for the bridge model to match)."""
        model = self.model
        requester = 1 - side
        owners = self._read_owners(side, tlp)
        if owners and all(self._issue_problems(request, side, tlp) for request in owners):
            # A read that an unsettled earlier owner of the line would block shows that the model gave
            # that owner's read to it wrongly
            blocker = next((request for request in self.requests[requester]
                            if owners[0] in request.rivals and not request.settled), None)
            if blocker is not None and self._hand_over(blocker, owners[0]):
                owners = self._read_owners(side, tlp)
        # An earlier atomic that may yet be refused or never sent leaves the read open to the later
        # ones of the same line and size. All stay owners until the write or a completion decides.
        chosen = owners[0] if owners else None
        if len(owners) > 1:
            owners = [request for request in owners if not self._issue_problems(request, side, tlp)] or owners[:1]
            chosen = owners[0]
        host = None
        for piece in model.np_pending[side]:
            if _differs(piece.tlp, tlp, ("fmt", "typ", "tc", "attr", "ep", "td", "length", "req_id", "first_be",
                                         "last_be", "addr")) is None:
                host = piece
                break
        if host is not None and (chosen is None or self.read_serial.get(id(host.req), 0) < chosen.serial):
            self._check_host_read(side, host, tlp)
            return False
        if chosen is None and host is None:
            chosen = next(iter(self._read_owners(side, tlp, dropped=True)), None)
            if chosen is not None:
                self._fail_dropped(chosen, side, "read")
        if chosen is None:
            return False
        self._check_issue(chosen, side, tlp, "read")
        self._issue(chosen, Mode.EMULATED, tlp.tag)
        chosen.candidates = [self.memory[side].get(chosen.out_addr, chosen.size)]
        chosen.rivals = [request for request in owners if request is not chosen]
        model.seen[("tx", "emulated read")] += 1
        return True

    def _read_owners(self, side: int, tlp: Tlp, dropped: bool = False) -> list[AtomicRequest]:
        """Emulated atomics of the other host that may own this read, up to the first that must run.
        With `dropped`, those that the far link's drop ended before their read left instead."""
        owners = []
        for request in self.requests[1 - side]:
            if (request.issued or request.terminal_cause == "peer down"
                    or (not request.dropped_unsent if dropped else self.flushed(request))
                    or Mode.EMULATED not in request.modes | {self.mode_now(request)}):
                continue
            if _differs(self.read_tlp(request, side), tlp, ("fmt", "typ", "tc", "attr", "ep", "td", "length",
                                                              "req_id", "first_be", "last_be", "addr")) is None:
                owners.append(request)
                if not request.skippable:
                    break
        return owners

    def _fail_dropped(self, request: AtomicRequest, side: int, what: str):
        self.fail(f"TX {self._name(side)}: {what} of {request} of host {self._name(request.side)}, which was ended "
                  f"by the drop of link {self._name(side)} before it was sent")

    def _check_host_read(self, side: int, piece, tlp: Tlp):
        requester = 1 - side
        if tlp.tag in self.held_tags(side):
            self.fail(f"TX {self._name(side)}: read {tlp} on tag {tlp.tag}, which an atomic holds")
        begin = piece.tlp.addr
        end = begin + 4 * piece.tlp.len_dw
        for earlier in self.read_blockers.get(id(piece.req), []):
            if earlier.overlaps(begin, end) and not earlier.settled:
                self.fail(f"TX {self._name(side)}: read {tlp} of host {self._name(requester)} sent before the "
                          f"earlier {earlier} on its line finished")

    def tx_write(self, side: int, tlp: Tlp) -> bool:
        """A posted write sent on `side`: the write of an emulated atomic (True) or a host write (False)."""
        model = self.model
        requester = 1 - side
        # A write that an atomic's own read explains comes first, then one that makes a rival the
        # owner of the read, then one that matches an atomic in all but its data, which is wrong
        waiting = [request for request in self.requests[requester]
                   if not (request.write_sent or request.write_dropped)]
        chosen = next((request for request in waiting if same_write(request.write, tlp)), None)
        if chosen is None:
            for request in waiting:
                if request.poisoned or request.old is None:
                    continue
                rival = next((other for other in request.rivals
                              if same_write(self._write_of(other, request.old, side), tlp)), None)
                if rival is not None and self._hand_over(request, rival):
                    chosen = rival
                    break
        if chosen is None:
            chosen = next((request for request in waiting
                           if request.write is not None and _differs(request.write, tlp, WRITE_FIELDS) is None), None)
        if chosen is not None:
            request = chosen
            request.rivals = [other for other in request.rivals
                              if same_write(self._write_of(other, request.old, side), tlp)]
            if bytes(tlp.data) != bytes(request.write.data):
                self.fail(f"TX {self._name(side)}: write of {request} carries {bytes(tlp.data).hex()}, expected "
                          f"{bytes(request.write.data).hex()}")
            # We cannot see when a host write is numbered, only that those received before the atomic
            # were numbered before its read left. Later host writes may go either side of this one.
            if model.posted_sent[side] < request.stamp:
                self.fail(f"TX {self._name(side)}: write of {request} passed a posted write received before the "
                          f"atomic (sent {model.posted_sent[side]}, stamp {request.stamp})")
            request.write_sent = True
            self._far_write(side, request.out_addr, bytes(request.write.data), True)
            request.version = self.memory[side].version(request.out_addr)
            model.seen[("tx", "atomic write")] += 1
            return True

        head = model.posted_head(side, tlp)
        if head is None:
            return False
        expected = head.pieces[head.next_piece]
        if _differs(expected, tlp, ("length", "first_be", "last_be", "addr")) is not None:
            return False
        for address, data in enabled_runs(tlp):
            self._far_write(side, address, data, not tlp.ep)
        return False

    def _far_write(self, side: int, address: int, data: bytes, known: bool):
        self.memory[side].write(address, data, known)
        for request in self.requests[1 - side]:
            if (request.mode == Mode.EMULATED and request.old is None and request.tag_held
                    and request.overlaps(address, address + len(data))):
                request.candidates.append(self.memory[side].get(request.out_addr, request.size))

    # Completions from the far host
    def rx_completion(self, side: int, cpl: Tlp) -> bool:
        model = self.model
        request = self.held_tags(side).get(cpl.tag)
        if request is None or cpl.req_id != model.cfg[side].bdf:
            self._check_read_data(side, cpl)
            return False
        requester = request.side
        request.tag_held = False
        if request.terminal is not None or request.done:
            # a late completion after a timeout is consumed and logged as unexpected, and a native
            # atomic leaves quarantine
            model._log_error(side, Err.UNEXP_CPL, cpl)
            request.finished = True
            return True
        request.cpl_stamp = model.posted_enq[requester]
        request.version = self.memory[side].version(request.out_addr)
        if cpl.status != CPL_SC:
            model._log_error(side, Err.CPL_STATUS, cpl)
            self._undo(request, side)
            self._end(request, CPL_CA if cpl.status == CPL_CA else CPL_UR, "completion status")
            return True
        problem = self._cpl_problem(request, cpl)
        if problem:
            model.note(f"bad completion for {request}: {problem}")
            model._log_error(side, Err.BAD_CPL, cpl)
            self._end(request, CPL_CA, "bad completion")
            return True
        data = bytes(cpl.data[:request.size])
        if cpl.ep:
            model._log_error(side, Err.POISONED, cpl)
        request.old = data
        request.data_cycle = self.now
        request.poisoned = bool(cpl.ep)
        memory = self.memory[side]
        if request.mode == Mode.NATIVE:
            if request.expected_old is not None and data != request.expected_old:
                self.fail(f"RX {self._name(side)}: {request} returned old value {data.hex()}, the far memory held "
                          f"{request.expected_old.hex()}")
            if request.expected_old is None and not cpl.ep:
                new, written = operate(request.tlp.kind, data, bytes(request.tlp.data))
                _, known = memory.get(request.out_addr, request.size)
                if not any(known) and written:
                    memory.write(request.out_addr, new)
            request.finished = True
            return True
        if not any(matches(value, mask, data) for value, mask in request.candidates):
            values = ", ".join(value.hex() for value, _ in request.candidates)
            self.fail(f"RX {self._name(side)}: read of {request} returned {data.hex()}, the line held {values}")
        if not cpl.ep:
            request.write = self._write_of(request, data, side)
        request.finished = True
        return True

    def _write_of(self, request: AtomicRequest, old: bytes | None, side: int) -> Tlp | None:
        """The write that an emulated atomic sends after reading `old`, None when it sends none."""
        if old is None:
            return None
        new, written = operate(request.tlp.kind, old, bytes(request.tlp.data))
        if not written:
            return None
        tlp = request.tlp
        return mem_write(request.out_addr, new, self.model.cfg[side].bdf, 0, tc=tlp.tc, attr=tlp.attr)

    def _hand_over(self, owner: AtomicRequest, rival: AtomicRequest) -> bool:
        """The read that the model gave to `owner` was the read of the later `rival`, and `owner` was
        refused or never sent. A rival that the model gave a later read passes that read on to its own
        next rival first."""
        side = 1 - owner.side
        if rival.issued:
            if not rival.rivals:
                return False
            own = ((rival.terminal, rival.terminal_cause, rival.deadline) if rival.terminal_cause not in READ_ENDS
                   else (None, "", None))
            if not self._hand_over(rival, rival.rivals[0]):
                return False
            rival.terminal, rival.terminal_cause, rival.deadline = own
        self.model.note(f"read of {owner} handed over to {rival}")
        for name in ("mode", "tag", "tag_held", "issued_cycle", "candidates", "old", "poisoned", "write_sent",
                     "write_dropped", "write_optional", "data_cycle", "finished", "version", "cpl_stamp", "either"):
            setattr(rival, name, getattr(owner, name))
        read_ended = owner.terminal_cause in READ_ENDS
        if read_ended:
            rival.terminal, rival.terminal_cause, rival.deadline = owner.terminal, owner.terminal_cause, owner.deadline
        rival.write = None if owner.poisoned else self._write_of(rival, owner.old, side)
        rival.rivals = [other for other in owner.rivals if other is not rival]
        owner.rivals = []
        for name, blank in (("mode", None), ("tag", None), ("tag_held", False), ("issued_cycle", None),
                            ("candidates", []), ("old", None), ("poisoned", False), ("write", None),
                            ("write_sent", False), ("write_dropped", False), ("write_optional", False),
                            ("data_cycle", None), ("version", None), ("cpl_stamp", None), ("either", False)):
            setattr(owner, name, blank)
        owner.finished = True
        if owner.terminal is None or read_ended:
            owner.terminal, owner.terminal_cause, owner.deadline = CPL_CA, "peer down", None
        return True

    def _owner_of(self, rival: AtomicRequest) -> AtomicRequest | None:
        for request in self.requests[rival.side]:
            if rival in request.rivals:
                return request
        return None

    def _undo(self, request: AtomicRequest, side: int):
        """A native atomic that the far host refused did not execute there."""
        if request.mode != Mode.NATIVE or request.expected_old is None:
            return
        memory = self.memory[side]
        new, written = operate(request.tlp.kind, request.expected_old, bytes(request.tlp.data))
        value, known = memory.get(request.out_addr, request.size)
        if written and all(known) and value == new:
            memory.write(request.out_addr, request.expected_old)
            request.version = memory.version(request.out_addr)

    def _cpl_problem(self, request: AtomicRequest, cpl: Tlp) -> str | None:
        if not cpl.has_data:
            return "successful completion without data"
        byte_count = cpl.byte_count or 4096
        if byte_count != request.size or cpl.len_dw * 4 != request.size:
            return f"byte count {byte_count} and length {cpl.len_dw} for a {request.size}-byte operand"
        if request.mode == Mode.EMULATED and cpl.lower_addr != request.out_addr & 0x7F:
            return f"lower address 0x{cpl.lower_addr:x}"
        return None

    def _check_read_data(self, side: int, cpl: Tlp):
        """A read that follows an atomic on its line sees the atomic's result or a later value."""
        piece = self.model.tags_out[side].get(cpl.tag)
        if piece is None or piece.closed or not cpl.has_data or cpl.status != CPL_SC:
            return
        earlier = self.read_blockers.get(id(piece.req))
        if not earlier:
            return
        first = cpl.lower_addr & 3
        count = min(cpl.byte_count or 4096, cpl.len_dw * 4 - first)
        begin = piece.next_addr
        for request in earlier:
            if request.version is None or request.out_addr < begin or request.out_addr + request.size > begin + count:
                continue
            start = first + request.out_addr - begin
            seen = bytes(cpl.data[start:start + request.size])
            if not self.memory[side].held_since(request.out_addr, seen, request.version):
                self.fail(f"RX {self._name(side)}: read of host {self._name(request.side)} returned {seen.hex()} at "
                          f"0x{request.out_addr:x}, older than the result of the earlier {request}")

    def _end(self, request: AtomicRequest, status: int, cause: str, deadline: int | None = None):
        if request.done or request.terminal is not None:
            return
        request.terminal = status
        request.terminal_cause = cause
        request.deadline = deadline
        if not (request.mode == Mode.NATIVE and request.tag_held):
            request.finished = True
        if request.orphan:
            request.done = True

    # Completions toward the requester
    def tx_completion(self, side: int, cpl: Tlp) -> bool:
        model = self.model
        key = (cpl.req_id, cpl.tag)
        request = self.find(side, key)
        if request is None:
            return False
        if request.orphan:
            # the host may have given the tag of an orphaned atomic to a later read
            read = model.requests[side].get(key)
            if (read is not None and not read.done and not read.orphan or model.local_cpl[side].get(key)
                    or model.sync.owns(side, key)):
                return False
        name = f"TX {self._name(side)}: completion {cpl} of {request}"
        if request.orphan:
            self.fail(f"{name}: the atomic was orphaned by a link drop, none expected")
            request.done = True
            return True
        self._settle_owner(request, cpl)
        if cpl.cpl_id != model.cfg[side].bdf:
            self.fail(f"{name}: completer ID {cpl.cpl_id:04x}, bridge is {model.cfg[side].bdf:04x}")
        if cpl.tc != request.tlp.tc or cpl.attr & 3 != request.tlp.attr & 3:
            self.fail(f"{name}: traffic class or attributes differ from the request")
        link_abort = request.link_abort and cpl.status == CPL_CA
        if request.cpl_stamp is not None and request.terminal_cause != "link down" and not link_abort and \
                model.posted_sent[side] < request.cpl_stamp:
            self.fail(f"{name}: passed a posted write (sent {model.posted_sent[side]}, stamp {request.cpl_stamp})")
        request.done = True
        if cpl.status != CPL_SC:
            if request.terminal is None:
                timeout = model.regs[side].timeout_us * CYCLES_PER_US
                if cpl.status == CPL_CA and self.now - request.accept_cycle >= timeout - 16:
                    self.time_out(request)
                elif cpl.status == CPL_CA and request.peer_down_ok and not request.issued:
                    request.terminal, request.terminal_cause = CPL_CA, "peer down"
                    request.finished = True
                else:
                    self.fail(f"{name}: error status with no cause ({self.now - request.accept_cycle} cycles after "
                              f"acceptance, timeout {timeout} cycles)")
                    return True
            if cpl.status != request.terminal and not link_abort:
                self.fail(f"{name}: status {cpl.status}, expected {request.terminal} ({request.terminal_cause})")
            if cpl.has_data or cpl.byte_count != 4 or cpl.lower_addr != 0:
                self.fail(f"{name}: error completion with data, byte count {cpl.byte_count} or lower address "
                          f"0x{cpl.lower_addr:x}")
            if model.past_deadline(request.side, request.deadline) and not request.late_reported:
                self.fail(f"{name}: Completer Abort {model.accept_clock(request.side) - request.deadline} accepting "
                          f"cycles after its deadline")
            self._observe(request, request.terminal_cause)
            return True
        if request.terminal is not None and not request.either:
            self.fail(f"{name}: successful, expected status {request.terminal} ({request.terminal_cause})")
            return True
        if request.old is None:
            self.fail(f"{name}: successful before the old value reached the bridge")
            return True
        if request.write is not None and not request.write_sent and not request.write_dropped:
            self.fail(f"{name}: old value returned before the write left toward the far host")
        expected = Tlp(fmt=FMT_3DW_DATA, typ=cpl.typ, tc=request.tlp.tc, attr=request.tlp.attr,
                       ep=int(request.poisoned), length=request.size // 4, req_id=request.tlp.req_id,
                       tag=request.tlp.tag, cpl_id=model.cfg[side].bdf, status=CPL_SC, byte_count=request.size,
                       addr=request.tlp.addr & 0x7F, data=request.old)
        problem = _differs(expected, cpl, ("fmt", "typ", "ep", "td", "length", "status", "bcm", "byte_count", "addr"))
        if problem:
            self.fail(f"{name}: {problem}")
        elif bytes(cpl.data[:request.size]) != request.old:
            self.fail(f"{name}: old value {bytes(cpl.data[:request.size]).hex()}, expected {request.old.hex()}")
        self._observe(request, "poisoned" if request.poisoned else "success")
        model.seen[("tx", "atomic cpl")] += 1
        return True

    def _settle_owner(self, request: AtomicRequest, cpl: Tlp):
        """A completion toward the requester decides between the owners of a shared read."""
        if request.rivals and not request.done:
            timeout = self.model.regs[request.side].timeout_us * CYCLES_PER_US
            refused = (cpl.status == CPL_CA and request.peer_down_ok and request.terminal is None
                       and self.now - request.accept_cycle < timeout - 16)
            if refused:
                self._hand_over(request, request.rivals[0])
            else:
                request.rivals = []
            return
        owner = self._owner_of(request)
        if owner is None or request.issued:
            return
        if cpl.status == CPL_CA and request.peer_down_ok:
            owner.rivals.remove(request)
            return
        # a refused owner may already have had its Completer Abort
        if owner.done and not (owner.terminal == CPL_CA and owner.peer_down_ok):
            return
        self._hand_over(owner, request)

    def time_out(self, request: AtomicRequest):
        model = self.model
        far = 1 - request.side
        model._log_error(far, Err.CPL_TIMEOUT, None, header_sure=False)
        if request.tag_held and request.mode == Mode.NATIVE:
            request.quiet_until = self.now + QUARANTINE_CYCLES
        request.terminal = CPL_CA
        request.terminal_cause = "timeout"
        if request.old is None:
            request.write = None
            if not (request.mode == Mode.NATIVE and request.tag_held):
                request.finished = True
        elif request.write is not None and not request.write_sent:
            # The write is sent only if the far egress had numbered it before the timeout, which
            # the ports do not show
            request.write_optional = True

    # Link and time
    def link_down(self, side: int):
        far = 1 - side
        for request in self.requests[side]:
            if not request.done:
                request.orphan = True
                if request.terminal is not None:
                    request.done = True
        for request in self.requests[far]:
            if request.tag_held:
                request.tag_held = False
                request.finished = True
            if not request.issued and request.flushed_cycle is None:
                request.flushed_cycle = self.now
            if request.done:
                continue
            # its completion has not been sent, so it ends with the value or with Completer Abort, and a
            # status of the far host may be replaced by the link-down abort
            request.either = request.old is not None and request.terminal is None
            request.link_abort = request.terminal_cause == "completion status"
            if request.write is not None and not request.write_sent:
                request.write_dropped = True
            request.finished = True
            self._end(request, CPL_CA, "link down", deadline=self.model.containment_deadline(request.side))

    def tick(self, cycle: int):
        model = self.model
        for side in range(2):
            bound = model.regs[side].timeout_us * CYCLES_PER_US * 9 // 8 + 64
            for request in self.requests[side]:
                if request.quiet_until is not None and cycle >= request.quiet_until and request.tag_held:
                    request.tag_held = False
                    request.finished = True
                if request.done or request.late_reported:
                    continue
                if model.past_deadline(side, request.deadline):
                    # An old value already in the bridge may still go out as data, after any completions
                    # queued ahead of it toward a requester that holds ready low. Only its abort is bound,
                    # and tx_completion checks that one when it is sent.
                    if not request.either:
                        self.fail(f"{request} of host {self._name(side)} not aborted within {CONTAINMENT_CYCLES} "
                                  f"accepting cycles of the link drop")
                        request.late_reported = True
                elif cycle - request.accept_cycle > bound + model.timeout_slack(side, request.accept_cycle):
                    if request.orphan or request.optional:
                        # an orphan times out unseen
                        self.time_out(request)
                        request.done = True
                    else:
                        self.fail(f"{request} of host {self._name(side)} outstanding past its timeout")
                        request.late_reported = True
            # an atomic that timed out before it was sent may still be sent, and one whose write
            # may still follow keeps its place for that write, so both stay
            self.requests[side] = [request for request in self.requests[side]
                                   if not (request.done and request.settled and not request.tag_held
                                           and (request.issued or request.terminal_cause != "timeout")
                                           and not (request.write_optional and not request.write_sent))]

    def pending(self) -> list[str]:
        left = []
        for side in range(2):
            name = self._name(side)
            far = 1 - side
            for request in self.requests[side]:
                if request.orphan or request.optional:
                    continue
                if not request.issued and request.terminal is None:
                    left.append(f"TX {self._name(far)}: {request} of host {name} never sent")
                elif not request.done:
                    left.append(f"TX {name}: completion of {request} not sent")
                if (request.write is not None and not request.write_sent and not request.write_dropped
                        and not request.write_optional and self.model.cfg[far].link_up):
                    left.append(f"TX {self._name(far)}: write of {request} not sent")
        return left

    # Far memory for the tests
    def preset(self, side, address: int, data: bytes):
        """Tell the model what host `side` holds at `address`, written there outside the bridge."""
        self.memory["ab".index(side) if isinstance(side, str) else side].preset(address, data)

    def forget(self, side, address: int, size: int):
        """Tell the model that host `side` changes these bytes itself."""
        self.memory["ab".index(side) if isinstance(side, str) else side].forget(address, size)

    def memory_errors(self, side, address: int, actual: bytes) -> list[str]:
        index = "ab".index(side) if isinstance(side, str) else side
        wrong = self.memory[index].differences(address, actual)
        errors = []
        for offset in wrong[:4]:
            known, _ = self.memory[index].get(address + offset, 1)
            errors.append(f"host {self._name(index)} memory at 0x{address + offset:x} holds "
                          f"{actual[offset]:02x}, the model predicts {known.hex()}")
        return errors


def enabled_runs(tlp: Tlp) -> list[tuple[int, bytes]]:
    """(address, bytes) runs of the enabled bytes of a write."""
    runs = []
    data = bytes(tlp.data)
    for index in range(min(len(data), tlp.len_dw * 4)):
        dword, lane = divmod(index, 4)
        if tlp.len_dw == 1 or dword == 0:
            enables = tlp.first_be
        elif dword == tlp.len_dw - 1:
            enables = tlp.last_be
        else:
            enables = 0xF
        if enables >> lane & 1:
            address = tlp.addr + index
            if runs and runs[-1][0] + len(runs[-1][1]) == address:
                runs[-1][1].append(data[index])
            else:
                runs.append((address, bytearray([data[index]])))
    return [(address, bytes(data)) for address, data in runs]
