"""Requests to the bridge's own BARs that a link drop orphans."""

from env.controller import Policy
from model import Kind, mem_read
from model.regs import REG_CAPS, REG_ID, REG_SPAD_OUT, REG_STATUS
from bench import FAR, case
from test_sync_mem import MASK64, RAW_ID, SyncBase

ID_VALUE = 0xED70_0100
STATUS_FAR_UP = 1 << 1
STATUS_FAR_DOWN = 1 << 3
HOT = 0x200
READ_BASE = 0x1000
FRESH_BASE = 0x3000


class OrphanBase(SyncBase):
    """Host X has register reads, BAR4 reads and FetchAdds of one BAR4 word outstanding when its
    link drops. After the return, the far host polls STATUS until side X is out of its down state,
    and host X then sends new requests at once. No old request is answered, every new one is
    answered once with its own value, and the word has grown by every old increment."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 2}}

    async def setup(self):
        await self.prepare()
        self.counter = {}
        for side in FAR:
            start = self.rng.getrandbits(63)
            self.write(side, HOT + 16 * (side == "b"), start.to_bytes(8, "little"))
            self.counter[side] = start
        for index in range(8):
            await self.reg_write("a", REG_SPAD_OUT + 4 * index, self.rng.getrandbits(32))
            await self.reg_write("b", REG_SPAD_OUT + 4 * index, self.rng.getrandbits(32))
        await self.quiet()

    def hot(self, side):
        return HOT + 16 * (side == "b")

    def raw_reg_read(self, side, offset):
        tag = self.tag(side)
        self.items[side][tag] = self.send(side, mem_read(self.bar(side, 0) + offset, 4, RAW_ID, tag), bar=0)
        return tag

    def batch(self, side, registers=12, reads=8, atomics=20, read_bytes=512):
        """The requests of the specification's example, in a random order. Returns tags by kind."""
        plan = ["reg"] * registers + ["read"] * reads + ["add"] * atomics
        self.rng.shuffle(plan)
        tags = {"reg": [], "read": [], "add": []}
        increments = 0
        for index, kind in enumerate(plan):
            if kind == "reg":
                offset = self.rng.choice((REG_ID, REG_CAPS, REG_SPAD_OUT + 4 * self.rng.randrange(8)))
                tags["reg"].append(self.raw_reg_read(side, offset))
            elif kind == "read":
                offset = READ_BASE + read_bytes * len(tags["read"])
                tags["read"].append(self.read(side, offset, read_bytes))
            else:
                value = self.rng.randrange(1, 1 << 20)
                increments += value
                tags["add"].append(self.fetchadd(side, self.hot(side), value))
        return tags, increments

    async def wait_received(self, side, timeout=4000):
        ctl = self.env.ctl[side]
        ok = await self.env.engine.wait_until(ctl.rx_idle_now, timeout)
        assert ok, f"RX {side} still busy after {timeout} cycles"

    async def bounce(self, side, cycles):
        ctl = self.env.ctl[side]
        ctl.set_link(0)
        await self.cycles(cycles)
        ctl.set_link(1)
        await self.cycles(1)

    async def wait_back(self, side, timeout=3000, every=2):
        """Poll STATUS of the far side with raw reads until side `side` is out of its down state.
        Returns the cycle in which the completion that shows it came in."""
        far = FAR[side]
        collector = self.collect[far]
        polls = []
        start = self.cycle
        while self.cycle - start < timeout:
            polls.append(self.raw_reg_read(far, REG_STATUS))
            await self.cycles(every)
            for tag in polls:
                for cpl, _ in collector.by_tag.get(tag, []):
                    value = int.from_bytes(bytes(cpl.data[:4]), "little")
                    if value & (STATUS_FAR_UP | STATUS_FAR_DOWN) == STATUS_FAR_UP:
                        self.model.side_back(side, cycle=self.cycle)
                        return self.cycle
        raise AssertionError(f"side {side} never left its down state (STATUS of {far} polled {len(polls)} times)")

    async def orphan_round(self, side, bounce, ready=0.0, hold_ready=True, reuse_tags=False):
        """One drop of link `side` with the example's requests outstanding. With `reuse_tags`, the
        new requests take the tags of the old ones."""
        ctl = self.env.ctl[side]
        collector = self.collect[side]
        if hold_ready:
            ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
        else:
            ctl.tx_backpressure = Policy(self.rng, ready, 4)
        first_old = self.next_tag[side]
        old, increments = self.batch(side)
        old_tags = old["reg"] + old["read"] + old["add"]
        await self.wait_received(side)
        await self.cycles(40)
        answered_before = {tag for tag in old_tags if collector.by_tag.get(tag)}
        down = self.cycle + 1
        await self.bounce(side, bounce)
        ctl.tx_backpressure = Policy(self.rng, 0.0, 1)

        # new requests as soon as the side is seen back
        back = await self.wait_back(side)
        self.log.info("link %s down in cycle %d for %d cycles, side seen back in cycle %d", side, down, bounce, back)
        if reuse_tags:
            self.next_tag[side] = first_old
        first_reg = self.raw_reg_read(side, REG_ID)
        first_read = self.read(side, self.hot(side), 8)
        step = self.rng.randrange(1, 1 << 20)
        first_add = self.fetchadd(side, self.hot(side), step)
        fresh = [first_reg, first_read, first_add]
        await self.wait_tags(side, fresh, timeout=3000)

        # the old requests ran once each, except those answered before the drop, which ran as seen
        done_before = sum(1 for tag in old["add"] if tag in answered_before)
        expected = (self.counter[side] + increments) & MASK64
        problems = []
        got_id = collector.data(first_reg)
        if got_id != ID_VALUE.to_bytes(4, "little"):
            problems.append(f"first register read returned {got_id.hex() if got_id else None}")
        got_value = collector.data(first_read)
        got_value = int.from_bytes(got_value, "little") if got_value else None
        if got_value != expected:
            problems.append(f"first BAR4 read returned {got_value}, expected {expected} (start {self.counter[side]} "
                            f"plus {increments} from 20 old FetchAdds, {done_before} answered before the drop)")
        old_value = collector.old_value(first_add, 8)
        if old_value != expected:
            problems.append(f"first FetchAdd returned {old_value}, expected {expected}")
        self.counter[side] = (expected + step) & MASK64

        # a second batch fits, so the old requests' room was freed
        again, more = self.batch(side)
        again_tags = again["reg"] + again["read"] + again["add"]
        await self.wait_tags(side, again_tags, timeout=6000)
        self.counter[side] = (self.counter[side] + more) & MASK64
        final = await self.value(side, self.hot(side))
        if final != self.counter[side]:
            problems.append(f"word ends at {final}, expected {self.counter[side]}")
        await self.cycles(300)
        reused = set(fresh + again_tags)
        leaked = sorted(tag for tag in old_tags
                        if tag not in answered_before and tag not in reused and collector.by_tag.get(tag))
        if leaked:
            problems.append(f"old requests answered after the drop: tags {leaked}")
        extra = [tag for tag in fresh + again_tags if len(collector.by_tag.get(tag, [])) > self.pieces(side, tag)]
        if extra:
            problems.append(f"new requests answered more than once: tags {extra}")
        self.log.info("side %s, %d-cycle drop: %d old requests answered before it", side, bounce,
                      len(answered_before))
        return [f"{bounce}-cycle drop of link {side}: {problem}" for problem in problems]

    def pieces(self, side, tag):
        """Completions a request may take: a read may be split at every 64 bytes."""
        item = self.items[side].get(tag)
        if item is None or not item.words or item.words[0] >> 30 & 1:
            return 1
        return max(1, (item.words[0] & 0x3FF) * 4 // 64)

    async def run_rounds(self, rounds):
        await self.setup()
        problems = []
        for side, bounce, options in rounds:
            found = await self.orphan_round(side, bounce, **options)
            for problem in found:
                self.log.error("%s", problem)
            problems += found
            await self.env.quiesce(timeout=40000)
        self.detach()
        assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@case("test_local_orphans_bounce", timeout_us=40000)
class LocalOrphansBounce(OrphanBase):
    """The example of the specification on each side: 12 register reads, 8 BAR4 reads of 512 bytes
    and 20 FetchAdds of one word held behind TX ready, link down for 16 and then for 100 cycles,
    and then for 16 cycles with the new requests on the old tags."""

    async def scenario(self):
        await self.run_rounds([("b", 16, {}), ("a", 16, {}), ("b", 100, {}), ("a", 100, {}),
                               ("b", 16, {"reuse_tags": True}), ("a", 16, {"reuse_tags": True})])


@case("test_local_orphans_in_flight", timeout_us=40000)
class LocalOrphansInFlight(OrphanBase):
    """The same with TX ready low half the time, so some completions leave before the drop and one
    may be cut on TX by it."""

    async def scenario(self):
        rounds = [(side, 16, {"hold_ready": False, "ready": 0.5}) for side in ("b", "a", "b", "a")]
        await self.run_rounds(rounds)


@case("test_local_orphans_paced_return", timeout_us=40000)
class LocalOrphansPacedReturn(OrphanBase):
    """After a 16-cycle drop with the example's requests held, host X sends a register read or an
    8-byte BAR4 read every fourth cycle from the cycle after link up. Reads that arrive before the
    side has left its down state may go unanswered, every later one is answered with its value, and
    no old request is answered."""

    async def scenario(self):
        await self.setup()
        problems = []
        for side in ("b", "a"):
            logged = len(problems)
            ctl = self.env.ctl[side]
            collector = self.collect[side]
            ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
            old, increments = self.batch(side)
            old_tags = old["reg"] + old["read"] + old["add"]
            await self.wait_received(side)
            await self.cycles(40)
            ctl.set_link(0)
            await self.cycles(16)
            ctl.set_link(1)
            ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
            paced = []
            for index in range(48):
                if index % 2:
                    tag = self.read(side, self.hot(side), 8, idle_before=3)
                else:
                    tag = self.tag(side)
                    self.items[side][tag] = self.send(side, mem_read(self.bar(side, 0) + REG_ID, 4, RAW_ID, tag),
                                                      bar=0, idle_before=3)
                paced.append(tag)
            back = await self.wait_back(side, every=1)
            await self.wait_received(side)
            await self.cycles(400)
            expected = (self.counter[side] + increments) & MASK64
            arrivals = {tag: self.items[side][tag].end_cycle for tag in paced}
            answered = [tag for tag in paced if collector.done(tag)]
            late = [tag for tag in paced if arrivals[tag] > back and tag not in answered]
            self.log.info("side %s back by cycle %d; paced reads arrived %d..%d, %d of %d answered, first answered "
                          "arrived in cycle %s", side, back, arrivals[paced[0]], arrivals[paced[-1]], len(answered),
                          len(paced), min((arrivals[tag] for tag in answered), default=None))
            if late:
                problems.append(f"side {side}: reads that arrived after the side was seen back went unanswered: "
                                f"tags {late}")
            for tag in answered:
                want = ID_VALUE.to_bytes(4, "little") if paced.index(tag) % 2 == 0 else expected.to_bytes(8, "little")
                if collector.data(tag) != want:
                    problems.append(f"side {side}: paced read tag {tag} returned {collector.data(tag)}")
            leaked = sorted(tag for tag in old_tags if collector.by_tag.get(tag))
            if leaked:
                problems.append(f"side {side}: old requests answered: tags {leaked}")
            self.counter[side] = expected
            for problem in problems[logged:]:
                self.log.error("%s", problem)
            await self.env.quiesce(timeout=40000)
        self.detach()
        assert not problems, f"{len(problems)} problems, first: {problems[0]}"
