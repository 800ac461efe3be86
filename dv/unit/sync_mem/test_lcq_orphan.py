"""Link drops at the local completers: orphans are performed but never answered, and their room comes back."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from sync_model import HDR_FIELDS, pack, pack_post

HDR_W = sum(width for _, width in HDR_FIELDS)
CPL_W = HDR_W + 33
KIND_MRD, KIND_FETCHADD, KIND_UNSUP_NP = 1, 2, 8
DEST_REG, DEST_SYNC, DEST_REJECT = 1, 2, 4
CPL_SC, CPL_UR, CPL_CA = 0, 1, 4
NP_W = HDR_W + 4 + 3 + 3 + 3 + 1 + 8 + 1 + 4 + 256
MIN_DOWN = 16
SYNC_KIB = int(os.environ.get("SYNC_KIB", "128"))

# Addresses inside the memory: a counter word and a read-only region
COUNTER = 0x1000
REGION = 0x2000
REGION_BYTES = 512


def register_value(addr):
    """What the stand-in register file returns for a 64-bit read at addr"""
    low = (addr * 0x9E37_79B1 + 0x1234) & 0xFFFF_FFFF
    high = (addr * 0x85EB_CA77 + 0x5678) & 0xFFFF_FFFF
    return (high << 32) | low


def unpack_hdr(value):
    fields = {}
    for name, width in reversed(HDR_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def data_rows(hdr):
    if not hdr["fmt"] & 0b010:
        return 0
    length = hdr["length"] or 1024
    return ((hdr["addr"] & 0x3C) + 4 * length + 63) // 64


class Request:
    def __init__(self, tag, kind, dest, addr, length, first_be=0xF, last_be=0, operand=0, rej_status=0):
        self.tag = tag
        self.kind = kind
        self.dest = dest
        self.addr = addr
        self.length = length
        self.first_be = first_be
        self.last_be = last_be
        self.operand = operand
        self.rej_status = rej_status
        self.old = False
        self.enq_cycle = None
        self.pieces = []
        self.payload = b""
        self.bytes_left = None

    def packed(self, side):
        fields = dict.fromkeys((name for name, _ in HDR_FIELDS), 0)
        fields.update(fmt=0b001 if self.kind == KIND_MRD else 0b011, length=self.length & 0x3FF,
                      req_id=0x5500 + 0x100 * side, tag=self.tag, addr=self.addr, first_be=self.first_be,
                      last_be=self.last_be)
        hdr = pack([(fields[name], width) for name, width in HDR_FIELDS])
        return pack([(hdr, HDR_W), (self.kind, 4), (self.dest, 3), (self.rej_status, 3), (0, 3), (0, 1),
                     (0, 8), (0, 1), (0, 4), (self.operand, 256)])


class Side:
    """Host, ordering queue and egress of one side around its local completer"""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.outbox = collections.deque()
        self.queue = collections.deque()
        self.by_tag = {}
        self.next_tag = 0
        self.sent = 0
        self.last_seq = 0
        self.open = []
        self.down = 0
        self.down_cycles = 0
        self.ever_down = False
        self.cpl_ready_prob = 1.0
        self.pop_prob = 1.0
        self.given = collections.deque()
        self.rows = collections.deque()
        self.regs_answer = None
        self.errors = bench.errors

    # Requests
    def send(self, kind, dest, addr, length, **fields):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % 1024
        assert tag not in self.by_tag, "tag reused while open"
        request = Request(tag, kind, dest, addr, length, **fields)
        self.by_tag[tag] = request
        request.seq = self.sent
        self.sent += 1
        self.outbox.append(request)
        return request

    def reg_read(self, addr, wide=False):
        return self.send(KIND_MRD, DEST_REG, addr, 2 if wide else 1, last_be=0xF if wide else 0)

    def mem_read(self, addr, nbytes):
        """Memory read of nbytes at byte address addr, with the byte enables of PCIe"""
        start = addr & ~3
        end = addr + nbytes
        length = (end - start + 3) // 4
        first_be = (0xF << (addr & 3)) & 0xF
        last_be = 0xF >> (3 - ((end - 1) & 3))
        if length == 1:
            first_be &= last_be
            last_be = 0
        request = self.send(KIND_MRD, DEST_SYNC, start, length, first_be=first_be, last_be=last_be)
        request.bytes_left = nbytes
        request.byte_addr = addr
        return request

    def fetch_add(self, addr, operand=1):
        return self.send(KIND_FETCHADD, DEST_SYNC, addr, 2, last_be=0xF, operand=operand)

    def reject(self, status):
        return self.send(KIND_UNSUP_NP, DEST_REJECT, 0x40, 1, rej_status=status)

    def open_requests(self):
        return [request for request in self.by_tag.values() if not request.old]

    def idle(self):
        return not self.outbox and not self.queue and not self.open_requests() and not self.given

    # Ports, driven at the falling edge
    def drive(self, values):
        rng = self.bench.rng
        enq = 0
        for _ in range(2):
            if self.outbox:
                request = self.outbox.popleft()
                request.enq_cycle = self.bench.cycle
                self.queue.append(request)
                enq += 1
        values["np_enq"].append((1 << enq) - 1)
        if self.down:
            for request in self.by_tag.values():
                request.old = request.old or request.enq_cycle is not None
        values["down"].append(self.down)
        values["np_valid"].append(int(bool(self.queue)))
        values["np"].append(self.queue[0].packed(self.index) if self.queue else 0)
        if self.regs_answer is not None:
            values["regs_rd_valid"].append(1)
            values["regs_rd_data"].append(register_value(self.regs_answer))
            self.regs_answer = None
        else:
            values["regs_rd_valid"].append(0)
            values["regs_rd_data"].append(0)
        self.ready_now = rng.random() < self.cpl_ready_prob
        values["cpl_ready"].append(int(self.ready_now))
        # Rows are taken only for completions given, as the egress does
        owed = sum(entry[1] for entry in self.given)
        valid = self.bench.field("row_valid", self.index, 2)
        pops = 0
        if owed and valid & 1 and (self.down or rng.random() < self.pop_prob):
            pops = 1
            if owed > 1 and valid & 2 and rng.random() < 0.6:
                pops = 3
        self.pops_now = pops
        values["row_pop"].append(pops)

    # Handshakes, sampled before the rising edge
    def sample(self):
        bench = self.bench
        if self.queue and bench.field("np_ready", self.index, 1):
            request = self.queue.popleft()
            self.open.append(request)
        if bench.field("regs_valid", self.index, 1):
            self.regs_answer = bench.field("regs_addr", self.index, 16)
        for lane in range(2):
            if self.pops_now >> lane & 1:
                bits = bench.sampled["row"]
                end = len(bits) - 512 * (2 * self.index + lane)
                self.rows.append(bits[end - 512:end])
        if bench.field("cpl_valid", self.index, 1):
            if self.down:
                self.errors.append(f"side {self.index} cycle {bench.cycle}: completion offered while down")
            if self.ready_now:
                self.take_cpl(bench.field("cpl", self.index, CPL_W))
        self.match_rows()

    def take_cpl(self, value):
        hdr = unpack_hdr(value >> 33)
        request = self.by_tag.get(hdr["tag"])
        where = f"side {self.index} cycle {self.bench.cycle}"
        if request is None:
            self.errors.append(f"{where}: completion for tag {hdr['tag']} with nothing open")
            return
        if request.old:
            self.errors.append(f"{where}: completion for tag {hdr['tag']} of the old link")
        elif request.seq < self.last_seq:
            self.errors.append(f"{where}: completion for tag {hdr['tag']} out of order")
        self.last_seq = request.seq
        self.given.append([request, data_rows(hdr), hdr])

    def match_rows(self):
        while self.given and len(self.rows) >= self.given[0][1]:
            request, count, hdr = self.given.popleft()
            rows = [self.rows.popleft() for _ in range(count)]
            self.finish_piece(request, hdr, rows)

    def finish_piece(self, request, hdr, rows):
        where = f"side {self.index} cycle {self.bench.cycle} tag {request.tag}"
        # Rows arrive as bit strings, top bit first, and a byte outside the
        # completion may be unknown on the four-state simulator
        payload = [row[512 - 8 * (index + 1):512 - 8 * index] for row in rows for index in range(64)]
        start = hdr["addr"] & 0x3C
        used = payload[start:start + 4 * (hdr["length"] or 1024)] if rows else []
        if any(bit not in "01" for byte in used for bit in byte):
            self.errors.append(f"{where}: unknown payload byte")
            used = ["".join(bit if bit in "01" else "0" for bit in byte) for byte in used]
        data = bytes(int(byte, 2) for byte in used)
        last = True
        if request.dest == DEST_REG and request.kind == KIND_MRD:
            value = register_value(request.addr & 0xFFFF)
            want = value if request.length == 2 else value & 0xFFFF_FFFF
            got = int.from_bytes(data[:4 * request.length], "little")
            if hdr["cpl_status"] != CPL_SC or got != want:
                self.errors.append(f"{where}: register read {got:#x}, expected {want:#x}")
        elif request.dest == DEST_SYNC and request.kind == KIND_FETCHADD:
            request.result = int.from_bytes(data[:8], "little")
        elif request.dest == DEST_SYNC:
            first = hdr["addr"] & 3
            count = min(request.bytes_left, len(data) - first)
            if hdr["byte_count"] != request.bytes_left & 0xFFF:
                self.errors.append(f"{where}: byte count {hdr['byte_count']}, {request.bytes_left} to come")
            request.payload += data[first:first + count]
            request.bytes_left -= count
            last = request.bytes_left <= 0
        elif hdr["cpl_status"] != request.rej_status or rows:
            self.errors.append(f"{where}: reject {hdr}")
        if last:
            if request in self.open:
                self.open.remove(request)
            self.by_tag.pop(request.tag, None)
            self.bench.done.append((self.index, request))

    def forget_old(self):
        """Drop old requests that have left the completer; they are never answered"""
        self.open = [request for request in self.open if not request.old]
        for tag in [tag for tag, request in self.by_tag.items() if request.old and request not in self.queue]:
            del self.by_tag[tag]


class Bench:
    def __init__(self, dut, seed, mps_code=2, rcb_128=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.done = []
        self.sides = [Side(self, 0), Side(self, 1)]
        self.mps_code = mps_code
        self.rcb_128 = rcb_128
        self.sampled = {}

    def field(self, name, side, width):
        """One side's slice of a sampled port; an unknown bit in a slice that is used fails"""
        bits = self.sampled[name]
        end = len(bits) - width * side
        text = bits[end - width:end]
        if any(bit not in "01" for bit in text):
            raise AssertionError(f"cycle {self.cycle}: {name} of side {side} is unknown where it is used")
        return int(text, 2)

    def drive(self):
        values = collections.defaultdict(list)
        for side in self.sides:
            side.drive(values)
        widths = {"np_enq": 2, "down": 1, "np_valid": 1, "np": NP_W, "regs_rd_valid": 1, "regs_rd_data": 64,
                  "cpl_ready": 1, "row_pop": 2}
        for name, items in values.items():
            width = widths[name]
            getattr(self.dut, name).value = sum(item << (width * index) for index, item in enumerate(items))

    def sample(self):
        for name in ("np_ready", "regs_valid", "regs_addr", "row_valid", "row", "cpl_valid", "cpl"):
            self.sampled[name] = str(getattr(self.dut, name).value)
        for side in self.sides:
            side.sample()
        self.cycle += 1

    async def step(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.sampled["row_valid"] = str(self.dut.row_valid.value)
            self.drive()
            for side in self.sides:
                if side.down:
                    side.down_cycles -= 1
                    side.down = int(side.down_cycles > 0)
            await ReadOnly()
            self.sample()

    async def bounce(self, side, cycles=MIN_DOWN):
        """Hold the side down for cycles, as the error unit does after a link fall"""
        entry = self.sides[side]
        entry.down, entry.down_cycles, entry.ever_down = 1, cycles, True
        await self.step(cycles)
        assert not entry.down

    async def drain(self, limit=20000):
        for _ in range(limit):
            if all(side.idle() for side in self.sides):
                break
            await self.step()
            for side in self.sides:
                side.forget_old()
        await self.step(10)
        self.check()

    def check(self):
        assert not self.errors, "\n".join(self.errors[:10])
        for side in self.sides:
            assert side.idle(), f"side {side.index}: {len(side.open_requests())} requests never answered"
            assert not side.rows, f"side {side.index}: {len(side.rows)} rows left over"


def lcq_of(dut, side):
    return dut.g_side[side].u_lcq


def room_of(dut, side):
    lcq = lcq_of(dut, side)
    return {name: getattr(lcq, name).value.to_unsigned()
            for name in ("rows_held_q", "owed_rows_q", "drop_rows_q", "hdr_orphans_q", "orphan_q", "open_q",
                         "regs_open_q", "sync_open_q")}


async def start(dut, seed, **options):
    dut.rst_n.value = 0
    bench = Bench(dut, seed, **options)
    dut.bdf.value = 0x0B00 << 16 | 0x0A00
    dut.max_payload.value = bench.mps_code * 9
    dut.rcb_128.value = int(bench.rcb_128) * 3
    dut.rst_n.value = 0
    bench.sampled["row_valid"] = "0000"
    for name in ("np_enq", "down", "np_valid", "np", "regs_rd_valid", "regs_rd_data", "cpl_ready", "row_pop",
                 "post_valid", "post", "post_row"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await bench.step(4)
    await fill(bench)
    return bench


async def fill(bench):
    """Known bytes in the counter's row and the region, written a row at a time through side A's posted port"""
    dut = bench.dut
    bench.memory = {}
    rows = [COUNTER] + [REGION + 64 * index for index in range(REGION_BYTES // 64)]
    done = 0
    index = 0
    for _ in range(400):
        await FallingEdge(dut.clk)
        if index < len(rows):
            addr = rows[index]
            if addr not in bench.memory:
                bench.memory[addr] = bytes(bench.rng.randrange(256) for _ in range(64))
            dut.post_valid.value = 1
            dut.post.value = pack_post(addr, 16, 0xF, 0xF)
            dut.post_row.value = int.from_bytes(bench.memory[addr], "little")
        else:
            dut.post_valid.value = 0
        await ReadOnly()
        done += int(dut.post_done.value)
        if index < len(rows) and int(dut.post_pop.value):
            index += 1
        if done == len(rows):
            break
    await FallingEdge(dut.clk)
    dut.post_valid.value = 0
    assert done == len(rows), f"{done} of {len(rows)} writes performed"


def region_bytes(bench):
    return b"".join(bench.memory[REGION + 64 * index] for index in range(REGION_BYTES // 64))


async def baseline(bench, side):
    """The counter and the region as they start, read through the completer"""
    entry = bench.sides[side]
    counter = entry.mem_read(COUNTER, 8)
    region = entry.mem_read(REGION, REGION_BYTES)
    await bench.drain()
    assert counter.payload == bench.memory[COUNTER][:8], "counter read differs from what was written"
    assert region.payload == region_bytes(bench), "region read differs from what was written"
    return int.from_bytes(counter.payload[:8], "little"), region.payload


def assert_room_free(bench):
    for side in range(2):
        room = room_of(bench.dut, side)
        assert all(value == 0 for value in room.values()), f"side {side} room after drain: {room}"


async def fill_and_check_room(bench, side, region):
    """With the egress stalled, the completer takes four headers and eight rows again"""
    entry = bench.sides[side]
    entry.cpl_ready_prob, entry.pop_prob = 0.0, 0.0
    entry.reg_read(0x3100)
    entry.reg_read(0x3108, wide=True)
    reads = [entry.mem_read(REGION + 128 * index, 256) for index in range(2)]
    peak_rows, peak_hdrs = 0, 0
    for _ in range(40):
        await bench.step()
        peak_rows = max(peak_rows, room_of(bench.dut, side)["rows_held_q"])
        peak_hdrs = max(peak_hdrs, lcq_of(bench.dut, side).hdr_count.value.to_unsigned())
    assert (peak_rows, peak_hdrs) == (8, 4), f"room after the bounce: {peak_rows} rows, {peak_hdrs} headers"
    entry.cpl_ready_prob, entry.pop_prob = 1.0, 1.0
    await bench.drain()
    for index, read in enumerate(reads):
        assert read.payload == region[128 * index:128 * index + 256], "read after the room check differs"


@cocotb.test()
async def test_orphan_bounce_minimum(dut):
    """40 requests outstanding at a 16-cycle bounce: all performed, none answered, room back"""
    bench = await start(dut, 61)
    side = bench.sides[1]
    counter, region = await baseline(bench, 1)

    # Egress stalled, then 12 register reads, 8 reads of 512 bytes and 20 FetchAdds
    side.cpl_ready_prob, side.pop_prob = 0.0, 0.0
    old = []
    for index in range(40):
        if index % 10 in (0, 3, 6):
            old.append(side.reg_read(0x3100 + 8 * (index % 8), wide=index % 2 == 0))
        elif index % 10 in (1, 7):
            old.append(side.mem_read(REGION, REGION_BYTES))
        else:
            old.append(side.fetch_add(COUNTER))
    assert sum(request.kind == KIND_FETCHADD for request in old) == 20
    assert sum(request.dest == DEST_REG for request in old) == 12
    await bench.step(30)
    side.cpl_ready_prob, side.pop_prob = 1.0, 1.0
    await bench.bounce(1)

    # The first request after the bounce arrives in the first cycle up
    first = side.reg_read(0x3108, wide=True)
    after = side.fetch_add(COUNTER)
    read = side.mem_read(REGION, REGION_BYTES)
    await bench.drain()
    assert all(request.old for request in old)
    assert not first.old
    assert after.result == (counter + 20) & ((1 << 64) - 1), \
        f"counter {after.result:#x}, expected {counter:#x} + 20"
    assert read.payload == region, "read after the bounce differs"
    assert [request for _, request in bench.done][-3:] == [first, after, read]
    assert_room_free(bench)
    await fill_and_check_room(bench, 1, region)


@cocotb.test()
async def test_orphan_bounce_in_flight(dut):
    """Bounces at every phase of a mixed stream, some with completions given and rows still owed"""
    bench = await start(dut, 62, mps_code=1, rcb_128=True)
    rng = bench.rng
    counter, region = await baseline(bench, 1)
    added = 0
    for round_index in range(24):
        for entry in bench.sides:
            entry.cpl_ready_prob = rng.choice([1.0, 0.6, 0.2])
            entry.pop_prob = rng.choice([1.0, 0.5, 0.1])
        burst = rng.randint(4, 30)
        for _ in range(burst):
            for entry in bench.sides:
                choice = rng.random()
                if choice < 0.3:
                    entry.reg_read(0x3100 + 8 * rng.randrange(16), wide=rng.random() < 0.5)
                elif choice < 0.45:
                    entry.mem_read(REGION + 64 * rng.randrange(4), 64 * rng.randint(1, 4))
                elif choice < 0.55:
                    entry.mem_read(REGION + rng.randrange(256), rng.randint(1, 250))
                elif choice < 0.85:
                    entry.fetch_add(COUNTER)
                    added += 1
                else:
                    entry.reject(rng.choice([CPL_UR, CPL_CA]))
        await bench.step(rng.randint(0, 40))
        # Side 1 drops for 16 to 40 cycles while side 0 goes on
        await bench.bounce(1, rng.choice([MIN_DOWN, MIN_DOWN, rng.randint(MIN_DOWN, 40)]))
        fresh = [bench.sides[1].reg_read(0x3110), bench.sides[1].fetch_add(COUNTER)]
        added += 1
        await bench.step(rng.randint(0, 20))
        if round_index % 4 == 3:
            for entry in bench.sides:
                entry.cpl_ready_prob, entry.pop_prob = 1.0, 1.0
            await bench.drain()
            answered = {id(request) for _, request in bench.done}
            assert all(id(request) in answered and not request.old for request in fresh), \
                f"round {round_index}: a request after the bounce was not answered"
            assert_room_free(bench)
    for entry in bench.sides:
        entry.cpl_ready_prob, entry.pop_prob = 1.0, 1.0
    await bench.drain()
    final = bench.sides[0].fetch_add(COUNTER, 0)
    await bench.drain()
    assert final.result == (counter + added) & ((1 << 64) - 1), \
        f"counter {final.result:#x}, expected {counter:#x} + {added}"
    answered = [request for side, request in bench.done if side == 1 and not request.old]
    assert len(answered) > 24, f"only {len(answered)} requests of side 1 answered"
    for side, request in bench.done:
        if request.dest == DEST_SYNC and request.kind == KIND_MRD and request.addr >= REGION:
            offset = request.byte_addr - REGION
            assert request.payload == region[offset:offset + len(request.payload)], "region read differs"
    assert_room_free(bench)


@cocotb.test()
async def test_orphan_every_cycle_of_a_walk(dut):
    """A bounce that starts in each cycle of three long reads ends them, and the next read is answered"""
    bench = await start(dut, 63, mps_code=0)
    _, region = await baseline(bench, 0)
    side = bench.sides[0]
    for offset in range(0, 24):
        for _ in range(3):
            side.mem_read(REGION, REGION_BYTES)
        await bench.step(offset)
        await bench.bounce(0)
        fresh = side.mem_read(REGION, REGION_BYTES)
        await bench.drain()
        assert fresh.payload == region, f"read after a bounce at offset {offset} differs"
        assert_room_free(bench)
