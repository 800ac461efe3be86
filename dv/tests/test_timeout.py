"""Completion timeout: its bounds in cycles, where it counts from, and tag quarantine."""

import cocotb

from model import CYCLES_PER_US, Err, Tlp
from model.regs import REG_CPL_TIMEOUT, REG_ERR_COUNT
from model.tlp import CPL_CA, CPL_SC, CPL_UR, FMT_3DW_DATA, TYPE_CPL
from bench import case
from test_reads import ReadBase

SLACK = 64


class TimeoutBase(ReadBase):
    def check_window(self, tags, items, period_us):
        period = period_us * CYCLES_PER_US
        for tag, item in zip(tags, items):
            assert self.catcher.status(tag) == CPL_CA, f"read tag {tag} ended with {self.catcher.status(tag)}"
            _, cycle = self.catcher.got[tag][-1]
            waited = cycle - item.end_cycle
            assert period - 8 <= waited <= period * 9 // 8 + SLACK, \
                f"read tag {tag} timed out after {waited} cycles, period {period}"


@case("test_completion_timeout", timeout_us=10000)
class CompletionTimeout(TimeoutBase):
    """With CPL_TIMEOUT at 2 us, unanswered reads end with Completer Abort between 1066 and 1199
    cycles after acceptance; 0 acts as 1 us."""

    async def scenario(self):
        await self.setup_reads(tags=16, hold=True)
        await self.reg_write("a", REG_CPL_TIMEOUT, 2)
        assert await self.reg_read("a", REG_CPL_TIMEOUT) == 2
        first = self.tags[:8]
        items = [self.issue(0x1000 * index, 64, tag) for index, tag in enumerate(first)]
        await self.wait_done(first, timeout=4000)
        self.check_window(first, items, 2)

        await self.reg_write("a", REG_CPL_TIMEOUT, 0)
        assert await self.reg_read("a", REG_CPL_TIMEOUT) == 0, "CPL_TIMEOUT does not read back 0"
        second = self.tags[8:]
        items = [self.issue(0x1000 * index + 0x800, 64, tag) for index, tag in enumerate(second)]
        await self.wait_done(second, timeout=4000)
        self.check_window(second, items, 1)
        await self.quiet()
        count = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.CPL_TIMEOUT)
        assert count == 16, f"side B counted {count} timeouts, 16 expected"
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.finish()


@case("test_dr4_timeout_from_acceptance", timeout_us=10000)
class Dr4TimeoutFromAcceptance(TimeoutBase):
    """Reads that never leave the bridge, because egress B has no non-posted credit, still time
    out from the cycle they were accepted."""

    async def scenario(self):
        self.env.ctl["b"].set_tx_credits(init={"nph": 0})
        await self.setup_reads(tags=8, hold=True)
        await self.reg_write("a", REG_CPL_TIMEOUT, 2)
        items = [self.issue(0x1000 * index, 64, tag) for index, tag in enumerate(self.tags)]
        await self.wait_done(self.tags, timeout=4000)
        assert not self.completer.reads, "a read left egress B without credit"
        self.check_window(self.tags, items, 2)
        await self.quiet()
        self.env.ctl["b"].set_tx_credits(init={"nph": 32})
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.finish()


@case("test_r2_timed_out_tag_reuse", timeout_us=20000)
class R2TimedOutTagReuse(TimeoutBase):
    """A tag that timed out is not given to a new read while its late completion may come, and the
    late completion never reaches another read."""

    async def scenario(self):
        count = self.env.params.n_tag
        await self.setup_reads(tags=count + 1, hold=True)
        await self.reg_write("a", REG_CPL_TIMEOUT, 1)
        late_tag = self.tags[0]
        self.issue(0x0, 64, late_tag)
        await self.wait_done([late_tag], timeout=2000)
        assert self.catcher.status(late_tag) == CPL_CA
        stale = self.completer.reads[0]
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)

        # every other tag in use: the quarantined one must stay free
        others = self.tags[1:]
        for index, tag in enumerate(others):
            self.issue(0x1000 * (index % 200) + 0x100 + 0x40 * (index // 200), 64, tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= count, 60000)
        await self.cycles(500)
        issued = [pending.tlp.tag for pending in self.completer.reads[1:]]
        assert stale.tlp.tag not in issued, f"timed-out tag {stale.tlp.tag} was reused before its completion"
        assert len(issued) == count - 1, f"{len(issued)} reads issued with {count - 1} free tags"

        # late completion dropped, tag free again
        await self.completer.release(predicate=lambda pending: pending is stale)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= count + 1, 20000)
        await self.completer.release()
        await self.wait_done(others)
        self.check_data(others)
        assert len(self.catcher.got[late_tag]) == 1, "the late completion reached the requester"
        await self.quiet()
        self.finish()



@case("test_timeout_silent_reads_and_just_late", timeout_us=20000)
class TimeoutSilentReadsAndJustLate(TimeoutBase):
    """With a 2 us timeout host B never answers twelve reads of host A while it answers 36 others
    sent before, among and after them. The silent ones end with Completer Abort inside the timeout
    window and the others with their data. Four silent reads get their completion a few cycles
    after their abort left, the rest much later, and each late one is dropped and counted as
    unexpected on side B. Every tag then carries a new read again."""

    silent_count = 12
    answered_count = 36
    just_late = 4

    async def scenario(self):
        await self.setup_reads(tags=self.silent_count + self.answered_count, hold=True)
        await self.reg_write("a", REG_CPL_TIMEOUT, 2)
        silent = self.tags[:self.silent_count]
        answered = self.tags[self.silent_count:]
        silent_addresses = {self.translated + 0x1000 * index for index in range(self.silent_count)}
        answerer = cocotb.start_soon(self.answer(lambda pending: pending.tlp.addr not in silent_addresses))
        late_watch = cocotb.start_soon(self.release_after_abort(silent[:self.just_late]))

        # answered reads before, among and after the silent ones
        items = []
        for index in range(self.answered_count):
            if index == self.answered_count // 3:
                items = [self.issue(0x1000 * number, 64, tag) for number, tag in enumerate(silent)]
            self.issue(0x1000 * index + 0x800, self.rng.randint(1, 256), answered[index])
            await self.cycles(self.rng.randint(10, 50))
        await self.wait_done(answered, timeout=4000)
        self.check_data(answered)
        await self.wait_done(silent, timeout=4000)
        self.check_window(silent, items, 2)
        await self.cycles(300)
        late_watch.cancel()
        self.log.info("completions released %s cycles after their abort", self.late_gaps)
        assert len(self.late_gaps) == self.just_late and max(self.late_gaps) <= 8, \
            f"just-late completions released {self.late_gaps} cycles after the aborts"

        # the rest arrive much later
        answerer.cancel()
        await self.completer.release()
        await self.cycles(300)
        extra = {tag: len(self.catcher.got[tag]) for tag in silent if len(self.catcher.got[tag]) != 1}
        assert not extra, f"silent reads with other than one completion: {extra}"
        timeouts = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.CPL_TIMEOUT)
        unexpected = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.UNEXP_CPL)
        assert timeouts == self.silent_count, f"side B counted {timeouts} timeouts, {self.silent_count} expected"
        assert unexpected == self.silent_count, \
            f"side B counted {unexpected} unexpected completions, {self.silent_count} late ones arrived"

        # every tag again
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.completer.hold = False
        for index, tag in enumerate(self.tags):
            self.issue(0x1000 * index + 0x400, 64, tag)
        await self.wait_done(self.tags, timeout=10000)
        self.check_data(self.tags)
        await self.quiet()
        self.finish()

    async def answer(self, predicate):
        while True:
            await self.completer.release(predicate=predicate)
            await self.cycles(1)

    async def release_after_abort(self, tags):
        """Host B answers each of `tags` as soon as its abort has reached host A."""
        self.late_gaps = []
        waiting = {tag: self.translated + 0x1000 * self.tags.index(tag) for tag in tags}
        while waiting:
            for tag, address in list(waiting.items()):
                if self.catcher.got[tag]:
                    _, cycle = self.catcher.got[tag][-1]
                    await self.completer.release(predicate=lambda pending: pending.tlp.addr == address)
                    self.late_gaps.append(self.cycle - cycle)
                    del waiting[tag]
            await self.cycles(1)


@case("test_read_errors_from_host_a", timeout_us=10000)
class ReadErrorsFromHostA(TimeoutBase):
    """Host B reads node A, and host A answers one read well, one with a wrong byte count, one
    with a wrong lower address and one with UR, and leaves a last one unanswered past a 1 us
    timeout. The errors are counted on side A, where the bridge issued the reads."""

    requester = "b"

    async def scenario(self):
        await self.setup_reads(tags=5, hold=True, mode="rcb")
        for index, tag in enumerate(self.tags[:4]):
            self.issue(0x1000 * (index + 1), 128, tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) == 4, 5000)
        assert ok, f"{len(self.completer.reads)} of 4 reads reached host A"
        by_index = {((p.tlp.addr - self.translated) >> 12) - 1: p for p in self.completer.reads}
        wrong_count, wrong_lower, refused = (by_index[index] for index in range(1, 4))
        before_a = [await self.reg_read("a", REG_ERR_COUNT + 4 * typ) for typ in range(12)]
        before_b = [await self.reg_read("b", REG_ERR_COUNT + 4 * typ) for typ in range(12)]

        def cpl(pending, byte_count, lower):
            return Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, length=32, req_id=self.bdf("a"), tag=pending.tlp.tag,
                       status=CPL_SC, byte_count=byte_count, addr=lower, data=bytes(self.memory[:128]))

        # bad completions and a status
        self.completer.send_raw(cpl(wrong_count, 96, 0))
        self.completer.send_raw(cpl(wrong_lower, 128, 0x10))
        wrong_count.dropped = wrong_lower.dropped = True
        for chunk in refused.chunks:
            chunk.status = CPL_UR
        await self.completer.release()
        await self.wait_done(self.tags[:4])
        expected = [CPL_SC, CPL_CA, CPL_CA, CPL_UR]
        for tag, status in zip(self.tags[:4], expected):
            assert self.catcher.status(tag) == status, f"read tag {tag} ended with {self.catcher.status(tag)}"
        self.check_data(self.tags[:1])

        # no answer at 1 us, then a late one
        await self.reg_write("b", REG_CPL_TIMEOUT, 1)
        silent = self.tags[4]
        item = self.issue(0x6000, 64, silent)
        await self.wait_done([silent], timeout=2000)
        self.check_window([silent], [item], 1)
        await self.completer.release()
        await self.cycles(200)
        assert len(self.catcher.got[silent]) == 1, "the late completion reached host B"
        await self.reg_write("b", REG_CPL_TIMEOUT, 50000)
        await self.quiet()

        after_a = [await self.reg_read("a", REG_ERR_COUNT + 4 * typ) for typ in range(12)]
        after_b = [await self.reg_read("b", REG_ERR_COUNT + 4 * typ) for typ in range(12)]
        moved_a = {Err(typ).name: after_a[typ] - before_a[typ] for typ in range(12) if after_a[typ] != before_a[typ]}
        moved_b = {Err(typ).name: after_b[typ] - before_b[typ] for typ in range(12) if after_b[typ] != before_b[typ]}
        want_a = {"BAD_CPL": 2, "CPL_STATUS": 1, "CPL_TIMEOUT": 1, "UNEXP_CPL": 1}
        assert moved_a == want_a, f"side A counted {moved_a}, {want_a} expected"
        assert not moved_b, f"side B counted {moved_b}, nothing expected"
        self.finish()
