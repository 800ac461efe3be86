"""Every row of the classification and error table, and a bad TLP beside a good one in a beat."""

from env.controller import Policy
from env.items import RxTlpItem
from model import Err, Kind, Tlp, atomic, mem_read, mem_write, message
from model.regs import REG_CPL_TIMEOUT, REG_CTRL, REG_ERR_COUNT, REG_ERR_FIRST, REG_ERR_HDR_LOG, REG_RID_BASE
from model.tlp import (CPL_CA, CPL_SC, CPL_UR, FMT_3DW_DATA, FMT_3DW_NODATA, TYPE_CFG0, TYPE_CPL, TYPE_IO,
                       TYPE_MEM_LOCK)
from bench import FAR, HOST_ID, NtbTest, case, random_bytes
from responders import Completer, CompletionCatcher

WIN = 1
WIN_OFFSET = 0x30_0000
WIN_LOG2 = 16
NO_COMPLETION = "none"
FORWARDED = "forwarded"
DROPPED = "dropped"


class ErrorBase(NtbTest):
    host_options = {"a": {"max_payload": 1}, "b": {"max_payload": 2}}
    # host whose requests are checked
    side = "a"

    async def setup(self, tags=64):
        self.translated, self.memory = await self.map_window(self.side, WIN, WIN_OFFSET, WIN_LOG2)
        await self.quiet()
        self.tags = list(range(32, 32 + tags))
        self.next_tag = 0
        self.completer = Completer(self, FAR[self.side])
        self.catcher = CompletionCatcher(self, self.side, self.tags)

    def tag(self):
        tag = self.tags[self.next_tag % len(self.tags)]
        self.next_tag += 1
        self.catcher.got[tag] = []
        return tag

    def send_words(self, side, words, bar=None, err=False):
        code = 7 if bar is None else {0: 0, 2: 2, 4: 4}[bar]
        return self.env.ctl[side].send(RxTlpItem(words=list(words), bar=code, err=err))

    async def counts(self, side=None):
        side = side or self.side
        return [await self.reg_read(side, REG_ERR_COUNT + 4 * typ) for typ in range(12)]

    def finish(self):
        self.completer.detach()
        self.catcher.detach()

    async def requester_id_rows(self, address, stranger):
        """Requester-ID check of this side: a stranger's read and write are refused, ours is served."""
        await self.reg_write(self.side, REG_RID_BASE, 1 << 31 | HOST_ID)
        await self.reg_write(self.side, REG_CTRL, 1)
        read = mem_read(address, 4, HOST_ID, 0)
        await self.one("unknown requester ID", read.copy(req_id=stranger), 2, False, Err.UNKNOWN_RID, CPL_UR)
        await self.one("unknown requester ID, write", mem_write(address, bytes(4), HOST_ID, 0).copy(req_id=stranger),
                       2, False, Err.UNKNOWN_RID, DROPPED)
        await self.one("known requester ID", read, 2, False, None, CPL_SC)
        await self.reg_write(self.side, REG_CTRL, 0)

    async def one(self, name, tlp, bar, err, typ, outcome):
        before = await self.counts()
        tag = self.tag()
        if isinstance(tlp, Tlp):
            if not tlp.is_cpl:
                tlp = tlp.copy(tag=tag)
            item = self.send_words(self.side, tlp.to_words(), bar, err)
        else:
            words = list(tlp)
            words[2] = (words[2] & ~0xFF00) | (tag & 0xFF) << 8
            item = self.send_words(self.side, words, bar, err)
        await self.sent(item)
        await self.env.quiesce(timeout=20000, credits=False)
        got = self.catcher.got[tag]
        if outcome in (CPL_UR, CPL_CA, CPL_SC):
            assert got, f"{name}: no completion"
            assert got[-1][0].status == outcome, f"{name}: completion status {got[-1][0].status}, {outcome} expected"
        else:
            assert not got, f"{name}: completed with status {got[0][0].status}, none expected"
        after = await self.counts()
        changed = {t: after[t] - before[t] for t in range(12) if after[t] != before[t]}
        expected = {int(typ): 1} if typ is not None else {}
        assert changed == expected, f"{name}: error counters moved by {changed}, {expected} expected"
        self.assert_model()


@case("test_error_table", timeout_us=30000)
class ErrorTable(ErrorBase):
    """One TLP per row of the table: its outcome and the counter of its error type."""

    async def scenario(self):
        await self.setup()
        bar0 = self.bar("a", 0)
        bar2 = self.bar("a", 2) + WIN_OFFSET
        bar4 = self.bar("a", 4)
        outside = self.bar("a", 2) + WIN_OFFSET + (1 << WIN_LOG2) + 0x1000
        upper = self.bar("a", 2) + (1 << (self.env.params.bar2_log2 - 1)) + 0x1000

        def read(address, nbytes=4, **fields):
            return mem_read(address, nbytes, HOST_ID, 0, **fields)

        def write(address, data, **fields):
            return mem_write(address, data, HOST_ID, 0, **fields)

        short = write(bar2 + 0x100, bytes(16))
        short.data = short.data[:12]
        reserved = Tlp(fmt=FMT_3DW_DATA, typ=0b00011, length=1, req_id=HOST_ID, first_be=0xF, addr=bar2 & 0xFFFF_FFFC,
                       data=bytes(4))
        prefixed = [0x8000_0000] + read(bar2).header_dwords()
        cases = [
            ("reserved type", reserved, 2, False, Err.MALFORMED, NO_COMPLETION),
            ("TLP prefix", prefixed, 2, False, Err.MALFORMED, NO_COMPLETION),
            ("length against payload", short, 2, False, Err.MALFORMED, DROPPED),
            ("over max payload", write(bar2 + 0x200, bytes(512)), 2, False, Err.MALFORMED, DROPPED),
            ("4 KiB crossing", read(bar2 + 0xFF0, 32), 2, False, Err.MALFORMED, NO_COMPLETION),
            ("last BE of 1 DW", read(bar2 + 0x10).copy(last_be=0xF), 2, False, Err.MALFORMED, NO_COMPLETION),
            ("empty first BE", read(bar2 + 0x10, 8).copy(first_be=0), 2, False, Err.MALFORMED, NO_COMPLETION),
            ("AtomicOp size", atomic(Kind.FETCHADD, bar2 + 0x40, bytes(12)), 2, False, Err.MALFORMED,
             NO_COMPLETION),
            ("AtomicOp alignment", atomic(Kind.FETCHADD, bar2 + 0x44, bytes(8)), 2, False, Err.MALFORMED,
             NO_COMPLETION),
            ("controller err", write(bar2 + 0x300, bytes(64)), 2, True, Err.RX_DISCARD, DROPPED),
            ("controller err on a read", read(bar2 + 0x300), 2, True, Err.RX_DISCARD, NO_COMPLETION),
            ("message", message(req_id=HOST_ID), None, False, Err.UNSUPPORTED, DROPPED),
            ("I/O read", Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_IO, length=1, req_id=HOST_ID, first_be=0xF, addr=0x1000),
             None, False, Err.UNSUPPORTED, CPL_UR),
            ("configuration read", Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_CFG0, length=1, req_id=HOST_ID, first_be=0xF,
                                       addr=0x0100_0000), None, False, Err.UNSUPPORTED, CPL_UR),
            ("locked read", read(bar2 + 0x20).copy(typ=TYPE_MEM_LOCK), 2, False, Err.UNSUPPORTED, CPL_UR),
            ("BAR0 read of 2 DW unaligned", read(bar0 + 0x4, 8), 0, False, Err.UNSUPPORTED, CPL_UR),
            ("BAR0 partial write", write(bar0 + REG_CPL_TIMEOUT, b"\x05\x00"), 0, False, Err.UNSUPPORTED, DROPPED),
            ("BAR0 read of 3 DW", read(bar0 + 0x10, 12), 0, False, Err.UNSUPPORTED, CPL_UR),
            ("AtomicOp to BAR0", atomic(Kind.FETCHADD, bar0 + 0x10, bytes(4)), 0, False, Err.UNSUPPORTED, CPL_UR),
            ("poisoned BAR0 read", read(bar0, ep=1), 0, False, Err.POISONED, CPL_UR),
            ("poisoned BAR0 write", write(bar0 + REG_CPL_TIMEOUT, (7).to_bytes(4, "little"), ep=1), 0, False,
             Err.POISONED, DROPPED),
            ("poisoned BAR4 read", read(bar4 + 0x100, ep=1), 4, False, Err.POISONED, CPL_UR),
            ("outside every window", read(outside), 2, False, Err.UNSUPPORTED, CPL_UR),
            ("outside every window, write", write(outside, bytes(8)), 2, False, Err.UNSUPPORTED, DROPPED),
            ("no BAR hit", read(bar2), None, False, Err.UNSUPPORTED, CPL_UR),
            ("lookup window", read(upper), 2, False, Err.UNSUPPORTED, CPL_UR),
            ("AtomicOp through a window", atomic(Kind.FETCHADD, bar2 + 0x80, bytes(8)), 2, False, None, CPL_SC),
            ("CAS-128 in the last 16 bytes", atomic(Kind.CAS, bar2 + (1 << WIN_LOG2) - 16, bytes(32)), 2, False,
             None, CPL_SC),
            ("poisoned write through a window", write(bar2 + 0x400, bytes(16), ep=1), 2, False, Err.POISONED,
             FORWARDED),
            ("poisoned read through a window", read(bar2 + 0x400, ep=1), 2, False, Err.POISONED, CPL_UR),
            ("BAR4 read", read(bar4 + 0x100), 4, False, None, CPL_SC),
            ("BAR4 write", write(bar4 + 0x100, bytes(8)), 4, False, None, DROPPED),
            ("good read", read(bar2 + 0x500, 16), 2, False, None, CPL_SC),
        ]
        for name, tlp, bar, err, typ, outcome in cases:
            await self.one(name, tlp, bar, err, typ, outcome)

        # unexpected completion at A
        stray = Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, length=1, req_id=self.bdf("a"), tag=0x55, cpl_id=HOST_ID,
                    byte_count=4, data=bytes(4))
        await self.one("unexpected completion", stray, None, False, Err.UNEXP_CPL, DROPPED)

        await self.requester_id_rows(bar2 + 0x600, 0x0123)

        # far side unable to take requests
        function = self.env.hosts["b"].function
        function.bus_master_enable = False
        self.env.ctl["b"].cfg_dirty = True
        await self.cycles(8)
        await self.one("far Bus Master Enable clear", read(bar2 + 0x700), 2, False, Err.PEER_DOWN, CPL_CA)
        await self.one("far Bus Master Enable clear, write", write(bar2 + 0x700, bytes(4)), 2, False,
                       Err.PEER_DOWN, DROPPED)
        function.bus_master_enable = True
        self.env.ctl["b"].cfg_dirty = True
        self.env.ctl["b"].set_link(0)
        await self.cycles(50)
        await self.one("far link down", read(bar2 + 0x700), 2, False, Err.PEER_DOWN, CPL_CA)
        self.env.ctl["b"].set_link(1)
        await self.cycles(200)
        await self.one("far link back", read(bar2 + 0x700), 2, False, None, CPL_SC)

        assert await self.reg_read("a", REG_CPL_TIMEOUT) == 50000, "a bad register write took effect"
        await self.quiet()
        self.finish()
        self.check_credits()


@case("test_second_tlp_malformed", timeout_us=5000)
class SecondTlpMalformed(ErrorBase):
    """A malformed TLP in slot 1 of a beat beside a good one in slot 0, and the other way round:
    the good one is untouched and the first-error log holds the bad one."""

    async def scenario(self):
        await self.setup()
        good = [random_bytes(self.rng, 16) for _ in range(3)]
        bar2 = self.bar("a", 2) + WIN_OFFSET

        def good_write(index):
            return mem_write(bar2 + 0x40 * index, good[index], HOST_ID)

        def bad_write(index):
            return mem_write(bar2 + 0x800 + 0x40 * index, bytes(8), HOST_ID).copy(last_be=0)

        pairs = [(good_write(0), bad_write(0)), (bad_write(1), good_write(1)), (good_write(2), bad_write(2))]
        first_bad = pairs[0][1]
        for left, right in pairs:
            one = self.send_words("a", left.to_words(), 2)
            two = self.send_words("a", right.to_words(), 2)
            await self.sent(one, two)
            assert one.start_cycle == two.start_cycle, "the pair did not share a beat"
        await self.quiet()
        for index in range(3):
            assert bytes(self.memory[0x40 * index:0x40 * index + 16]) == good[index], f"good write {index} lost"
            assert bytes(self.memory[0x800 + 0x40 * index:0x808 + 0x40 * index]) == bytes(8)
        assert await self.reg_read("a", REG_ERR_COUNT + 4 * Err.MALFORMED) == 3
        assert await self.reg_read("a", REG_ERR_FIRST) == 1 << 31 | Err.MALFORMED
        log = [await self.reg_read("a", REG_ERR_HDR_LOG + 4 * index) for index in range(4)]
        assert log == first_bad.encode(), f"first-error log {[hex(v) for v in log]}"

        # a bad read in slot 1 after a good read
        tags = self.tags[:2]
        for tag in tags:
            self.catcher.got[tag] = []
        one = self.send_words("a", mem_read(bar2 + 0x20, 4, HOST_ID, tags[0]).to_words(), 2)
        two = self.send_words("a", mem_read(bar2 + 0xFF8, 16, HOST_ID, tags[1]).to_words(), 2)
        await self.sent(one, two)
        await self.quiet()
        assert self.catcher.status(tags[0]) == CPL_SC and not self.catcher.got[tags[1]]
        self.finish()



@case("test_length_against_eop_beside_next_tlp", timeout_us=5000)
class LengthAgainstEopBesideNextTlp(ErrorBase):
    """A write whose length field disagrees with its end shares a beat with good writes, in either
    slot, cut through to an idle egress or stored behind a stalled one, and once as the fourth of
    a run of writes that puts it in slot 1 right after a long write. The boundaries come from sop
    and eop, so the bad write is dropped or leaves nullified, and its neighbours land whole."""

    async def scenario(self):
        await self.setup()
        bar2 = self.bar("a", 2) + WIN_OFFSET
        ctl_b = self.env.ctl["b"]
        before = bytes(self.memory[0x800:0xC00])
        good = []
        bad = []

        def good_write(offset, dwords, first=False):
            data = random_bytes(self.rng, 4 * dwords)
            item = self.send_words("a", mem_write(bar2 + offset, data, HOST_ID, force_4dw=True).to_words(), 2)
            item.idle_before = int(first)
            good.append((offset, data))
            return item

        def bad_write(index, length, first=False):
            # a 4DW header and four data dwords fill one segment exactly
            tlp = mem_write(bar2 + 0x800 + 0x40 * index, random_bytes(self.rng, 16), HOST_ID, force_4dw=True)
            item = self.send_words("a", tlp.copy(length=length).to_words(), 2)
            item.idle_before = int(first)
            bad.append((0x40 * index, f"length {length} for four data dwords"))
            return item

        # pairs in one beat
        pairs = []
        plan = [(5, True), (3, True), (5, False), (3, False)]
        for index, (length, bad_first) in enumerate(plan + plan):
            if index == len(plan):
                await self.quiet()
                ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
            if bad_first:
                # the good one runs into the next beat
                pair = (bad_write(index, length, first=True), good_write(0x100 * index + 4, 5))
            else:
                pair = (good_write(0x100 * index, 4, first=True), bad_write(index, length))
            pairs.append(pair)
        for one, two in pairs:
            await self.sent(one, two)
            assert one.end_cycle == two.start_cycle, "a pair did not share a beat"
        await self.cycles(50)
        ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.quiet()

        # a run of writes that puts the bad one in slot 1 after a write ending in slot 0
        run = [good_write(0x1000, 11, first=True), good_write(0x1100, 20), bad_write(len(plan) * 2, 5),
               good_write(0x1200, 5)]
        await self.sent(*run)
        assert run[2].start_segment == 1 and run[1].end_cycle == run[2].start_cycle, \
            f"the bad write of the run started in segment {run[2].start_segment}"
        await self.quiet()

        for offset, data in good:
            assert bytes(self.memory[offset:offset + len(data)]) == data, f"good write at {offset:#x} lost"
        for offset, name in bad:
            landed = bytes(self.memory[0x800 + offset:0x814 + offset])
            assert landed == before[offset:offset + 20], f"{name} at {0x800 + offset:#x} landed as {landed.hex()}"
        count = await self.reg_read("a", REG_ERR_COUNT + 4 * Err.MALFORMED)
        assert count == len(bad), f"{count} malformed TLPs counted, {len(bad)} sent"
        self.finish()


@case("test_controller_err_in_second_slot", timeout_us=5000)
class ControllerErrInSecondSlot(ErrorBase):
    """Host B sends a write that the controller marks with err in slot 1 of a beat whose slot 0
    holds a BAR4 read, a register read, a good write or a window read, alone and right behind a
    write that egress A must split and a register read, with TX A free and stalled. Every marked
    write is dropped and logged as an RX discard, and its neighbours are served."""

    async def scenario(self):
        _, memory = await self.map_window("b", WIN, WIN_OFFSET, WIN_LOG2)
        await self.quiet()
        tags = list(range(32, 96))
        catcher = CompletionCatcher(self, "b", tags)
        bar0 = self.bar("b", 0)
        bar2 = self.bar("b", 2) + WIN_OFFSET
        bar4 = self.bar("b", 4)
        before = bytes(memory[0x800:0x1000])
        marked = 0
        for round_index, (lead, stall) in enumerate(((False, 0.0), (True, 0.0), (False, 0.5), (True, 0.5))):
            self.env.ctl["a"].tx_backpressure = Policy(self.rng, stall, 3)
            for index, kind in enumerate(("BAR4 read", "register read", "good write", "window read")):
                number = 4 * round_index + index
                if lead:
                    # 87 dwords end in slot 0, and a register read fills slot 1 of that beat
                    long_write = mem_write(bar2 + 0x2000 + 0x200 * index + 0xFC, random_bytes(self.rng, 332), HOST_ID)
                    item = self.send_words("b", long_write.to_words(), 2)
                    item.idle_before = 1
                    self.send_words("b", mem_read(bar0, 4, HOST_ID, tags.pop()).to_words(), 0)
                tag = tags.pop()
                if kind == "BAR4 read":
                    first, bar = mem_read(bar4 + 0x1000, 8, HOST_ID, tag), 4
                elif kind == "register read":
                    first, bar = mem_read(bar0, 4, HOST_ID, tag), 0
                elif kind == "good write":
                    first, bar = mem_write(bar2 + 0x100 + 0x10 * number, random_bytes(self.rng, 16), HOST_ID), 2
                else:
                    first, bar = mem_read(bar2 + 0x40, 4, HOST_ID, tag), 2
                one = self.send_words("b", first.to_words(), bar)
                one.idle_before = int(not lead)
                bad = mem_write(bar2 + 0x800 + 0x40 * number, random_bytes(self.rng, 16), HOST_ID, force_4dw=True)
                two = self.send_words("b", bad.to_words(), 2, err=True)
                marked += 1
                await self.sent(one, two)
                assert one.end_cycle == two.start_cycle and two.start_segment == 1, \
                    f"{kind}: the marked write did not follow in slot 1 of the same beat"
                await self.quiet()
                name = f"{kind}{' after a long write' if lead else ''}"
                landed = bytes(memory[0x800 + 0x40 * number:0x810 + 0x40 * number])
                assert landed == before[0x40 * number:0x40 * number + 16], f"{name}: the write marked with err landed"
                if kind != "good write":
                    assert catcher.status(tag) == CPL_SC, f"{name}: ended with {catcher.status(tag)}"
        count = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.RX_DISCARD)
        assert count == marked, f"{count} RX discards counted, {marked} marked"
        catcher.detach()


@case("test_error_table_side_b", timeout_us=20000)
class ErrorTableSideB(ErrorBase):
    """Rows of the table for requests of host B: malformed and controller-discarded requests,
    Swaps that are malformed or rejected, an unsupported request cut by the controller, an
    unknown requester ID and a far side A that cannot take requests. Each is counted by its own
    counter on side B."""

    side = "b"

    async def scenario(self):
        await self.setup()
        bar0 = self.bar("b", 0)
        bar2 = self.bar("b", 2) + WIN_OFFSET
        outside = bar2 + (1 << WIN_LOG2) + 0x1000

        def read(address, nbytes=4, **fields):
            return mem_read(address, nbytes, HOST_ID, 0, **fields)

        def write(address, data, **fields):
            return mem_write(address, data, HOST_ID, 0, **fields)

        short = write(bar2 + 0x100, bytes(16))
        short.data = short.data[:12]
        io_read = Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_IO, length=1, req_id=HOST_ID, first_be=0xF, addr=0x1000)
        cases = [
            ("length against payload", short, 2, False, Err.MALFORMED, DROPPED),
            ("over max payload", write(bar2 + 0x200, bytes(1024)), 2, False, Err.MALFORMED, DROPPED),
            ("Swap misaligned", atomic(Kind.SWAP, bar2 + 0x44, bytes(8)), 2, False, Err.MALFORMED, NO_COMPLETION),
            ("Swap of 12 bytes", atomic(Kind.SWAP, bar2 + 0x40, bytes(12)), 2, False, Err.MALFORMED,
             NO_COMPLETION),
            ("controller err on a write", write(bar2 + 0x300, bytes(64)), 2, True, Err.RX_DISCARD, DROPPED),
            ("controller err on an I/O read", io_read, None, True, Err.RX_DISCARD, NO_COMPLETION),
            ("Swap to BAR0", atomic(Kind.SWAP, bar0 + 0x10, bytes(4)), 0, False, Err.UNSUPPORTED, CPL_UR),
            ("Swap outside every window", atomic(Kind.SWAP, outside, bytes(8)), 2, False, Err.UNSUPPORTED,
             CPL_UR),
            ("good Swap", atomic(Kind.SWAP, bar2 + 0x80, bytes(8)), 2, False, None, CPL_SC),
        ]
        for name, tlp, bar, err, typ, outcome in cases:
            await self.one(name, tlp, bar, err, typ, outcome)

        await self.requester_id_rows(bar2 + 0x600, 0x0456)

        # side A unable to take requests
        ctl_a = self.env.ctl["a"]
        ctl_a.override_cfg(bus_master_en=0)
        await self.cycles(8)
        await self.one("far Bus Master Enable clear", read(bar2 + 0x700), 2, False, Err.PEER_DOWN, CPL_CA)
        await self.one("far Bus Master Enable clear, write", write(bar2 + 0x700, bytes(4)), 2, False,
                       Err.PEER_DOWN, DROPPED)
        ctl_a.clear_override()
        ctl_a.set_link(0)
        await self.cycles(50)
        await self.one("far link down", read(bar2 + 0x700), 2, False, Err.PEER_DOWN, CPL_CA)
        ctl_a.set_link(1)
        await self.cycles(200)
        await self.one("far link back", read(bar2 + 0x700), 2, False, None, CPL_SC)

        await self.quiet()
        self.finish()
        self.check_credits()


@case("test_completion_discard_side_b", timeout_us=5000)
class CompletionDiscardSideB(ErrorBase):
    """Completions of host B that the controller marks with err, or whose length disagrees with
    their payload, are dropped at their end and logged as RX discard or malformed. They never
    reach the completion checks, so none is also logged as an unexpected completion."""

    side = "b"

    async def scenario(self):
        await self.setup()
        self.failed = []
        bdf = self.bdf("b")

        def completion(with_data, **fields):
            fmt = FMT_3DW_DATA if with_data else FMT_3DW_NODATA
            values = dict(fmt=fmt, typ=TYPE_CPL, length=int(with_data), req_id=bdf, tag=0x66, cpl_id=HOST_ID,
                          byte_count=4, data=bytes(4) if with_data else b"")
            values.update(fields)
            return Tlp(**values)

        cases = [
            ("controller err on a completion", completion(False), None, True, Err.RX_DISCARD, DROPPED),
            ("controller err on a completion with data", completion(True), None, True, Err.RX_DISCARD, DROPPED),
            ("completion length against payload", completion(True, length=2), None, False, Err.MALFORMED,
             DROPPED),
        ]
        for case_row in cases:
            # later rows still run after a failure, to report every row
            try:
                await self.one(*case_row)
            except AssertionError as error:
                self.failed.append(str(error))
        assert not self.failed, f"{len(self.failed)} rows failed: " + "; ".join(self.failed)
        await self.quiet()
        self.finish()
