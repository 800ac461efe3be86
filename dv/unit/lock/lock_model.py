"""Reference model of the lock stage: what may leave, in which order and with which lock.

The model follows the rules of the specification (Lock table and side queue) and of the protocol
model (P1 to P4). It does not predict cycles. It checks every request that leaves against the
requests still inside and the lock entries that the downstream still holds, and checks its orphan
flag: a request is an orphan when the requester was down in any cycle from the one in which it
entered the crossing queue to the one before it left.
"""

from dataclasses import dataclass, field

LINE_LSB = 6
KIND_FETCHADD, KIND_SWAP, KIND_CAS = 2, 3, 4
ATOMIC_KINDS = (KIND_FETCHADD, KIND_SWAP, KIND_CAS)


def line_of(address):
    return address >> LINE_LSB


def is_atomic(kind):
    return kind in ATOMIC_KINDS


@dataclass
class Request:
    ident: int
    fields: dict
    arrival: int = 0
    accepted_at: int = 0
    ticks: int = 0
    doomed: bool = False
    orphan: bool = False
    entered: bool = False
    entry_order: int = 0
    down_throughout: bool = False
    entry_age: int = 0
    left_at: int = None
    out: dict = field(default=None)

    @property
    def line(self):
        return line_of(self.fields["hdr"]["addr"])

    @property
    def atomic(self):
        return is_atomic(self.fields["kind"])

    @property
    def key(self):
        return (self.fields["hdr"]["req_id"], self.fields["hdr"]["tag"])


class LockModel:
    def __init__(self, n_lock, age_expired):
        self.n_lock = n_lock
        self.age_expired = age_expired
        self.reset()

    def reset(self):
        self.inside = {}
        self.by_key = {}
        self.held = {}
        self.arrivals = 0
        self.entries = 0
        self.done = []
        self.errors = []

    def error(self, text):
        self.errors.append(text)

    # Events of one cycle, in the order the testbench applies them
    def enter(self, request, req_down):
        """The request enters the crossing queue in front of the stage."""
        request.entered = True
        request.entry_order = self.entries
        self.entries += 1
        request.orphan = req_down

    def requester_down(self, queued):
        for request in list(queued) + list(self.inside.values()):
            request.orphan = True

    def accept(self, request, cycle, tick, far_down):
        request.arrival = self.arrivals
        self.arrivals += 1
        request.accepted_at = cycle
        request.ticks = int(tick)
        request.entry_age = min(self.age_expired, request.fields["age"] + int(tick))
        request.doomed = far_down
        request.down_throughout = far_down
        if not request.entered:
            self.error(f"cycle {cycle}: request {request.ident} taken before it entered the queue")
        if request.key in self.by_key:
            self.error(f"key {request.key} reused while inside")
        self.inside[request.ident] = request
        self.by_key[request.key] = request

    def tick(self, skip=()):
        for request in self.inside.values():
            if request.ident not in skip:
                request.ticks += 1

    def far_down(self, down):
        for request in self.inside.values():
            request.doomed = request.doomed or down
            request.down_throughout = request.down_throughout and down

    def expected_age(self, request):
        return min(self.age_expired, request.fields["age"] + request.ticks)

    def leave(self, out, cycle):
        """Check one request taken from the stage; returns it, or None if unknown."""
        req = out["req"]
        key = (req["hdr"]["req_id"], req["hdr"]["tag"])
        request = self.by_key.get(key)
        if request is None:
            self.error(f"cycle {cycle}: unknown or duplicated request {key}")
            return None
        del self.by_key[key]
        del self.inside[request.ident]
        request.left_at = cycle
        request.out = out

        sent = dict(request.fields)
        got = dict(req)
        age = got.pop("age")
        sent.pop("age")
        if got != sent:
            self.error(f"cycle {cycle}: request {request.ident} changed on its way")
        if age != self.expected_age(request):
            self.error(f"cycle {cycle}: request {request.ident} age {age}, "
                       f"expected {self.expected_age(request)}")

        if bool(out["orphan"]) != request.orphan:
            self.error(f"cycle {cycle}: request {request.ident} left with orphan {out['orphan']}, "
                       f"expected {int(request.orphan)}")

        expired = age == self.age_expired
        live = not (expired or request.doomed)
        line = request.line
        if out["locked"]:
            if not request.atomic:
                self.error(f"cycle {cycle}: read {request.ident} took a lock")
            # A lock taken before the request expired or the far side went down stays with it
            if request.entry_age == self.age_expired or request.down_throughout:
                self.error(f"cycle {cycle}: request {request.ident} took a lock while expired or down")
            if out["lock_idx"] >= self.n_lock:
                self.error(f"cycle {cycle}: lock index {out['lock_idx']} out of range")
            if out["lock_idx"] in self.held:
                self.error(f"cycle {cycle}: lock entry {out['lock_idx']} granted while held")
        elif request.atomic and live:
            self.error(f"cycle {cycle}: atomic {request.ident} left live without a lock")
        if live:
            for entry, (held_line, owner) in self.held.items():
                if held_line == line:
                    self.error(f"cycle {cycle}: request {request.ident} left while atomic {owner} "
                               f"holds its line in entry {entry}")
            for other in self.inside.values():
                if other.line == line and other.arrival < request.arrival:
                    self.error(f"cycle {cycle}: request {request.ident} passed older request "
                               f"{other.ident} of its line")
        if out["locked"]:
            self.held[out["lock_idx"]] = (line, request.ident)
        self.done.append(request)
        return request

    def release(self, entry):
        if entry not in self.held:
            self.error(f"release of entry {entry} that is not held")
            return
        del self.held[entry]
