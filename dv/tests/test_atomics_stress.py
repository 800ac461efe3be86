"""Atomics under load: random mixes on hot lines, parked requests, full tables and containment."""

from env.controller import Policy
from model import Kind
from model.tlp import CPL_CA
from bench import SIDES, case, random_bytes
from test_atomics import DIRECT, FABRIC, LINE, OFFSET_OF, OPERATIONS, AtomicBase, operands

CONTAINMENT = 400
HOT_LINES = 4


def amount(value):
    return value.to_bytes(8, "little")


def table_reads(test, tags):
    """Reads of two pieces in the 16 KiB from 0x8000 of the direct window, which take `tags` tags
    with half as many requests open."""
    size = 2 * test.read_piece("b")
    return [test.read(DIRECT, 0x8000 + size * (index % 16), size) for index in range(tags // 2)]


@case("test_atomic_random_mix", timeout_us=60000)
class AtomicRandomMix(AtomicBase):
    """Random atomics of every kind, native and emulated, and reads on four hot lines from host A,
    with unrelated reads from both hosts and TX backpressure on both sides. Atomics of one line
    return the values of their arrival order, and the far memory ends as the model predicts."""

    host_options = {"a": {"max_payload": 1, "atomic_req": True}, "b": {"atomic_req": True}}

    async def scenario(self):
        await self.setup("a")
        await self.setup("b")
        for side in SIDES:
            self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.25, 3)
            self.env.ctl[side].rx_idle = Policy(self.rng, 0.1, 2)
        for batch in range(6):
            tags = {side: [] for side in SIDES}
            checks = []
            for index in range(40):
                roll = self.rng.random()
                if roll < 0.55:
                    kind, size = self.rng.choice(OPERATIONS)
                    line = LINE * self.rng.randrange(HOT_LINES)
                    offset = line + size * self.rng.randrange(LINE // size)
                    place = self.rng.choice((DIRECT, FABRIC))
                    shadow = self.shadow_of("a", place)
                    payload = operands(self.rng, kind, size, shadow[offset:offset + size])
                    expected = self.expect("a", place, offset, kind, payload)
                    tag = self.issue(place, offset, kind, payload)
                    checks.append((tag, expected, f"{kind.name}-{8 * size} at {offset:#x}"))
                    tags["a"].append(tag)
                elif roll < 0.7:
                    line = LINE * self.rng.randrange(HOT_LINES)
                    # never 4, 8 or 16 bytes at an operand address, which would look like an emulated read
                    tags["a"].append(self.read(DIRECT, line, self.rng.choice((12, 64, 128))))
                else:
                    side = self.rng.choice(SIDES)
                    offset = 0x1000 * self.rng.randrange(1, 16) + self.rng.randrange(0x1000 - 256)
                    tags[side].append(self.read(DIRECT, offset, self.rng.randrange(1, 257), side=side))
                if self.rng.random() < 0.3:
                    await self.cycles(self.rng.randrange(1, 8))
            for side in SIDES:
                await self.wait(tags[side], side=side, timeout=40000)
            for tag, expected, what in checks:
                self.check_old(tag, expected, what=what)
            await self.quiet(timeout=60000)
            self.check_far_memory("a")
        self.finish()


@case("test_parked_atomics_pass_unrelated_reads", timeout_us=30000)
class ParkedAtomicsPassUnrelatedReads(AtomicBase):
    """A native FetchAdd held at host B locks its line and twelve atomics and reads of the line
    park behind it. Reads of other lines from host A, and reads of host B, complete meanwhile.
    After the release the parked atomics return the values of their arrival order."""

    async def scenario(self):
        await self.setup("a", hold_atomics=True)
        await self.setup("b")
        far_host = self.far_hosts["a"]
        offset = 0x600
        first = self.issue(DIRECT, offset, Kind.FETCHADD, amount(1))
        ok = await self.env.engine.wait_until(lambda: far_host.held_atomics(), 3000)
        assert ok, "the first FetchAdd never reached host B"
        plan = [(first, DIRECT, amount(1))]
        parked_reads = []
        for index in range(12):
            if index % 4 == 3:
                parked_reads.append(self.read(DIRECT, offset, 12))
            else:
                place = (DIRECT, FABRIC)[index % 2]
                payload = amount(index + 2)
                plan.append((self.issue(place, offset, Kind.FETCHADD, payload), place, payload))
        unrelated = [self.read(DIRECT, 0x2000 + 0x100 * index, 64) for index in range(16)]
        unrelated_b = [self.read(DIRECT, 0x2000 + 0x100 * index, 64, side="b") for index in range(16)]
        await self.wait(unrelated, timeout=5000)
        await self.wait(unrelated_b, side="b", timeout=5000)
        assert len(far_host.atomics) == 1, "a parked atomic left while its line was locked"
        waiting = [tag for tag in parked_reads + [tag for tag, _, _ in plan] if self.catchers["a"].got[tag]]
        assert not waiting, f"parked requests completed while the line was locked: tags {waiting}"

        far_host.hold_atomics = False
        await far_host.release_atomics()
        await self.wait([tag for tag, _, _ in plan] + parked_reads)
        for tag, place, payload in plan:
            self.check_old(tag, self.expect("a", place, offset, Kind.FETCHADD, payload))
        await self.quiet()
        self.check_far_memory("a")
        self.finish()


@case("test_posted_flow_with_full_lock_table", timeout_us=60000)
class PostedFlowWithFullLockTable(AtomicBase):
    """Back-to-back 512-byte writes from host A are accepted at the same rate with the lock table
    and the side queue full of held atomics as with the bridge empty, and at least 95% of the
    offered beats."""

    host_options = {"a": {"max_payload": 2}, "b": {"atomic_req": True, "max_payload": 2}}
    writes = 300

    async def scenario(self):
        entries = await self.lock_entries()
        await self.setup(hold_atomics=True, tags=list(range(32, 32 + entries + 48)))
        far_host = self.far_hosts["a"]
        ctl_b = self.env.ctl["b"]
        ctl_b.set_tx_credits(init={"ph": 100, "pd": 1600})
        ctl_b.tx_release_delay = 2
        baseline = await self.stream("empty")

        held = [self.issue(DIRECT, LINE * index, Kind.FETCHADD, amount(1)) for index in range(entries)]
        ok = await self.env.engine.wait_until(lambda: len(far_host.atomics) >= entries, 5000)
        assert ok, f"{len(far_host.atomics)} of {entries} atomics took lock entries"
        parked = [self.issue(FABRIC, LINE * (index % entries) + 8, Kind.FETCHADD, amount(2)) for index in range(40)]
        await self.cycles(300)
        loaded = await self.stream("full")
        assert loaded >= 0.95, f"{loaded:.1%} of offered beats accepted with the lock table full"
        assert loaded >= baseline - 0.01, f"{loaded:.1%} accepted with the lock table full, {baseline:.1%} empty"

        far_host.hold_atomics = False
        await far_host.release_atomics()
        await self.wait(held + parked, timeout=40000)
        for index, tag in enumerate(held):
            self.check_old(tag, self.expect("a", DIRECT, LINE * index, Kind.FETCHADD, amount(1)))
        for index, tag in enumerate(parked):
            offset = LINE * (index % entries) + 8
            self.check_old(tag, self.expect("a", FABRIC, offset, Kind.FETCHADD, amount(2)))
        await self.quiet(timeout=60000)
        self.check_far_memory()
        self.finish()

    async def stream(self, what):
        """Fraction of RX beats used by a stream of writes offered back to back."""
        ctl_a = self.env.ctl["a"]
        shadow = self.shadow_of("a", DIRECT)
        items = []
        for index in range(self.writes):
            where = 0x8000 + 0x200 * (index % 64)
            data = random_bytes(self.rng, 512)
            items.append(self.send("a", self.window_write_tlp("a", OFFSET_OF[DIRECT] + where, data), bar=2))
            shadow[where:where + 512] = data
        await self.sent(*items)
        # two TLPs may share a beat, so the offered beats are the dwords over 16
        beats = sum(len(item.words) for item in items) / 16
        span = items[-1].end_cycle - items[0].start_cycle + 1
        ratio = min(1.0, beats / span)
        self.log.info("%s: %d writes in %d cycles, %.0f beats, %.1f%% accepted", what, len(items), span, beats,
                      100 * ratio)
        await self.cycles(200)
        assert ctl_a.rx_idle_now()
        return ratio


@case("test_atomic_containment_full_tables", timeout_us=60000)
class AtomicContainmentFullTables(AtomicBase):
    """Link B drops with every tag in use (held atomics on every lock entry and held reads of two
    pieces), a full side queue and more requests queued. Every request of host A completes with
    Completer Abort within 400 cycles."""

    async def scenario(self):
        n_tag = self.env.params.n_tag
        entries = min(await self.lock_entries(), n_tag)
        queued = 16
        total = n_tag + 32 + queued
        await self.setup(hold=True, hold_atomics=True, tags=list(range(32, 32 + total + 8)))
        far_host = self.far_hosts["a"]
        atomics = [self.issue(DIRECT, LINE * index, Kind.FETCHADD, amount(1)) for index in range(entries)]
        reads = table_reads(self, n_tag - entries)
        ok = await self.env.engine.wait_until(
            lambda: len(far_host.atomics) >= entries and len(far_host.reads) >= n_tag - entries, 60000)
        assert ok, (f"{len(far_host.atomics)} atomics and {len(far_host.reads)} reads reached host B, "
                    f"{entries} and {n_tag - entries} expected")
        parked = [self.issue((DIRECT, FABRIC)[index % 2], LINE * (index % entries) + 16, Kind.FETCHADD, amount(3))
                  for index in range(32)]
        behind = [self.read(DIRECT, 0xC000 + 0x40 * index, 64) for index in range(queued)]
        await self.cycles(400)
        leaked = len(far_host.atomics) - entries + len(far_host.reads) - (n_tag - entries)
        assert leaked == 0, f"{leaked} parked or queued requests left while every lock entry and tag was held"

        self.env.ctl["b"].set_link(0)
        down = self.cycle
        tags = atomics + reads + parked + behind
        catcher = self.catchers["a"]
        ok = await self.env.engine.wait_until(lambda: catcher.all_done(tags), 20 * CONTAINMENT)
        late = [tag for tag in tags if not catcher.done(tag)]
        assert ok and not late, f"{len(late)} requests never ended after the link drop"
        ends = sorted(catcher.got[tag][-1][1] - down for tag in tags)
        self.log.info("CONTAINMENT %d tags, %d lock entries, %d parked, %d queued: first abort %d, last abort %d "
                      "cycles after the link drop", n_tag, entries, len(parked), queued, ends[0], ends[-1])
        assert ends[-1] <= CONTAINMENT, \
            f"last abort {ends[-1]} cycles after the link drop, {sum(end <= CONTAINMENT for end in ends)} " \
            f"of {len(ends)} within {CONTAINMENT}"
        statuses = {catcher.status(tag) for tag in tags}
        assert statuses == {CPL_CA}, f"statuses after the link drop: {statuses}"
        far_host.reads.clear()
        far_host.atomics.clear()
        for index in range(entries):
            self.expect("a", DIRECT, LINE * index, Kind.FETCHADD, amount(1))
        await self.env.quiesce(timeout=50000, credits=False)
        self.env.ctl["b"].set_link(1)
        far_host.hold = far_host.hold_atomics = False
        await self.cycles(300)
        again = self.issue(DIRECT, 0, Kind.FETCHADD, amount(5))
        await self.wait([again])
        self.check_old(again, self.expect("a", DIRECT, 0, Kind.FETCHADD, amount(5)))
        await self.quiet(credits=False, timeout=60000)
        self.check_far_memory()
        self.finish()


@case("test_atomic_containment_pending_writes", timeout_us=60000)
class AtomicContainmentPendingWrites(AtomicBase):
    """Every lock entry takes an emulated FetchAdd and every other tag a piece of a held read, with 32
    more atomics and 16 reads behind them. The FetchAdds' read data then arrives while egress B takes
    nothing, so their writes wait there, and link B drops. Every request of host A ends within 400 cycles, the FetchAdds with their old
    value or Completer Abort, and none of their writes reaches host B."""

    backlog = False

    async def scenario(self):
        n_tag = self.env.params.n_tag
        entries = min(await self.lock_entries(), n_tag)
        queued = 16
        total = n_tag + 32 + queued
        await self.setup(hold=True, tags=list(range(32, 32 + total + 8)))
        if self.backlog:
            await self.setup("b")
        far_host = self.far_hosts["a"]
        ctl_a, ctl_b = self.env.ctl["a"], self.env.ctl["b"]
        atomics = [self.issue(FABRIC, LINE * index, Kind.FETCHADD, amount(1)) for index in range(entries)]
        reads = table_reads(self, n_tag - entries)
        ok = await self.env.engine.wait_until(lambda: len(far_host.reads) >= n_tag, 60000)
        assert ok, f"{len(far_host.reads)} reads reached host B, {n_tag} expected"
        parked = [self.issue(FABRIC, LINE * (index % entries) + 16, Kind.FETCHADD, amount(3)) for index in range(32)]
        behind = [self.read(DIRECT, 0xC000 + 0x40 * index, 64) for index in range(queued)]
        await self.cycles(400)

        # the FetchAdds' read data comes in while egress B takes nothing
        ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
        await far_host.release(predicate=lambda pending: pending.tlp.len_dw == 2)
        backlog = []
        if self.backlog:
            ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
            for index in range(48):
                where = 0x8000 + 0x200 * index
                data = random_bytes(self.rng, 512)
                item = self.send("b", self.window_write_tlp("b", OFFSET_OF[DIRECT] + where, data), bar=2)
                backlog.append((item, where, data))
        await self.cycles(300)
        assert not far_host.writes, f"{len(far_host.writes)} writes reached host B under full backpressure"

        ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
        ctl_b.set_link(0)
        down = self.cycle
        # writes still waiting for posted credit at controller B are dropped with its link
        for item, where, data in backlog:
            if item.end_cycle is not None and not (item.dropped or item.truncated):
                self.shadow_of("b", DIRECT)[where:where + 512] = data
        tags = atomics + reads + parked + behind
        catcher = self.catchers["a"]
        ok = await self.env.engine.wait_until(lambda: catcher.all_done(tags), 20 * CONTAINMENT)
        late = [tag for tag in tags if not catcher.done(tag)]
        assert ok and not late, f"{len(late)} requests never ended after the link drop"
        ends = sorted(catcher.got[tag][-1][1] - down for tag in tags)
        answered = sum(catcher.status(tag) != CPL_CA for tag in atomics)
        last = {name: max(catcher.got[tag][-1][1] - down for tag in group)
                for name, group in (("FetchAdds", atomics), ("reads", reads), ("parked", parked), ("queued", behind))}
        self.log.info("CONTAINMENT %d tags, %d FetchAdds with data, %d answered with their old value: first end %d, "
                      "last end %d cycles after the link drop, last by group %s", n_tag, entries, answered, ends[0],
                      ends[-1], last)
        assert ends[-1] <= CONTAINMENT, \
            f"last end {ends[-1]} cycles after the link drop, {sum(end <= CONTAINMENT for end in ends)} " \
            f"of {len(ends)} within {CONTAINMENT}"
        # the writes were never taken, so host B keeps its values
        shadow = self.shadow_of("a", FABRIC)
        for index, tag in enumerate(atomics):
            if catcher.status(tag) != CPL_CA:
                self.check_old(tag, bytes(shadow[LINE * index:LINE * index + 8]), what="FetchAdd after the drop")
        others = {catcher.status(tag) for tag in reads + parked + behind}
        assert others == {CPL_CA}, f"statuses of the other requests after the link drop: {others}"
        assert not far_host.writes, "a FetchAdd's write reached host B after the link drop"

        far_host.reads.clear()
        ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.env.quiesce(timeout=50000, credits=False)
        ctl_b.set_link(1)
        far_host.hold = False
        await self.cycles(300)
        again = self.issue(FABRIC, 0, Kind.FETCHADD, amount(5))
        await self.wait([again])
        self.check_old(again, self.expect("a", FABRIC, 0, Kind.FETCHADD, amount(5)))
        await self.quiet(credits=False, timeout=60000)
        self.check_far_memory()
        if self.backlog:
            self.check_far_memory("b")
        self.finish()


@case("test_atomic_containment_pending_writes_backlog", timeout_us=60000)
class AtomicContainmentPendingWritesBacklog(AtomicContainmentPendingWrites):
    """The same drop with a backlog of 48 posted writes of host B at egress A, held there by TX
    backpressure until the drop, so that the Completer Aborts must pass them."""

    backlog = True
