"""Doorbells, scratchpads and the MSI-X requests they raise."""

import cocotb

from env.controller import Policy
from model import mem_read, mem_write, message
from model.regs import (REG_CPL_TIMEOUT, REG_DB_MASK, REG_DB_RING, REG_DB_STATUS, REG_ERR_MASK, REG_ERR_STATUS, REG_SPAD_IN,
                        REG_SPAD_OUT, REG_STATUS, Err)
from bench import FAR, SIDES, case, random_bytes
from test_posted import PostedBase
from test_sync_mem import RAW_ID, Collector

ALL = 0xFFFF_FFFF
STATUS_FAR_DOWN = 1 << 3
BOOT_MAGIC = {"a": 0xB007_A000, "b": 0xB007_B000}


class DoorbellBase(PostedBase):
    async def begin(self):
        self.collect = {side: Collector(self, side) for side in SIDES}
        self.next_tag = {side: 0 for side in SIDES}

    def reg_write_raw(self, side, offset, value, **options):
        return self.send(side, mem_write(self.bar(side, 0) + offset, (value & ALL).to_bytes(4, "little"), RAW_ID),
                         bar=0, **options)

    def reg_read_raw(self, side, offset):
        tag = self.next_tag[side]
        self.next_tag[side] = (tag + 1) % 256
        self.collect[side].forget(tag)
        self.send(side, mem_read(self.bar(side, 0) + offset, 4, RAW_ID, tag), bar=0)
        return tag

    async def read_raw(self, side, offset):
        tag = self.reg_read_raw(side, offset)
        ok = await self.env.engine.wait_until(lambda: self.collect[side].done(tag), 20000)
        assert ok, f"register read of {offset:#x} on side {side} did not complete"
        return int.from_bytes(self.collect[side].data(tag), "little")

    def vectors(self, side, since=0):
        return [item.vector for item in self.scoreboard.msix_items if item.side == side and item.cycle >= since]

    async def msix_quiet(self, settle=200, timeout=20000):
        """Wait until neither side has raised an MSI-X request for `settle` cycles."""
        start = self.cycle
        quiet = 0
        while quiet < settle:
            assert self.cycle - start < timeout, "MSI-X requests did not stop"
            busy = any(self.env.ctl[side].msix_valid.get() for side in SIDES)
            quiet = 0 if busy else quiet + 1
            await self.cycles(1)

    async def settle(self):
        """Every register write has taken effect and every request it raised has been taken."""
        for side in SIDES:
            self.env.ctl[side].msix_backpressure = Policy(self.rng, 0.0, 1)
            await self.read_raw(side, REG_STATUS)
        await self.msix_quiet()
        await self.quiet()
        self.assert_model()

    def detach(self):
        for collector in self.collect.values():
            collector.detach()


@case("test_doorbell_bit5_vector5", timeout_us=5000)
class DoorbellBit5Vector5(DoorbellBase):
    """Doorbell bit 5 rung by host A raises vector 5 on side B once unmasked there; status bits
    clear on a write of one, and a masked bit raises its vector when it is unmasked."""

    async def scenario(self):
        await self.begin()
        self.reg_write_raw("b", REG_DB_MASK, ALL & ~(1 << 5))
        await self.settle()
        mark = self.cycle
        self.reg_write_raw("a", REG_DB_RING, 1 << 5)
        await self.settle()
        assert self.vectors("b", mark) == [5], f"side B raised {self.vectors('b', mark)} for a ring of bit 5"
        assert await self.read_raw("b", REG_DB_STATUS) == 1 << 5
        self.reg_write_raw("b", REG_DB_STATUS, 1 << 5)
        assert await self.read_raw("b", REG_DB_STATUS) == 0, "a write of one did not clear the status bit"

        mark = self.cycle
        self.reg_write_raw("a", REG_DB_RING, 1 << 5 | 1 << 6)
        await self.settle()
        assert self.vectors("b", mark) == [5], f"side B raised {self.vectors('b', mark)}, bit 6 is masked"
        assert await self.read_raw("b", REG_DB_STATUS) == 1 << 5 | 1 << 6
        mark = self.cycle
        self.reg_write_raw("b", REG_DB_MASK, ALL & ~(1 << 5 | 1 << 6))
        await self.settle()
        assert self.vectors("b", mark) == [6], f"unmasking a rung bit 6 raised {self.vectors('b', mark)}"

        # rings from B into A's masked doorbells raise nothing on either side
        self.reg_write_raw("b", REG_DB_RING, ALL)
        await self.settle()
        assert await self.read_raw("a", REG_DB_STATUS) == ALL
        assert self.vectors("a") == [], f"side A raised {self.vectors('a')} with every doorbell masked"
        self.detach()
        await self.quiet()


@case("test_doorbell_merge_example", timeout_us=5000)
class DoorbellMergeExample(DoorbellBase):
    """With ready held low, rings of bits 3, 5 and 7 in one write and then ten more rings of bit 3
    give the requests 3, 3, 5 and 7: the ten rings merge into one pending flag set again behind
    the request that waits."""

    async def scenario(self):
        await self.begin()
        self.reg_write_raw("b", REG_DB_MASK, 0)
        await self.settle()
        ctl = self.env.ctl["b"]
        ctl.msix_backpressure = Policy(self.rng, 1.0, 1)
        mark = self.cycle
        self.reg_write_raw("a", REG_DB_RING, 1 << 3 | 1 << 5 | 1 << 7)
        ok = await self.env.engine.wait_until(lambda: ctl.msix_valid.get() == 1, 2000)
        assert ok, "no request presented for the first ring"
        for _ in range(10):
            self.reg_write_raw("a", REG_DB_RING, 1 << 3)
        await self.read_raw("a", REG_STATUS)
        await self.cycles(20)
        await self.settle()
        assert self.vectors("b", mark) == [3, 3, 5, 7], f"side B raised {self.vectors('b', mark)}"
        self.detach()
        await self.quiet()


@case("test_register_read_then_write", timeout_us=10000)
class RegisterReadThenWrite(DoorbellBase):
    """A register read and then a write of the same register from one host, in one beat and
    with the read's completion held back by TX backpressure. A write may pass an earlier read of
    the same host, so the read returns the value from before or after the write, never another,
    and the register holds the written value afterwards."""

    async def scenario(self):
        await self.begin()
        ctl = self.env.ctl["a"]
        registers = [REG_CPL_TIMEOUT, REG_ERR_MASK, REG_DB_MASK, REG_SPAD_OUT, REG_SPAD_OUT + 60]
        masks = {REG_CPL_TIMEOUT: 0xFFFF, REG_ERR_MASK: 0xFFF}
        for round_index in range(2 * len(registers)):
            offset = registers[round_index % len(registers)]
            mask = masks.get(offset, ALL)
            before = self.rng.getrandbits(32) & mask | 1
            after = self.rng.getrandbits(32) & mask | 1
            self.reg_write_raw("a", offset, before)
            await self.read_raw("a", offset)
            held = round_index >= len(registers)
            if held:
                ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
            tag = self.reg_read_raw("a", offset)
            write = self.reg_write_raw("a", offset, after)
            await self.sent(write)
            if held:
                await self.cycles(200)
                ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
            ok = await self.env.engine.wait_until(lambda: self.collect["a"].done(tag), 5000)
            assert ok, f"no completion for the read of {offset:#x}"
            seen = int.from_bytes(self.collect["a"].data(tag), "little")
            assert seen in (before, after), (f"round {round_index}: read of {offset:#x} returned {seen:#x}, "
                                             f"expected {before:#x} or {after:#x}")
            assert await self.read_raw("a", offset) == after
        self.reg_write_raw("a", REG_CPL_TIMEOUT, 50000)
        self.reg_write_raw("a", REG_ERR_MASK, 0)
        await self.settle()
        self.detach()
        await self.quiet()


@case("test_scratchpad_boot_handshake", timeout_us=10000)
class ScratchpadBootHandshake(DoorbellBase):
    """Scratchpad 3 carries a boot handshake from each host to the other, and every scratchpad
    reads back on its own side and as SPAD_IN on the far side."""

    async def scenario(self):
        async def boot(side):
            far = FAR[side]
            host = self.host(side)
            await host.reg_write(REG_SPAD_OUT + 12, BOOT_MAGIC[side])
            for _ in range(200):
                if await host.reg_read(REG_SPAD_IN + 12) == BOOT_MAGIC[far]:
                    break
                await self.cycles(20)
            else:
                raise AssertionError(f"host {side} never saw the far host's boot word")
            await host.reg_write(REG_SPAD_OUT + 12, BOOT_MAGIC[side] | 1)
            for _ in range(200):
                if await host.reg_read(REG_SPAD_IN + 12) == BOOT_MAGIC[far] | 1:
                    break
                await self.cycles(20)
            else:
                raise AssertionError(f"host {side} never saw the far host's acknowledge")
            assert await host.reg_read(REG_SPAD_OUT + 12) == BOOT_MAGIC[side] | 1

        tasks = [cocotb.start_soon(boot(side)) for side in SIDES]
        for task in tasks:
            await task

        values = {side: [self.rng.getrandbits(32) for _ in range(16)] for side in SIDES}
        for side in SIDES:
            for index, value in enumerate(values[side]):
                await self.host(side).reg_write(REG_SPAD_OUT + 4 * index, value)
        for side in SIDES:
            for index in range(16):
                seen = await self.host(side).reg_read(REG_SPAD_IN + 4 * index)
                assert seen == values[FAR[side]][index], f"SPAD_IN {index} of side {side} reads {seen:#x}"
        await self.quiet()


@case("test_doorbell_random_masks", timeout_us=40000)
class DoorbellRandomMasks(DoorbellBase):
    """Random rings from both hosts at once, masks changed and status bits cleared under that
    traffic, and MSI-X ready held low for long stretches. The model accepts exactly the requests
    that the merge rule allows. At the end every doorbell is unmasked, and each status bit that
    is set must raise its vector once more."""

    async def scenario(self):
        await self.begin()

        async def host(side):
            for step in range(160):
                roll = self.rng.random()
                if roll < 0.5:
                    bits = 0
                    for _ in range(self.rng.choice((1, 1, 2, 3))):
                        bits |= 1 << self.rng.randrange(32)
                    self.reg_write_raw(side, REG_DB_RING, bits)
                elif roll < 0.7:
                    self.reg_write_raw(side, REG_DB_MASK, self.rng.getrandbits(32) | self.rng.getrandbits(32))
                elif roll < 0.85:
                    self.reg_write_raw(side, REG_DB_STATUS, self.rng.getrandbits(32))
                else:
                    self.reg_read_raw(side, self.rng.choice((REG_DB_STATUS, REG_DB_MASK, REG_STATUS)))
                await self.cycles(self.rng.choice((0, 1, 2, 5, 20, 60)))

        for phase in range(3):
            for side in SIDES:
                held = (0.3, 400) if phase < 2 else (0.05, 50)
                self.env.ctl[side].msix_backpressure = Policy(self.rng, *held)
            tasks = [cocotb.start_soon(host(side)) for side in SIDES]
            for task in tasks:
                await task
            await self.settle()

        # every doorbell open: each masked bit whose status is set must raise its vector once more
        marks = {}
        opened = {}
        for side in SIDES:
            status = await self.read_raw(side, REG_DB_STATUS)
            opened[side] = status & await self.read_raw(side, REG_DB_MASK)
        for side in SIDES:
            marks[side] = self.cycle
            self.reg_write_raw(side, REG_DB_MASK, 0)
        await self.settle()
        for side in SIDES:
            raised = set(self.vectors(side, marks[side]))
            missing = [bit for bit in range(32) if opened[side] >> bit & 1 and bit not in raised]
            assert not missing, f"side {side}: unmasking set status bits {missing} raised nothing"
            extra = [vector for vector in raised if vector < 32 and not opened[side] >> vector & 1]
            assert not extra, f"side {side}: unmasking raised vectors {extra} of bits that were open or clear"
        counts = {side: len(self.vectors(side)) for side in SIDES}
        self.log.info("MSI-X requests: A %d, B %d", counts["a"], counts["b"])
        self.detach()
        await self.quiet()


@case("test_doorbell_after_data", timeout_us=40000)
class DoorbellAfterData(DoorbellBase):
    """Host A writes data into node B through a window and then rings. The MSI-X request on side
    B never leaves before the data writes, even with egress B slowed by backpressure and credits."""

    async def scenario(self):
        await self.setup_windows()
        await self.begin()
        self.reg_write_raw("b", REG_DB_MASK, 0)
        await self.settle()
        ctl = self.env.ctl["b"]
        ctl.tx_backpressure = Policy(self.rng, 0.5, 12)
        ctl.tx_release_delay = 40
        rounds = []
        for round_index in range(24):
            writes = []
            for piece in range(self.rng.randint(1, 6)):
                count = self.rng.choice((64, 256, 508))
                offset = self.rng.randrange(0, 8) * 0x1000 + self.rng.randrange(0, (0x1000 - count) // 64 + 1) * 64
                writes.append(self.post("a", offset, random_bytes(self.rng, count)))
            bit = round_index % 32
            ring = self.reg_write_raw("a", REG_DB_RING, 1 << bit)
            rounds.append((bit, writes, ring))
            if round_index % 4 == 3:
                await self.cycles(self.rng.randint(0, 400))
        ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.settle()
        sent = [item for item in self.scoreboard.tx_items["b"]
                if not item.nullified and item.words and item.words[0] >> 24 in (0x40, 0x60)]
        for bit, writes, ring in rounds:
            count = sum(1 for item in self.scoreboard.rx_items["a"]
                        if item.bar == 2 and item.serial < ring.serial and not item.dropped)
            data_done = sent[count - 1].end_cycle if count <= len(sent) else None
            requests = [item for item in self.scoreboard.msix_items
                        if item.side == "b" and item.vector == bit and item.cycle > ring.end_cycle]
            assert requests, f"ring of bit {bit} at cycle {ring.end_cycle} raised no request"
            assert data_done is not None and requests[0].cycle >= data_done, \
                f"vector {bit} raised at cycle {requests[0].cycle}, before the data written ahead of its ring " \
                f"had left (cycle {data_done})"
        self.check_memory(["a"])
        self.detach()
        await self.quiet()


@case("test_doorbell_link_down", timeout_us=40000)
class DoorbellLinkDown(DoorbellBase):
    """Pending MSI-X requests are dropped when the receiving side's link drops, nothing is raised
    while it is down, and DB_STATUS keeps the rings for its returning host. A drop on the ringing
    side loses no ring that the bridge had accepted."""

    async def scenario(self):
        await self.begin()
        for side in SIDES:
            self.reg_write_raw(side, REG_DB_MASK, 0)
        await self.settle()

        # receiving side B drops with requests pending behind a low ready
        self.env.ctl["b"].msix_backpressure = Policy(self.rng, 1.0, 1)
        for bit in range(8):
            self.reg_write_raw("a", REG_DB_RING, 1 << bit)
        await self.read_raw("a", REG_STATUS)
        await self.cycles(50)
        self.env.ctl["b"].set_link(False)
        await self.cycles(20)
        for bit in range(8, 12):
            self.reg_write_raw("a", REG_DB_RING, 1 << bit)
        await self.read_raw("a", REG_STATUS)
        self.env.ctl["b"].msix_backpressure = Policy(self.rng, 0.0, 1)
        await self.cycles(600)
        self.env.ctl["b"].set_link(True)
        await self.cycles(4)
        await self.wait_far_up("a")
        status = await self.read_raw("b", REG_DB_STATUS)
        assert status & 0xFFF == 0xFFF, f"DB_STATUS of side B reads {status:#x} after its link returned"
        mark = self.cycle
        self.reg_write_raw("a", REG_DB_RING, 1 << 20)
        await self.settle()
        assert 20 in self.vectors("b", mark), "a ring after the link returned raised nothing"

        # ringing side A drops with rings queued at its controller
        mark = self.cycle
        rings = [self.reg_write_raw("a", REG_DB_RING, 1 << (24 + index)) for index in range(6)]
        await self.cycles(self.rng.randint(1, 6))
        self.env.ctl["a"].set_link(False)
        await self.cycles(600)
        self.env.ctl["a"].set_link(True)
        await self.cycles(4)
        await self.wait_far_up("b")
        await self.settle()
        accepted = [24 + index for index, item in enumerate(rings) if not item.dropped and not item.truncated]
        raised = self.vectors("b", mark)
        assert all(bit in raised for bit in accepted), f"accepted rings {accepted} raised only {raised}"
        self.detach()
        await self.quiet()

    async def wait_far_up(self, side):
        for _ in range(100):
            if not await self.read_raw(side, REG_STATUS) & STATUS_FAR_DOWN:
                return
            await self.cycles(50)
        raise AssertionError(f"side {FAR[side]} stayed in its down state")


@case("test_doorbell_reset_mid_traffic", timeout_us=20000)
class DoorbellResetMidTraffic(DoorbellBase):
    """Reset while rings and scratchpad writes are in flight and requests wait for ready. The
    registers come back at their reset values, and a mask write and a ring in the first cycles
    after init_done raise the vector."""

    async def scenario(self):
        await self.begin()
        for side in SIDES:
            self.reg_write_raw(side, REG_DB_MASK, 0)
        await self.settle()
        for side in SIDES:
            self.env.ctl[side].msix_backpressure = Policy(self.rng, 0.8, 100)
        for index in range(60):
            side = self.rng.choice(SIDES)
            self.reg_write_raw(side, REG_DB_RING, 1 << self.rng.randrange(32))
            self.reg_write_raw(side, REG_SPAD_OUT + 4 * self.rng.randrange(16), self.rng.getrandbits(32))
        await self.cycles(self.rng.randint(20, 200))
        self.detach()
        await self.env.reset(cycles=self.rng.randint(1, 20), flush=True)
        self.model.reset(self.cycle)
        for side in SIDES:
            self.env.ctl[side].msix_backpressure = Policy(self.rng, 0.0, 1)
        await self.begin()

        first = self.reg_write_raw("b", REG_DB_MASK, ALL & ~(1 << 1))
        self.reg_write_raw("a", REG_DB_RING, 1 << 1 | 1 << 2)
        ctl = self.env.ctl["b"]
        await self.env.engine.wait_until(lambda: ctl.init_done.get() == 1, 2000)
        rise = self.cycle
        await self.sent(first)
        assert first.start_cycle == rise, f"mask write sent in cycle {first.start_cycle}, init_done rose in {rise}"
        mark = self.cycle
        await self.env.wait_init()
        await self.settle()
        assert self.vectors("b", rise) == [1], f"side B raised {self.vectors('b', rise)} after the reset"
        assert self.vectors("a", mark) == []
        assert await self.read_raw("a", REG_DB_MASK) == ALL
        assert await self.read_raw("b", REG_DB_STATUS) == 1 << 1 | 1 << 2
        assert await self.read_raw("a", REG_DB_STATUS) == 0
        for index in range(16):
            assert await self.read_raw("a", REG_SPAD_IN + 4 * index) == 0
        for side in SIDES:
            status = await self.read_raw(side, REG_ERR_STATUS)
            assert status == 0, f"side {side}: ERR_STATUS {status:#x} after the first accesses after reset"
        self.detach()
        await self.quiet()


@case("test_error_vector_32", timeout_us=10000)
class ErrorVector32(DoorbellBase):
    """An unmasked error raises vector 32 on its side. Further errors while the status bit is set
    raise nothing, clearing the bit rearms it, and a masked type raises only when unmasked."""

    async def scenario(self):
        await self.begin()
        for side in SIDES:
            bad = self.send(side, message(req_id=RAW_ID), bar=None)
            await self.sent(bad)
            await self.settle()
            assert self.vectors(side) == [32], f"side {side}: first error raised {self.vectors(side)}"
            self.send(side, message(req_id=RAW_ID), bar=None)
            await self.settle()
            assert self.vectors(side) == [32], "a second error with the status bit set raised again"

            # a register read between them makes sure that the clear took effect before the error
            self.reg_write_raw(side, REG_ERR_STATUS, ALL)
            await self.read_raw(side, REG_ERR_STATUS)
            self.send(side, message(req_id=RAW_ID), bar=None)
            await self.settle()
            assert self.vectors(side) == [32, 32], "an error after the status was cleared raised nothing"

            self.reg_write_raw(side, REG_ERR_MASK, 1 << Err.UNSUPPORTED)
            self.reg_write_raw(side, REG_ERR_STATUS, ALL)
            await self.read_raw(side, REG_ERR_STATUS)
            self.send(side, message(req_id=RAW_ID), bar=None)
            await self.settle()
            assert self.vectors(side) == [32, 32], "a masked error type raised vector 32"
            self.reg_write_raw(side, REG_ERR_MASK, 0)
            await self.settle()
            assert self.vectors(side) == [32, 32, 32], "unmasking a set error status bit raised nothing"
            self.reg_write_raw(side, REG_ERR_STATUS, ALL)
            await self.settle()
        assert not [item for item in self.scoreboard.msix_items if item.vector != 32]
        self.detach()
        await self.quiet()


@case("test_scratchpad_in_read_only", timeout_us=5000)
class ScratchpadInReadOnly(DoorbellBase):
    """Writes to SPAD_IN, of one dword and of two, are ignored. Every scratchpad keeps the value
    written into its SPAD_OUT, on both sides, and no error is logged."""

    async def scenario(self):
        values = {side: [self.rng.getrandbits(32) for _ in range(16)] for side in SIDES}
        errors = {side: await self.host(side).reg_read(REG_ERR_STATUS) for side in SIDES}
        for side in SIDES:
            for index, value in enumerate(values[side]):
                await self.host(side).reg_write(REG_SPAD_OUT + 4 * index, value)

        # writes to the far side's copy
        for side in SIDES:
            host = self.host(side)
            for index in (0, 3, 15):
                await host.reg_write(REG_SPAD_IN + 4 * index, ~values[FAR[side]][index])
            await host.reg_write64(REG_SPAD_IN + 8, self.rng.getrandbits(64))
        for side in SIDES:
            await self.flush_host(side)

        for side in SIDES:
            host = self.host(side)
            for index in range(16):
                seen = await host.reg_read(REG_SPAD_IN + 4 * index)
                assert seen == values[FAR[side]][index], f"SPAD_IN {index} of side {side} reads {seen:#x}"
                seen = await host.reg_read(REG_SPAD_OUT + 4 * index)
                assert seen == values[side][index], f"SPAD_OUT {index} of side {side} reads {seen:#x}"
            status = await host.reg_read(REG_ERR_STATUS)
            assert status == errors[side], f"ERR_STATUS of side {side} went from {errors[side]:#x} to {status:#x}"
        await self.quiet()
