"""Far link drop with a read partly answered and other reads' data waiting toward the requester."""

from env.controller import Policy
from model.regs import REG_STATUS
from model.tlp import CPL_CA, CPL_SC
from bench import case
from test_linkdown import CONTAINMENT, STATUS_FAR_DOWN, STATUS_FAR_UP, DropClock
from test_reads import ReadBase

READ_BYTES = 512
LONG_BYTES = 1024
LONG_OFFSET = 0x8_0400
ROUNDS = (60, 80, 93, 102)


@case("test_drop_partial_read_behind_data", timeout_us=60000)
class DropPartialReadBehindData(ReadBase):
    """Host A has 60 to 102 reads of 512 bytes (at most N_TAG - 8) and one 1 KiB read (two pieces)
    outstanding at host B. TX A goes not ready, host B answers every 512-byte read and the first
    piece of the 1 KiB read, and link B drops with TX A ready from then on. The 1 KiB read ends
    with one Completer Abort, after at most its own first piece, within 400 counted cycles of the
    drop."""

    host_options = {"a": {"max_payload": 2, "max_read_req": 2}, "b": {"max_payload": 2, "max_read_req": 2}}

    async def scenario(self):
        await self.setup_reads(tags=max(ROUNDS) + 1, hold=True)
        # the 1 KiB read takes two of the bridge's tags, and a few stay free at the small end
        counts = sorted({min(count, self.env.params.n_tag - 8) for count in ROUNDS})
        measured = []
        for count in counts:
            measured.append((count, await self.run_round(count)))
        text = ", ".join(f"{ended} cycles behind {count} reads" for count, ended in measured)
        self.log.info("1 KiB read's Completer Abort after the drop: %s", text)
        late = [(count, ended) for count, ended in measured if ended is None or ended > CONTAINMENT]
        assert not late, f"the partly answered read was not aborted within {CONTAINMENT} counted cycles: {text}"
        await self.quiet(timeout=60000)
        self.finish()

    async def run_round(self, count):
        ctl_a = self.env.ctl["a"]
        ctl_b = self.env.ctl["b"]
        short_tags = self.tags[:count]
        long_tag = self.tags[count]
        for index, tag in enumerate(short_tags):
            self.issue(READ_BYTES * index, READ_BYTES, tag)
        self.issue(LONG_OFFSET, LONG_BYTES, long_tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) == count + 2, 20000)
        assert ok, f"{len(self.completer.reads)} of {count + 2} reads reached host B"

        # every read answered but the second piece of the long one, while TX A takes nothing
        ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
        second = self.translated + LONG_OFFSET + READ_BYTES
        await self.completer.release(predicate=lambda pending: pending.tlp.addr != second)
        ok = await self.env.engine.wait_until(ctl_b.rx_idle_now, 20000)
        assert ok, "host B's completions never all entered the bridge"
        await self.cycles(20)

        # link B drops, TX A ready from then on
        ctl_b.set_link(0)
        ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
        clock = DropClock(self, "a", self.catcher, [long_tag])
        await self.cycles(1)
        dropped = ctl_b.link_down_cycle
        aborted = await self.env.engine.wait_until(lambda: not clock.waiting, 20 * CONTAINMENT)
        clock.stop()
        ended = clock.ended.get(long_tag)
        got = self.catcher.got[long_tag]
        statuses = [cpl.status for cpl, _ in got]
        data = sum(min(cpl.byte_count or 4096, cpl.len_dw * 4) for cpl, _ in got if cpl.status == CPL_SC)
        self.log.info("%d reads waiting: the 1 KiB read got %s (%d bytes of data), abort %s counted cycles after "
                      "the drop in cycle %d", count, statuses, data, ended, dropped)
        assert aborted, f"{count} reads waiting: the 1 KiB read never ended after the drop"
        assert statuses[-1] == CPL_CA and statuses.count(CPL_CA) == 1 and data <= READ_BYTES, \
            f"{count} reads waiting: the 1 KiB read ended with {statuses} and {data} bytes of data"

        # link B back, and side B out of its down state before the next round
        await self.cycles(100)
        ctl_b.set_link(1)
        self.completer.reads.clear()
        for _ in range(100):
            status = await self.reg_read("a", REG_STATUS)
            if status & (STATUS_FAR_UP | STATUS_FAR_DOWN) == STATUS_FAR_UP:
                self.model.side_back("b", cycle=self.cycle)
                break
            await self.cycles(10)
        else:
            raise AssertionError(f"side B stayed in its down state (STATUS of A {status:#x})")

        # the model's findings wait for the end, so that every round is measured
        await self.env.quiesce(timeout=60000)
        return ended


@case("test_drop_partial_reads_full_table", timeout_us=60000)
class DropPartialReadsFullTable(ReadBase):
    """Host A fills the tag table with N_TAG / 2 reads of 1 KiB, two pieces each. TX A goes not
    ready and host B answers every first piece and holds every second one, so every read has half
    its data in the bridge when link B drops. TX A is ready from then on, and every read gets at
    most its first 512 bytes and one Completer Abort within 400 counted cycles of the drop."""

    host_options = DropPartialReadBehindData.host_options

    async def scenario(self):
        count = self.env.params.n_tag // 2
        await self.setup_reads(tags=count, hold=True)
        ctl_a = self.env.ctl["a"]
        ctl_b = self.env.ctl["b"]
        for index, tag in enumerate(self.tags):
            self.issue(LONG_BYTES * index, LONG_BYTES, tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) == 2 * count, 20000)
        assert ok, f"{len(self.completer.reads)} of {2 * count} pieces reached host B"

        # first pieces answered while TX A takes nothing
        ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
        first_piece = lambda pending: (pending.tlp.addr - self.translated) % LONG_BYTES == 0
        await self.completer.release(predicate=first_piece)
        ok = await self.env.engine.wait_until(ctl_b.rx_idle_now, 20000)
        assert ok, "host B's completions never all entered the bridge"
        await self.cycles(20)

        ctl_b.set_link(0)
        ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
        clock = DropClock(self, "a", self.catcher, self.tags)
        await self.cycles(1)
        dropped = ctl_b.link_down_cycle
        await self.env.engine.wait_until(lambda: not clock.waiting, 40 * CONTAINMENT)
        clock.stop()
        ended = clock.ended
        data = {tag: sum(min(cpl.byte_count or 4096, cpl.len_dw * 4) for cpl, _ in self.catcher.got[tag]
                         if cpl.status == CPL_SC) for tag in self.tags}
        statuses = {tag: [cpl.status for cpl, _ in self.catcher.got[tag]] for tag in self.tags}
        last = max(ended.values()) if ended else None
        self.log.info("%d reads, drop in cycle %d: %d ended, last abort %s counted cycles after the drop, "
                      "%d sent their first 512 bytes", count, dropped, len(ended), last,
                      sum(1 for tag in self.tags if data[tag]))
        missing = [tag for tag in self.tags if tag not in ended]
        assert not missing, f"{len(missing)} of {count} reads never ended after the drop"
        wrong = {tag: statuses[tag] for tag in self.tags
                 if statuses[tag][-1] != CPL_CA or statuses[tag].count(CPL_CA) != 1 or data[tag] > READ_BYTES}
        assert not wrong, f"reads ended with {list(wrong.items())[:4]}"
        assert last <= CONTAINMENT, (f"last abort {last} counted cycles after the drop, "
                                     f"{sum(1 for value in ended.values() if value <= CONTAINMENT)} of {count} "
                                     f"within {CONTAINMENT}")

        await self.cycles(100)
        ctl_b.set_link(1)
        self.completer.reads.clear()
        await self.cycles(600)
        await self.quiet(timeout=60000)
        self.finish()
