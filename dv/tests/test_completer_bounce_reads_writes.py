"""Host A's reads and posted writes toward host B when link B drops for a moment."""

import cocotb

from env.controller import Policy
from env.tlp_stream import FC_P
from model import Kind, Tlp
from model.tlp import CPL_CA, CPL_SC
from bench import case, random_bytes
from test_reads import WIN_OFFSET, ReadBase
from test_requester_bounce_completions import OLD_FIRST_TAG, PIECE_BYTES, READ_BYTES, SLACK, DownStateProbe

CONTAINMENT = 400
WRITE_BYTES = 512
OLD_WRITE_BASE = 0x8_0000
NEW_WRITE_BASE = 0xC_0000
ROUND_SPAN = 0x4000


class CompleterBounceBase(ReadBase):
    """Host A reads 4 KiB blocks of host B's memory through a window and host B holds the
    pieces, answering none, half or all but the last of each read. Host A then sends 512-byte
    writes through the same window, which wait at egress B behind TX ready or posted credit, and
    link B drops for a moment.

    Every old read must end within 400 cycles of the drop with its data so far in address order
    followed by one Completer Abort for the rest. No old write or read may reach host B after the
    drop, a write that waited for ready must not land at all, and after side B has left its down
    state new writes and reads of host A are performed in full."""

    host_options = {"a": {"max_payload": 2, "max_read_req": 5}, "b": {"max_payload": 2, "max_read_req": 2}}
    plan = []

    async def scenario(self):
        n_tag = self.env.params.n_tag
        await self.setup_reads(tags=0, hold=True)
        self.probe = DownStateProbe(self, "b")
        self.reads_per_round = min(4, n_tag * PIECE_BYTES // READ_BYTES)
        self.next_tag = OLD_FIRST_TAG
        self.next_block = 0
        failures = []
        for number, (point, hold_by, down_cycles) in enumerate(self.plan):
            where = "queued at egress B" if point == "queued" else f"at host B with {point} of their pieces answered"
            name = f"round {number}: reads {where}, writes held by {hold_by}, {down_cycles} cycles down"
            try:
                await self.round(number, point, hold_by, down_cycles, name)
            except AssertionError as error:
                failures.append(f"{name}: {error}")
                self.log.error("%s: %s", name, error)
                await self.recover()
            if self.model.errors:
                failures.append(f"{name}: model: {self.model.errors[0]}")
                break
        assert not failures, f"{len(failures)} of {len(self.plan)} rounds failed, first: {failures[0]}"
        await self.quiet(timeout=60000)
        self.probe.detach()
        self.finish()
        self.check_credits()

    def new_tags(self, count):
        tags = list(range(self.next_tag, self.next_tag + count))
        self.next_tag += count
        for tag in tags:
            self.catcher.tags.add(tag)
            self.catcher.got[tag] = []
        return tags

    def read_block(self, tag):
        offset = self.next_block * READ_BYTES
        self.next_block = (self.next_block + 1) % (OLD_WRITE_BASE // READ_BYTES)
        self.issue(offset, READ_BYTES, tag)
        return offset

    def let_go(self):
        ctl_b = self.env.ctl["b"]
        ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
        ctl_b.starve(FC_P, False)

    async def recover(self):
        self.let_go()
        if not self.env.ctl["b"].link_target:
            self.env.ctl["b"].set_link(1)
        for pending in self.completer.reads:
            pending.dropped = True
        self.completer.reads.clear()
        await self.env.quiesce(timeout=40000, credits=False)

    async def round(self, number, point, hold_by, down_cycles, name):
        ctl_b = self.env.ctl["b"]
        tx_b = self.scoreboard.tx_items["b"]
        first_tx = len(tx_b)
        translated = self.translated
        write_base = OLD_WRITE_BASE + (number % 4) * ROUND_SPAN
        before = bytes(self.memory[write_base:write_base + ROUND_SPAN])

        # long reads, their pieces at host B or queued at egress B
        if point == "queued":
            ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
        old_tags = self.new_tags(self.reads_per_round)
        blocks = {tag: self.read_block(tag) for tag in old_tags}
        pieces = len(old_tags) * READ_BYTES // PIECE_BYTES
        if point != "queued":
            ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) >= pieces, 20000)
            assert ok, f"only {len(self.completer.reads)} of {pieces} pieces reached host B"
            answered = {"none": 0, "half": 4, "all but the last": 7}[point]

            def chosen(pending):
                return (pending.tlp.addr - translated) % READ_BYTES // PIECE_BYTES < answered

            if answered:
                await self.completer.release(predicate=chosen)
                ok = await self.env.engine.wait_until(ctl_b.rx_idle_now, 5000)
                assert ok, "RX B never went idle"
                await self.cycles(20)

        # posted writes behind them
        if hold_by == "ready":
            ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
            count = 8
        else:
            # the offered posted credit takes 16 of them, the rest wait
            ctl_b.starve(FC_P, True)
            count = 24
        writes = []
        for index in range(count):
            offset = write_base + index * WRITE_BYTES
            data = random_bytes(self.rng, WRITE_BYTES)
            self.send("a", self.window_write_tlp("a", WIN_OFFSET + offset, data), bar=2)
            writes.append((offset, data))
        ok = await self.env.engine.wait_until(self.env.ctl["a"].rx_idle_now, 5000)
        assert ok, "RX A never went idle"
        await self.cycles(40)

        # the drop, with host B forgetting the pieces it holds
        ctl_b.set_link(0)
        await self.cycles(1)
        down = ctl_b.link_down_cycle
        for pending in self.completer.reads:
            pending.dropped = True
        await self.cycles(down_cycles - 1)
        if hold_by == "ready" or down_cycles <= SLACK:
            ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
        ctl_b.set_link(1)
        probe = cocotb.start_soon(self.probe.wait_back())
        await self.env.engine.wait_until(lambda: self.cycle >= down + max(SLACK, down_cycles), None)
        self.let_go()
        self.completer.reads.clear()

        # every old read ends with its data so far and one Completer Abort
        ok = await self.env.engine.wait_until(lambda: self.catcher.all_done(old_tags), 4 * CONTAINMENT)
        open_reads = [tag for tag in old_tags if not self.catcher.done(tag)]
        assert ok, f"reads {open_reads} never ended after the drop"
        for tag in old_tags:
            self.check_cut_read(tag, blocks[tag], down)

        # side B out of its down state
        back, _ = await probe

        # nothing of the old link reached host B after the drop
        late = []
        for item in tx_b[first_tx:]:
            if item.start_cycle <= down or item.link_down or item.nullified or item.tlp is None:
                continue
            tlp = Tlp.from_words(item.words)
            if tlp.kind in (Kind.MRD, Kind.MWR):
                late.append(f"{tlp} in cycle {item.start_cycle} ({item.start_cycle - down} after the drop)")
        assert not late, f"{len(late)} requests of host A from before the drop reached host B after it: {late[0]}"

        # old writes sent before the drop, in order, and no other
        sent = [Tlp.from_words(item.words) for item in tx_b[first_tx:]
                if not item.link_down and not item.nullified and item.tlp is not None
                and Tlp.from_words(item.words).kind == Kind.MWR]
        landed = [tlp.addr - translated for tlp in sent]
        assert landed == [offset for offset, _ in writes[:len(landed)]], \
            f"old writes reached host B out of order or twice: {[hex(offset) for offset in landed]}"
        if hold_by == "ready":
            assert not landed, f"{len(landed)} writes that waited for TX ready landed"
        expected = bytearray(before)
        for offset, data in writes[:len(landed)]:
            expected[offset - write_base:offset - write_base + WRITE_BYTES] = data
        seen = bytes(self.memory[write_base:write_base + ROUND_SPAN])
        assert seen == bytes(expected), "host B's memory differs from the writes that left before the drop"
        self.log.info("%s: side B out of its down state %d cycles after the drop, %d of %d writes left before it",
                      name, back - down, len(landed), count)

        # new traffic is performed in full
        self.completer.hold = False
        new_base = NEW_WRITE_BASE + (number % 4) * ROUND_SPAN
        new_writes = []
        for index in range(8):
            offset = new_base + index * WRITE_BYTES
            data = random_bytes(self.rng, WRITE_BYTES)
            self.send("a", self.window_write_tlp("a", WIN_OFFSET + offset, data), bar=2)
            new_writes.append((offset, data))
        new_tags = self.new_tags(self.reads_per_round)
        for tag in new_tags:
            self.read_block(tag)
        await self.wait_done(new_tags, timeout=20000)
        self.check_data(new_tags)
        await self.env.quiesce(timeout=20000)
        for offset, data in new_writes:
            assert bytes(self.memory[offset:offset + WRITE_BYTES]) == data, \
                f"the write at {offset:#x} after the return did not land whole"
        self.completer.hold = True
        self.completer.reads.clear()

    def check_cut_read(self, tag, block, down):
        cpls = self.catcher.got[tag]
        statuses = [tlp.status for tlp, _ in cpls]
        assert statuses and statuses[-1] == CPL_CA and statuses.count(CPL_CA) == 1 and \
            all(status == CPL_SC for status in statuses[:-1]), \
            f"read tag {tag} ended with statuses {statuses}, data then one Completer Abort expected"
        ended = cpls[-1][1] - down
        assert ended <= CONTAINMENT, f"read tag {tag} ended {ended} cycles after the drop"
        data, _ = self.catcher.data(tag)
        want = bytes(self.memory[block:block + len(data)])
        assert data == want, f"read tag {tag} returned wrong data before its Completer Abort"
        abort = cpls[-1][0]
        assert abort.byte_count == (READ_BYTES - len(data)) & 0xFFF, \
            f"read tag {tag}: Completer Abort with byte count {abort.byte_count} after {len(data)} bytes"


@case("test_completer_bounce_reads_writes", timeout_us=60000)
class CompleterBounceReadsWrites(CompleterBounceBase):
    """Link B drops for one or four cycles with host A's reads queued at egress B or held at host
    B with none, half or all but the last piece answered, and host A's writes waiting behind TX
    ready or posted credit."""

    plan = [("none", "ready", 1), ("half", "ready", 1), ("all but the last", "ready", 4), ("queued", "ready", 1),
            ("none", "credit", 4), ("half", "credit", 1), ("all but the last", "credit", 1)]
