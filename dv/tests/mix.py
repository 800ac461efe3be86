"""Random traffic of both hosts at once, with bad input and link drops, for the mixed tests."""

import dataclasses

import cocotb

from env.controller import Policy
from model import Kind, Tlp, atomic, mem_read, mem_write, message
from model.regs import (REG_CTRL, REG_DB_MASK, REG_DB_RING, REG_ID, REG_RID_BASE, REG_SPAD_IN, REG_SPAD_OUT,
                        REG_STATUS)
from model.tlp import CPL_SC, CPL_UR, FMT_3DW_DATA, TYPE_CPL
from bench import FAR, HOST_ID, SIDES, random_bytes
from test_atomics import DIRECT, FABRIC, LINE, OFFSET_OF, OPERATIONS, REGION_LOG2, AtomicBase, operands
from test_posted import random_write

TAGS = list(range(128, 256))
HOT_LINES = 4
READ_ONLY = (0x1000, 0x8000)
POSTED = (0x8000, 0x10000)
SYNC_HOT = 0x100
SYNC_AREA = (0x1000, 0x2000)
STRANGER = 0x0123
MPS = {"a": 256, "b": 512}
STATUS_FAR_UP = 1 << 1
STATUS_FAR_DOWN = 1 << 3

# outcome of a request
DATA = "data"
NONE = "none"


@dataclasses.dataclass
class Request:
    side: str
    tag: int | None
    what: str
    item: object
    cycle: int
    expect: object
    compare: bytes | None = None
    exposed: bool = False


class MixBase(AtomicBase):
    host_options = {"a": {"max_payload": 1, "atomic_req": True}, "b": {"max_payload": 2, "atomic_req": True}}
    rid_check = True
    link_events = False
    places = (DIRECT, FABRIC)

    # Weights of the operations, bad input last
    weights = {"write": 30, "read": 18, "read_posted": 6, "atomic": 14, "sync": 10, "register": 6, "bad": 0}

    async def prepare(self):
        for side in SIDES:
            await self.setup(side, tags=TAGS)
        for side in SIDES:
            if self.rid_check:
                await self.reg_write(side, REG_RID_BASE, 1 << 31 | HOST_ID)
                await self.reg_write(side, REG_CTRL, 1)
            # the low 16 doorbell bits raise vectors, the upper ones only set status
            await self.reg_write(side, REG_DB_MASK, 0xFFFF_0000)
        await self.quiet()
        self.records = []
        self.pool = {side: list(TAGS) for side in SIDES}
        self.open_since = None
        self.silent = set()
        self.memory_exact = True
        self.counts = {}

    def traffic_policies(self, tx=0.25, rx=0.1, msix=0.3):
        for side in SIDES:
            ctl = self.env.ctl[side]
            ctl.tx_backpressure = Policy(self.rng, tx, 4)
            ctl.rx_idle = Policy(self.rng, rx, 3)
            ctl.rx_stall = Policy(self.rng, rx / 2, 2)
            ctl.msix_backpressure = Policy(self.rng, msix, 20)

    def random_drop(self, earliest, latest):
        """A bounce of either link for 1 to 8 or 9 to 300 cycles, starting at an operation index
        in [earliest, latest), as `epoch` takes it in `link_at`."""
        side = self.rng.choice(SIDES)
        down = self.rng.choice((self.rng.randint(1, 8), self.rng.randint(9, 300)))
        return (self.rng.randrange(earliest, latest), side, down)

    def calm(self):
        for side in SIDES:
            ctl = self.env.ctl[side]
            ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
            ctl.rx_idle = Policy(self.rng, 0.0, 1)
            ctl.rx_stall = Policy(self.rng, 0.0, 1)
            ctl.msix_backpressure = Policy(self.rng, 0.0, 1)

    # Requests
    def take_tag(self, side):
        if not self.pool[side]:
            return None
        tag = self.pool[side].pop(0)
        self.catchers[side].got[tag] = []
        return tag

    def record(self, side, tag, what, item, expect, compare=None):
        request = Request(side, tag, what, item, self.cycle, expect, compare, exposed=self.open_since is not None)
        self.records.append(request)
        self.counts[what] = self.counts.get(what, 0) + 1
        return request

    def window_address(self, side, offset, place=DIRECT):
        return self.bar(side, 2) + OFFSET_OF[place] + offset

    def one_operation(self, side):
        names = list(self.weights)
        what = self.rng.choices(names, [self.weights[name] for name in names])[0]
        # only writes come from a host whose side may still be in its down state
        if side in self.silent and (what != "write" or not self.env.ctl[side].link_target):
            side = FAR[side]
        if what != "write" and what != "bad" and not self.pool[side]:
            what = "write"
        getattr(self, f"op_{what}")(side)

    def op_write(self, side):
        offset, count = random_write(self.rng, MPS[side], POSTED[1] - POSTED[0])
        offset += POSTED[0]
        data = random_bytes(self.rng, count)
        item = self.send(side, mem_write(self.window_address(side, offset), data, HOST_ID), bar=2)
        self.shadow_of(side, DIRECT)[offset:offset + count] = data
        self.record(side, None, "write", item, NONE)

    def read_span(self, low, high, largest=512):
        while True:
            count = self.rng.choice((self.rng.randint(1, 64), self.rng.randint(65, largest)))
            offset = self.rng.randrange(low, high - count)
            if (offset & 0xFFF) + count + 3 <= 0x1000 and count not in (4, 8, 16):
                return offset, count

    def op_read(self, side):
        offset, count = self.read_span(*READ_ONLY)
        tag = self.take_tag(side)
        item = self.send(side, mem_read(self.window_address(side, offset), count, HOST_ID, tag), bar=2)
        self.record(side, tag, "read", item, DATA, bytes(self.shadow_of(side, DIRECT)[offset:offset + count]))

    def op_read_posted(self, side):
        offset, count = self.read_span(*POSTED)
        tag = self.take_tag(side)
        item = self.send(side, mem_read(self.window_address(side, offset), count, HOST_ID, tag), bar=2)
        self.record(side, tag, "read of written memory", item, DATA)

    def op_atomic(self, side):
        kind, size = self.rng.choice(OPERATIONS)
        offset = LINE * self.rng.randrange(HOT_LINES) + size * self.rng.randrange(LINE // size)
        place = self.rng.choice(self.places)
        shadow = self.shadow_of(side, place)
        payload = operands(self.rng, kind, size, shadow[offset:offset + size])
        expected = self.expect(side, place, offset, kind, payload)
        tag = self.take_tag(side)
        item = self.send(side, self.atomic_tlp(side, place, offset, kind, payload, tag), bar=2)
        self.record(side, tag, f"{place} {kind.name}-{8 * size}", item, DATA,
                    expected if self.memory_exact else None)

    def op_sync(self, side):
        base = self.bar(side, 4)
        roll = self.rng.random()
        if roll < 0.3:
            offset = self.rng.randrange(SYNC_AREA[0], SYNC_AREA[1] - 64)
            data = random_bytes(self.rng, self.rng.randint(1, 64))
            self.record(side, None, "BAR4 write", self.send(side, mem_write(base + offset, data, HOST_ID), bar=4), NONE)
            return
        tag = self.take_tag(side)
        if roll < 0.7:
            amount = self.rng.randrange(1, 1 << 16).to_bytes(8, "little")
            tlp, what = atomic(Kind.FETCHADD, base + SYNC_HOT, amount, HOST_ID, tag), "BAR4 FetchAdd"
        else:
            offset = self.rng.randrange(SYNC_AREA[0], SYNC_AREA[1] - 64, 4)
            tlp, what = mem_read(base + offset, self.rng.randint(1, 64), HOST_ID, tag), "BAR4 read"
        self.record(side, tag, what, self.send(side, tlp, bar=4), DATA)

    def op_register(self, side):
        roll = self.rng.random()
        if roll < 0.3:
            self.send(side, self.reg_write_tlp(side, REG_SPAD_OUT + 4 * self.rng.randrange(16),
                                               self.rng.getrandbits(32)), bar=0)
        elif roll < 0.5:
            self.send(side, self.reg_write_tlp(side, REG_DB_RING, 1 << self.rng.randrange(32)), bar=0)
        else:
            tag = self.take_tag(side)
            offset = self.rng.choice((REG_ID, REG_SPAD_IN + 4 * self.rng.randrange(16)))
            item = self.send(side, self.reg_read_tlp(side, offset, tag), bar=0)
            self.record(side, tag, "register read", item, DATA)

    def op_bad(self, side):
        """One TLP of a random kind of bad input, with the outcome the classification table gives."""
        window = self.window_address(side, 0)
        outside = self.window_address(side, 1 << (REGION_LOG2 + 1))
        read_offset, _ = self.read_span(*READ_ONLY)
        write_offset, _ = self.read_span(*POSTED)
        kinds = ["short payload", "reserved type", "over max payload", "4 KiB crossing read", "empty first BE",
                 "AtomicOp alignment", "poisoned write", "poisoned read", "outside write", "outside read",
                 "controller err write", "controller err read", "message", "stray completion",
                 "stray completion tag", "poisoned BAR4 read", "BAR0 partial write", "invalid lookup entry read",
                 "invalid lookup entry write", "no BAR hit"]
        if self.rid_check:
            kinds += ["unknown requester read", "unknown requester write"]
        name = self.rng.choice(kinds)
        tag = None
        bar, err, expect = 2, False, NONE
        if name in ("4 KiB crossing read", "empty first BE", "AtomicOp alignment", "poisoned read", "outside read",
                    "controller err read", "poisoned BAR4 read", "unknown requester read", "invalid lookup entry read",
                    "no BAR hit"):
            tag = self.take_tag(side)
            if tag is None:
                return
        data = random_bytes(self.rng, 16)
        if name == "short payload":
            tlp = mem_write(window + write_offset, data, HOST_ID)
            tlp.data = tlp.data[:len(tlp.data) - 4]
        elif name == "reserved type":
            tlp = Tlp(fmt=FMT_3DW_DATA, typ=0b00011, length=1, req_id=HOST_ID, first_be=0xF,
                      addr=(window + write_offset) & 0xFFFF_FFFC, data=bytes(4))
        elif name == "over max payload":
            tlp = mem_write(window + POSTED[0] + 0x1000 * self.rng.randrange(4), bytes(MPS[side] + 4), HOST_ID)
        elif name == "4 KiB crossing read":
            tlp = mem_read(window + READ_ONLY[0] + 0xFF0, 32, HOST_ID, tag)
        elif name == "empty first BE":
            tlp = mem_read((window + read_offset) & ~3, 8, HOST_ID, tag).copy(first_be=0)
        elif name == "AtomicOp alignment":
            tlp = atomic(Kind.FETCHADD, window + LINE * self.rng.randrange(HOT_LINES) + 4, bytes(8), HOST_ID, tag)
        elif name == "poisoned write":
            tlp = mem_write(window + write_offset, data, HOST_ID, ep=1)
        elif name == "poisoned read":
            tlp = mem_read(window + read_offset, 16, HOST_ID, tag, ep=1)
            expect = CPL_UR
        elif name == "outside write":
            tlp = mem_write(outside + write_offset, data, HOST_ID)
        elif name == "outside read":
            tlp = mem_read(outside + read_offset, 16, HOST_ID, tag)
            expect = CPL_UR
        elif name == "controller err write":
            tlp, err = mem_write(window + write_offset, data, HOST_ID), True
        elif name == "controller err read":
            tlp, err = mem_read(window + read_offset, 16, HOST_ID, tag), True
        elif name == "message":
            tlp, bar = message(req_id=HOST_ID), None
        elif name == "stray completion":
            tlp = Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, length=1, req_id=self.bdf(side) ^ 0x0100,
                      tag=self.rng.randrange(256), cpl_id=HOST_ID, byte_count=4, data=bytes(4))
            bar = None
        elif name == "stray completion tag":
            tlp = Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, length=1, req_id=self.bdf(side),
                      tag=self.rng.randrange(self.env.params.n_tag, 1024), cpl_id=HOST_ID, byte_count=4,
                      data=bytes(4))
            bar = None
        elif name == "poisoned BAR4 read":
            tlp, bar = mem_read(self.bar(side, 4) + SYNC_AREA[0], 8, HOST_ID, tag, ep=1), 4
            expect = CPL_UR
        elif name == "BAR0 partial write":
            tlp, bar = mem_write(self.bar(side, 0) + REG_SPAD_OUT, b"\x5a\xa5", HOST_ID), 0
        elif name in ("invalid lookup entry read", "invalid lookup entry write"):
            # no lookup entry is ever made valid in these tests
            entry = self.bar(side, 2) + (1 << (self.env.params.bar2_log2 - 1)) + self.segment() * 5 + 0x40
            if name.endswith("read"):
                tlp, expect = mem_read(entry, 16, HOST_ID, tag), CPL_UR
            else:
                tlp = mem_write(entry, data, HOST_ID)
        elif name == "no BAR hit":
            tlp, bar, expect = mem_read(window + read_offset, 16, HOST_ID, tag), None, CPL_UR
        elif name == "unknown requester read":
            tlp = mem_read(window + read_offset, 16, STRANGER, tag)
            expect = CPL_UR
        else:
            tlp = mem_write(window + write_offset, data, STRANGER)
        item = self.send(side, tlp, bar=bar, err=err)
        self.record(side, tag, f"bad: {name}", item, expect)

    # Link events
    async def bounce(self, side, down_cycles):
        """Drop the link of `side` for `down_cycles` while the other host keeps sending. Requests
        not yet answered, and those sent until the side is back, may end either way the
        specification allows."""
        live = FAR[side]
        self.open_since = self.cycle
        for request in self.records:
            if not self.settled(request):
                request.exposed = True
        self.memory_exact = False
        self.silent.add(side)
        self.env.ctl[side].set_link(0)
        self.log.info("link %s down in cycle %d for %d cycles", side, self.cycle + 1, down_cycles)
        await self.cycles(down_cycles)
        self.env.ctl[side].set_link(1)

        # a host's requests may go unanswered until its side has left the down state
        for _ in range(100):
            status = await self.reg_read(live, REG_STATUS)
            if status & (STATUS_FAR_UP | STATUS_FAR_DOWN) == STATUS_FAR_UP:
                break
            await self.cycles(20)
        else:
            raise AssertionError(f"side {side} stayed in its down state (STATUS of {live} {status:#x})")
        self.model.side_back(side, cycle=self.cycle)
        self.silent.discard(side)
        self.open_since = None

    def settled(self, request):
        if request.tag is None:
            return request.item.end_cycle is not None
        return self.catchers[request.side].done(request.tag)

    # Checks
    async def drain(self, timeout=30000):
        """Every request that must be answered is answered in time, then both streams go idle."""
        must = [request for request in self.records
                if request.tag is not None and request.expect != NONE and not request.exposed]
        ok = await self.env.engine.wait_until(
            lambda: all(request.item.dropped or self.catchers[request.side].done(request.tag) for request in must),
            timeout)
        if not ok:
            stuck = [request for request in must
                     if not request.item.dropped and not self.catchers[request.side].done(request.tag)]
            first = stuck[0]
            raise AssertionError(f"{len(stuck)} requests unanswered {timeout} cycles after the last was queued, "
                                 f"first: {first.what} of host {first.side} tag {first.tag} queued in cycle "
                                 f"{first.cycle}")
        await self.quiet(timeout=60000, credits=not self.link_events)

    def check_records(self):
        for request in self.records:
            if request.tag is None:
                continue
            got = self.catchers[request.side].got[request.tag]
            name = f"{request.what} of host {request.side} tag {request.tag} (cycle {request.cycle})"
            statuses = [cpl.status for cpl, _ in got]
            if request.item.dropped:
                assert not got, f"{name}: dropped by the controller but answered"
            elif request.exposed:
                assert len([status for status in statuses if status != CPL_SC]) <= 1, f"{name}: {statuses}"
            elif request.expect == NONE:
                assert not got, f"{name}: answered with {statuses}, no completion expected"
            elif request.expect == DATA:
                data, good = self.catchers[request.side].data(request.tag)
                assert good, f"{name}: ended with {statuses}"
                if request.compare is not None:
                    assert data[:len(request.compare)] == request.compare, \
                        f"{name}: returned {data[:8].hex()}, expected {request.compare[:8].hex()}"
            else:
                assert statuses == [request.expect], f"{name}: completions {statuses}, {request.expect} expected"

    def check_memory(self):
        for side in SIDES:
            address, memory = self.regions[(side, DIRECT)]
            actual = bytes(memory[:1 << REGION_LOG2])
            errors = self.model.atomics.memory_errors(FAR[side], address, actual)
            assert not errors, f"memory of host {FAR[side]} differs from the model: {errors[0]}"
        if self.memory_exact:
            self.check_far_memory("a")
            self.check_far_memory("b")

    def end_epoch(self):
        self.records = []
        self.pool = {side: list(TAGS) for side in SIDES}

    async def epoch(self, operations, bad_share, gap=0.3, link_at=None):
        """Operations from both hosts in random order, a share of them bad input, and with `link_at`
        as (index, side, cycles) a link bounce that starts at that operation."""
        bounce = None
        self.weights = dict(self.weights, bad=0)
        good_total = sum(self.weights.values())
        self.weights["bad"] = good_total * bad_share / (1 - bad_share) if bad_share else 0
        for index in range(operations):
            if link_at is not None and index == link_at[0]:
                bounce = cocotb.start_soon(self.bounce(*link_at[1:]))
            self.one_operation(self.rng.choice(SIDES))
            if self.rng.random() < gap:
                await self.cycles(self.rng.randrange(1, 6))
        if bounce is not None:
            await bounce
        await self.drain()
        self.check_records()
        self.assert_model()
