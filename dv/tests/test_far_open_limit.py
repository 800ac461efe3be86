"""Requests open toward the far side: the non-posted credit hold and a far drop at the most it allows."""

import functools

from env.controller import Policy
from model import Kind, mem_read
from model.tlp import CPL_CA, CPL_SC
from bench import FAR, HOST_ID, case, random_bytes
from test_atomics import FABRIC, LINE, REGION_LOG2, AtomicBase
from test_far_drop_tables import FMT_TYPE_CPLD, SIDE_QUEUE, SYNC_BYTES, DropTablesBase, completion_tag
from test_linkdown import CONTAINMENT, DropClock, amount

OPEN_HOLD = 448
OPEN_MOST = 528
# Seen at the ports, where up to 29 requests may have their last completion queued and not yet sent
PORTS_HOLD = 476
PORTS_MOST = 557
CREDIT_QUIET = 300
# Cycles that the bridge's count of open requests may trail the ports. The specification says only
# that it follows the TLPs by some cycles, so this is our reading of it, and the credit test logs
# the most it saw.
COUNT_LAG = 16
HELD_ANSWERS = 100
LINES = (1 << REGION_LOG2) // LINE


class OpenCount:
    """The requests of one host through the windows that are unanswered at the ports, from the
    last beat of the request on RX to the last beat of its final completion on TX, and the
    non-posted header credits that come back meanwhile.

    The bridge's own count of open requests ends a request when its last completion is queued
    toward the requester, so it lies between the count at the ports and that count less the
    requests that the far host has answered (`answered`, a call giving how many it has answered so
    far) and that have not yet ended at the ports. We take that lower figure as the open count. A
    credit that comes back while 448 or more are open, or 477 or more are unanswered at the ports,
    is measured by its distance in cycles to the nearest cycle with fewer, before or after."""

    def __init__(self, test, side, answered=None):
        self.engine = test.env.engine
        self.ctl = test.env.ctl[side]
        self.far_ctl = test.env.ctl[FAR[side]]
        self.catcher = test.catchers[side]
        self.answered = answered
        self.answers = 0
        self.far_serial = None
        self.ended = 0
        self.open = set()
        self.peak = 0
        self.settled = 0
        self.settled_peak = 0
        self.returned = self.ctl.credits.returned["nph"]
        self.last_return = self.engine.cycle
        self.below = self.engine.cycle
        self.waiting = []
        self.early = []
        self.farthest = 0
        self.engine.add(self.step)

    def watch(self, tag):
        """Count the request just queued on RX under `tag` once its last beat has gone."""
        item = self.ctl.rx_queue[-1]

        def sent(item):
            if not item.dropped and not item.truncated:
                self.open.add(tag)

        item.on_sent = sent

    @property
    def count(self):
        return len(self.open)

    def over(self):
        return self.settled >= OPEN_HOLD or self.count > PORTS_HOLD

    def judge(self, until):
        for returned, count, settled in self.waiting:
            distance = min(returned - self.below, until - returned)
            self.farthest = max(self.farthest, distance)
            if distance > COUNT_LAG:
                self.early.append((returned, count, settled, distance))
        self.waiting = []

    def step(self, cycle):
        still = {tag for tag in self.open if not self.catcher.done(tag)}
        self.ended += len(self.open) - len(still)
        self.open = still
        self.peak = max(self.peak, self.count)
        if self.answered is not None and self.far_ctl.rx_serial != self.far_serial:
            self.far_serial = self.far_ctl.rx_serial
            self.answers = self.answered()
        self.settled = self.count - max(0, self.answers - self.ended)
        self.settled_peak = max(self.settled_peak, self.settled)
        returned = self.ctl.credits.returned["nph"]
        if returned != self.returned:
            self.returned, self.last_return = returned, cycle
            if self.over():
                self.waiting.append((cycle, self.count, self.settled))
        if not self.over():
            self.judge(cycle)
            self.below = cycle

    def stop(self):
        self.engine.hooks.remove(self.step)
        self.judge(float("inf"))


async def send_on_credits(test, side, requests, counter, keep=0, pause_at=None):
    """Send the requests of `requests` (calls that queue one request and return its tag), each as
    soon as host `side` has a non-posted header credit beyond `keep`, until no credit has
    come back for 300 cycles. With `pause_at` the host stops once that many are open or queued,
    waits until every credit has come back and then sends on. Returns the tags sent."""
    ctl = test.env.ctl[side]
    credits = ctl.credits
    tags = []
    counter.last_return = test.cycle

    def free():
        queued = list(ctl.rx_queue)
        headers = credits.adv["nph"] - credits.used["nph"] + credits.returned["nph"] - len(queued)
        data = credits.adv["npd"] - credits.used["npd"] + credits.returned["npd"] - \
            sum(item.data_credits for item in queued)
        return headers > keep and data >= 1

    def paused():
        return pause_at is not None and counter.count + len(ctl.rx_queue) + (ctl.rx_current is not None) >= pause_at

    while free() or test.cycle - counter.last_return < CREDIT_QUIET:
        if paused():
            ok = await test.env.engine.wait_until(
                lambda: ctl.rx_idle_now() and credits.used["nph"] == credits.returned["nph"], 4000)
            missing = credits.used["nph"] - credits.returned["nph"]
            assert ok, f"host {side} paused with {counter.count} open, and {missing} credits never came back"
            pause_at = None
            counter.last_return = test.cycle
        while free() and not paused():
            tag = next(requests)()
            counter.watch(tag)
            tags.append(tag)
        await test.cycles(1)
    ok = await test.env.engine.wait_until(ctl.rx_idle_now, 200)
    assert ok, f"RX {side} still holds {len(ctl.rx_queue)} requests after the credits stopped"
    return tags


def one_line(test, index, side="a", spans=None):
    """A read of 1 to 16 dwords inside line `index` of the far region."""
    assert index < LINES, f"line {index} is past the {LINES} lines of the window"
    dwords = test.rng.randint(1, 16)
    offset = LINE * index + 4 * test.rng.randint(0, 16 - dwords)
    tag = test.read(FABRIC, offset, 4 * dwords, side=side)
    if spans is not None:
        spans[tag] = (offset, 4 * dwords)
    return tag


@case("test_far_drop_open_limit", timeout_us=60000)
class FarDropOpenLimit(DropTablesBase):
    """Host A sends, each only when it has a non-posted header credit and keeping one back, N_TAG
    reads of 1 to 16 dwords to distinct lines, an emulated FetchAdd on as many further lines as
    there are lock entries, 32 reads of two dwords and 8-byte Swaps on those lines, which park, and
    then further reads until no credit has come back for 300 cycles. Host B answers none. Host A
    then reads 4 KiB of BAR4 with the credit it kept, and link B drops in the cycle after the first
    beat of that read's single completion. The completion leaves whole, and every request toward B
    ends with one Completer Abort within 400 counted cycles of the drop. With more than 256 tags a
    second round has host A stop at 447 open requests until every credit is back and then send on,
    so that the credit hold meets a burst of 63 requests."""

    host_options = {"a": {"max_read_req": 5}, "b": {}}

    def requests(self, groups):
        n_tag = self.env.params.n_tag
        for index in range(n_tag):
            yield functools.partial(self.grouped, groups["reads"], one_line, self, index)
        for index in range(self.entries):
            offset = LINE * (n_tag + index)
            yield functools.partial(self.grouped, groups["FetchAdds"], self.issue, FABRIC, offset,
                                    Kind.FETCHADD, amount(index + 1))
        for index in range(SIDE_QUEUE):
            offset = LINE * (n_tag + index % self.entries)
            if index % 2:
                yield functools.partial(self.grouped, groups["parked"], self.issue, FABRIC,
                                        offset + 8 * (1 + index // self.entries), Kind.SWAP, random_bytes(self.rng, 8))
            else:
                yield functools.partial(self.grouped, groups["parked"], self.read, FABRIC, offset + 0x30, 8)
        index = n_tag + self.entries
        while True:
            yield functools.partial(self.grouped, groups["more reads"], one_line, self, index)
            index += 1

    @staticmethod
    def grouped(group, request, *args):
        tag = request(*args)
        group.append(tag)
        return tag

    async def scenario(self):
        await self.prepare()
        rounds = [("on credits", None)]
        if self.env.params.n_tag > 256:
            rounds.append((f"credits kept from {OPEN_HOLD - 1} open", OPEN_HOLD - 1))
        problems = []
        for name, pause_at in rounds:
            found = await self.drop_round(name, pause_at)
            for problem in found:
                self.log.error(problem)
            problems += found
            await self.recover()
        await self.quiet(timeout=60000)
        self.check_credits()
        self.finish()
        assert not problems, f"{len(problems)} findings, first: {problems[0]}"

    async def drop_round(self, name, pause_at):
        ctl_a, ctl_b = self.env.ctl["a"], self.env.ctl["b"]
        catcher = self.catchers["a"]
        params = self.env.params
        name = f"{params.n_tag} tags, {self.entries} lock entries, {name}"
        groups = {"reads": [], "FetchAdds": [], "parked": [], "more reads": []}
        counter = OpenCount(self, "a")
        tags = await send_on_credits(self, "a", self.requests(groups), counter, keep=1, pause_at=pause_at)
        await self.cycles(100)
        opened = counter.count
        counter.stop()
        sizes = {group: len(members) for group, members in groups.items()}
        self.log.info("OPEN_LIMIT far drop, %s: %d requests open toward B %s, at most %d", name, opened, sizes,
                      counter.peak)
        problems = []
        if counter.peak > OPEN_MOST:
            problems.append(f"{name}: {counter.peak} requests open at once, at most {OPEN_MOST} allowed")

        # link B low in the cycle after the first beat of the 4 KiB completion
        local = self.tag()

        def first_beat():
            item = ctl_a.tx_open
            return item is not None and item.start_cycle == self.cycle and item.words[0] >> 24 == FMT_TYPE_CPLD \
                and completion_tag(item.words) == local

        self.send("a", mem_read(self.bar("a", 4), SYNC_BYTES, HOST_ID, local), bar=4)
        ok = await self.env.engine.wait_until(first_beat, 5000)
        assert ok, f"{name}: the 4 KiB completion of BAR4 never began on TX A"
        began = self.cycle
        ctl_b.set_link(0)
        clock = DropClock(self, "a", catcher, tags)
        await self.env.engine.wait_until(lambda: not clock.waiting, 20 * CONTAINMENT)
        clock.stop()
        dropped = ctl_b.link_down_cycle
        assert dropped == began + 1, f"{name}: link B fell in cycle {dropped}, the completion began in cycle {began}"

        last = {group: max((clock.ended[tag] for tag in members if tag in clock.ended), default=None)
                for group, members in groups.items()}
        final = max(clock.ended.values(), default=None)
        self.log.info("OPEN_LIMIT far drop, %s: %d requests, last Completer Abort %s counted cycles after the drop, "
                      "last by group %s", name, len(tags), final, last)

        if clock.waiting:
            problems.append(f"{name}: {len(clock.waiting)} of {len(tags)} requests never ended after the link drop")
        got = catcher.got[local]
        if [cpl.status for cpl, _ in got] != [CPL_SC] or got[0][0].len_dw != SYNC_BYTES // 4:
            problems.append(f"{name}: the 4 KiB read of BAR4 ended with {[str(cpl) for cpl, _ in got]}")
        wrong = {tag: [cpl.status for cpl, _ in catcher.got[tag]] for tag in tags
                 if [cpl.status for cpl, _ in catcher.got[tag]] != [CPL_CA]}
        if wrong:
            problems.append(f"{name}: {len(wrong)} requests ended other than with one Completer Abort, "
                            f"{list(wrong.items())[:4]}")
        if final is not None and final > CONTAINMENT:
            problems.append(f"{name}: last Completer Abort {final} counted cycles after the link drop with "
                            f"{len(tags)} requests open, {sum(end <= CONTAINMENT for end in clock.ended.values())} "
                            f"of {len(tags)} within {CONTAINMENT}, last by group {last}")
        return problems


class OpenLimitCredits(AtomicBase):
    """Host X sends reads of 1 to 16 dwords to distinct lines through a window as long as non-posted
    header credits come back, and host Y answers none. At a build that can hold 448 requests toward
    a side, the credits stop with 448 to 528 of them open, and a build below that stops only once
    every tag is in use. Host Y then answers enough of them to bring the count below 448 and the
    credits come back. From the first credit back TX X is held not ready while host Y answers 100
    more, whose requests stay unanswered at the ports, and host X sends on its credits again. No
    credit comes back while 448 or more are open or 477 or more are unanswered at the ports, at no
    time are more than 528 open or 557 unanswered at the ports, and once host Y has answered every
    read each credit has come back and every read has its data."""

    host_options = {"a": {}, "b": {}}
    side = "a"

    async def scenario(self):
        side = self.side
        params = self.env.params
        await self.setup(side=side, hold=True, tags=list(range(32, 1024)))
        far_host = self.far_hosts[side]
        catcher = self.catchers[side]
        ctl = self.env.ctl[side]
        credits = ctl.credits
        counter = OpenCount(self, side, lambda: sum(1 for pending in far_host.reads if pending.finished))
        holds = params.n_tag > 256
        name = self.name = f"host {side.upper()}, {params.n_tag} tags"

        spans = {}

        def reads():
            index = 0
            while True:
                yield functools.partial(one_line, self, index, side, spans)
                index += 1

        requests = reads()
        tags = await send_on_credits(self, side, requests, counter)
        await self.cycles(100)
        self.check_stop(counter, "far host silent", holds)
        assert len(far_host.reads) == params.n_tag or holds, \
            f"{name}: credits stopped with {len(far_host.reads)} reads at host {FAR[side].upper()} and " \
            f"{counter.count} open, before every one of the {params.n_tag} tags was in use"

        # some answered, with TX held from the first credit that comes back
        answer = max(counter.count - OPEN_HOLD + 8, 16)
        before = credits.returned["nph"]
        await far_host.release(limit=answer)
        ok = await self.env.engine.wait_until(lambda: credits.returned["nph"] > before, 2000)
        ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
        self.log.info("OPEN_LIMIT %s: %d answered, %d open, %d credits came back", name, answer, counter.count,
                      credits.returned["nph"] - before)
        assert ok, f"{name}: no credit came back within 2000 cycles of host {FAR[side].upper()} answering " \
                   f"{answer} reads, {counter.count} open"

        # more answers held at the requester's TX are still open
        await self.cycles(100)
        await far_host.release(limit=HELD_ANSWERS)
        tags += await send_on_credits(self, side, requests, counter)
        self.check_stop(counter, f"{HELD_ANSWERS} answers held at TX {side.upper()}", holds)
        ctl.tx_backpressure = Policy(self.rng, 0.0, 1)

        # every read answered
        far_host.hold = False
        await self.wait(tags, side=side, timeout=40000)
        await self.quiet(timeout=60000)
        counter.stop()
        self.log.info("OPEN_LIMIT %s: at most %d open and %d unanswered at the ports, %d credits came back while "
                      "%d or more were open or %d or more unanswered, the farthest %d cycles from a count below",
                      name, counter.settled_peak, counter.peak, len(counter.early), OPEN_HOLD, PORTS_HOLD + 1,
                      counter.farthest)
        assert counter.settled_peak <= OPEN_MOST, \
            f"{name}: {counter.settled_peak} requests open at once, at most {OPEN_MOST} allowed"
        assert counter.peak <= PORTS_MOST, \
            f"{name}: {counter.peak} requests unanswered at the ports at once, at most {PORTS_MOST} allowed"
        assert not counter.early, \
            f"{name}: {len(counter.early)} credits came back while {OPEN_HOLD} or more requests were open or " \
            f"{PORTS_HOLD + 1} or more unanswered at the ports, more than {COUNT_LAG} cycles from a count below, " \
            f"first (cycle, unanswered, open, cycles) {counter.early[0]}"
        self.check_credits()
        shadow = self.shadow_of(side, FABRIC)
        for tag in tags:
            data, good = catcher.data(tag)
            offset, count = spans[tag]
            assert good and data == bytes(shadow[offset:offset + count]), \
                f"{name}: read tag {tag} of {count} bytes at {offset:#x} returned {data[:8].hex()}"
        self.finish()

    def check_stop(self, counter, when, holds):
        """The credits have stopped: with the hold at most 528 open and 557 unanswered at the ports,
        and at least 448 unanswered."""
        count = counter.count
        self.log.info("OPEN_LIMIT %s, %s: credits stopped with %d requests unanswered at the ports and at least %d "
                      "open, at most %d and %d so far", self.name, when, count, counter.settled, counter.peak,
                      counter.settled_peak)
        assert counter.settled_peak <= OPEN_MOST, \
            f"{self.name}, {when}: {counter.settled_peak} requests open at once, at most {OPEN_MOST} allowed"
        assert counter.peak <= PORTS_MOST, \
            f"{self.name}, {when}: {counter.peak} requests unanswered at the ports at once, at most {PORTS_MOST} allowed"
        if holds:
            assert OPEN_HOLD <= count, f"{self.name}, {when}: credits stopped with only {count} requests open"


@case("test_open_limit_credits", timeout_us=60000)
class OpenLimitCreditsA(OpenLimitCredits):
    side = "a"


@case("test_open_limit_credits_mirror", timeout_us=60000)
class OpenLimitCreditsB(OpenLimitCredits):
    side = "b"
