"""Far drops at full tag and lock tables, with requests parked or waiting for a tag."""

from model import Kind, mem_read, mem_write
from model.tlp import CPL_CA, CPL_SC
from bench import HOST_ID, case, random_bytes
from test_atomic_ages import wait_side_back
from test_atomics import DIRECT, FABRIC, LINE, AtomicBase, operands
from test_linkdown import CONTAINMENT, amount
from test_long_tlps import set_mps

SYNC_BYTES = 4096
FMT_TYPE_CPLD = 0x4A
SIDE_QUEUE = 32
NP_HEADERS = 64


def completion_tag(words):
    """Tag of a completion from its first three dwords, with the 10-bit tag bits T9 and T8."""
    return (words[0] >> 23 & 1) << 9 | (words[0] >> 19 & 1) << 8 | words[2] >> 8 & 0xFF


class DropTablesBase(AtomicBase):
    host_options = {"a": {}, "b": {}}

    async def prepare(self):
        # the local completion of a 4 KiB read leaves whole
        set_mps(self, "a", 5)
        self.entries = await self.lock_entries()
        n_tag = self.env.params.n_tag
        await self.setup(hold=True, tags=list(range(32, 32 + n_tag + 2 * self.entries + 128)))
        for offset in range(0, SYNC_BYTES, 512):
            self.send("a", mem_write(self.bar("a", 4) + offset, random_bytes(self.rng, 512), HOST_ID), bar=4)
        await self.quiet()

    async def fill_tags(self, atomics_first=True):
        """One emulated FetchAdd on each of the first lock-entry lines and plain reads of two pieces
        away from them. With `atomics_first` the FetchAdds' reads take tags and the plain reads the
        rest of the table, otherwise the plain reads take every tag and the FetchAdds' reads wait
        for one. The reads fill the table with fewer requests open than the credit hold allows."""
        far_host = self.far_hosts["a"]
        n_tag = self.env.params.n_tag
        size = 2 * self.read_piece("b")

        def fetchadds():
            return [self.issue(FABRIC, LINE * index, Kind.FETCHADD, amount(index + 1))
                    for index in range(self.entries)]

        atomics = fetchadds() if atomics_first else []
        reads = [self.read(DIRECT, 0x4000 + size * (index % 32), size) for index in range((n_tag - len(atomics)) // 2)]
        ok = await self.env.engine.wait_until(lambda: len(far_host.reads) >= n_tag, 60000)
        assert ok, f"{len(far_host.reads)} reads reached host B, {n_tag} expected"
        if not atomics_first:
            atomics = fetchadds()
        return atomics, reads

    def same_line(self, index, lines):
        """A request of one of the first `lines` locked lines: an 8-byte read away from every
        operand, a Swap or a CAS."""
        line = LINE * (index % lines)
        kind = index % 3
        if kind == 0:
            return self.read(FABRIC, line + 0x30, 8)
        if kind == 1:
            return self.issue(FABRIC, line + 8, Kind.SWAP, random_bytes(self.rng, 8))
        compare = self.shadow_of("a", FABRIC)[line + 0x10:line + 0x14]
        return self.issue(FABRIC, line + 0x10, Kind.CAS, operands(self.rng, Kind.CAS, 4, compare))

    async def settle_rx(self, quiet=300):
        """Let controller A send what the bridge's credits take, and drop the rest. Returns the
        number dropped."""
        ctl_a = self.env.ctl["a"]
        queued, moved = len(ctl_a.rx_queue), self.cycle
        while not ctl_a.rx_idle_now() and self.cycle - moved < quiet:
            await self.cycles(10)
            if len(ctl_a.rx_queue) != queued:
                queued, moved = len(ctl_a.rx_queue), self.cycle
        left = len(ctl_a.rx_queue)
        ctl_a.flush_rx()
        return left

    def watch_drop(self, tags):
        """Counts the cycles after link B falls in which TX A takes beats, and the count at which
        each of `tags` ended. Completion credit toward host A is infinite here."""
        ctl_a, ctl_b = self.env.ctl["a"], self.env.ctl["b"]
        catcher = self.catchers["a"]
        state = {"counted": 0, "ends": {}, "since": self.cycle}

        def hook(cycle):
            if ctl_b.link_down_cycle is None or ctl_b.link_down_cycle < state["since"] or \
                    cycle <= ctl_b.link_down_cycle:
                return
            if ctl_a.tx_ready.last:
                state["counted"] += 1
            for tag in tags:
                if tag not in state["ends"] and catcher.got[tag]:
                    state["ends"][tag] = state["counted"] - (cycle - catcher.got[tag][-1][1])

        self.env.engine.add(hook)
        state["hook"] = hook
        return state

    async def measure(self, state, groups, name):
        """Wait for every request of `groups` to end after the drop, and return its findings."""
        tags = [tag for group in groups.values() for tag in group]
        catcher = self.catchers["a"]
        await self.env.engine.wait_until(lambda: len(state["ends"]) == len(tags), 20 * CONTAINMENT)
        self.env.engine.hooks.remove(state["hook"])
        ends = state["ends"]
        last = {group: max((ends.get(tag, -1) for tag in members), default=None) for group, members in groups.items()}
        latest = max(ends.values()) if ends else None
        self.log.info("%s: %d requests, last end %s counted cycles after the drop, last by group %s", name,
                      len(tags), latest, last)
        problems = []
        missing = [tag for tag in tags if tag not in ends]
        if missing:
            problems.append(f"{name}: {len(missing)} of {len(tags)} requests never ended after the drop")
        wrong = {tag: [cpl.status for cpl, _ in catcher.got[tag]] for tag in tags if tag in ends and
                 [cpl.status for cpl, _ in catcher.got[tag]] != [CPL_CA]}
        if wrong:
            problems.append(f"{name}: requests ended other than with one Completer Abort, {list(wrong.items())[:4]}")
        if latest is not None and latest > CONTAINMENT:
            late = sum(1 for value in ends.values() if value > CONTAINMENT)
            problems.append(f"{name}: last end {latest} counted cycles after the drop, {late} of {len(tags)} past "
                            f"{CONTAINMENT}, last by group {last}")
        return problems, latest

    async def recover(self):
        far_host = self.far_hosts["a"]
        await self.env.quiesce(timeout=50000, credits=False)
        far_host.reads.clear()
        far_host.atomics.clear()
        ctl_b = self.env.ctl["b"]
        dropped, back = ctl_b.link_down_cycle, self.cycle
        ctl_b.set_link(1)
        await wait_side_back(self, "b")
        self.log.info("link B back %d cycles after the drop, side B seen out of its down state %d cycles after the "
                      "drop", back + 1 - dropped, self.cycle - dropped)
        # the model's findings wait for the end, so that every round is measured
        await self.env.quiesce(timeout=60000, credits=False)


@case("test_far_drop_engine_and_tag_wait", timeout_us=60000)
class FarDropEngineAndTagWait(DropTablesBase):
    """Every lock entry holds an emulated FetchAdd, half as many same-line requests park behind
    them, and plain reads fill the tag table, with as many further reads as the bridge takes
    waiting for a tag. In one round the FetchAdds' reads hold tags at host B, in the other they
    wait for a tag behind a table of plain reads. Link B drops, and every request of host A ends
    with one Completer Abort within 400 counted cycles."""

    async def scenario(self):
        await self.prepare()
        problems = []
        for atomics_first in (True, False):
            name = f"{self.env.params.n_tag} tags, FetchAdds' reads {'at host B' if atomics_first else 'waiting'}"
            atomics, reads = await self.fill_tags(atomics_first)
            parked = [self.same_line(index, self.entries) for index in range(self.entries // 2)]
            waiting = [self.read(DIRECT, 0xC000 + LINE * index, 16) for index in range(2 * NP_HEADERS)]
            left = await self.settle_rx()
            waiting = waiting[:len(waiting) - left]
            await self.cycles(200)
            self.log.info("%s: %d FetchAdds, %d reads, %d parked, %d waiting for a tag", name, len(atomics),
                          len(reads), len(parked), len(waiting))

            groups = {"FetchAdds": atomics, "reads": reads, "parked": parked, "waiting": waiting}
            state = self.watch_drop([tag for group in groups.values() for tag in group])
            self.env.ctl["b"].set_link(0)
            found, _ = await self.measure(state, groups, name)
            problems += found
            for problem in found:
                self.log.error(problem)
            await self.recover()
        self.finish()
        assert not problems, f"{len(problems)} findings, first: {problems[0]}"


@case("test_far_drop_parked_behind_local_completion", timeout_us=60000)
class FarDropParkedBehindLocalCompletion(DropTablesBase):
    """The tag table is full of emulated FetchAdds and plain reads, and 95 same-line requests of
    host A fill the side queue and wait behind it. Host A reads 4 KiB of BAR4, and link B drops in
    the cycle after the first beat of its 4 KiB completion. Every request through the window ends
    with one Completer Abort within 400 counted cycles. The same-line requests are spread over
    every locked line in one round and over four lines in the other."""

    spreads = (None, 4)

    async def scenario(self):
        await self.prepare()
        problems = []
        for spread in self.spreads:
            lines = spread or self.entries
            name = f"{self.env.params.n_tag} tags, same-line requests on {lines} lines"
            atomics, reads = await self.fill_tags()
            # the requests behind the full side queue keep their credits, and one is left for the BAR4 read
            same = [self.same_line(index, lines) for index in range(SIDE_QUEUE + NP_HEADERS - 1)]
            left = await self.settle_rx()
            same = same[:len(same) - left]
            await self.cycles(200)
            self.log.info("%s: %d FetchAdds, %d reads, %d same-line requests", name, len(atomics), len(reads),
                          len(same))

            # link B falls in the cycle after the completion's first beat is taken on TX A
            ctl_a, ctl_b = self.env.ctl["a"], self.env.ctl["b"]
            local = self.tag()
            self.catchers["a"].got[local] = []

            def trigger(cycle):
                item = ctl_a.tx_open
                if item is not None and item.start_cycle == cycle and item.words[0] >> 24 == FMT_TYPE_CPLD \
                        and completion_tag(item.words) == local:
                    ctl_b.set_link(0)
                    self.env.engine.hooks.remove(trigger)

            self.env.engine.add(trigger)
            groups = {"FetchAdds": atomics, "reads": reads, "same line": same}
            state = self.watch_drop([tag for group in groups.values() for tag in group])
            request = self.send("a", mem_read(self.bar("a", 4), SYNC_BYTES, HOST_ID, local), bar=4)
            ok = await self.env.engine.wait_until(
                lambda: ctl_b.link_down_cycle is not None and ctl_b.link_down_cycle >= state["since"], 3000)
            assert ok, (f"{name}: the 4 KiB completion never began on TX A, its read taken by the bridge in cycle "
                        f"{request.end_cycle}")
            found, _ = await self.measure(state, groups, name)
            got = self.catchers["a"].got[local]
            if [cpl.status for cpl, _ in got] != [CPL_SC] or got[0][0].len_dw != SYNC_BYTES // 4:
                found.append(f"{name}: the BAR4 read ended with {[str(cpl) for cpl, _ in got]}")
            problems += found
            for problem in found:
                self.log.error(problem)
            await self.recover()
        self.finish()
        assert not problems, f"{len(problems)} findings, first: {problems[0]}"
