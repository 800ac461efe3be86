"""Cases found by the protocol model, for the units in this build."""

import cocotb

from env.controller import Policy
from model import Err
from model.regs import REG_CPL_TIMEOUT, REG_ERR_COUNT, REG_ERR_MASK, REG_SPAD_OUT
from model.tlp import CPL_CA
from bench import FAR, SIDES, case, random_bytes
from responders import CompletionCatcher
from test_posted import WIN_OFFSET, PostedBase
from test_timeout import TimeoutBase

BACKLOG_OFFSET = 0x8000
FLOW_OFFSET = 0xC000
FLOW_TAGS = list(range(64, 72))


@case("test_m8_traffic_after_flush", timeout_us=30000)
class M8TrafficAfterFlush(PostedBase):
    """For each side: a posted backlog and a read queued toward it are flushed when its link
    drops. Once the link is back, later writes and reads toward it flow and see each other."""

    async def scenario(self):
        await self.setup_windows()
        catchers = {side: CompletionCatcher(self, side, FLOW_TAGS) for side in SIDES}
        for source in SIDES:
            far = FAR[source]
            far_ctl = self.env.ctl[far]
            catcher = catchers[source]
            for tag in FLOW_TAGS:
                catcher.got[tag] = []

            # backlog toward the far side, then its link drops
            far_ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
            backlog = [self.send(source, self.window_write_tlp(source, WIN_OFFSET + BACKLOG_OFFSET + 0x100 * index,
                                                               random_bytes(self.rng, 256)), bar=2)
                       for index in range(12)]
            queued_read = self.send(source, self.window_read_tlp(source, WIN_OFFSET + BACKLOG_OFFSET, 64,
                                                                 FLOW_TAGS[0]), bar=2)
            await self.sent(*backlog, queued_read)
            await self.cycles(100)
            far_ctl.set_link(0)
            await self.cycles(300)
            far_ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
            far_ctl.set_link(1)
            await self.cycles(200)
            assert catcher.status(FLOW_TAGS[0]) == CPL_CA, \
                f"read from {source} queued behind the flushed writes ended with {catcher.status(FLOW_TAGS[0])}"

            # later writes, each read back behind it
            expect = {}
            for tag in FLOW_TAGS[1:]:
                offset = FLOW_OFFSET + 0x200 * (tag - FLOW_TAGS[0])
                count = self.rng.randint(1, 256)
                catcher.got[tag] = []
                self.post(source, offset, random_bytes(self.rng, count))
                self.send(source, self.window_read_tlp(source, WIN_OFFSET + offset, count, tag), bar=2)
                expect[tag] = (offset, count)
            ok = await self.env.engine.wait_until(lambda: catcher.all_done(list(expect)), 20000)
            stuck = [tag for tag in expect if not catcher.done(tag)]
            assert ok, f"after link {far} returned, {len(stuck)} reads from {source} never completed"
            shadow = self.maps[source][2]
            for tag, (offset, count) in expect.items():
                data, good = catcher.data(tag)
                assert good, f"read tag {tag} from {source} after the flush ended with {catcher.status(tag)}"
                assert data == bytes(shadow[offset:offset + count]), \
                    f"read tag {tag} from {source} did not return the write ahead of it"
            await self.quiet(timeout=60000)
            self.check_memory([source])
        for catcher in catchers.values():
            catcher.detach()


class RequesterDropBase(TimeoutBase):
    outstanding = 4
    queued = 4

    async def open_reads(self):
        """Reads of host A: the first ones reach host B and are held there, the rest stay queued
        in the bridge for want of non-posted credit at egress B."""
        ctl_b = self.env.ctl["b"]
        ctl_b.set_tx_credits(init={"nph": self.outstanding})
        ctl_b.starve("np", True)
        await self.setup_reads(tags=2 * (self.outstanding + self.queued), hold=True)
        old = self.tags[:self.outstanding + self.queued]
        items = [self.issue(0x1000 * index, 64, tag) for index, tag in enumerate(old)]
        await self.sent(*items)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) >= self.outstanding, 5000)
        assert ok, f"{len(self.completer.reads)} of {self.outstanding} reads reached host B"
        await self.cycles(100)
        assert len(self.completer.reads) == self.outstanding, "a read left egress B without credit"
        return old

    def release_credit(self):
        ctl_b = self.env.ctl["b"]
        ctl_b.starve("np", False)
        ctl_b.set_tx_credits(init={"nph": 32})

    async def bounce_link_a(self):
        ctl_a = self.env.ctl["a"]
        ctl_a.set_link(0)
        await self.cycles(100)
        ctl_a.set_link(1)
        await self.cycles(200)

    async def reuse_tags(self, old):
        """Host A sends new reads with the old tags, which must get their own data only."""
        self.completer.hold = False
        for index, tag in enumerate(old):
            self.issue(0x800 + 0x1000 * index, 64, tag)
        await self.wait_done(old, timeout=20000)
        self.check_data(old)
        extra = {tag: len(self.catcher.got[tag]) for tag in old if len(self.catcher.got[tag]) != 1}
        assert not extra, f"tags with other than one completion after reuse: {extra}"


@case("test_m5_requester_drop_queued_and_outstanding", timeout_us=20000)
class M5RequesterDropQueuedOutstanding(RequesterDropBase):
    """Link A drops and returns while reads of host A are outstanding at host B and others are
    still queued in the bridge. Host B then answers all of them, and none of the answers reaches
    host A, which has reused the tags."""

    async def scenario(self):
        old = await self.open_reads()
        await self.bounce_link_a()
        self.release_credit()
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= len(old), 3000)
        self.log.info("%d of %d orphaned reads reached host B after the link returned",
                      len(self.completer.reads), len(old))
        await self.completer.release()
        await self.cycles(300)
        leaked = {tag: len(self.catcher.got[tag]) for tag in old if self.catcher.got[tag]}
        assert not leaked, f"completions of orphaned reads reached host A: {leaked}"
        await self.reuse_tags(old)
        await self.quiet()
        self.finish()


@case("test_m5_requester_drop_then_timeout", timeout_us=20000)
class M5RequesterDropThenTimeout(RequesterDropBase):
    """As above with a 1 us completion timeout: the orphaned reads time out after link A has
    returned, and their Completer Aborts are never sent to host A."""

    async def scenario(self):
        await self.reg_write("a", REG_CPL_TIMEOUT, 1)
        old = await self.open_reads()
        await self.bounce_link_a()
        await self.cycles(3 * 533)
        leaked = {tag: len(self.catcher.got[tag]) for tag in old if self.catcher.got[tag]}
        assert not leaked, f"Completer Aborts of orphaned reads reached host A: {leaked}"
        self.release_credit()
        await self.cycles(200)
        late = {id(pending) for pending in self.completer.reads[:self.outstanding]}
        await self.completer.release(predicate=lambda pending: id(pending) in late)
        await self.cycles(300)
        leaked = {tag: len(self.catcher.got[tag]) for tag in old if self.catcher.got[tag]}
        assert not leaked, f"late completions of orphaned reads reached host A: {leaked}"
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        await self.reuse_tags(old)
        await self.quiet()
        self.finish()


@case("test_m4_late_completion_at_1us", timeout_us=60000)
class M4LateCompletionAt1us(TimeoutBase):
    """With a 1 us timeout, eight reads time out at host B. Twice the tag count of later
    reads then run through the bridge, and the late completions arrive while some of them are
    outstanding. A quarantined tag is never handed out and no late completion reaches a later
    read."""

    stale_count = 8

    async def scenario(self):
        n_tag = self.env.params.n_tag
        wave = min(48, n_tag - self.stale_count)
        await self.setup_reads(tags=self.stale_count + wave, hold=True)
        await self.reg_write("a", REG_CPL_TIMEOUT, 1)
        stale_tags = self.tags[:self.stale_count]
        fresh_tags = self.tags[self.stale_count:]
        items = [self.issue(0x1000 * index, 64, tag) for index, tag in enumerate(stale_tags)]
        await self.wait_done(stale_tags, timeout=4000)
        self.check_window(stale_tags, items, 1)
        stale = list(self.completer.reads)
        stale_ids = {id(pending) for pending in stale}
        stale_bridge_tags = {pending.tlp.tag for pending in stale}
        assert len(stale) == self.stale_count, f"{len(stale)} of {self.stale_count} reads reached host B"

        # fresh reads answered at once, so none of them times out
        releaser = cocotb.start_soon(self.answer_fresh(stale_ids))
        waves = (2 * n_tag + wave - 1) // wave + 1
        for number in range(waves):
            for index, tag in enumerate(fresh_tags):
                self.issue(0x40 * (index + 1) + 0x1000 * (number % 16), 64, tag)
            if number == waves - 1:
                releaser.cancel()
                ok = await self.env.engine.wait_until(
                    lambda: sum(1 for p in self.completer.reads if id(p) not in stale_ids and not p.finished) >= wave,
                    4000)
                assert ok, "the last wave never reached host B"
                released = self.cycle
                await self.completer.release(predicate=lambda pending: id(pending) in stale_ids)
                await self.cycles(100)
                await self.completer.release()
            await self.wait_done(fresh_tags, timeout=20000)
            self.check_data(fresh_tags)
        reused = [pending for pending in self.completer.reads[self.stale_count:]
                  if pending.tlp.tag in stale_bridge_tags and pending.cycle < released]
        assert not reused, (f"quarantined bridge tag {reused[0].tlp.tag} was given to a read at cycle "
                            f"{reused[0].cycle}, before its late completion arrived")
        for tag in stale_tags:
            got = len(self.catcher.got[tag])
            assert got == 1, f"timed-out read tag {tag} got {got} completions"
        await self.quiet()
        count = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.CPL_TIMEOUT)
        assert count == self.stale_count, f"side B counted {count} timeouts, {self.stale_count} expected"
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.finish()

    async def answer_fresh(self, stale_ids):
        while True:
            await self.completer.release(predicate=lambda pending: id(pending) not in stale_ids)
            await self.cycles(1)


@case("test_m7_timeout_write_then_read", timeout_us=20000)
class M7TimeoutWriteThenRead(TimeoutBase):
    """Host A sends a burst of register writes ending with CPL_TIMEOUT and, in the same beat, a
    read through a window. The read is timed with the new period: 1 us after a write of 1, and
    well past 1 us after the write of 50000 that follows."""

    async def scenario(self):
        await self.setup_reads(tags=2, hold=True)

        # short period right behind the local writes
        for index in range(16):
            mask = self.rng.getrandbits(32) if index < 15 else 0
            self.send("a", self.reg_write_tlp("a", REG_SPAD_OUT + 4 * index, self.rng.getrandbits(32)), bar=0)
            self.send("a", self.reg_write_tlp("a", REG_ERR_MASK, mask), bar=0)
        self.send("a", self.reg_write_tlp("a", REG_CPL_TIMEOUT, 1), bar=0)
        first = self.issue(0x100, 64, self.tags[0])
        await self.sent(first)
        assert first.second_in_beat, f"the read started in segment {first.start_segment}, not beside the write"
        await self.wait_done(self.tags[:1], timeout=4000)
        self.check_window(self.tags[:1], [first], 1)

        # long period right behind the write that restores it
        self.send("a", self.reg_write_tlp("a", REG_CPL_TIMEOUT, 50000), bar=0)
        self.issue(0x200, 64, self.tags[1])
        await self.cycles(4 * 533)
        assert not self.catcher.got[self.tags[1]], \
            f"read sent right after CPL_TIMEOUT 50000 ended with {self.catcher.status(self.tags[1])} within 4 us"
        await self.completer.release(predicate=lambda pending: pending.tlp.addr & 0xFFF == 0x200)
        await self.wait_done(self.tags[1:], timeout=4000)
        self.check_data(self.tags[1:])
        await self.quiet()
        self.finish()
