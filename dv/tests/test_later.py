"""The lookup window, translation writes beside the requests they affect, and a scratchpad write seen
before a later crossing flag."""

from model import Tlp, mem_read, mem_write
from model.regs import REG_CTRL, REG_LUT_BASE, REG_RID_BASE, REG_SPAD_IN, REG_SPAD_OUT
from model.tlp import CPL_SC, CPL_UR, Kind
from bench import HOST_ID, NtbTest, case, random_bytes
from test_errors import WIN_OFFSET, ErrorBase
from test_posted import PostedBase


class LookupBase(NtbTest):
    lookup_built = True

    def record_far(self):
        """Keep the writes that reach host B, whose addresses need not be host memory."""
        ctl = self.env.ctl["b"]
        self.seen = []
        other = ctl.tx_forward

        def take(item):
            tlp = Tlp.from_words(item.words)
            if tlp.kind == Kind.MWR:
                self.seen.append(tlp)
            else:
                other(item)

        ctl.tx_forward = take

    def segment(self):
        params = self.env.params
        return (1 << (params.bar2_log2 - 1)) // params.n_lut

    def lut_write(self, index, base, fabric_only=False):
        value = base | int(fabric_only) << 1 | 1
        return self.reg_write_tlp("a", REG_LUT_BASE + 8 * index, value, wide=True)

    def store(self, index, offset, data):
        address = self.bar("a", 2) + (1 << (self.env.params.bar2_log2 - 1)) + self.segment() * index + offset
        return mem_write(address, data, HOST_ID)


@case("test_lookup_window", timeout_us=5000)
class LookupWindow(LookupBase):
    """A store into segment 3 and one into the last segment of the lookup window go to their
    entry's base plus the offset."""

    async def scenario(self):
        self.record_far()
        last = self.env.params.n_lut - 1
        bases = {3: 0x40 * self.segment(), last: 0x41 * self.segment()}
        for index, base in bases.items():
            self.send("a", self.lut_write(index, base), bar=0)
            self.send("a", self.store(index, 0x1234, b"\x01\x02\x03\x04"), bar=2)
        await self.quiet()
        expected = [base + 0x1234 for base in bases.values()]
        assert [tlp.addr for tlp in self.seen] == expected, f"lookup stores reached {self.seen}"


@case("test_r2_lookup_writes_back_to_back", timeout_us=5000)
class R2LookupWritesBackToBack(LookupBase):
    """Two lookup-entry writes in consecutive beats, each followed by a store through its entry."""

    async def scenario(self):
        self.record_far()
        bases = [0x41 * self.segment(), 0x42 * self.segment()]
        for index, base in zip((5, 6), bases):
            self.send("a", self.lut_write(index, base), bar=0)
        for index in (5, 6):
            self.send("a", self.store(index, 0x40, random_bytes(self.rng, 8)), bar=2)
        await self.quiet()
        assert [tlp.addr for tlp in self.seen] == [bases[0] + 0x40, bases[1] + 0x40], \
            f"stores through back-to-back entries reached {[hex(t.addr) for t in self.seen]}"


@case("test_r2_local_then_crossing", timeout_us=10000)
class R2LocalThenCrossing(PostedBase):
    """Host A writes a scratchpad and then a flag into node B. Once host B sees the flag, its read
    of the scratchpad returns the new value."""


    async def scenario(self):
        await self.setup_windows()
        _, memory, _ = self.maps["a"]
        for round_index in range(8):
            value = self.rng.getrandbits(32)
            flag = (round_index + 1).to_bytes(4, "little")
            self.send("a", self.reg_write_tlp("a", REG_SPAD_OUT + 12, value), bar=0)
            self.post("a", 0x100, flag)
            ok = await self.env.engine.wait_until(lambda: bytes(memory[0x100:0x104]) == flag, 5000)
            assert ok, "flag never reached node B"
            seen = await self.reg_read("b", REG_SPAD_IN + 12)
            assert seen == value, f"round {round_index}: SPAD_IN 3 reads {seen:#x} after the flag, {value:#x} written"
        await self.quiet()



@case("test_translation_write_then_request_same_beat", timeout_us=10000)
class TranslationWriteThenRequestSameBeat(ErrorBase):
    """A write to CTRL, the requester-ID table or a lookup entry in slot 0 of a beat and a request
    that depends on it in slot 1. The request is checked and translated with the new state each
    time, whether the write opens the way or closes it."""

    async def scenario(self):
        await self.setup()
        stores = []
        ctl_b = self.env.ctl["b"]
        other = ctl_b.tx_forward
        segment = (1 << (self.env.params.bar2_log2 - 1)) // self.env.params.n_lut
        lut_base = 0x43 * segment

        def take(item):
            tlp = Tlp.from_words(item.words)
            if tlp.kind == Kind.MWR and lut_base <= tlp.addr < lut_base + segment:
                stores.append(tlp)
            else:
                other(item)

        ctl_b.tx_forward = take
        await self.reg_write("a", REG_RID_BASE, 1 << 31 | HOST_ID)
        await self.reg_write("a", REG_CTRL, 1)
        window = self.bar("a", 2) + WIN_OFFSET
        upper = self.bar("a", 2) + (1 << (self.env.params.bar2_log2 - 1)) + 7 * segment

        def read_from(requester):
            tag = self.tag()
            return mem_read(window + 0x100, 16, requester, tag), tag

        cases = []
        for name, write, (request, tag), outcome in [
                ("RID entry made valid", (REG_RID_BASE + 4, 1 << 31 | 0x0042), read_from(0x0042), CPL_SC),
                ("RID entry made invalid", (REG_RID_BASE + 4, 0x0042), read_from(0x0042), CPL_UR),
                ("check turned off", (REG_CTRL, 0), read_from(0x0077), CPL_SC),
                ("check turned on", (REG_CTRL, 1), read_from(0x0077), CPL_UR)]:
            one = self.send_words("a", self.reg_write_tlp("a", *write).to_words(), 0)
            one.idle_before = 1
            two = self.send_words("a", request.to_words(), 2)
            cases.append((name, one, two, tag, outcome))
        for value, data in ((lut_base | 1, random_bytes(self.rng, 8)), (lut_base, random_bytes(self.rng, 8))):
            one = self.send_words("a", self.reg_write_tlp("a", REG_LUT_BASE + 8 * 7, value, wide=True).to_words(), 0)
            one.idle_before = 1
            two = self.send_words("a", mem_write(upper + 0x80, data, HOST_ID).to_words(), 2)
            cases.append(("lookup entry made " + ("valid" if value & 1 else "invalid"), one, two, None, data))
        await self.quiet()

        for name, one, two, tag, outcome in cases:
            assert one.end_cycle == two.start_cycle and two.start_segment == 1, f"{name}: the pair did not share a beat"
            if tag is None:
                continue
            statuses = [cpl.status for cpl, _ in self.catcher.got[tag]]
            assert statuses == [outcome], f"{name}: the read behind it ended with {statuses}, {outcome} expected"
        landed = [(hex(tlp.addr), bytes(tlp.data[:8]).hex()) for tlp in stores]
        expected = [(hex(lut_base + 0x80), cases[-2][4].hex())]
        assert landed == expected, f"stores through lookup entry 7 reached {landed}, expected {expected}"
        ctl_b.tx_forward = other
        self.finish()
