"""BAR0 registers: read-back, read-after-write ordering and the error log."""

from model import Err, Kind, Tlp, mem_read, mem_write, message, writable_registers
from model.regs import (ADDR_LO_MASK, EDY_ID_VALUE, REG_CAPS, REG_CPL_TIMEOUT, REG_CTRL, REG_ERR_COUNT,
                        REG_ERR_FIRST, REG_ERR_HDR_LOG, REG_ERR_MASK, REG_ERR_STATUS, REG_ID, REG_LUT_BASE,
                        REG_RID_BASE, REG_SPAD_IN, REG_STATUS, WIN_OFS_BASE_HI, WIN_OFS_INFLIGHT, WIN_OFS_XLAT_LO,
                        win_reg)
from model.tlp import CPL_UR
from bench import HOST_ID, SIDES, NtbTest, case, random_bytes
from responders import CompletionCatcher
from test_posted import PostedBase

FIRST_TAG = 32


class RegBase(NtbTest):

    def setup(self, side, count=128):
        self.catcher = CompletionCatcher(self, side, range(FIRST_TAG, FIRST_TAG + count))

    async def raw_reads(self, side, offsets, wide=False):
        """Values of the registers at `offsets`, read with raw TLPs in flight together."""
        values = []
        tags = sorted(self.catcher.tags)
        for start in range(0, len(offsets), len(tags)):
            batch = list(zip(tags, offsets[start:start + len(tags)]))
            for tag, offset in batch:
                self.catcher.got[tag] = []
                self.send(side, self.reg_read_tlp(side, offset, tag, wide), bar=0)
            used = [tag for tag, _ in batch]
            ok = await self.env.engine.wait_until(lambda: self.catcher.all_done(used), 20000)
            assert ok, "register reads did not complete"
            for tag in used:
                data, good = self.catcher.data(tag)
                assert good, f"register read tag {tag} failed with status {self.catcher.status(tag)}"
                values.append(int.from_bytes(data, "little"))
        return values


def base_hi_mask(bar2_log2):
    return (1 << max(bar2_log2 - 1 - 32, 0)) - 1


@case("test_register_readback", timeout_us=30000)
class RegisterReadback(RegBase):
    """Every read-write register keeps what was written to its implemented bits, read-only and
    reserved offsets ignore writes; 32-bit and 64-bit accesses."""

    async def scenario(self):
        params = self.env.params
        for side in SIDES:
            self.setup(side)
            expected = {}
            for offset, mask in writable_registers(self.model.params):
                if (offset - 0x100) % 32 == WIN_OFS_BASE_HI and 0x100 <= offset < 0x200:
                    mask = base_hi_mask(params.bar2_log2)
                value = self.rng.getrandbits(32) & mask
                if offset == REG_CTRL:
                    value = 0
                if (offset - 0x100) % 32 == 0x10 and 0x100 <= offset < 0x200:
                    value &= ~1
                expected[offset] = value
            offsets = sorted(expected)
            wide = [offset for offset in offsets if offset % 8 == 0 and offset + 4 in expected]
            narrow = [offset for offset in offsets if offset not in wide and offset - 4 not in wide]
            for offset in narrow:
                self.send(side, self.reg_write_tlp(side, offset, expected[offset]), bar=0)
            for offset in wide:
                self.send(side, self.reg_write_tlp(side, offset, expected[offset + 4] << 32 | expected[offset],
                                                   wide=True), bar=0)
            read_only = [REG_ID, REG_CAPS, REG_STATUS, win_reg(0, WIN_OFS_INFLIGHT)]
            reserved = [0x0014, 0x00FC, win_reg(0, 0x18), 0x0F00, REG_RID_BASE + 4 * 64, 0x2000, 0x200C,
                        REG_SPAD_IN + 4 * 16, 0x300C, REG_ERR_COUNT + 4 * 12, 0x4000, 0xFFFC]
            if 8 * params.n_lut < REG_RID_BASE - REG_LUT_BASE:
                reserved.append(REG_LUT_BASE + 8 * params.n_lut)
            before = dict(zip(read_only, await self.raw_reads(side, read_only)))
            for offset in read_only + reserved:
                self.send(side, self.reg_write_tlp(side, offset, 0xFFFF_FFFF), bar=0)
            await self.quiet()

            got = dict(zip(narrow, await self.raw_reads(side, narrow)))
            for offset, value in zip(wide, await self.raw_reads(side, wide, wide=True)):
                got[offset] = value & 0xFFFF_FFFF
                got[offset + 4] = value >> 32
            wrong = [(hex(o), hex(got[o]), hex(expected[o])) for o in offsets if got[o] != expected[o]]
            assert not wrong, f"side {side}: {len(wrong)} registers read back wrong, first {wrong[0]}"
            after = dict(zip(read_only, await self.raw_reads(side, read_only)))
            assert after == before, f"side {side}: a read-only register changed on write"
            assert before[REG_ID] == EDY_ID_VALUE and before[REG_CAPS] == self.model.params.caps
            values = await self.raw_reads(side, reserved)
            assert values == [0] * len(reserved), f"side {side}: reserved offsets read {[hex(v) for v in values]}"
            self.catcher.detach()
        await self.quiet()


@case("test_dr7_register_write_then_read", timeout_us=5000)
class Dr7RegisterWriteThenRead(RegBase):
    """A register write and a read of it in the same beat: the read returns the new value."""

    async def scenario(self):
        self.setup("a", count=32)
        cases = [(REG_CPL_TIMEOUT, 1234, False), (REG_ERR_MASK, 0x5A5, False),
                 (win_reg(1, WIN_OFS_XLAT_LO), 0xABCD_E000, False), (REG_RID_BASE + 8, 0x8000_0042, False),
                 (REG_LUT_BASE + 16, 0x1234_5678_9ABC_D003, True), (win_reg(0, 0x08), 0x7_0000_5000_0000, True)]
        for index, (offset, value, wide) in enumerate(cases):
            tag = FIRST_TAG + index
            self.catcher.got[tag] = []
            write = self.send("a", self.reg_write_tlp("a", offset, value, wide), bar=0)
            read = self.send("a", self.reg_read_tlp("a", offset, tag, wide), bar=0)
            await self.sent(write, read)
            assert write.start_cycle == read.start_cycle, "write and read did not share a beat"
        tags = [FIRST_TAG + index for index in range(len(cases))]
        ok = await self.env.engine.wait_until(lambda: self.catcher.all_done(tags), 5000)
        assert ok, "register reads after writes did not complete"
        for tag, (offset, value, wide) in zip(tags, cases):
            data, good = self.catcher.data(tag)
            mask = 0xFFFF_FFFF_FFFF_F003 if offset == REG_LUT_BASE + 16 else (1 << (64 if wide else 32)) - 1
            if offset == win_reg(1, WIN_OFS_XLAT_LO) or offset == win_reg(0, 0x08):
                mask &= 0xFFFF_FFFF_0000_0000 | ADDR_LO_MASK
            if offset == REG_ERR_MASK:
                mask = 0xFFF
            if offset == REG_RID_BASE + 8:
                mask = 0x8000_FFFF
            assert good and int.from_bytes(data, "little") == value & mask, \
                f"read right after the write of {offset:#x} returned {data.hex()}"
        self.catcher.detach()
        await self.quiet()


@case("test_error_registers", timeout_us=10000)
class ErrorRegisters(RegBase):
    """Status write-one-to-clear, mask, first-error log and its re-arm, counters cleared by a write,
    and the order of two errors in one beat."""

    async def scenario(self):
        self.setup("a", count=32)
        bar0 = self.bar("a", 0)
        bar2 = self.bar("a", 2)

        async def reg(offset):
            return (await self.raw_reads("a", [offset]))[0]

        assert await reg(REG_ERR_STATUS) == 0 and await reg(REG_ERR_FIRST) == 0
        bad = mem_read(bar2 + 0x10, 4, HOST_ID, FIRST_TAG + 22).copy(last_be=0x3)
        msg = message(req_id=HOST_ID)
        self.send("a", bad, bar=2)
        self.send("a", msg)
        await self.quiet()
        assert await reg(REG_ERR_STATUS) == 1 << Err.MALFORMED | 1 << Err.UNSUPPORTED
        assert await reg(REG_ERR_FIRST) == 1 << 31 | Err.MALFORMED
        log = [await reg(REG_ERR_HDR_LOG + 4 * index) for index in range(4)]
        assert log == bad.encode(), f"header log {[hex(v) for v in log]} against {[hex(v) for v in bad.encode()]}"
        assert await reg(REG_ERR_COUNT + 4 * Err.MALFORMED) == 1
        assert await reg(REG_ERR_COUNT + 4 * Err.UNSUPPORTED) == 1

        # status bit cleared, counters and log kept
        self.send("a", self.reg_write_tlp("a", REG_ERR_STATUS, 1 << Err.MALFORMED), bar=0)
        await self.quiet()
        assert await reg(REG_ERR_STATUS) == 1 << Err.UNSUPPORTED
        assert await reg(REG_ERR_FIRST) == 1 << 31 | Err.MALFORMED
        assert await reg(REG_ERR_COUNT + 4 * Err.MALFORMED) == 1

        # a second error does not replace the log until it is re-armed
        poisoned = mem_read(bar0, 4, HOST_ID, FIRST_TAG + 20, ep=1)
        self.send("a", poisoned, bar=0)
        await self.quiet()
        assert await reg(REG_ERR_FIRST) == 1 << 31 | Err.MALFORMED
        self.send("a", self.reg_write_tlp("a", REG_ERR_FIRST, 1 << 31), bar=0)
        await self.quiet()
        assert await reg(REG_ERR_FIRST) == 0
        self.send("a", poisoned.copy(tag=FIRST_TAG + 21), bar=0)
        await self.quiet()
        assert await reg(REG_ERR_FIRST) == 1 << 31 | Err.POISONED
        log = [await reg(REG_ERR_HDR_LOG + 4 * index) for index in range(4)]
        assert log == poisoned.copy(tag=FIRST_TAG + 21).encode()

        # counters clear on any write
        self.send("a", self.reg_write_tlp("a", REG_ERR_COUNT + 4 * Err.POISONED, 0x1234), bar=0)
        await self.quiet()
        assert await reg(REG_ERR_COUNT + 4 * Err.POISONED) == 0
        assert await reg(REG_ERR_COUNT + 4 * Err.UNSUPPORTED) == 1

        # mask keeps its bits; the unmasked errors above raised the error vector of side A only
        self.send("a", self.reg_write_tlp("a", REG_ERR_MASK, 0xFFF), bar=0)
        await self.quiet()
        assert await reg(REG_ERR_MASK) == 0xFFF
        assert {(item.side, item.vector) for item in self.scoreboard.msix_items} == {("a", 32)}

        # two errors in one beat: slot 0 is logged first
        self.send("a", self.reg_write_tlp("a", REG_ERR_FIRST, 1 << 31), bar=0)
        await self.quiet()
        first = mem_write(bar2 + 0x20, bytes(8), HOST_ID).copy(first_be=0)
        second = mem_write(bar2 + 0x40, bytes(8), HOST_ID).copy(last_be=0)
        one = self.send("a", first, bar=2)
        two = self.send("a", second, bar=2)
        await self.sent(one, two)
        assert one.start_cycle == two.start_cycle
        await self.quiet()
        log = [await reg(REG_ERR_HDR_LOG + 4 * index) for index in range(4)]
        assert log == first.encode(), "the later slot of a beat was logged first"
        self.catcher.detach()


@case("test_local_completions_behind_far_writes", timeout_us=20000)
class LocalCompletionsBehindFarWrites(PostedBase):
    """Host B writes into node A while egress A has no posted credit left, then host A reads a
    register, a scratchpad and BAR4. None of these completions leaves before the held writes, and
    they all follow as soon as credit returns. An Unsupported Request made by the bridge may pass."""

    async def scenario(self):
        ctl_a = self.env.ctl["a"]
        ctl_a.set_tx_credits(init={"ph": 2, "pd": 32})
        await self.setup_windows()
        ctl_a.starve("p", True)
        catcher = CompletionCatcher(self, "a", range(FIRST_TAG, FIRST_TAG + 8))
        writes = [self.post("b", 0x1000 + 0x100 * index, random_bytes(self.rng, 256)) for index in range(6)]
        await self.sent(*writes)
        await self.cycles(20)
        held = len(writes) - len(self.writes_to_a())
        assert held > 1, f"only {held} writes held at egress A"

        bar4 = self.bar("a", 4) + 0x40
        reads = [(self.reg_read_tlp("a", REG_ID, FIRST_TAG), 0),
                 (self.reg_read_tlp("a", REG_SPAD_IN + 8, FIRST_TAG + 1), 0),
                 (mem_read(bar4, 16, HOST_ID, FIRST_TAG + 2), 4),
                 (mem_read(self.bar("a", 2) + 0x10, 4, HOST_ID, FIRST_TAG + 3), 2)]
        tags = [tlp.tag for tlp, _ in reads]
        for tlp, bar in reads:
            catcher.got[tlp.tag] = []
            self.send("a", tlp, bar=bar)
        await self.cycles(300)
        early = [tag for tag in tags[:3] if catcher.got[tag]]
        assert not early, f"local completions of tags {early} left ahead of the writes held for posted credit"
        self.log.info("Unsupported Request %s the held writes", "passed" if catcher.got[tags[3]] else "waited for")

        ctl_a.starve("p", False)
        ctl_a.set_tx_credits(init={"ph": 32, "pd": 512})
        ok = await self.env.engine.wait_until(lambda: catcher.all_done(tags), 2000)
        assert ok, "local completions never followed the released writes"
        sent = self.writes_to_a()
        assert len(sent) == len(writes), f"{len(sent)} of {len(writes)} writes reached host A"
        for tag in tags[:3]:
            _, cycle = catcher.got[tag][0]
            assert cycle >= sent[-1].end_cycle, \
                f"completion of tag {tag} at cycle {cycle}, the last held write at {sent[-1].end_cycle}"
        assert catcher.status(tags[3]) == CPL_UR, "the read outside every window was not refused"
        catcher.detach()
        await self.quiet()
        self.check_memory(["b"])

    def writes_to_a(self):
        return [item for item in self.scoreboard.tx_items["a"]
                if not item.nullified and Tlp.from_words(item.words).kind == Kind.MWR]
