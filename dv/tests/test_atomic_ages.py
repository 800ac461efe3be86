"""Emulated atomics that wait inside the engine: their requester's link drop and their timeout."""

import dataclasses

import cocotb

from env.controller import Policy
from model import CYCLES_PER_US, Kind
from model.regs import REG_CPL_TIMEOUT, REG_STATUS
from model.tlp import CPL_CA
from bench import FAR, case
from test_atomics import DIRECT, FABRIC, LINE, operands
from test_atomics_errors import ErrorBase
from test_linkdown import STATUS_FAR_DOWN, STATUS_FAR_UP

BOUNCE = 20
FAR_DROP_DELAYS = (0, 40, 120, 300)
TIMEOUT_US = 4
# the n-th of the requests that expire at one tick may start n cycles late
SAME_TICK = 4


def latest_abort(period_us):
    period = period_us * CYCLES_PER_US
    return period * 9 // 8 + 64


async def wait_side_back(test, side):
    """Poll STATUS of the other side until `side` is out of its down state."""
    other = FAR[side]
    status = 0
    for _ in range(100):
        status = await test.reg_read(other, REG_STATUS)
        if status & (STATUS_FAR_UP | STATUS_FAR_DOWN) == STATUS_FAR_UP:
            test.model.side_back(side, cycle=test.cycle)
            return
        await test.cycles(10)
    raise AssertionError(f"side {side} stayed in its down state (STATUS of {other} {status:#x})")


class AgeBase(ErrorBase):
    async def wait_side_back(self, side):
        await wait_side_back(self, side)

    async def bounce(self, side, cycles=BOUNCE):
        ctl = self.env.ctl[side]
        ctl.set_link(0)
        await self.cycles(cycles)
        ctl.set_link(1)

    def reads_at(self, address, dwords=None):
        far_host = self.far_hosts["a"]
        return [pending for pending in far_host.reads
                if pending.tlp.addr == address and (dwords is None or pending.tlp.len_dw == dwords)]

    def writes_at(self, address):
        return [tlp for tlp in self.far_hosts["a"].writes if tlp.addr == address]


@case("test_atomic_orphan_read_far_drop", timeout_us=60000)
class AtomicOrphanReadFarDrop(AgeBase):
    """Host B's controller gives two non-posted credits and returns none, so the reads of host A's
    emulated FetchAdds wait inside the bridge. Link A bounces, side A leaves its down state, and
    0 to 300 cycles later link B bounces. None of the twelve old reads and FetchAdds is answered,
    whatever order the bridge flushes them in, and afterwards as many FetchAdds as CAPS gives lock
    entries run at once."""

    async def scenario(self):
        await self.setup(hold=True)
        far_host = self.far_hosts["a"]
        ctl_b = self.env.ctl["b"]
        for round_index, delay in enumerate(FAR_DROP_DELAYS):
            base = 0x4000 + 0x400 * round_index
            far_host.hold = True
            await self.quiet()
            ctl_b.set_tx_credits(init={"nph": 2})
            ctl_b.starve("np", True)

            # old requests, two-dword reads and FetchAdds alternating
            old = []
            for index in range(12):
                offset = base + LINE * index
                if index % 2:
                    tag = self.issue(FABRIC, offset, Kind.FETCHADD, operands(self.rng, Kind.FETCHADD, 8))
                else:
                    tag = self.read(FABRIC, offset, 8)
                old.append(tag)
            await self.cycles(150)

            await self.bounce("a")
            await self.wait_side_back("a")
            await self.cycles(delay)
            taken = len(far_host.reads)
            self.log.info("round %d: link A back, side A out of its down state, link B down in cycle %d",
                          round_index, self.cycle + 1)
            await self.bounce("b")
            ctl_b.starve("np", False)
            ctl_b.set_tx_credits(init={"nph": 32})
            await self.wait_side_back("b")

            # what host B took before its drop is never answered
            del far_host.reads[:taken]
            far_host.hold = False
            await self.cycles(1000)
            answered = {tag: [str(cpl) for cpl, _ in self.catchers["a"].got[tag]] for tag in old
                        if self.catchers["a"].got[tag]}
            assert not answered, f"far drop {delay} cycles after side A came back: old requests answered " \
                                 f"{answered}"
            await self.quiet(credits=False)
            # the old FetchAdds may or may not have run, so the model alone knows these lines
            self.adopt_far_memory(base, 12 * LINE)

            # the lines work again
            offset = base + 0x10
            payload = operands(self.rng, Kind.FETCHADD, 8)
            expected = self.expect("a", FABRIC, offset, Kind.FETCHADD, payload)
            tag = self.issue(FABRIC, offset, Kind.FETCHADD, payload)
            await self.wait([tag])
            self.check_old(tag, expected, what=f"FetchAdd after the far drop {delay}")
            await self.quiet(credits=False)

        # no lock entry was lost to an orphan
        entries = await self.lock_entries()
        plan = []
        for index in range(entries):
            offset = 0x9000 + LINE * index
            payload = operands(self.rng, Kind.FETCHADD, 8)
            plan.append((self.issue(FABRIC, offset, Kind.FETCHADD, payload),
                         self.expect("a", FABRIC, offset, Kind.FETCHADD, payload)))
        await self.wait([tag for tag, _ in plan])
        for tag, expected in plan:
            self.check_old(tag, expected, what=f"one of {entries} FetchAdds after the drops")
        await self.quiet(credits=False)
        self.check_far_memory()
        self.finish()


@dataclasses.dataclass
class Pair:
    line: int
    first: int
    second: int
    item: object
    old: bytes
    read_out: int | None = None
    answered: int | None = None


@case("test_atomic_parked_cas_timeout", timeout_us=120000)
class AtomicParkedCasTimeout(AgeBase):
    """At a 4 us timeout an emulated CAS-128 holds a line, and a CAS-32 of that line arrives one
    cycle later and parks, on up to 24 lines at once. Host B answers the CAS-128s' reads 2200 to
    2350 cycles after they arrived, one cycle apart, so the CAS-32s leave the side queue close to
    their own timeout, and answers the CAS-32s' reads 0 to 300 cycles later. Every CAS-32 ends by
    nine eighths of the period plus 64 cycles, with Completer Abort unless its data came in time,
    and sends no write when its data came after its timeout. The arrivals and the answers step
    through the timeout ticks one cycle at a time from round to round."""

    plans = ((2300, 233), (2330, 0), (2200, 100), (2350, 50), (2250, 300), (2310, 150), (2340, 233),
             (2280, 200), (2320, 120), (2260, 260), (2290, 233), (2345, 80))

    async def scenario(self):
        await self.setup(hold=True)
        count = min(24, await self.lock_entries() - 4)
        await self.reg_write("a", REG_CPL_TIMEOUT, TIMEOUT_US)
        problems = []
        for round_index, (holder_answer, delay) in enumerate(self.plans):
            base = 0x6000 + 0x800 * (round_index % 8)
            pairs = self.send_pairs(base, count, round_index)
            await self.sent(pairs[-1].item)
            start = pairs[0].item.end_cycle + holder_answer
            tasks = [cocotb.start_soon(self.serve(pair, start + index, delay)) for index, pair in enumerate(pairs)]
            for task in tasks:
                await task
            await self.wait([tag for pair in pairs for tag in (pair.first, pair.second)], timeout=4000)
            await self.cycles(200)
            for pair in pairs:
                problem = self.judge(pair, holder_answer)
                if problem:
                    problems.append(problem)
                    self.log.error(problem)
            await self.quiet(credits=False)
            self.adopt_far_memory(base, LINE * count)
            self.far_hosts["a"].reads.clear()
            self.far_hosts["a"].writes.clear()
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.check_far_memory()
        self.finish()
        assert not problems, f"{len(problems)} CAS-32s ended wrongly, first: {problems[0]}"

    def send_pairs(self, base, count, round_index):
        shadow = self.shadow_of("a", FABRIC)
        pairs = []
        for index in range(count):
            line = base + LINE * index
            holder = operands(self.rng, Kind.CAS, 16, shadow[line:line + 16], hit=True)
            small = line + 0x20
            payload = operands(self.rng, Kind.CAS, 4, shadow[small:small + 4], hit=True)
            first = self.tag()
            second = self.tag()
            # the gap before each pair turns with the round, so the arrivals walk across the ticks
            idle = (round_index + index) % 3
            self.send("a", self.atomic_tlp("a", FABRIC, line, Kind.CAS, holder, first), bar=2, idle_before=idle)
            item = self.send("a", self.atomic_tlp("a", FABRIC, small, Kind.CAS, payload, second), bar=2)
            pairs.append(Pair(line, first, second, item, bytes(shadow[small:small + 4])))
        return pairs

    async def serve(self, pair, release, delay):
        far_host = self.far_hosts["a"]
        catcher = self.catchers["a"]
        head = self.far_address("a", FABRIC, pair.line)
        ok = await self.env.engine.wait_until(lambda: self.reads_at(head, 4), 2000)
        assert ok, f"the CAS-128's read of line {pair.line:#x} never reached host B"
        holding = self.reads_at(head, 4)[0]
        await self.cycles(max(release - self.cycle, 0))
        await far_host.release(predicate=lambda candidate: candidate is holding)

        # the CAS-32 may time out while it is still parked, and then never reads
        target = head + 0x20
        ok = await self.env.engine.wait_until(lambda: self.reads_at(target, 1) or catcher.done(pair.second), 4000)
        assert ok, f"the CAS-32 of line {pair.line:#x} neither read host B nor ended"
        if self.reads_at(target, 1):
            pending = self.reads_at(target, 1)[0]
            pair.read_out = pending.cycle
            await self.cycles(delay)
            pair.answered = self.cycle
            await far_host.release(predicate=lambda candidate: candidate is pending)

    def judge(self, pair, holder_answer):
        arrived = pair.item.end_cycle
        what = f"CAS-32 of line {pair.line:#x}, its CAS-128 answered {holder_answer} cycles after arrival"
        if pair.read_out is not None:
            what += f", read out after {pair.read_out - arrived} and answered after {pair.answered - arrived}"
        status, value, _ = self.result(pair.second)
        _, ended = self.catchers["a"].got[pair.second][0]
        waited = ended - arrived
        period = TIMEOUT_US * CYCLES_PER_US
        if status == CPL_CA and not period - 8 <= waited <= latest_abort(TIMEOUT_US) + SAME_TICK:
            return f"{what}: Completer Abort {waited} cycles after arrival, due by {latest_abort(TIMEOUT_US)}"
        if status != CPL_CA and (value != pair.old or waited > latest_abort(TIMEOUT_US) + SAME_TICK):
            return f"{what}: status {status}, value {value.hex() if value else None}, {waited} cycles after arrival"
        target = self.far_address("a", FABRIC, pair.line) + 0x20
        late = pair.answered is None or pair.answered - arrived > latest_abort(TIMEOUT_US) or pair.answered > ended
        if late and self.writes_at(target):
            return f"{what}: wrote host B although its data came after its timeout"
        return None


@case("test_atomic_tracker_wait_timeout", timeout_us=120000)
class AtomicTrackerWaitTimeout(AgeBase):
    """Host B keeps N_TAG reads, so every tag is in use, and up to 68 more reads wait for a tag
    ahead of an emulated FetchAdd or right behind it, so its read waits for the tracker. In one
    round egress B has no non-posted credit instead. The reads are let go 300 to 1000 cycles after
    the FetchAdd arrived, and host B answers the FetchAdd's read after its timeout. The FetchAdd
    ends with Completer Abort by nine eighths of the period plus 64 cycles and writes nothing."""

    plans = ((0, 0, 528, 2494), (0, 68, 528, 2494), (8, 60, 528, 2494), (32, 36, 528, 2494), (56, 12, 528, 2494),
             (60, 8, 528, 2494), (64, 4, 300, 2470), (16, 52, 1000, 2600), (None, 0, 528, 2494))

    async def scenario(self):
        count = self.env.params.n_tag
        await self.setup(hold=True, tags=list(range(128, 128 + count + 100)))
        far_host = self.far_hosts["a"]
        await self.reg_write("a", REG_CPL_TIMEOUT, TIMEOUT_US)
        problems = []
        ctl_b = self.env.ctl["b"]
        for round_index, (queued, after, wait, answer) in enumerate(self.plans):
            if queued is None:
                # no non-posted credit at egress B instead of no tag
                await self.quiet()
                ctl_b.set_tx_credits(init={"nph": 0})
                ctl_b.starve("np", True)
                fillers = []
            else:
                fillers = [self.read(DIRECT, 0x8000 + 0x40 * index % 0x5000 + 4 * (round_index % 4), 4)
                           for index in range(count + queued)]
            offset = 0x6800 + LINE * round_index
            tag = self.tag()
            item = self.send("a", self.atomic_tlp("a", FABRIC, offset, Kind.FETCHADD,
                                                  operands(self.rng, Kind.FETCHADD, 8), tag), bar=2)
            # reads right behind the FetchAdd fill the tracker while its read is being built
            fillers += [self.read(DIRECT, 0xD000 + 0x40 * index + 4 * (round_index % 4), 4)
                        for index in range(after)]
            await self.sent(item)
            self.log.info("round %d: FetchAdd tag %d arrived in cycle %d", round_index, tag, item.end_cycle)
            target = self.far_address("a", FABRIC, offset)
            await self.cycles(max(item.end_cycle + wait - self.cycle, 0))
            if queued is None:
                ctl_b.starve("np", False)
                ctl_b.set_tx_credits(init={"nph": 32})
            releaser = cocotb.start_soon(self.release_others(target))

            catcher = self.catchers["a"]
            ok = await self.env.engine.wait_until(lambda: self.reads_at(target, 2) or catcher.done(tag), 4000)
            assert ok, "the FetchAdd neither read host B nor ended"
            held = "no non-posted credit" if queued is None else f"{count} + {queued} reads, {after} behind it"
            what = f"FetchAdd behind {held} let go {wait} cycles after it arrived"
            answered = None
            if self.reads_at(target, 2):
                pending = self.reads_at(target, 2)[0]
                await self.cycles(max(item.end_cycle + answer - self.cycle, 0))
                answered = self.cycle
                await far_host.release(predicate=lambda candidate: candidate is pending)
                what += (f", read out after {pending.cycle - item.end_cycle}, answered after "
                         f"{answered - item.end_cycle}")
            await self.wait([tag] + fillers, timeout=6000)
            releaser.cancel()

            status, _, _ = self.result(tag)
            _, ended = catcher.got[tag][0]
            waited = ended - item.end_cycle
            self.log.info("%s: status %d %d cycles after arrival", what, status, waited)
            period = TIMEOUT_US * CYCLES_PER_US
            await self.cycles(200)
            problem = None
            if status != CPL_CA or not period - 8 <= waited <= latest_abort(TIMEOUT_US) + SAME_TICK:
                problem = (f"{what}: status {status} {waited} cycles after arrival, Completer Abort due by "
                           f"{latest_abort(TIMEOUT_US)}")
            elif (answered is None or answered > ended) and self.writes_at(target):
                problem = f"{what}: wrote host B although its data came after its timeout"
            if problem:
                problems.append(problem)
                self.log.error(problem)
            await self.quiet(credits=False)
            self.adopt_far_memory(offset & ~(LINE - 1), LINE)
            far_host.reads.clear()
            far_host.writes.clear()
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.check_far_memory()
        self.finish()
        assert not problems, f"{len(problems)} of {len(self.plans)} FetchAdds ended wrongly, first: {problems[0]}"

    async def release_others(self, target):
        far_host = self.far_hosts["a"]
        while True:
            await far_host.release(predicate=lambda candidate: candidate.tlp.addr != target)
            await self.cycles(1)


@case("test_atomic_full_table_timeouts", timeout_us=60000)
class AtomicFullTableTimeouts(AgeBase):
    """As many emulated atomics as CAPS gives lock entries, FetchAdd-64, Swap-32 and CAS-64 on a
    line each, arrive two per beat at a 2 us and then a 3 us timeout. Egress B takes nothing from
    the cycle after the last read until every atomic has ended, and host B answers every read 4 to
    8 cycles after that cycle, so the data of all of them arrives and no write can leave. Every
    atomic ends with Completer Abort, and the k-th of them to end starts at most k cycles past nine
    eighths of the period plus 64 cycles after its own last dword. From run to run the first
    request moves through eight phases of the timeout tick."""

    timeouts = (2, 3)
    phases = 8
    mix = ((Kind.FETCHADD, 8), (Kind.SWAP, 4), (Kind.CAS, 8))

    async def scenario(self):
        entries = await self.lock_entries()
        await self.setup(hold=True)
        problems = []
        worst = {}
        for period_us in self.timeouts:
            await self.reg_write("a", REG_CPL_TIMEOUT, period_us)
            period = period_us * CYCLES_PER_US
            # Each run starts a whole number of periods after the anchor plus its own offset, so it
            # meets the tick at a phase of its own wherever the tick counter stands.
            anchor = self.cycle
            for phase in range(self.phases):
                offset = phase * period // (8 * self.phases)
                start = anchor + offset
                while start <= self.cycle:
                    start += period
                await self.cycles(start - self.cycle)
                what = f"CPL_TIMEOUT {period_us} us, phase offset {offset}"
                late, rank, found = await self.run_once(0x1000 * (len(worst) % 16), entries, period_us, what)
                worst[(period_us, offset)] = (late, rank)
                problems += found
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.check_far_memory()
        self.finish()
        for (period_us, offset), (late, rank) in worst.items():
            self.log.info("LATENESS %d lock entries, CPL_TIMEOUT %d us, phase %d: worst %d cycles past the bound, "
                          "k %d", entries, period_us, offset, late, rank)
        assert not problems, f"{len(problems)} atomics ended wrongly, first: {problems[0]}"

    async def run_once(self, base, entries, period_us, what):
        far_host = self.far_hosts["a"]
        catcher = self.catchers["a"]
        ctl_b = self.env.ctl["b"]
        shadow = self.shadow_of("a", FABRIC)
        sent = []
        for index in range(entries):
            kind, size = self.mix[index % len(self.mix)]
            offset = base + LINE * index
            # a CAS that misses writes nothing and would end with its data
            payload = operands(self.rng, kind, size, shadow[offset:offset + size], hit=True)
            tag = self.tag()
            item = self.send("a", self.atomic_tlp("a", FABRIC, offset, kind, payload, tag), bar=2)
            sent.append((tag, item, f"{kind.name}-{8 * size} at {offset:#x}"))
        await self.sent(*(item for _, item, _ in sent))
        span = sent[-1][1].end_cycle - sent[0][1].start_cycle + 1
        assert span == (entries + 1) // 2, f"{what}: {entries} atomics took {span} cycles on RX A"

        ok = await self.env.engine.wait_until(lambda: len(far_host.reads) >= entries, 2000)
        assert ok, f"{what}: {len(far_host.reads)} of {entries} reads reached host B"
        ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
        answerer = cocotb.start_soon(self.answer_reads(far_host))
        await self.wait([tag for tag, _, _ in sent], timeout=latest_abort(period_us) + 1000)

        # the k-th abort may start k cycles past its own bound
        period = period_us * CYCLES_PER_US
        ends = sorted((catcher.got[tag][0][1], catcher.got[tag][0][1] - item.end_cycle, tag, name)
                      for tag, item, name in sent)
        problems = []
        worst = None
        for rank, (_, waited, tag, name) in enumerate(ends, start=1):
            status, _, _ = self.result(tag)
            late = waited - latest_abort(period_us)
            if worst is None or late > worst[0]:
                worst = (late, rank)
            if status != CPL_CA or waited < period - 8 or late > rank:
                problems.append(f"{what}: {name} ended {rank} of {entries} with status {status} {waited} cycles "
                                f"after its last dword, {late} past the bound")
        self.log.info("%s: Completer Aborts %d to %d cycles after the requests, worst %d cycles past the bound "
                      "at k %d", what, min(end[1] for end in ends), max(end[1] for end in ends), *worst)
        for problem in problems[:4]:
            self.log.error(problem)

        # the model's verdict waits for the end, so every phase is measured
        ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
        answerer.cancel()
        await self.env.quiesce(timeout=40000)
        self.adopt_far_memory(base, LINE * entries)
        far_host.reads.clear()
        far_host.writes.clear()
        return *worst, problems

    async def answer_reads(self, far_host):
        """Host B answers every read 4 to 8 cycles from now."""
        due = sorted((self.cycle + self.rng.randint(4, 8), index) for index in range(len(far_host.reads)))
        for cycle, index in due:
            if cycle > self.cycle:
                await self.cycles(cycle - self.cycle)
            pending = far_host.reads[index]
            await far_host.release(predicate=lambda candidate: candidate is pending)
