"""Testbench of the lock stage: request driver with the crossing queue in front, downstream that
holds and releases lock entries, age ticks and the down states of both sides."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from lock_model import KIND_CAS, KIND_FETCHADD, KIND_SWAP, LockModel, Request
from np_pack import NP_REQ, Struct

LCK_REQ = Struct(("req", NP_REQ), ("locked", 1), ("lock_idx", 6), ("orphan", 1))
LOCK_IDX_W = 6
KIND_MRD, KIND_UNSUP_NP = 1, 8
DEST_CROSS = 0
NPH_ADV = 64
ATOMIC_KINDS = (KIND_FETCHADD, KIND_SWAP, KIND_CAS)


class Bench:
    def __init__(self, dut, n_lock, age_expired, seed=1):
        self.dut = dut
        self.n_lock = n_lock
        self.age_expired = age_expired
        self.rng = random.Random(seed)
        self.model = LockModel(n_lock, age_expired)
        self.cycle = 0
        self.next_ident = 0
        self.pending = deque()
        self.queue = deque()
        self.current = None
        # Requests enter the crossing queue ahead of time, else as they are first offered
        self.queue_ahead = False
        self.enq_prob = 1.0
        self.in_valid_prob = 1.0
        self.out_ready_prob = 1.0
        self.tick_prob = 0.0
        self.tick_next = False
        self.far_down = False
        self.req_down = False
        self.hold = lambda request: self.rng.randrange(1, 20)
        self.releases = []
        self.manual_hold = set()
        self.accepted = []
        self.outputs = []
        self.ready_log = []
        self.flush_log = []
        self.hooks = []

    # Setup
    async def start(self):
        assert len(self.dut.oq_lck_np) == NP_REQ.width, "np_req_t layout differs from the model"
        assert len(self.dut.lck_trk_np) == LCK_REQ.width, "lck_req_t layout differs from the model"
        # Reset is asserted before the first clock edge, because flops start from random values
        self.dut.rst_n.value = 0
        self.drive_idle()
        Clock(self.dut.clk, 2, unit="ns").start()
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
        # Released just after a clock edge, so the next step is the first cycle out of reset
        await RisingEdge(dut.clk)
        await Timer(100, unit="ps")
        dut.rst_n.value = 1
        self.model.reset()
        self.queue.clear()
        self.current = None
        self.releases = []
        self.manual_hold = set()

    def drive_idle(self):
        dut = self.dut
        dut.oq_lck_np_valid.value = 0
        dut.oq_lck_np.value = 0
        dut.trk_lck_np_ready.value = 0
        dut.rel_lck_valid.value = 0
        dut.rel_lck_idx.value = 0
        dut.trk_lck_age_tick.value = 0
        dut.err_lck_far_down.value = 0
        dut.err_lck_req_down.value = 0
        dut.oq_lck_np_enq.value = 0

    # Requests
    def make(self, address, kind=KIND_MRD, age=0, operand=None):
        ident = self.next_ident
        self.next_ident += 1
        fmt = 3 if kind in ATOMIC_KINDS else 1
        hdr = dict(fmt=fmt, typ=0x0C + ATOMIC_KINDS.index(kind) if kind in ATOMIC_KINDS else 0,
                   length=2 if kind in ATOMIC_KINDS else 16, req_id=0x0100 + ident // 1024,
                   tag=ident % 1024, first_be=0xF, last_be=0xF if kind not in ATOMIC_KINDS else 0xF,
                   addr=address, tc=ident % 8, attr=ident % 3)
        if operand is None:
            operand = self.rng.getrandbits(256)
        fields = dict(hdr=hdr, kind=kind, dest=DEST_CROSS, win=ident % 8, lut_hit=ident % 2,
                      lut_idx=ident % 256, fabric_only=(ident >> 1) % 2, age=age, operand=operand)
        return Request(ident=ident, fields=NP_REQ.unpack(NP_REQ.pack(fields)))

    def send(self, address, kind=KIND_MRD, age=0):
        request = self.make(address, kind, age)
        self.pending.append(request)
        return request

    def atomic(self, address, age=0):
        return self.send(address, self.rng.choice(ATOMIC_KINDS), age)

    def read(self, address, age=0):
        return self.send(address, self.rng.choice((KIND_MRD, KIND_MRD, KIND_MRD, KIND_UNSUP_NP)), age)

    # One clock cycle, inputs driven at the falling edge
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        model = self.model
        for hook in list(self.hooks):
            hook(self)

        ready = int(dut.lck_oq_np_ready.value)
        out_valid = int(dut.lck_trk_np_valid.value)
        self.ready_log.append(ready)
        self.flush_log.append(int(dut.lck_flush_done.value))

        # Crossing queue, two entries a cycle at most. A request entered in this cycle is
        # offered from the next.
        entered = []
        if self.queue_ahead:
            while (self.pending and len(entered) < 2 and len(self.queue) + len(entered) +
                   (self.current is not None) < NPH_ADV and self.rng.random() < self.enq_prob):
                entered.append(self.pending.popleft())

        # Request toward the stage, held until taken
        if (self.current is None and (self.queue or self.pending)
                and self.rng.random() < self.in_valid_prob):
            if self.queue:
                self.current = self.queue.popleft()
            elif self.pending and not self.queue_ahead:
                self.current = self.pending.popleft()
                entered.append(self.current)
        for request in entered:
            model.enter(request, self.req_down)
        self.queue.extend(request for request in entered if request is not self.current)
        dut.oq_lck_np_enq.value = (1 << len(entered)) - 1
        if self.current is not None:
            dut.oq_lck_np_valid.value = 1
            dut.oq_lck_np.value = NP_REQ.pack(self.current.fields)
        else:
            dut.oq_lck_np_valid.value = 0
        in_take = self.current is not None and ready

        # Downstream
        out_ready = self.rng.random() < self.out_ready_prob
        dut.trk_lck_np_ready.value = int(out_ready)
        taken = None
        if out_valid and out_ready:
            out = LCK_REQ.unpack(int(dut.lck_trk_np.value))
            taken = model.leave(out, cycle)
            self.outputs.append((cycle, out))
            if taken is not None and out["locked"] and taken.ident not in self.manual_hold:
                self.releases.append((cycle + self.hold(taken), out["lock_idx"]))

        # Releases due, at most two a cycle, on random ports
        due = [item for item in self.releases if item[0] <= cycle][:2]
        valid = 0
        indices = 0
        ports = [0, 1]
        self.rng.shuffle(ports)
        for port, item in zip(ports, due):
            self.releases.remove(item)
            model.release(item[1])
            valid |= 1 << port
            indices |= item[1] << (LOCK_IDX_W * port)
        dut.rel_lck_valid.value = valid
        dut.rel_lck_idx.value = indices

        # Age tick and down state of this cycle
        tick = self.tick_next or self.rng.random() < self.tick_prob
        self.tick_next = False
        dut.trk_lck_age_tick.value = int(tick)
        dut.err_lck_far_down.value = int(self.far_down)
        dut.err_lck_req_down.value = int(self.req_down)

        skip = set()
        if in_take:
            model.accept(self.current, cycle, tick, self.far_down)
            self.accepted.append((cycle, self.current))
            skip.add(self.current.ident)
            self.current = None
        if tick:
            model.tick(skip)
        model.far_down(self.far_down)
        if self.req_down:
            model.requester_down(list(self.queue) + ([self.current] if self.current else []))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit):
        for _ in range(limit):
            if condition():
                return True
            await self.step()
        return condition()

    def release_now(self, ident):
        """Queue the release of the entry that a request holds, for the next cycle."""
        for request in self.model.done:
            if request.ident == ident and request.out["locked"]:
                self.releases.append((self.cycle + 1, request.out["lock_idx"]))
                return
        raise AssertionError(f"request {ident} holds no entry")

    def all_done(self):
        return (not self.pending and not self.queue and self.current is None
                and not self.model.inside)

    def left(self, request):
        return request.left_at is not None

    def finish(self):
        assert not self.model.errors, "\n".join(self.model.errors[:10])
