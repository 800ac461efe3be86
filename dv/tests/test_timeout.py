"""Completion timeout: its bounds in cycles, where it counts from, and tag quarantine."""

from model import CYCLES_PER_US, Err
from model.regs import REG_CPL_TIMEOUT, REG_ERR_COUNT
from model.tlp import CPL_CA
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

