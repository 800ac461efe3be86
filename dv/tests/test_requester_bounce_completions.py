"""Completions of host A's long reads that are queued inside the bridge when link A drops."""

import cocotb

from env.controller import Policy
from env.tlp_stream import FC_CPL
from model import Tlp, mem_read
from model.regs import REG_STATUS
from bench import FAR, HOST_ID, case
from responders import CompletionCatcher
from test_reads import ReadBase

READ_BYTES = 4096
PIECE_BYTES = 512
SHORT_READ = 256
STATUS_FAR_UP = 1 << 1
STATUS_FAR_DOWN = 1 << 3
# TX may still start a TLP this many cycles after link_up falls
SLACK = 3
OLD_FIRST_TAG = 600
NEW_READ_BASE = 0x8_0000
POLL_TAGS = range(960, 1024)
LOCAL_SPAN = 0x4000


def is_completion(item):
    return not item.dropped and Tlp.from_words(item.words).is_cpl


class DownStateProbe:
    """Raw STATUS reads on the live side, one every other cycle, to see when the far side left its
    down state. The reads queue behind whatever the live controller is still sending."""

    def __init__(self, test, side):
        self.test = test
        self.side = side
        self.live = FAR[side]
        self.catcher = CompletionCatcher(test, self.live, POLL_TAGS)
        self.next = 0

    def detach(self):
        self.catcher.detach()

    async def wait_back(self, timeout=2000, every=2):
        """Cycle in which the first read that found the side back entered the bridge, and the
        cycle of the last read before it that found it down."""
        test = self.test
        polls = []
        last_down = None
        start = test.cycle
        while test.cycle - start < timeout:
            tag = POLL_TAGS[self.next % len(POLL_TAGS)]
            self.next += 1
            self.catcher.got[tag] = []
            tlp = mem_read(test.bar(self.live, 0) + REG_STATUS, 4, HOST_ID, tag)
            polls.append((test.send(self.live, tlp, bar=0), tag))
            await test.cycles(every)
            while polls and self.catcher.got[polls[0][1]]:
                item, tag = polls.pop(0)
                value = int.from_bytes(bytes(self.catcher.got[tag][0][0].data[:4]), "little")
                if value & (STATUS_FAR_UP | STATUS_FAR_DOWN) == STATUS_FAR_UP:
                    await test.env.engine.wait_until(lambda: all(self.catcher.got[t] for _, t in polls), 500)
                    test.model.side_back(self.side, cycle=test.cycle)
                    return item.end_cycle, last_down
                last_down = item.end_cycle
        raise AssertionError(f"side {self.side} stayed in its down state (STATUS of {self.live} polled "
                             f"{self.next} times)")


class RequesterBounceBase(ReadBase):
    """Host A reads 4 KiB blocks of host B's memory through a window, host B answers them, and
    side A is slowed so the completions pile up inside the bridge. Link A then drops for a moment
    while they wait.

    A round gives A's Max_Payload_Size code, the point of the drop, the cycles down, the cycles of
    TX ready low after the return and, optionally, the byte at which each read starts in its 4 KiB
    block. The point is the share of host B's completions that have
    entered the bridge, or ("release", k): all have entered, and side A is let go k cycles before
    the drop, so the egress is busy sending when the link falls. A drop shorter than four cycles is
    always followed by ready low until the fourth cycle, because a TLP that starts before then
    belongs to the old link and the controller discards it.

    No completion of an old read may reach host A after the drop, new reads after the return get
    their data, also on the tags of old reads, and at the end the tag table takes as many reads at
    once as it holds."""

    host_options = {"a": {"max_payload": 2, "max_read_req": 5}, "b": {"max_payload": 2, "max_read_req": 2}}
    hold_by = "ready"
    completer_options = {}
    local_reads = 0
    plan = []

    async def scenario(self):
        ctl_a = self.env.ctl["a"]
        if self.hold_by == "credit":
            # finite completion credits before the first completion toward A
            ctl_a.set_tx_credits(init={"cplh": 4, "cpld": 64}, inf={"cplh": False, "cpld": False})
        n_tag = self.env.params.n_tag
        await self.setup_reads(tags=n_tag, **self.completer_options)
        self.probe = DownStateProbe(self, "a")
        if self.local_reads:
            await self.env.hosts["a"].sync_write(0, bytes(self.rng.getrandbits(8) for _ in range(LOCAL_SPAN)))
            await self.quiet()
        self.reads_per_round = min(4, n_tag * PIECE_BYTES // READ_BYTES)
        self.next_old_tag = OLD_FIRST_TAG
        self.next_block = 0
        failures = []
        for number, (mps, point, down_cycles, after, *start) in enumerate(self.plan):
            start = start[0] if start else 0
            if isinstance(point, tuple):
                where = f"{point[1]} cycles after side A was let go"
            elif point:
                where = f"once {point:.0%} of host B's completions entered"
            else:
                where = "once the first of host B's completions entered"
            name = (f"round {number}: MPS {128 << mps}, reads from byte {start:#x} of their blocks, drop {where}, "
                    f"{down_cycles} cycles down, ready low {after} cycles after the return, side A held by "
                    f"{self.hold_by}")
            try:
                await self.round(mps, point, down_cycles, after, start, name)
            except AssertionError as error:
                failures.append(f"{name}: {error}")
                self.log.error("%s: %s", name, error)
                await self.recover()
            if self.model.errors:
                failures.append(f"{name}: model: {self.model.errors[0]}")
                break
        if not self.model.errors:
            try:
                await self.full_table()
            except AssertionError as error:
                failures.append(f"full tag table after the rounds: {error}")
        assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"
        await self.quiet(timeout=60000)
        self.probe.detach()
        self.finish()
        self.check_credits()

    def set_mps(self, code):
        self.env.hosts["a"].function.pcie_cap.max_payload_size = code
        self.env.ctl["a"].cfg_dirty = True

    def hold(self):
        ctl_a = self.env.ctl["a"]
        if self.hold_by == "ready":
            ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
        else:
            ctl_a.starve(FC_CPL, True)

    def let_go(self):
        ctl_a = self.env.ctl["a"]
        ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
        ctl_a.starve(FC_CPL, False)

    async def recover(self):
        self.let_go()
        if not self.env.ctl["a"].link_target:
            self.env.ctl["a"].set_link(1)
        await self.env.quiesce(timeout=40000, credits=False)
        self.completer.reads.clear()

    def long_reads(self, start=0, reuse=()):
        tags = []
        for index in range(self.reads_per_round):
            if index < len(reuse):
                tag = reuse[index]
            else:
                tag = self.next_old_tag
                self.next_old_tag += 1
            self.catcher.tags.add(tag)
            self.catcher.got[tag] = []
            self.issue(self.next_block * READ_BYTES + start, READ_BYTES - start, tag)
            self.next_block = (self.next_block + 1) % (NEW_READ_BASE // READ_BYTES)
            tags.append(tag)
        return tags

    async def round(self, mps, point, down_cycles, after, start, name):
        ctl_a = self.env.ctl["a"]
        self.set_mps(mps)
        await self.cycles(8)

        # long reads while side A is held
        rx_b = self.scoreboard.rx_items["b"]
        first_rx = len(rx_b)
        self.hold()
        old_tags = self.long_reads(start)
        for index in range(self.local_reads):
            tag = self.next_old_tag
            self.next_old_tag += 1
            self.catcher.tags.add(tag)
            self.catcher.got[tag] = []
            offset = index * READ_BYTES % LOCAL_SPAN
            self.send("a", mem_read(self.bar("a", 4) + offset, READ_BYTES, HOST_ID, tag), bar=4)
            old_tags.append(tag)

        def entered():
            return sum(1 for item in rx_b[first_rx:] if is_completion(item))

        ctl_b = self.env.ctl["b"]

        def all_in():
            return self.completer.reads and all(pending.finished for pending in self.completer.reads) and \
                ctl_b.rx_idle_now()

        if isinstance(point, tuple):
            ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) * PIECE_BYTES >=
                                                  self.reads_per_round * READ_BYTES and all_in(), 20000)
            assert ok, f"host B's completions never all entered the bridge ({entered()} did)"
            await self.cycles(60)
            self.let_go()
            if point[1] > 1:
                await self.cycles(point[1] - 1)
        else:
            chunk = 64 if self.completer.mode == "rcb" else PIECE_BYTES
            total = self.reads_per_round * READ_BYTES // chunk
            need = max(1, int(total * point))
            ok = await self.env.engine.wait_until(lambda: entered() >= need, 20000)
            assert ok, f"only {entered()} of host B's {total} completions entered the bridge"

        # the drop
        tx_a = self.scoreboard.tx_items["a"]
        first_tx = len(tx_a)
        ctl_a.set_link(0)
        await self.cycles(1)
        down = ctl_a.link_down_cycle
        await self.cycles(down_cycles - 1)
        if self.hold_by == "ready" and not isinstance(point, tuple) or down_cycles <= SLACK or after:
            ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
        ctl_a.set_link(1)
        probe = cocotb.start_soon(self.probe.wait_back())
        await self.env.engine.wait_until(lambda: self.cycle >= down + max(SLACK, down_cycles + after), None)
        self.let_go()
        self.log.info("%s: link A down in cycle %d, %d completions of host B in", name, down, entered())

        # side A out of its down state
        back, last_down = await probe
        self.log.info("%s: the first STATUS read that found side A back entered %d cycles after the drop, the "
                      "last that found it down %s", name, back - down, None if last_down is None else last_down - down)

        # host B finishes the old reads, which are never answered toward A
        ok = await self.env.engine.wait_until(lambda: all(pending.finished for pending in self.completer.reads),
                                              20000)
        assert ok, "host B never answered every piece of the old reads"
        await self.cycles(300)
        leaked = {tag: [(tlp.byte_count, cycle - down) for tlp, cycle in self.catcher.got[tag] if cycle >= down]
                  for tag in old_tags}
        leaked = {tag: seen for tag, seen in leaked.items() if seen}
        dropped = [item for item in tx_a[first_tx:] if item.link_down]
        if dropped:
            self.log.info("%s: TX A took %d TLPs while link A was down, the last ending %d cycles after the drop",
                          name, len(dropped), dropped[-1].end_cycle - down)
        assert not leaked, (f"completions of reads sent before the drop reached host A after it "
                            f"(tag: byte count, cycles after the drop): {leaked}")
        self.completer.reads.clear()

        # new reads are answered in full, half of them on the tags of old ones
        new_tags = self.long_reads(start, reuse=old_tags[:self.reads_per_round // 2])
        await self.wait_done(new_tags, timeout=20000)
        self.check_data(new_tags)
        self.completer.reads.clear()

    async def full_table(self):
        """Every tag of the table is free again: as many one-piece reads as it holds reach host B
        before it answers any."""
        n_tag = self.env.params.n_tag
        self.completer.hold = True
        first = len(self.completer.reads)
        for index, tag in enumerate(self.tags):
            self.issue(NEW_READ_BASE + index * SHORT_READ, SHORT_READ, tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) - first >= n_tag, 20000)
        reached = len(self.completer.reads) - first
        self.completer.hold = False
        assert ok, f"only {reached} of {n_tag} new reads reached host B, so the bridge lost tags"
        await self.wait_done(self.tags, timeout=40000)
        self.check_data(self.tags)
        self.completer.reads.clear()


@case("test_requester_bounce_completions", timeout_us=60000)
class RequesterBounceCompletions(RequesterBounceBase):
    """TX ready of side A held low while host B answers four 4 KiB reads of host A in 512-byte
    completions, and link A drops for one or four cycles once the first, half or all of them
    have entered the bridge, or 1 to 12 cycles after ready was let go again, at
    Max_Payload_Size 512, 256 and 128 on side A. Three rounds start their reads 64 or 192 bytes
    into the block, so the first piece of each read is short."""

    plan = [(2, 0.0, 1, 0), (2, 0.5, 1, 0), (2, 1.0, 1, 0), (2, 1.0, 4, 0), (2, 1.0, 1, 40), (1, 0.5, 1, 0),
            (1, 1.0, 1, 0), (0, 1.0, 1, 0), (0, 0.5, 4, 0),
            (2, ("release", 1), 1, 0), (2, ("release", 2), 1, 0), (2, ("release", 4), 1, 0),
            (2, ("release", 6), 1, 0), (2, ("release", 8), 1, 0), (2, ("release", 12), 1, 0),
            (1, ("release", 3), 1, 0), (1, ("release", 6), 1, 0), (0, ("release", 2), 1, 0),
            (0, ("release", 5), 1, 0), (1, 1.0, 1, 0, 0x40), (2, ("release", 3), 1, 0, 0xC0), (0, 1.0, 1, 40, 0x40)]


@case("test_requester_bounce_completions_credit", timeout_us=60000)
class RequesterBounceCompletionsCredit(RequesterBounceBase):
    """The same with side A's completion credits withheld instead of TX ready. Four headers and
    1 KiB of completion credit are offered after every link up, so the egress toward A can send
    again at once when the link returns."""

    hold_by = "credit"
    plan = [(2, 0.0, 1, 0), (2, 0.5, 1, 0), (2, 1.0, 1, 0), (2, 1.0, 4, 40), (1, 1.0, 1, 0), (0, 1.0, 1, 0),
            (2, ("release", 2), 1, 0), (2, ("release", 6), 1, 0), (1, ("release", 4), 1, 0)]


@case("test_requester_bounce_completions_streamed", timeout_us=60000)
class RequesterBounceCompletionsStreamed(RequesterBounceBase):
    """Host B answers the pieces of all four reads in turn with 64-byte completions, so the
    completions still stream into the bridge while link A drops at a quarter, half and three
    quarters of them and the bridge holds long completions toward the held side A."""

    completer_options = {"mode": "rcb", "interleave": True}
    plan = [(2, 0.25, 1, 0), (2, 0.5, 1, 0), (2, 0.75, 1, 0), (2, 0.9, 1, 0), (1, 0.5, 1, 0), (2, 0.6, 4, 0),
            (2, 0.4, 1, 40)]


@case("test_requester_bounce_completions_local", timeout_us=60000)
class RequesterBounceCompletionsLocal(RequesterBounceBase):
    """TX ready of side A held low with four 4 KiB reads of host A through the window and four
    of the synchronization memory waiting toward it, so the egress holds completions of the
    local completer as well as of host B when link A drops."""

    local_reads = 4
    plan = [(2, 1.0, 1, 0), (1, 1.0, 1, 0), (0, 1.0, 1, 0), (2, 0.5, 1, 0), (2, ("release", 2), 1, 0),
            (2, ("release", 6), 1, 0), (1, ("release", 4), 1, 0), (2, 1.0, 4, 40)]
