"""Unit tests of the local completion queue."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import tx_model as model
from tx_env import HDR_FIELDS, HDR_W, Header, pack, pack_hdr

KIND_MRD, KIND_FETCHADD, KIND_UNSUP_NP = 1, 2, 8
DEST_REG, DEST_SYNC, DEST_REJECT = 1, 2, 4
OWN_BDF = 0x0A0A


def unpack_hdr(value):
    fields = {}
    for name, width in reversed(HDR_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return Header(**fields)


def register_value(addr):
    """What the stand-in register file returns for a 64-bit read at addr"""
    low = (addr * 0x9E37_79B1 + 0x1234) & 0xFFFF_FFFF
    high = (addr * 0x85EB_CA77 + 0x5678) & 0xFFFF_FFFF
    return (high << 32) | low


def byte_count_of_read(length, first_be, last_be):
    """Byte count of a memory read, from the PCIe byte-enable rules"""
    if length == 1:
        if first_be == 0:
            return 1
        low = (first_be & -first_be).bit_length() - 1
        high = first_be.bit_length() - 1
        return high - low + 1
    low = (first_be & -first_be).bit_length() - 1
    high = last_be.bit_length() - 1
    return 4 * length - low - (3 - high)


def lower_address(addr, first_be):
    low = (first_be & -first_be).bit_length() - 1 if first_be else 0
    return (addr & 0x7C) | low


class LcqBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.requests = collections.deque()
        self.expected = collections.deque()
        self.reads = collections.deque()
        self.seq_count = 0
        self.ready_prob = 1.0
        self.cycle = 0
        self.errors = []
        self.taken = 0

    def add(self, kind, dest, addr, length=1, first_be=0xF, last_be=0, rej_status=1, tag=0):
        hdr = Header(fmt=0, typ=0, length=length & 0x3FF, addr=addr, req_id=0x4400 + tag,
                     tag=tag, first_be=first_be, last_be=last_be, tc=tag & 7, attr=(tag >> 3) & 7)
        self.requests.append((hdr, kind, dest, rej_status))

    def expect_for(self, hdr, kind, dest, rej_status, stamp):
        reg_read = dest == DEST_REG and kind == KIND_MRD
        out = Header(typ=model.TYPE_CPL, tc=hdr.tc, attr=hdr.attr, req_id=hdr.req_id, tag=hdr.tag,
                     cpl_id=OWN_BDF)
        data = []
        if reg_read:
            out.fmt = model.FMT_DATA
            out.length = hdr.length
            out.byte_count = 4 * hdr.length
            out.addr = hdr.addr & 0x7F
            value = register_value(hdr.addr & 0xFFFF)
            data = [value & 0xFFFF_FFFF, value >> 32][: hdr.length]
        else:
            out.cpl_status = rej_status if dest == DEST_REJECT else 1
            if kind == KIND_MRD:
                out.byte_count = byte_count_of_read(hdr.length or 1024, hdr.first_be, hdr.last_be)
                out.addr = lower_address(hdr.addr, hdr.first_be)
            else:
                out.byte_count = 4
        return out, data, (None if not reg_read else stamp)

    def drive(self):
        dut = self.dut
        self.ready_now = self.rng.random() < self.ready_prob
        dut.tx_lcq_cpl_ready.value = int(self.ready_now)
        dut.oq_lcq_seq_count.value = self.seq_count
        dut.cfg_lcq.value = pack([(1, 1), (1, 1), (OWN_BDF, 16), (2, 3), (2, 3), (0, 1), (1, 1), (1, 1)])
        if self.requests:
            hdr, kind, dest, rej = self.requests[0]
            dut.oq_lcq_np_valid.value = 1
            dut.oq_lcq_np.value = pack([(pack_hdr(hdr), HDR_W), (kind, 4), (dest, 3), (rej, 3), (0, 3),
                                        (0, 1), (0, 8), (0, 1), (0, 4), (0, 256)])
        else:
            dut.oq_lcq_np_valid.value = 0
        # Register file answers one cycle after the read
        if self.reads and self.reads[0][0] < self.cycle:
            dut.regs_lcq_rd_valid.value = 1
            dut.regs_lcq_rd_data.value = self.reads.popleft()[1]
        else:
            dut.regs_lcq_rd_valid.value = 0

    def sample(self):
        dut = self.dut
        if self.requests and int(dut.lcq_oq_np_ready.value):
            hdr, kind, dest, rej = self.requests.popleft()
            self.expected.append(self.expect_for(hdr, kind, dest, rej, self.seq_count))
            self.taken += 1
        if int(dut.lcq_regs_rd_valid.value):
            addr = int(dut.lcq_regs_rd_addr.value)
            self.reads.append((self.cycle, register_value(addr)))
        if int(dut.lcq_tx_cpl_valid.value) and self.ready_now:
            self.check(int(dut.lcq_tx_cpl.value), int(dut.lcq_tx_row.value))
        # Posted writes keep arriving at the far queue
        if self.rng.random() < 0.3:
            self.seq_count += 1
        self.cycle += 1

    def check(self, cpl_value, row):
        if not self.expected:
            self.errors.append(f"cycle {self.cycle}: completion with nothing owed")
            return
        want_hdr, data, stamp = self.expected.popleft()
        no_stamp = cpl_value & 1
        got_stamp = (cpl_value >> 1) & 0xFFFF_FFFF
        got = unpack_hdr(cpl_value >> 33)
        if got != want_hdr:
            self.errors.append(f"cycle {self.cycle}: header {got} expected {want_hdr}")
        if (stamp is None) != bool(no_stamp) or (stamp is not None and stamp != got_stamp):
            self.errors.append(f"cycle {self.cycle}: stamp {got_stamp}/{no_stamp}, expected {stamp}")
        first = (want_hdr.addr & 0x3C) // 4
        for index, value in enumerate(data):
            seen = (row >> (32 * (first + index))) & 0xFFFF_FFFF
            if seen != value:
                self.errors.append(f"cycle {self.cycle}: data dword {index} {seen:#x}, expected {value:#x}")

    async def step(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench = LcqBench(dut, seed)
    dut.rst_n.value = 0
    bench.drive()
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await bench.step(2)
    return bench


async def finish(bench):
    for _ in range(2000):
        if not bench.requests and not bench.expected:
            break
        await bench.step()
    await bench.step(4)
    assert not bench.errors, "\n".join(bench.errors[:10])
    assert not bench.requests and not bench.expected, "completions missing"


@cocotb.test()
async def test_register_reads(dut):
    """Register reads of one and two dwords complete with data at their row offset"""
    bench = await start(dut, 31)
    for index in range(64):
        wide = index % 2
        addr = 0x3100 + 8 * (index % 16) + (0 if wide else 4 * ((index >> 1) & 1))
        bench.add(KIND_MRD, DEST_REG, addr, length=2 if wide else 1, last_be=0xF if wide else 0,
                  tag=index)
    await finish(bench)
    assert bench.taken == 64


@cocotb.test()
async def test_rejects(dut):
    """Unsupported Request and Completer Abort completions carry the read's byte count"""
    bench = await start(dut, 32)
    rng = bench.rng
    for index in range(80):
        length = rng.randint(1, 32)
        first_be = rng.choice([0xF, 0xE, 0xC, 0x8, 0x1, 0x6, 0x0] if length == 1 else [0xF, 0xE, 0xC, 0x8])
        last_be = 0 if length == 1 else rng.choice([0xF, 0x7, 0x3, 0x1])
        choice = rng.random()
        if choice < 0.4:
            bench.add(KIND_MRD, DEST_REJECT, 0x8000_0000 + 4 * rng.randrange(0, 1000), length, first_be,
                      last_be, rej_status=rng.choice([1, 4]), tag=index)
        elif choice < 0.6:
            bench.add(KIND_MRD, DEST_SYNC, 0x100 + 4 * rng.randrange(0, 64), length, first_be, last_be,
                      tag=index)
        elif choice < 0.8:
            bench.add(KIND_FETCHADD, DEST_REJECT, 0x40 * index, 1, rej_status=1, tag=index)
        else:
            bench.add(KIND_UNSUP_NP, DEST_REJECT, 0x10, 1, rej_status=1, tag=index)
    await finish(bench)


@cocotb.test()
async def test_mixed_backpressure(dut):
    """Reads and rejects interleave in order while the egress stalls"""
    bench = await start(dut, 33)
    bench.ready_prob = 0.4
    rng = bench.rng
    for index in range(150):
        if rng.random() < 0.6:
            bench.add(KIND_MRD, DEST_REG, 0x0010 + 8 * rng.randrange(0, 32), length=rng.choice([1, 2]),
                      last_be=0xF, tag=index & 0xFF)
        else:
            bench.add(KIND_MRD, DEST_REJECT, 0x40, length=1, rej_status=4, tag=index & 0xFF)
    await finish(bench)
