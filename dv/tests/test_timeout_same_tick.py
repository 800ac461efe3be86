"""Many requests that expire at one tick of the completion timeout: reads in the tracker, and reads
mixed with emulated atomics in the atomic engine."""

import cocotb

from env.controller import Policy
from model import CYCLES_PER_US, Kind
from model.regs import REG_CPL_TIMEOUT
from model.tlp import CPL_CA
from bench import case
from test_atomics import DIRECT, FABRIC, LINE, OFFSET_OF, operands
from test_atomic_ages import AgeBase
from test_far_open_limit import OPEN_HOLD
from test_timeout import TimeoutBase


def lateness(entries, period):
    """Sort (what, accepted, ended) by their end. The k-th to end may start up to k cycles past
    9T/8 + 64 after its arrival. Returns the entry with the least room as (cycles past the bound, k,
    what), the most cycles any entry is past its bound, and the findings."""
    bound = period * 9 // 8 + 64
    worst = None
    problems = []
    ordered = sorted(entries, key=lambda entry: entry[2])
    latest = max(ended - accepted - bound for _, accepted, ended in ordered)
    for rank, (what, accepted, ended) in enumerate(ordered, 1):
        waited = ended - accepted
        past = waited - bound
        if worst is None or past - rank > worst[0] - worst[1]:
            worst = (past, rank, what)
        if waited < period - 8:
            problems.append(f"{what} ended {waited} cycles after it arrived, before the period of {period}")
        elif past > rank:
            problems.append(f"{what} was the {rank}th to end, {past} cycles past its bound")
    return worst, latest, problems


def watch_bounds(test, catcher, items, period, name, labels=None):
    """Log the first cycle in which a request is open past its bound, and every cycle in which one
    is further past it than the requests ended so far allow. A checker that stops the simulation
    then leaves these figures behind."""
    bound = period * 9 // 8 + 64
    state = {"first": True}
    earliest = min(item.end_cycle for item in items.values() if item.end_cycle is not None) + bound

    def hook(cycle):
        if cycle <= earliest:
            return
        past = {tag: cycle - item.end_cycle - bound for tag, item in items.items()
                if item.end_cycle is not None and not catcher.got[tag] and cycle - item.end_cycle > bound}
        if not past:
            return
        ended = sum(1 for tag in items if catcher.got[tag])
        if state["first"] or max(past.values()) > ended + 1:
            state["first"] = False
            late = sorted(past, key=past.get, reverse=True)[:4]
            test.log.warning("%s: cycle %d, %d requests open past their bound, up to %d cycles (%s), %d of %d ended",
                             name, cycle, len(past), max(past.values()),
                             ", ".join(f"{(labels or {}).get(tag, 'tag')} {tag} by {past[tag]}" for tag in late),
                             ended, len(items))

    test.env.engine.add(hook)
    return hook


async def to_phase(test, origin, tick):
    """Wait for the next cycle that lies a whole number of ticks after `origin`."""
    await test.cycles((origin - test.cycle) % tick or tick)


@case("test_same_tick_read_timeouts", timeout_us=120000)
class SameTickReadTimeouts(TimeoutBase):
    """Host A sends N_TAG one-dword reads back to back, and host B never answers them. The timeout
    (16 us at 512 tags) gives a tick of about twice the time the reads take to arrive, so most of
    them expire at one tick. The k-th read to end starts its Completer Abort at most k cycles past
    nine eighths of the period plus 64 cycles after it arrived. Three rounds start a third of a tick
    apart. Where the tags outnumber the open requests below the credit hold, host A stops at 447
    reads until every credit is back and then sends the rest on its credits, 511 reads in all at
    512 tags."""

    phases = 3

    async def scenario(self):
        n_tag = self.env.params.n_tag
        ctl = self.env.ctl["a"]
        burst = OPEN_HOLD - 1
        count = min(n_tag, burst + ctl.credits.adv["nph"])
        await self.setup_reads(tags=count, hold=True)
        period_us = max(2, n_tag // 32)
        await self.reg_write("a", REG_CPL_TIMEOUT, period_us)
        period = period_us * CYCLES_PER_US
        tick = period // 8
        anchor = self.cycle
        problems = []
        for phase in range(self.phases):
            await to_phase(self, anchor + phase * tick // self.phases, tick)
            items = [self.issue(0x40 * index + 4 * phase, 4, tag) for index, tag in enumerate(self.tags[:burst])]
            if count > burst:
                ok = await self.env.engine.wait_until(
                    lambda: ctl.rx_idle_now() and ctl.credits.used["nph"] == ctl.credits.returned["nph"], 2000)
                assert ok, f"phase {phase}: non-posted credits held back with {burst} reads open"
                items += [self.issue(0x40 * index + 4 * phase, 4, tag)
                          for index, tag in enumerate(self.tags[burst:], burst)]
            await self.sent(*items)
            hook = watch_bounds(self, self.catcher, dict(zip(self.tags, items)), period, f"phase {phase}")
            # nothing ends before the period, so the wait polls from then on
            await self.cycles(items[0].end_cycle + period - 16 - self.cycle)
            await self.wait_done(self.tags, timeout=period)
            self.env.engine.hooks.remove(hook)
            entries = []
            for tag, item in zip(self.tags, items):
                got = self.catcher.got[tag]
                if [cpl.status for cpl, _ in got] != [CPL_CA]:
                    problems.append(f"phase {phase}: read tag {tag} ended with {[str(cpl) for cpl, _ in got]}")
                    continue
                entries.append((f"phase {phase}: read tag {tag}", item.end_cycle, got[0][1]))
            worst, latest, found = lateness(entries, period)
            span = items[-1].end_cycle - items[0].end_cycle
            ends = [ended for _, _, ended in entries]
            self.log.info("phase %d: %d reads arrived over %d cycles from cycle %d and ended over %d cycles, at most "
                          "%d cycles past the bound, least room %d cycles past it as the %dth to end (%s)", phase,
                          count, span, items[0].end_cycle, max(ends) - min(ends), latest, *worst)
            problems += found
            for problem in found:
                self.log.error(problem)

            # late completions free the tags for the next round
            await self.completer.release()
            await self.quiet(credits=False)
            self.completer.reads.clear()
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.finish()
        assert not problems, f"{len(problems)} findings, first: {problems[0]}"


@case("test_same_tick_mixed_timeouts", timeout_us=120000)
class SameTickMixedTimeouts(AgeBase):
    """At a 2 us timeout host A sends N_LOCK atomics to distinct lines through the fabric-only window,
    each followed by a 64-byte read of another line, two TLPs per beat. In every second round half
    as many Swaps of the same lines follow and park. Host B answers the first atomics' reads 4 to 8
    cycles after they leave and never the plain reads, and TX B takes nothing once every first
    atomic's read has left, so no write can leave. The k-th request to end, atomic or read, starts
    its Completer Abort at most k cycles past its bound. The rounds step through three phases a
    third of a tick apart."""

    period_us = 2
    phases = 3
    kinds = ((Kind.FETCHADD, 8), (Kind.SWAP, 4), (Kind.CAS, 8))

    async def scenario(self):
        entries = await self.lock_entries()
        await self.setup(hold=True, tags=list(range(128, 128 + 3 * entries + 64)))
        await self.reg_write("a", REG_CPL_TIMEOUT, self.period_us)
        far_host = self.far_hosts["a"]
        ctl_b = self.env.ctl["b"]
        period = self.period_us * CYCLES_PER_US
        tick = period // 8
        anchor = self.cycle
        problems = []
        for number, (phase, parking) in enumerate((phase, parking) for phase in range(self.phases)
                                                  for parking in (False, True)):
            base = 0x2000 * number
            name = f"phase {phase}{', parked Swaps' if parking else ''}"
            await to_phase(self, anchor + phase * tick // self.phases, tick)
            atomics, reads, parked, items = [], [], [], {}
            targets = set()
            for index in range(entries):
                kind, size = self.kinds[index % len(self.kinds)]
                offset = base + LINE * index
                tag = self.tag()
                # every CAS compares equal, so every atomic needs its write
                old = self.shadow_of("a", FABRIC)[offset:offset + size]
                tlp = self.atomic_tlp("a", FABRIC, offset, kind, operands(self.rng, kind, size, old, hit=True), tag)
                items[tag] = self.send("a", tlp, bar=2)
                atomics.append(tag)
                targets.add(self.far_address("a", FABRIC, offset))
                read = self.tag()
                where = OFFSET_OF[DIRECT] + base + 0x1000 + LINE * index
                items[read] = self.send("a", self.window_read_tlp("a", where, 64, read), bar=2)
                reads.append(read)
            for index in range(entries // 2 if parking else 0):
                tag = self.tag()
                tlp = self.atomic_tlp("a", FABRIC, base + LINE * index + 8, Kind.SWAP, operands(self.rng, Kind.SWAP, 8),
                                      tag)
                items[tag] = self.send("a", tlp, bar=2)
                parked.append(tag)

            # TX B stops once every atomic's read has left, and host B then answers them
            ok = await self.env.engine.wait_until(
                lambda: sum(1 for pending in far_host.reads if pending.tlp.addr in targets) >= entries, 4000)
            assert ok, f"{name}: not every atomic's read reached host B"
            ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
            answerer = cocotb.start_soon(self.answer(targets, self.cycle))
            tags = atomics + reads + parked
            labels = {tag: "atomic" for tag in atomics} | {tag: "read" for tag in reads} | \
                {tag: "parked Swap" for tag in parked}
            await self.sent(*items.values())
            hook = watch_bounds(self, self.catchers["a"], items, period, name, labels)
            await self.wait(tags, timeout=2 * period)
            self.env.engine.hooks.remove(hook)
            ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
            answerer.cancel()

            catcher = self.catchers["a"]
            entries_ended = []
            for tag in tags:
                got = catcher.got[tag]
                what = f"{name}: {labels[tag]} tag {tag}"
                if [cpl.status for cpl, _ in got] != [CPL_CA]:
                    problems.append(f"{what} ended with {[str(cpl) for cpl, _ in got]}")
                    self.log.error(problems[-1])
                    continue
                entries_ended.append((what, items[tag].end_cycle, got[0][1]))
            worst, latest, found = lateness(entries_ended, period)
            arrivals = [item.end_cycle for item in items.values()]
            ends = [ended for _, _, ended in entries_ended]
            self.log.info("%s: %d atomics, %d reads and %d parked Swaps arrived over %d cycles from cycle %d and ended "
                          "over %d cycles, at most %d cycles past the bound, least room %d cycles past it as the %dth "
                          "to end (%s)", name, len(atomics), len(reads), len(parked), max(arrivals) - min(arrivals),
                          min(arrivals), max(ends) - min(ends), latest, *worst)
            problems += found
            for problem in found:
                self.log.error(problem)

            # late completions of the plain reads free their tags
            await far_host.release()
            await self.quiet(credits=False)
            self.adopt_far_memory(base, 0x2000)
            far_host.reads.clear()
            far_host.writes.clear()
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.check_far_memory()
        self.finish()
        assert not problems, f"{len(problems)} findings, first: {problems[0]}"

    async def answer(self, targets, stopped):
        """Host B answers each atomic's read 4 to 8 cycles after TX B stopped."""
        far_host = self.far_hosts["a"]
        while True:
            due = [pending for pending in far_host.reads if pending.tlp.addr in targets and not pending.finished
                   and self.cycle - stopped >= 4 + pending.tlp.addr // LINE % 5]
            for pending in due:
                await far_host.release(predicate=lambda candidate: candidate is pending)
            await self.cycles(1)
