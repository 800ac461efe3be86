"""Checks of the synchronization-memory and doorbell parts of the reference model."""

import random

import pytest

from .ntb import BAR_REGS, BAR_SYNC, BAR_WINDOWS, NtbModel, SideCfg
from .regs import (REG_DB_MASK, REG_DB_RING, REG_DB_STATUS, REG_ERR_MASK, REG_SPAD_IN, REG_SPAD_OUT, Params,
                   win_reg, WIN_OFS_BASE_LO, WIN_OFS_CTRL)
from .tlp import CPL_SC, Kind, atomic, completion, mem_read, mem_write, message

HOST_A = 0x0010
HOST_B = 0x0020
BDF = (0x0100, 0x0200)
SYNC = 0x9000_0000


def new_model(**options):
    return NtbModel(Params(sync_kib=16), SideCfg(bdf=BDF[0], mps=256), SideCfg(bdf=BDF[1], mps=256),
                    **options)


def fetchadd(offset, value, tag, size=8, host=HOST_A):
    return atomic(Kind.FETCHADD, SYNC + offset, value.to_bytes(size, "little"), host, tag)


def answer(model, side, request, old, cycle, size=8):
    cpl = completion(request, BDF[side], data=old.to_bytes(size, "little"), byte_count=size,
                     lower_addr=request.addr & 0x7F)
    model.tx(side, cpl, cycle=cycle)


def read_back(model, side, request, data, cycle, pieces=None):
    """Completions of a BAR4 read, cut at the given byte counts."""
    start = request.byte_addr
    pieces = pieces or [len(data)]
    done = 0
    for count in pieces:
        head = (start + done) & 3
        body = bytes(head) + data[done:done + count]
        body += bytes(-len(body) % 4)
        cpl = completion(request, BDF[side], data=body, byte_count=len(data) - done, lower_addr=(start + done) & 0x7F)
        model.tx(side, cpl, cycle=cycle)
        done += count
        cycle += 1


def test_write_then_read():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x103, b"\x11\x22\x33", HOST_A), BAR_SYNC, cycle=1)
    read = mem_read(SYNC + 0x100, 8, HOST_A, tag=1)
    model.rx(0, read, BAR_SYNC, cycle=2)
    read_back(model, 0, read, b"\x00\x00\x00\x11\x22\x33\x00\x00", cycle=10)
    assert model.finish(20) == []


def test_stale_read_is_caught():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x100, bytes(8), HOST_A), BAR_SYNC, cycle=1)
    model.rx(0, mem_write(SYNC + 0x100, b"\x05", HOST_A), BAR_SYNC, cycle=2)
    read = mem_read(SYNC + 0x100, 1, HOST_A, tag=1)
    model.rx(0, read, BAR_SYNC, cycle=3)
    read_back(model, 0, read, b"\x00", cycle=10)
    assert any("no order" in problem for problem in model.finish(20))


def test_fetchadd_returns_old_value():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x100, (41).to_bytes(8, "little"), HOST_A), BAR_SYNC, cycle=1)
    first = fetchadd(0x100, 1, 1)
    second = fetchadd(0x100, 1, 2)
    model.rx(0, first, BAR_SYNC, cycle=2)
    model.rx(0, second, BAR_SYNC, cycle=2)
    answer(model, 0, first, 41, 10)
    answer(model, 0, second, 42, 11)
    read = mem_read(SYNC + 0x100, 8, HOST_A, tag=3)
    model.rx(0, read, BAR_SYNC, cycle=12)
    read_back(model, 0, read, (43).to_bytes(8, "little"), cycle=20)
    assert model.finish(30) == []


def test_repeated_fetchadd_value_is_caught():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x100, bytes(8), HOST_A), BAR_SYNC, cycle=1)
    first, second = fetchadd(0x100, 1, 1), fetchadd(0x100, 1, 2)
    model.rx(0, first, BAR_SYNC, cycle=2)
    model.rx(0, second, BAR_SYNC, cycle=2)
    answer(model, 0, first, 0, 10)
    answer(model, 0, second, 0, 11)
    assert model.finish(30) != []


def test_both_hosts_interleave_freely():
    """Host B's FetchAdds run first at the memory but complete after host A's."""
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x200, bytes(8), HOST_A), BAR_SYNC, cycle=1)
    model.rx(0, mem_read(SYNC, 4, HOST_A, tag=9), BAR_SYNC, cycle=1)
    read_back(model, 0, mem_read(SYNC, 4, HOST_A, tag=9), bytes(4), cycle=5)
    ops_a = [fetchadd(0x200, 1, tag) for tag in range(4)]
    ops_b = [fetchadd(0x200, 1, tag, host=HOST_B) for tag in range(4)]
    for op_a, op_b in zip(ops_a, ops_b):
        model.rx(0, op_a, BAR_SYNC, cycle=10)
        model.rx(1, op_b, BAR_SYNC, cycle=10)
    # memory order: B0 B1 A0 A1 B2 A2 A3 B3
    for op, old in zip(ops_a, (2, 3, 5, 6)):
        answer(model, 0, op, old, 20)
    for op, old in zip(ops_b, (0, 1, 4, 7)):
        answer(model, 1, op, old, 30)
    assert model.finish(40) == []


def test_both_hosts_impossible_order_is_caught():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x200, bytes(8), HOST_A), BAR_SYNC, cycle=1)
    ops_a = [fetchadd(0x200, 1, tag) for tag in range(2)]
    ops_b = [fetchadd(0x200, 1, tag, host=HOST_B) for tag in range(2)]
    for op_a, op_b in zip(ops_a, ops_b):
        model.rx(0, op_a, BAR_SYNC, cycle=10)
        model.rx(1, op_b, BAR_SYNC, cycle=10)
    # host A's two values are in reverse order of its requests
    for op, old in zip(ops_a, (3, 1)):
        answer(model, 0, op, old, 20)
    for op, old in zip(ops_b, (0, 2)):
        answer(model, 1, op, old, 30)
    assert model.finish(40) != []


def test_partial_store_then_fetchadd_sees_it():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x300, bytes(8), HOST_A), BAR_SYNC, cycle=1)
    model.rx(0, mem_write(SYNC + 0x301, b"\x01", HOST_A), BAR_SYNC, cycle=2)
    op = fetchadd(0x300, 1, 5)
    model.rx(0, op, BAR_SYNC, cycle=2)
    answer(model, 0, op, 0, 10)
    assert model.finish(20) != []


def test_cas128_and_swap():
    model = new_model()
    head = bytes(range(16))
    model.rx(0, mem_write(SYNC + 0x400, head, HOST_A), BAR_SYNC, cycle=1)
    newer = bytes(range(16, 32))
    won = atomic(Kind.CAS, SYNC + 0x400, head + newer, HOST_A, 1)
    lost = atomic(Kind.CAS, SYNC + 0x400, head + bytes(16), HOST_B, 1)
    model.rx(0, won, BAR_SYNC, cycle=2)
    model.rx(1, lost, BAR_SYNC, cycle=2)
    model.tx(0, completion(won, BDF[0], data=head, byte_count=16, lower_addr=0), cycle=10)
    model.tx(1, completion(lost, BDF[1], data=newer, byte_count=16, lower_addr=0), cycle=10)
    swap = atomic(Kind.SWAP, SYNC + 0x408, (7).to_bytes(4, "little"), HOST_B, 2)
    model.rx(1, swap, BAR_SYNC, cycle=11)
    model.tx(1, completion(swap, BDF[1], data=newer[8:12], byte_count=4, lower_addr=0x08), cycle=20)
    read = mem_read(SYNC + 0x400, 16, HOST_A, tag=2)
    model.rx(0, read, BAR_SYNC, cycle=21)
    read_back(model, 0, read, newer[:8] + (7).to_bytes(4, "little") + newer[12:], cycle=30)
    assert model.finish(40) == []


def test_read_split_rules():
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x1000, bytes(range(256)), HOST_A), BAR_SYNC, cycle=1)
    read = mem_read(SYNC + 0x1010, 240, HOST_A, tag=4)
    model.rx(0, read, BAR_SYNC, cycle=2)
    read_back(model, 0, read, bytes(range(16, 256)), cycle=10, pieces=[48, 192])
    assert model.finish(40) == []
    model = new_model()
    model.rx(0, mem_write(SYNC + 0x1000, bytes(range(256)), HOST_A), BAR_SYNC, cycle=1)
    model.rx(0, read, BAR_SYNC, cycle=2)
    read_back(model, 0, read, bytes(range(16, 256)), cycle=10, pieces=[32, 208])
    assert any("completion boundary" in problem for problem in model.finish(40))


def test_offset_wraps_to_memory_size():
    model = new_model()
    last = 16 * 1024 - 8
    model.rx(0, mem_write(SYNC + 0x4_0000 + last, b"\xAA" * 8, HOST_A), BAR_SYNC, cycle=1)
    read = mem_read(SYNC + last, 8, HOST_B, tag=1)
    model.rx(1, read, BAR_SYNC, cycle=50)
    read_back(model, 1, read, b"\xAA" * 8, cycle=60)
    assert model.finish(70) == []


def test_completion_order_per_host():
    model = new_model()
    first = mem_read(SYNC, 4, HOST_A, tag=1)
    second = mem_read(SYNC + 0x40, 4, HOST_A, tag=2)
    model.rx(0, first, BAR_SYNC, cycle=1)
    model.rx(0, second, BAR_SYNC, cycle=1)
    read_back(model, 0, second, bytes(4), cycle=5)
    read_back(model, 0, first, bytes(4), cycle=6)
    assert any("earlier request" in problem for problem in model.finish(10))


def test_poisoned_bar4_gets_ur():
    model = new_model()
    verdict = model.rx(0, mem_read(SYNC, 4, HOST_A, tag=1, ep=1), BAR_SYNC, cycle=1)
    assert verdict.status is not None and model.sync.pending[0] == type(model.sync.pending[0])()


# Doorbells
def doorbell_model():
    return new_model()


def ring(model, side, bits, cycle):
    model.rx(side, mem_write(REG_DB_RING, bits.to_bytes(4, "little"), HOST_A), BAR_REGS, cycle=cycle)


def register_write(model, side, offset, value, cycle):
    model.rx(side, mem_write(offset, value.to_bytes(4, "little"), HOST_A), BAR_REGS, cycle=cycle)


def flush(model, side, tag, cycle, offset=0):
    """A register read of `side`: its completion shows that the host's earlier writes took effect."""
    read = mem_read(offset, 4, HOST_A, tag=tag)
    model.rx(side, read, BAR_REGS, cycle=cycle)
    value = model.read_reg(side, offset)
    model.tx(side, completion(read, BDF[side], data=value.to_bytes(4, "little"), byte_count=4,
                              lower_addr=offset & 0x7F), cycle=cycle + 5)


def test_ring_raises_vector():
    model = doorbell_model()
    register_write(model, 1, REG_DB_MASK, 0, 1)
    flush(model, 1, 1, 2)
    ring(model, 0, 1 << 5, 20)
    flush(model, 0, 2, 21)
    model.msix(1, 5, cycle=40)
    assert model.finish(50) == []
    assert model.read_reg(1, REG_DB_STATUS) == 1 << 5


def test_masked_ring_raises_nothing_until_unmasked():
    model = doorbell_model()
    ring(model, 0, 1 << 3, 5)
    flush(model, 0, 1, 6)
    model.msix(1, 3, cycle=30)
    assert model.finish(40) != []
    model = doorbell_model()
    ring(model, 0, 1 << 3, 5)
    flush(model, 0, 1, 6)
    register_write(model, 1, REG_DB_MASK, ~(1 << 3) & 0xFFFF_FFFF, 20)
    flush(model, 1, 2, 21)
    assert any("unmask of bit 3" in problem for problem in model.finish(60))


def test_merge_allows_fewer_never_none_never_more():
    for count, fine in ((1, True), (2, True), (3, False), (0, False)):
        model = doorbell_model()
        register_write(model, 1, REG_DB_MASK, 0, 1)
        flush(model, 1, 1, 2)
        ring(model, 0, 1, 10)
        ring(model, 0, 1, 11)
        flush(model, 0, 2, 12)
        for index in range(count):
            model.msix(1, 0, cycle=30 + index)
        assert (model.finish(60) == []) == fine, count


def test_request_never_before_data():
    for data_sent in (False, True):
        model = doorbell_model()
        window = 0x10_0000
        model.write_reg(0, win_reg(0, WIN_OFS_BASE_LO), window)
        model.write_reg(0, win_reg(0, WIN_OFS_CTRL), 16 << 8 | 1)
        register_write(model, 1, REG_DB_MASK, 0, 1)
        flush(model, 1, 1, 2)
        model.rx(0, mem_write(window + 0x40, bytes(64), HOST_A), BAR_WINDOWS, cycle=10)
        ring(model, 0, 1 << 7, 11)
        if data_sent:
            model.tx(1, model.posted[1][0].pieces[0], cycle=14)
        model.msix(1, 7, cycle=15)
        problems = model.finish(60)
        if data_sent:
            assert problems == []
        else:
            assert any("more requests" in problem for problem in problems)


def test_error_vector_on_unmasked_error():
    model = doorbell_model()
    model.rx(0, message(req_id=HOST_A), 7, cycle=5)
    model.rx(0, message(req_id=HOST_A), 7, cycle=6)
    model.msix(0, 32, cycle=20)
    assert model.finish(30) == []
    model = doorbell_model()
    model.rx(0, message(req_id=HOST_A), 7, cycle=5)
    assert model.finish(30) != []
    model = doorbell_model()
    register_write(model, 0, REG_ERR_MASK, 0xFFF, 1)
    model.rx(0, message(req_id=HOST_A), 7, cycle=5)
    assert model.finish(30) == []


def test_down_side_needs_no_request():
    model = doorbell_model()
    register_write(model, 1, REG_DB_MASK, 0, 1)
    flush(model, 1, 1, 2)
    ring(model, 0, 1, 10)
    flush(model, 0, 2, 11)
    model.link_down(1, cycle=12)
    model.msix(1, 0, cycle=100)
    problems = model.finish(200)
    assert any("link of that side is down" in problem for problem in problems)


def test_scratchpad_read_sure_once_written():
    model = doorbell_model()
    register_write(model, 0, REG_SPAD_OUT + 12, 0x1234_5678, 1)
    assert model.reg_care_mask(1, REG_SPAD_IN + 12) == 0
    flush(model, 0, 1, 2)
    assert model.reg_care_mask(1, REG_SPAD_IN + 12) == 0xFFFF_FFFF
    assert model.read_reg(1, REG_SPAD_IN + 12) == 0x1234_5678


# Random runs against a serial memory that performs each host's requests in order
class SerialBridge:
    """Performs BAR4 requests of both hosts in a random interleaving and completes them later."""

    def __init__(self, model, rng, size):
        self.model = model
        self.rng = rng
        self.memory = bytearray(rng.getrandbits(8) for _ in range(size))
        self.size = size
        self.queues = ([], [])
        self.done = ([], [])
        self.cycle = 0

    def arrive(self, side, tlp):
        self.cycle += 1
        self.model.rx(side, tlp, BAR_SYNC, cycle=self.cycle)
        self.queues[side].append(tlp)

    def perform(self, side, passing=False):
        queue = self.queues[side]
        pick = 0
        if passing and queue[0].kind != Kind.MWR:
            # a store may go ahead of the reads and atomics in front of it, never of another store
            for index, tlp in enumerate(queue):
                if tlp.kind == Kind.MWR:
                    pick = index if self.rng.random() < 0.5 else 0
                    break
        tlp = queue.pop(pick)
        start = tlp.addr & (self.size - 1)
        if tlp.kind == Kind.MWR:
            for index in range(tlp.len_dw * 4):
                dword, lane = divmod(index, 4)
                enables = tlp.first_be if dword == 0 else tlp.last_be if dword == tlp.len_dw - 1 else 0xF
                if enables >> lane & 1:
                    self.memory[start + index] = tlp.data[index]
            return
        if tlp.kind == Kind.MRD:
            self.done[side].append((tlp, bytes(self.memory[start:start + 4 * tlp.len_dw])))
            return
        size = len(tlp.data) // (2 if tlp.kind == Kind.CAS else 1)
        old = int.from_bytes(self.memory[start:start + size], "little")
        mask = (1 << 8 * size) - 1
        if tlp.kind == Kind.FETCHADD:
            new = (old + int.from_bytes(tlp.data, "little")) & mask
        elif tlp.kind == Kind.SWAP:
            new = int.from_bytes(tlp.data, "little")
        else:
            new = int.from_bytes(tlp.data[size:], "little") if old == int.from_bytes(tlp.data[:size], "little") \
                else old
        self.memory[start:start + size] = new.to_bytes(size, "little")
        self.done[side].append((tlp, old.to_bytes(size, "little")))

    def complete(self, side, corrupt=False):
        tlp, data = self.done[side].pop(0)
        self.cycle += 1
        if corrupt:
            first = tlp.byte_addr & 3 if tlp.kind == Kind.MRD else 0
            data = data[:first] + bytes([data[first] ^ 0x40]) + data[first + 1:]
        if tlp.kind == Kind.MRD:
            read_back(self.model, side, tlp, data[tlp.byte_addr & 3:][:tlp.read_bytes], self.cycle)
        else:
            answer(self.model, side, tlp, int.from_bytes(data, "little"), self.cycle, size=len(data))

    def step(self, passing=False):
        choices = [side for side in (0, 1) if self.queues[side]]
        if choices:
            self.perform(self.rng.choice(choices), passing)


def random_request(rng, side, hot):
    roll = rng.random()
    host = (HOST_A, HOST_B)[side]
    if roll < 0.3:
        offset = rng.choice(hot) + rng.randrange(-8, 24)
        count = rng.randint(1, 24)
        return mem_write(SYNC + offset, bytes(rng.getrandbits(8) for _ in range(count)), host)
    if roll < 0.5:
        offset = rng.choice(hot) + rng.randrange(-8, 24)
        return mem_read(SYNC + offset, rng.randint(1, 40), host, rng.randrange(256))
    kind = rng.choice((Kind.FETCHADD, Kind.FETCHADD, Kind.SWAP, Kind.CAS))
    size = rng.choice((4, 8, 16) if kind == Kind.CAS else (4, 8))
    offset = rng.choice(hot) + rng.randrange(0, 16 // size) * size
    operand = bytes(rng.getrandbits(8) for _ in range(size * (2 if kind == Kind.CAS else 1)))
    if kind == Kind.FETCHADD:
        operand = (1).to_bytes(size, "little")
    return atomic(kind, SYNC + offset, operand, host, rng.randrange(256))


def random_sync_run(seed, corrupt_at=None, passing=False, model_passing=False, steps=400):
    rng = random.Random(seed)
    model = new_model(sync_posted_passes=model_passing)
    bridge = SerialBridge(model, rng, 16 * 1024)
    hot = [0x100, 0x110, 0x200]
    for word in hot:
        bridge.arrive(0, mem_write(SYNC + word - 16, bytes(bridge.memory[word - 16:word + 32]), HOST_A))
        bridge.perform(0)
    completions = 0
    for _ in range(steps):
        roll = rng.random()
        if roll < 0.35:
            side = rng.randrange(2)
            bridge.arrive(side, random_request(rng, side, hot))
        elif roll < 0.75:
            bridge.step(passing)
        else:
            sides = [side for side in (0, 1) if bridge.done[side]]
            if sides:
                bridge.complete(rng.choice(sides), corrupt=completions == corrupt_at)
                completions += 1
    while any(bridge.queues) or any(bridge.done):
        bridge.step(passing)
        for side in (0, 1):
            while bridge.done[side]:
                bridge.complete(side)
    return model.finish(bridge.cycle + 10), completions


@pytest.mark.parametrize("seed", range(6))
def test_random_orders_are_accepted_and_a_bad_byte_is_caught(seed):
    problems, _ = random_sync_run(seed)
    assert problems == []
    problems, completions = random_sync_run(seed, corrupt_at=40)
    assert completions > 40 and problems, "a corrupted completion was accepted"


@pytest.mark.parametrize("seed", range(3))
def test_stores_passing_reads_are_accepted_only_where_allowed(seed):
    problems, _ = random_sync_run(seed, passing=True, model_passing=True, steps=200)
    assert problems == []
    problems, completions = random_sync_run(seed, corrupt_at=20, passing=True, model_passing=True, steps=200)
    assert completions > 20 and problems, "a corrupted completion was accepted"


def test_store_passing_a_read_is_caught_unless_allowed():
    caught = [bool(random_sync_run(seed, passing=True, steps=200)[0]) for seed in range(6)]
    assert sum(caught) >= 3, caught


class DoorbellBridge:
    """A doorbell unit that follows the specification, with random delays everywhere."""

    def __init__(self, model, rng):
        self.model = model
        self.rng = rng
        self.cycle = 0
        self.local = ([], [])
        self.replies = ([], [])
        self.status = [0, 0]
        self.mask = [ALL, ALL]
        self.pending = [{}, {}]
        self.egress = []
        self.queued = 0
        self.arrived = 0
        self.sent = 0
        self.messages = 0

    def tick(self):
        self.cycle += 1
        self.model.tick(self.cycle)

    def register(self, side, offset, value=None, tag=0):
        self.tick()
        if value is None:
            tlp = mem_read(offset, 4, HOST_A, tag=tag)
        else:
            tlp = mem_write(offset, value.to_bytes(4, "little"), HOST_A)
        self.model.rx(side, tlp, BAR_REGS, cycle=self.cycle)
        self.local[side].append((tlp, self.arrived))

    def data(self):
        """A write of host A into node B; it is queued at egress B after A's earlier local writes."""
        self.tick()
        tlp = mem_write(WINDOW + 0x40, bytes(16), HOST_A)
        self.model.rx(0, tlp, BAR_WINDOWS, cycle=self.cycle)
        self.local[0].append((tlp, 0))
        self.arrived += 1

    def perform(self, side):
        tlp, arrived = self.local[side].pop(0)
        far = 1 - side
        if tlp.addr >= WINDOW:
            self.egress.append(self.model.posted[1][len(self.egress)].pieces[0])
            self.queued += 1
            return
        if tlp.kind == Kind.MRD:
            value = {REG_DB_STATUS: self.status[side], REG_DB_MASK: self.mask[side]}.get(tlp.addr, 0)
            self.replies[side].append((tlp, value, arrived if side else 0))
            return
        value = int.from_bytes(tlp.data[:4], "little")
        if tlp.addr == REG_DB_RING:
            self.status[far] |= value
            for bit in range(32):
                if value >> bit & 1 and not self.mask[far] >> bit & 1:
                    self.raise_vector(far, bit)
        elif tlp.addr == REG_DB_MASK:
            opened = self.mask[side] & ~value
            self.mask[side] = value
            for bit in range(32):
                if opened >> bit & 1 and self.status[side] >> bit & 1:
                    self.raise_vector(side, bit)
        elif tlp.addr == REG_DB_STATUS:
            self.status[side] &= ~value

    def raise_vector(self, side, bit):
        stamp = self.queued if side == 1 else 0
        self.pending[side][bit] = max(self.pending[side].get(bit, 0), stamp)

    def step(self, msix_ready=0.5, drop=None):
        self.tick()
        for side in (0, 1):
            if self.local[side] and self.rng.random() < 0.4:
                self.perform(side)
            if self.replies[side] and self.replies[side][0][2] <= self.sent and self.rng.random() < 0.4:
                tlp, value, _ = self.replies[side].pop(0)
                cpl = completion(tlp, BDF[side], data=value.to_bytes(4, "little"), byte_count=4, lower_addr=tlp.addr & 0x7F)
                self.model.tx(side, cpl, cycle=self.cycle)
            ready = [bit for bit, stamp in sorted(self.pending[side].items()) if stamp <= (self.sent if side else 0)]
            if ready and self.rng.random() < msix_ready:
                bit = ready[0]
                del self.pending[side][bit]
                self.messages += 1
                if (side, bit) != drop:
                    self.model.msix(side, bit, cycle=self.cycle)
        if self.egress and self.rng.random() < 0.2:
            self.model.tx(1, self.egress.pop(0), cycle=self.cycle)
            self.sent += 1

    def busy(self):
        return any(self.local) or any(self.replies) or any(self.pending) or self.egress


ALL = 0xFFFF_FFFF
WINDOW = 0x10_0000


def run_doorbells(seed, drop=None, early=False):
    rng = random.Random(seed)
    model = doorbell_model()
    model.write_reg(0, win_reg(0, WIN_OFS_BASE_LO), WINDOW)
    model.write_reg(0, win_reg(0, WIN_OFS_CTRL), 16 << 8 | 1)
    bridge = DoorbellBridge(model, rng)
    tag = 0
    for _ in range(300):
        roll = rng.random()
        side = rng.randrange(2)
        if roll < 0.25:
            bridge.register(side, REG_DB_RING, 1 << rng.randrange(6))
        elif roll < 0.35:
            bridge.register(side, REG_DB_MASK, rng.getrandbits(6) | ~0x3F & ALL)
        elif roll < 0.42:
            bridge.register(side, REG_DB_STATUS, rng.getrandbits(6))
        elif roll < 0.5:
            tag = (tag + 1) % 256
            bridge.register(side, rng.choice((REG_DB_STATUS, REG_DB_MASK)), tag=tag)
        elif roll < 0.6:
            bridge.data()
        bridge.step(msix_ready=0.1, drop=drop)
    if early:
        bridge.register(1, REG_DB_MASK, 0)
        bridge.data()
        bridge.register(0, REG_DB_RING, 1 << 9)
        bridge.tick()
        bridge.model.msix(1, 9, cycle=bridge.cycle)
    for side in (0, 1):
        tag = (tag + 1) % 256
        bridge.register(side, REG_DB_MASK, tag=tag)
    while bridge.busy():
        bridge.step(drop=drop)
    return model.finish(bridge.cycle + 10), bridge


@pytest.mark.parametrize("seed", range(8))
def test_random_doorbells_are_accepted(seed):
    problems, bridge = run_doorbells(seed)
    assert problems == [], problems[:3]
    assert bridge.messages > 5


def test_random_doorbell_faults_are_caught():
    dropped = [bool(run_doorbells(seed, drop=(1, 2))[0]) for seed in range(8)]
    assert sum(dropped) >= 6, dropped
    early = [bool(run_doorbells(seed, early=True)[0]) for seed in range(8)]
    assert all(early), early


# Link drops of the requester
def orphaned_fetchadds(model, count, cycle=2):
    model.rx(0, mem_write(SYNC + 0x100, (1000).to_bytes(8, "little"), HOST_A), BAR_SYNC, cycle=1)
    requests = [fetchadd(0x100, index + 1, index) for index in range(count)]
    for request in requests:
        model.rx(0, request, BAR_SYNC, cycle=cycle)
    model.link_down(0, cycle=cycle + 10)
    model.link_up(0, cycle=cycle + 26)
    return requests


def test_orphaned_atomics_still_run():
    model = new_model()
    orphaned_fetchadds(model, 4)
    model.side_back(0, cycle=40)
    read = mem_read(SYNC + 0x100, 8, HOST_A, tag=9)
    model.rx(0, read, BAR_SYNC, cycle=41)
    read_back(model, 0, read, (1010).to_bytes(8, "little"), cycle=50)
    assert model.finish(60) == []


def test_orphaned_atomic_lost_is_caught():
    model = new_model()
    orphaned_fetchadds(model, 4)
    model.side_back(0, cycle=40)
    read = mem_read(SYNC + 0x100, 8, HOST_A, tag=9)
    model.rx(0, read, BAR_SYNC, cycle=41)
    read_back(model, 0, read, (1006).to_bytes(8, "little"), cycle=50)
    assert any("no order" in problem for problem in model.finish(60))


def test_orphaned_completion_is_caught():
    model = new_model()
    requests = orphaned_fetchadds(model, 2)
    model.side_back(0, cycle=40)
    answer(model, 0, requests[0], 1000, 45)
    assert any("none expected" in problem for problem in model.finish(60))


def test_orphaned_register_read_is_caught():
    model = new_model()
    read = mem_read(0x100, 4, HOST_A, tag=3)
    model.rx(0, read, BAR_REGS, cycle=2)
    model.link_down(0, cycle=10)
    model.link_up(0, cycle=26)
    model.side_back(0, cycle=40)
    cpl = completion(read, BDF[0], data=bytes(4), byte_count=4, lower_addr=0)
    model.tx(0, cpl, cycle=45)
    assert any("none expected" in problem for problem in model.finish(60))


def test_request_in_down_state_may_go_unanswered():
    model = new_model()
    orphaned_fetchadds(model, 2)
    early = fetchadd(0x100, 100, 20)
    model.rx(0, early, BAR_SYNC, cycle=30)
    model.side_back(0, cycle=40)
    late = mem_read(SYNC + 0x200, 8, HOST_A, tag=21)
    model.rx(0, late, BAR_SYNC, cycle=41)
    read_back(model, 0, late, bytes(8), cycle=50)
    assert model.finish(60) == []


def test_request_after_side_back_must_be_answered():
    model = new_model()
    orphaned_fetchadds(model, 2)
    model.side_back(0, cycle=40)
    late = mem_read(SYNC + 0x200, 8, HOST_A, tag=21)
    model.rx(0, late, BAR_SYNC, cycle=41)
    assert any("not sent" in problem for problem in model.finish(60))
