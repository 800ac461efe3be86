"""Unit tests of the synchronization memory against a serial memory updated in grant order."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from sync_model import (DEST_REG, HDR_FIELDS, N_BANK, OP_CAS, OP_FETCHADD, OP_SWAP, ROW_BYTES, WORD_BYTES,
                        Access, RegWrite, SerialMemory, Write, pack_post)

SYNC_KIB = int(os.environ.get("SYNC_KIB", "128"))
MEM_BYTES = SYNC_KIB * 1024
LAST_ROW = MEM_BYTES // ROW_BYTES - 1
WORD_MASK = (1 << 128) - 1
POST_W = sum(width for _, width in HDR_FIELDS) + 3
NP_W = 12 + 4 + 1 + 2 + 2 + 2 + 128 + 128


def value_and_unknown(signal):
    """Integer value of a signal with unknown bits as 0, and the mask of its unknown bits"""
    text = str(signal.value).lower()
    value = int("".join("1" if bit == "1" else "0" for bit in text), 2)
    unknown = int("".join("0" if bit in "01" else "1" for bit in text), 2)
    return value, unknown


class PostRow:
    def __init__(self, row, value, enables, last, ready):
        self.row = row
        self.value = value
        self.enables = enables
        self.last = last
        self.ready = ready
        self.need = {b for b in range(N_BANK) if any(enables[16 * b:16 * b + 16])}
        self.granted = set()


class SyncBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = SerialMemory(MEM_BYTES)
        self.cycle = 0
        self.errors = []
        self.post_queue = [collections.deque(), collections.deque()]
        self.post_index = [0, 0]
        self.post_buffer = [collections.deque(), collections.deque()]
        self.done_expect = [collections.deque(), collections.deque()]
        self.done_count = [0, 0]
        self.np_queue = [collections.deque(), collections.deque()]
        self.np_buffer = [collections.deque(), collections.deque()]
        self.np_expect = [collections.deque(), collections.deque()]
        self.results = []
        self.row_prob = 1.0
        self.np_prob = 1.0
        self.post_drive = [False, False]
        # A row once shown stays shown until it is popped, as in the FIFO
        self.post_shown = [False, False]
        self.np_drive = [False, False]
        self.regs_prob = 1.0
        self.regs_done_next = [False, False]
        self.regs_pop_now = [False, False]
        self.arrived = [0, 0]
        self.taken_writes = [0, 0]

    # Stimulus
    def post(self, side, write):
        self.post_queue[side].append(write)

    def access(self, side, access):
        self.np_queue[side].append(access)

    def drive(self):
        dut = self.dut
        head_valid = 0
        head_post = head_row_valid = head_row = head_row_last = 0
        np_valid = 0
        np_access = 0
        for side in range(2):
            self.post_drive[side] = False
            if self.post_queue[side]:
                write = self.post_queue[side][0]
                rows = write.rows()
                index = self.post_index[side]
                head_valid |= 1 << side
                if isinstance(write, RegWrite):
                    post = pack_post(write.addr, 1, 0xF, 0, DEST_REG)
                else:
                    post = pack_post(write.addr, write.length, write.first_be, write.last_be)
                head_post |= post << (side * POST_W)
                if self.post_shown[side] or self.rng.random() < self.row_prob:
                    self.post_drive[side] = True
                    self.post_shown[side] = True
                    for slot in range(2):
                        if index + slot < len(rows) and (slot == 0 or self.rng.random() < 0.5):
                            head_row_valid |= 1 << (2 * side + slot)
                            head_row |= rows[index + slot][1] << (512 * (2 * side + slot))
                            if index + slot == len(rows) - 1:
                                head_row_last |= 1 << (2 * side + slot)
            self.np_drive[side] = False
            if self.np_queue[side]:
                access = self.np_queue[side][0]
                if access.after_done <= self.done_count[side] and self.rng.random() < self.np_prob:
                    self.np_drive[side] = True
                    np_valid |= 1 << side
                    np_access |= access.encode() << (side * NP_W)
        dut.head_valid.value = head_valid
        dut.head_post.value = head_post
        dut.head_row_valid.value = head_row_valid
        dut.head_row.value = head_row
        dut.head_row_last.value = head_row_last
        dut.np_valid.value = np_valid
        dut.np_access.value = np_access
        done = sum(1 << side for side in range(2) if self.regs_done_next[side])
        dut.regs_done.value = done
        self.regs_done_next = [False, False]

    def drive_regs(self):
        """Stand-in register file: takes an offered register write at once, reports it a cycle later"""
        dut = self.dut
        valid = int(dut.regs_valid.value)
        row_valid = int(dut.regs_row_valid.value)
        ready = pop = 0
        for side in range(2):
            self.regs_pop_now[side] = False
            if valid >> side & 1 and row_valid >> (2 * side) & 1 and self.rng.random() < self.regs_prob:
                self.regs_pop_now[side] = True
                ready |= 1 << side
                pop |= 1 << (2 * side)
        dut.regs_ready.value = ready
        dut.regs_row_pop.value = pop

    # Checks
    def sample(self):
        dut = self.dut
        now = self.cycle
        rd_valid = int(dut.rd_valid.value)
        done = int(dut.post_done.value)
        for side in range(2):
            if rd_valid >> side & 1:
                row_value, row_unknown = value_and_unknown(dut.rd_row)
                self.check_return(side, (row_value >> (512 * side)) & ((1 << 512) - 1),
                                  (row_unknown >> (512 * side)) & ((1 << 512) - 1))
            elif self.np_expect[side] and self.np_expect[side][0][0] <= now:
                self.errors.append(f"cycle {now}: side {side} return missing")
                self.np_expect[side].popleft()
            if done >> side & 1:
                if not self.done_expect[side] or self.done_expect[side][0] != now:
                    self.errors.append(f"cycle {now}: side {side} write reported performed unexpectedly")
                elif self.done_expect[side]:
                    self.done_expect[side].popleft()
                self.done_count[side] += 1
            elif self.done_expect[side] and self.done_expect[side][0] <= now:
                self.errors.append(f"cycle {now}: side {side} write not reported performed")
                self.done_expect[side].popleft()

        # Grants in this cycle, applied in grant order
        grants = int(dut.bank_grant.value)
        for bank in range(N_BANK):
            for port in range(4):
                if grants >> (4 * bank + port) & 1:
                    self.apply_grant(bank, port)
        for side in range(2):
            buffer = self.post_buffer[side]
            if buffer and buffer[0].granted >= buffer[0].need and now >= buffer[0].ready:
                row = buffer.popleft()
                if row.last:
                    self.done_expect[side].append(now + 1)
            buffer = self.np_buffer[side]
            if buffer and buffer[0].granted >= set(b for b in range(N_BANK) if buffer[0].bank_mask >> b & 1):
                access = buffer.popleft()
                self.np_expect[side].append((now + 2, access))

        # Handshakes
        row_pop = int(dut.head_row_pop.value)
        head_ready = int(dut.head_ready.value)
        np_ready = int(dut.np_ready.value)
        for side in range(2):
            popped = row_pop >> (2 * side) & 1
            if popped:
                self.post_shown[side] = False
            if row_pop >> (2 * side + 1) & 1:
                self.errors.append(f"cycle {now}: side {side} second row popped")
            if popped and not self.post_drive[side]:
                self.errors.append(f"cycle {now}: side {side} row popped without a row")
            if popped and self.post_drive[side] and isinstance(self.post_queue[side][0], RegWrite):
                if not self.regs_pop_now[side] or not head_ready >> side & 1:
                    self.errors.append(f"cycle {now}: side {side} register write popped by the memory")
                if self.done_count[side] != self.taken_writes[side]:
                    self.errors.append(f"cycle {now}: side {side} register write before a memory write performed")
                self.post_queue[side].popleft()
                self.taken_writes[side] += 1
                self.regs_done_next[side] = True
                self.done_expect[side].append(now + 1)
            elif popped and self.post_drive[side]:
                if self.regs_pop_now[side]:
                    self.errors.append(f"cycle {now}: side {side} memory write offered to the register file")
                write = self.post_queue[side][0]
                rows = write.rows()
                index = self.post_index[side]
                row, value = rows[index]
                enables = write.byte_enables()
                start = write.addr & ~3
                row_enables = []
                for offset in range(ROW_BYTES):
                    position = row * ROW_BYTES + offset - start
                    row_enables.append(0 <= position < len(enables) and enables[position])
                last = index == len(rows) - 1
                # The port takes a row into its input register a cycle before its pop leaves,
                # so the row is offered in the cycle after its pop
                self.post_buffer[side].append(PostRow(row, value, row_enables, last, now + 1))
                if bool(head_ready >> side & 1) != last:
                    self.errors.append(f"cycle {now}: side {side} header pop {head_ready >> side & 1}, last {last}")
                if last:
                    self.taken_writes[side] += 1
                    self.post_queue[side].popleft()
                    self.post_index[side] = 0
                else:
                    self.post_index[side] += 1
            if self.np_drive[side] and np_ready >> side & 1:
                access = self.np_queue[side].popleft()
                access.granted = set()
                access.words = {}
                self.np_buffer[side].append(access)
        self.cycle += 1

    def apply_grant(self, bank, port):
        side = port // 2
        if port % 2 == 0:
            if not self.post_buffer[side]:
                self.errors.append(f"cycle {self.cycle}: grant to idle posted port {side}")
                return
            row = self.post_buffer[side][0]
            word = row.row * N_BANK + bank
            values = []
            for index in range(WORD_BYTES):
                offset = WORD_BYTES * bank + index
                values.append((row.value >> (8 * offset)) & 0xFF if row.enables[offset] else None)
            self.mem.write_bytes(word * WORD_BYTES, values)
            row.granted.add(bank)
        else:
            if not self.np_buffer[side]:
                self.errors.append(f"cycle {self.cycle}: grant to idle non-posted port {side}")
                return
            access = self.np_buffer[side][0]
            word = access.row * N_BANK + bank
            if access.atomic:
                access.words[bank] = access.old = self.mem.atomic(word, access)
            else:
                access.words[bank] = self.mem.read_word(word)
            access.granted.add(bank)

    def check_return(self, side, row_value, row_unknown=0):
        now = self.cycle
        if not self.np_expect[side]:
            self.errors.append(f"cycle {now}: side {side} return with nothing owed")
            return
        due, access = self.np_expect[side].popleft()
        if due != now:
            self.errors.append(f"cycle {now}: side {side} return due in cycle {due}")
        for bank, expected in access.words.items():
            word = (row_value >> (128 * bank)) & WORD_MASK
            unknown = (row_unknown >> (128 * bank)) & WORD_MASK
            if access.atomic:
                field = (1 << (8 * access.size)) - 1
                seen = (word >> (8 * access.offset)) & field
                if expected is not None and (unknown >> (8 * access.offset)) & field:
                    self.errors.append(f"cycle {now}: side {side} atomic {access.tag} returned unknown bits")
                elif expected is not None and seen != expected:
                    self.errors.append(f"cycle {now}: side {side} atomic {access.tag} row {access.row} bank {bank}"
                                       f" old {seen:#x}, expected {expected:#x}")
                self.results.append((access, seen))
            else:
                for index, value in enumerate(expected):
                    seen = (word >> (8 * index)) & 0xFF
                    if value is not None and (unknown >> (8 * index)) & 0xFF:
                        self.errors.append(f"cycle {now}: side {side} read row {access.row} bank {bank} byte"
                                           f" {index} unknown")
                        break
                    if value is not None and seen != value:
                        self.errors.append(f"cycle {now}: side {side} read row {access.row} bank {bank} byte"
                                           f" {index} {seen:#x}, expected {value:#x}")
                        break
                self.results.append((access, word))

    async def step(self, cycles=1, now=False):
        for _ in range(cycles):
            if not now:
                await FallingEdge(self.dut.clk)
            now = False
            self.drive()
            await Timer(1, unit="ps")
            self.drive_regs()
            await ReadOnly()
            self.sample()

    def busy(self):
        return any(self.post_queue[s] or self.post_buffer[s] or self.np_queue[s] or self.np_buffer[s]
                   or self.np_expect[s] or self.done_expect[s] for s in range(2))

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        await self.step(4)
        assert not self.busy(), "traffic did not drain"
        assert not self.errors, "\n".join(self.errors[:12])

    async def reset(self, cycles=3):
        """Reset with the model dropping everything in flight and every value written"""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for side in range(2):
            for queue in (self.post_queue, self.post_buffer, self.done_expect, self.np_queue, self.np_buffer,
                          self.np_expect):
                queue[side].clear()
            self.post_index[side] = 0
            self.post_shown[side] = False
        self.done_count = [0, 0]
        self.taken_writes = [0, 0]
        self.regs_done_next = [False, False]
        self.mem = SerialMemory(MEM_BYTES)
        self.drive()
        self.dut.regs_ready.value = 0
        self.dut.regs_row_pop.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench = SyncBench(dut, seed)
    dut.rst_n.value = 0
    bench.drive()
    dut.regs_ready.value = 0
    dut.regs_row_pop.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


def hot_rows():
    return [0, 1, 2, LAST_ROW - 1, LAST_ROW]


def fill_rows(bench, side, rows):
    """Full writes of whole rows, so every hot byte is known"""
    for row in rows:
        data = bytes(bench.rng.randrange(256) for _ in range(ROW_BYTES))
        bench.post(side, Write(row * ROW_BYTES, data))


def random_write(rng, rows):
    row = rng.choice(rows)
    span_rows = 2 if row + 1 in rows else 1
    start_dw = rng.randrange(0, 16)
    max_dw = span_rows * 16 - start_dw
    length = rng.choice([1, 1, 2, 3, 4, rng.randint(1, max_dw)])
    length = min(length, max_dw)
    addr = row * ROW_BYTES + 4 * start_dw
    data = bytes(rng.randrange(256) for _ in range(4 * length))
    if length == 1:
        first_be, last_be = rng.choice([0xF, 0xF, 0x1, 0x6, 0x8, 0xC, 0x3, 0x0]), 0
    else:
        first_be = rng.choice([0xF, 0xF, 0xE, 0xC, 0x8])
        last_be = rng.choice([0xF, 0xF, 0x7, 0x3, 0x1])
    return Write(addr, data, first_be, last_be)


def random_atomic(rng, rows, small=False):
    row = rng.choice(rows)
    op = rng.choice([OP_FETCHADD, OP_SWAP, OP_CAS])
    size = rng.choice([4, 8, 16] if op == OP_CAS else [4, 8])
    word_offset = rng.randrange(0, WORD_BYTES // size) * size
    bank = rng.randrange(N_BANK)
    bits = 8 * size
    operand = rng.randrange(1, 8) if small else rng.getrandbits(bits)
    compare = rng.getrandbits(bits)
    return Access(row, 1 << bank, True, op, size, word_offset, operand, compare)


def random_read(rng, rows):
    low = rng.randrange(N_BANK)
    high = rng.randrange(low, N_BANK)
    mask = sum(1 << b for b in range(low, high + 1))
    return Access(rng.choice(rows), mask)


def read_back(bench, side, rows):
    for row in rows:
        bench.access(side, Access(row, 0xF))


@cocotb.test()
async def test_random_mix(dut):
    """Full and partial writes, reads and atomics of every size from all four ports on a few rows"""
    bench = await start(dut, 11)
    rows = hot_rows()
    fill_rows(bench, 0, rows)
    await bench.drain()
    rng = bench.rng
    for phase in range(4):
        bench.row_prob = [1.0, 0.7, 0.4, 1.0][phase]
        bench.np_prob = [1.0, 0.8, 0.5, 1.0][phase]
        for side in range(2):
            for _ in range(150):
                choice = rng.random()
                if choice < 0.35:
                    bench.post(side, random_write(rng, rows))
                elif choice < 0.6:
                    bench.access(side, random_read(rng, rows))
                else:
                    bench.access(side, random_atomic(rng, rows))
        await bench.drain()
    read_back(bench, 0, rows)
    read_back(bench, 1, rows)
    await bench.drain()


@cocotb.test()
async def test_one_word_contention(dut):
    """All four ports meet on one word with partial writes, full writes, reads and atomics"""
    bench = await start(dut, 12)
    fill_rows(bench, 1, [3])
    await bench.drain()
    rng = bench.rng
    for side in range(2):
        for _ in range(200):
            choice = rng.random()
            if choice < 0.3:
                length = rng.choice([1, 2, 4])
                first_be = rng.choice([0xF, 0x3, 0xC, 0x1]) if length == 1 else 0xF
                data = bytes(rng.randrange(256) for _ in range(4 * length))
                bench.post(side, Write(3 * ROW_BYTES + 32, data, first_be, 0 if length == 1 else 0xF))
            elif choice < 0.45:
                bench.access(side, Access(3, 1 << 2))
            else:
                access = random_atomic(rng, [3])
                access.bank_mask = 1 << 2
                bench.access(side, access)
    await bench.drain()
    read_back(bench, 0, [3])
    await bench.drain()


def fetchadd_stream(bench, side, count, row, bank, offset, tag):
    for index in range(count):
        bench.access(side, Access(row, 1 << bank, True, OP_FETCHADD, 8, offset, 1, tag=(tag, index)))


def check_fetchadds(bench, start, count):
    olds = sorted(seen for access, seen in bench.results if access.atomic and access.op == OP_FETCHADD)
    assert len(olds) == count, f"{len(olds)} FetchAdd results for {count}"
    assert olds == list(range(start, start + count)), "FetchAdd results are not distinct and consecutive"


@cocotb.test()
async def test_hot_fetchadd_one_side(dut):
    """A stream of 64-bit FetchAdds to one word from one port runs at one per two cycles"""
    bench = await start(dut, 13)
    bench.post(0, Write(5 * ROW_BYTES + 16, bytes(16)))
    await bench.drain()
    count = 400
    fetchadd_stream(bench, 0, count, 5, 1, 8, "a")
    first = bench.cycle
    await bench.drain()
    last_return = bench.cycle - 4
    check_fetchadds(bench, 0, count)
    bench.results.clear()
    bench.access(1, Access(5, 1 << 1))
    await bench.drain()
    final = bench.results[0][1] >> 64 & ((1 << 64) - 1)
    assert final == count, f"final value {final}"
    cycles = last_return - first
    dut._log.info(f"{count} FetchAdds in {cycles} cycles, {cycles / count:.3f} cycles each")
    assert cycles <= 2 * count + 8, f"{cycles} cycles for {count} FetchAdds"


@cocotb.test()
async def test_hot_fetchadd_both_sides(dut):
    """Interleaved FetchAdds to one word from both sides keep the rate, distinct values and the exact sum"""
    bench = await start(dut, 14)
    bench.post(1, Write(LAST_ROW * ROW_BYTES + 48, bytes(16)))
    await bench.drain()
    count = 300
    fetchadd_stream(bench, 0, count, LAST_ROW, 3, 0, "a")
    fetchadd_stream(bench, 1, count, LAST_ROW, 3, 0, "b")
    first = bench.cycle
    await bench.drain()
    cycles = bench.cycle - 4 - first
    check_fetchadds(bench, 0, 2 * count)
    dut._log.info(f"{2 * count} FetchAdds in {cycles} cycles, {cycles / (2 * count):.3f} cycles each")
    assert cycles <= 4 * count + 8, f"{cycles} cycles for {2 * count} FetchAdds"


@cocotb.test()
async def test_p5_partial_write_then_fetchadd(dut):
    """P5: a partial write and then a FetchAdd to its word, valid one cycle apart"""
    bench = await start(dut, 15)
    for delay in range(6):
        bench.post(0, Write(7 * ROW_BYTES, bytes(16)))
        await bench.drain()
        bench.results.clear()
        bench.post(0, Write(7 * ROW_BYTES, bytes([0x10, 0, 0, 0]), 0x1, 0))
        await bench.step(delay)
        bench.access(0, Access(7, 1, True, OP_FETCHADD, 8, 0, 5))
        await bench.drain()
        bench.access(0, Access(7, 1))
        await bench.drain()
        old = [seen for access, seen in bench.results if access.atomic][0]
        final = bench.results[-1][1] & 0xFF
        assert (old, final) in ((0x10, 0x15), (0, 0x10)), f"delay {delay}: old {old:#x}, final {final:#x}"


@cocotb.test()
async def test_p6_partial_and_full_write(dut):
    """P6: a partial write from one side and a full write from the other to one word in one cycle"""
    bench = await start(dut, 16)
    for trial in range(8):
        bench.post(0, Write(9 * ROW_BYTES + 16, bytes(16)))
        await bench.drain()
        full = bytes(range(0x40 + trial, 0x50 + trial))
        bench.post(0, Write(9 * ROW_BYTES + 16, bytes([0xEE, 0, 0, 0]), 0x1, 0))
        bench.post(1, Write(9 * ROW_BYTES + 16, full))
        await bench.drain()
        bench.results.clear()
        bench.access(0, Access(9, 1 << 1))
        await bench.drain()
        word = bench.results[0][1].to_bytes(16, "little")
        assert word in (full, bytes([0xEE]) + full[1:]), f"trial {trial}: word {word.hex()}"


@cocotb.test()
async def test_p7_fetchadd_after_performed_write(dut):
    """P7: a FetchAdd released by the performed report sees the partial write that waited before it"""
    bench = await start(dut, 17)
    bench.post(0, Write(11 * ROW_BYTES + 32, bytes(16)))
    await bench.drain()
    rng = bench.rng
    for trial in range(10):
        bench.results.clear()
        # The far side keeps the bank busy so the write waits for its grant
        for _ in range(6):
            bench.post(1, Write(11 * ROW_BYTES + 32 + 4 * rng.randrange(4), bytes([0, 0, 0, 0]), 0x2, 0))
        bench.post(0, Write(11 * ROW_BYTES + 40, bytes([0x80 + trial, 0, 0, 0]), 0x1, 0))
        bench.access(0, Access(11, 1 << 2, True, OP_FETCHADD, 8, 8, 1, after_done=bench.done_count[0] + 1))
        await bench.drain()
        old = [seen for access, seen in bench.results if access.atomic][0]
        assert old & 0xFF == 0x80 + trial, f"trial {trial}: FetchAdd saw {old:#x}"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic, then accesses from the first cycle after reset"""
    bench = await start(dut, 18)
    rows = hot_rows()
    rng = bench.rng
    for trial in range(6):
        fill_rows(bench, 0, rows)
        for side in range(2):
            for _ in range(60):
                choice = rng.random()
                if choice < 0.4:
                    bench.post(side, random_write(rng, rows))
                elif choice < 0.7:
                    bench.access(side, Access(rng.choice(rows), 0xF))
                else:
                    bench.access(side, random_atomic(rng, rows))
        await bench.step(rng.randrange(20, 120))
        await bench.reset()
        # First cycle out of reset: a full write and a read of another row on both sides
        bench.post(0, Write(2 * ROW_BYTES, bytes(rng.randrange(256) for _ in range(ROW_BYTES))))
        bench.post(1, Write(1 * ROW_BYTES, bytes(rng.randrange(256) for _ in range(ROW_BYTES))))
        bench.access(0, Access(LAST_ROW, 0xF))
        bench.access(1, Access(0, 0xF))
        await bench.step(now=True)
        assert not bench.np_queue[0] and not bench.np_queue[1], "access in the first cycle refused"
        # The posted port's pop leaves its flop in the cycle after it took the row
        await bench.step()
        assert not bench.post_queue[0] and not bench.post_queue[1], "row in the first cycle refused"
        await bench.drain()
        read_back(bench, 1, [1, 2])
        await bench.drain()


@cocotb.test()
async def test_read_every_mask(dut):
    """Reads of every word span of a row after writes of every alignment"""
    bench = await start(dut, 19)
    rows = [4, 5, LAST_ROW]
    fill_rows(bench, 0, rows)
    rng = bench.rng
    for _ in range(80):
        bench.post(rng.randrange(2), random_write(rng, [4, 5]))
    await bench.drain()
    for row in rows:
        for low in range(N_BANK):
            for high in range(low, N_BANK):
                bench.access(rng.randrange(2), Access(row, sum(1 << b for b in range(low, high + 1))))
    await bench.drain()


@cocotb.test()
async def test_register_writes_in_order(dut):
    """Register and memory writes share the local posted head and are reported performed in arrival order"""
    bench = await start(dut, 20)
    rows = hot_rows()
    fill_rows(bench, 0, rows)
    fill_rows(bench, 1, rows)
    await bench.drain()
    rng = bench.rng
    for phase in range(3):
        bench.row_prob = [1.0, 0.6, 0.9][phase]
        bench.regs_prob = [1.0, 0.5, 0.8][phase]
        for side in range(2):
            for _ in range(120):
                choice = rng.random()
                if choice < 0.35:
                    bench.post(side, RegWrite(0x2000 + 4 * rng.randrange(16), rng.getrandbits(32)))
                elif choice < 0.75:
                    bench.post(side, random_write(rng, rows))
                else:
                    access = random_atomic(rng, rows)
                    access.after_done = bench.done_count[side] + sum(
                        1 for item in bench.post_queue[side])
                    bench.access(side, access)
        await bench.drain()
    read_back(bench, 0, rows)
    await bench.drain()
