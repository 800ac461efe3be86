"""Same-line requests waiting behind an atomic when the far link drops and returns."""

import dataclasses

from env.controller import Policy
from model import Kind, mem_read
from model.regs import REG_STATUS
from model.tlp import CPL_CA, CPL_SC
from bench import FAR, HOST_ID, SIDES, case, random_bytes
from test_atomics import DIRECT, FABRIC, LINE, operands
from test_atomics_errors import ErrorBase
from test_linkdown import CONTAINMENT, STATUS_FAR_DOWN, STATUS_FAR_UP

WAITING_KINDS = [(Kind.FETCHADD, 4), (Kind.SWAP, 8), (Kind.CAS, 8), (Kind.FETCHADD, 8), (Kind.SWAP, 4),
                 (Kind.CAS, 4), (Kind.CAS, 16)]
LATER_KINDS = [(Kind.FETCHADD, 8, 0x20), (Kind.CAS, 8, 0x28), (Kind.SWAP, 4, 0x30)]
DOWN_CYCLES = (2, 6, 16)
DELAYS = (-3, -1, 0, 2, 4, 6, 8, 12)
MODE_OF = {DIRECT: "native", FABRIC: "emulated"}
FIRST = {"held": "held at the far host", "write": "with its write held at the far egress",
         "egress": "held at the far egress", "backlog": "with its write behind a posted backlog",
         "starved": "with its write behind posted writes that have no credit",
         "full": "with its write behind a full posted queue"}
BACKLOG = (0xB000, 0x10000)
REPLY_BYTES = 0x100
FIRSTS = [(DIRECT, "held"), (FABRIC, "held"), (FABRIC, "write"), (DIRECT, "egress"), (FABRIC, "egress")]


@dataclasses.dataclass
class Plan:
    requester: str
    place: str
    first: str
    waiting: int
    delay: int
    down: int
    lines: int = 1
    reads: bool = False
    stall: float = 0.0
    others: int = 0
    orphans: int = 0
    release: int | None = None
    replies: int = 0

    def __str__(self):
        far = FAR[self.requester].upper()
        mix = " with reads" if self.reads else ""
        if self.others:
            mix += f" behind {self.others} reads of other lines"
        if self.orphans:
            mix += f" and {self.orphans} of the dropped host parked toward it"
        if self.replies:
            mix += f" among completions of {self.replies} reads of the dropped host"
        if self.stall:
            mix += f", TX ready of host {self.requester.upper()} low {self.stall:.0%} of cycles"
        if self.release is not None:
            mix += f", the first line let go {self.release} cycles before the drop"
        where = f" on each of {self.lines} lines" if self.lines > 1 else ""
        when = f"{self.delay} cycles after" if self.delay >= 0 else f"{-self.delay} cycles before"
        return (f"host {self.requester.upper()} toward {far}, {MODE_OF[self.place]} first atomic {FIRST[self.first]}, "
                f"{self.waiting} waiting{where}{mix}, link {far} down {when} the last arrived for {self.down} "
                f"cycles")


@dataclasses.dataclass
class Request:
    tag: int
    line: int
    what: str
    item: object = None
    old: bytes | None = None


class ParkedDropBase(ErrorBase):
    host_options = {"a": {"atomic_req": True}, "b": {"atomic_req": True}}
    line_base = 0x2000

    def plans(self):
        raise NotImplementedError

    async def scenario(self):
        plans = self.plans()
        sides = {plan.requester for plan in plans} | {FAR[plan.requester] for plan in plans
                                                       if plan.orphans or plan.replies}
        for side in sorted(sides):
            await self.setup(side, hold=True, hold_atomics=True)
        self.problems = []
        self.next_line = {side: self.line_base for side in SIDES}
        for plan in plans:
            await self.run_round(plan)
        for side in SIDES:
            if side in self.regions and not self.problems:
                self.check_far_memory(side)
        self.finish()
        assert not self.problems, (f"{len(self.problems)} problems in {len(plans)} rounds, first: "
                                   f"{self.problems[0]}")

    def problem(self, plan, text):
        message = f"{plan}: {text}"
        self.log.error(message)
        self.problems.append(message)

    # Requests
    def waiting_request(self, side, line, index, reads):
        tag = self.tag(side)
        if reads and index % 2:
            count = 64 if index % 4 == 1 else 12
            tlp = mem_read(self.bar(side, 2) + self.bar2_offset(DIRECT, line), count, HOST_ID, tag)
            what = f"read-{count}"
        else:
            kind, size = WAITING_KINDS[index % len(WAITING_KINDS)]
            place = (DIRECT, FABRIC)[index % 2]
            offset = line + size * (3 * index % (LINE // size))
            tlp = self.atomic_tlp(side, place, offset, kind, operands(self.rng, kind, size), tag)
            what = f"{MODE_OF[place]} {kind.name}-{8 * size}"
        return Request(tag, line, f"{what} at {line:#x}", self.send(side, tlp, bar=2))

    def send_backlog(self, side, count):
        offsets = range(BACKLOG[0], BACKLOG[0] + 0x200 * count, 0x200)
        return [self.send(side, self.window_write_tlp(side, self.bar2_offset(DIRECT, offset),
                                                      random_bytes(self.rng, 0x200)), bar=2) for offset in offsets]

    def line_traffic(self, far_host, side, lines):
        addresses = {self.far_address(side, DIRECT, line) for line in lines}
        tlps = [pending.tlp for pending in far_host.reads + far_host.atomics] + list(far_host.writes)
        return [tlp for tlp in tlps if tlp.addr & ~(LINE - 1) in addresses]

    async def wait_side_back(self, side):
        far = FAR[side]
        for _ in range(100):
            status = await self.reg_read(side, REG_STATUS)
            if status & (STATUS_FAR_UP | STATUS_FAR_DOWN) == STATUS_FAR_UP:
                self.model.side_back(far, cycle=self.cycle)
                return
            await self.cycles(10)
        raise AssertionError(f"side {far} stayed in its down state (STATUS of {side} {status:#x})")

    # One drop
    async def run_round(self, plan):
        side = plan.requester
        far = FAR[side]
        far_host = self.far_hosts[side]
        catcher = self.catchers[side]
        ctl = self.env.ctl[far]
        shadow = self.shadow_of(side, DIRECT)
        lines = [self.next_line[side] + LINE * index for index in range(plan.lines)]
        self.next_line[side] += LINE * plan.lines
        far_host.hold = far_host.hold_atomics = True

        # first atomics, held at the far host or at the far egress
        if plan.first == "egress":
            ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
        firsts = []
        for number, line in enumerate(lines):
            kind = (Kind.SWAP, Kind.FETCHADD)[number % 2]
            payload = operands(self.rng, kind, 8)
            tag = self.issue(plan.place, line, kind, payload, side=side)
            firsts.append(Request(tag, line, f"first {MODE_OF[plan.place]} {kind.name}-64 at {line:#x}",
                                  old=bytes(shadow[line:line + 8])))
            if plan.first == "held" and plan.place == DIRECT:
                # the far host runs it on arrival
                self.expect(side, DIRECT, line, kind, payload)
        if plan.first == "egress":
            await self.cycles(40)
        else:
            await self.wait_for(lambda: len(self.line_traffic(far_host, side, lines)) == len(lines),
                                f"{plan}: the first atomics never reached host {far.upper()}")
        if plan.first == "write":
            ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
            await far_host.release()
            await self.cycles(40)
        if plan.first == "backlog":
            ctl.tx_backpressure = Policy(self.rng, 0.25, 4)
            self.send_backlog(side, 32)
            await self.cycles(20)
            await far_host.release()
        if plan.first == "full":
            # every posted data credit of the requester's side, held at the far egress
            ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
            backlog = self.send_backlog(side, 32)
            await self.wait_for(lambda: all(item.end_cycle is not None for item in backlog),
                                f"{plan}: the posted backlog never entered the bridge")
            await far_host.release()
            await self.cycles(40)
        if plan.first == "starved":
            ctl.starve("p", True)
            self.send_backlog(side, 36)
            await self.cycles(150)
            await far_host.release()
            await self.cycles(20)
        before = len(self.line_traffic(far_host, side, lines))

        # the far host's own line parked toward us, orphaned by the drop
        orphans = []
        if plan.orphans:
            back_host = self.far_hosts[far]
            back_host.hold = back_host.hold_atomics = True
            back_line = self.next_line[far]
            self.next_line[far] += LINE
            orphans.append(self.issue(DIRECT, back_line, Kind.FETCHADD, operands(self.rng, Kind.FETCHADD, 8),
                                      side=far))
            await self.wait_for(lambda: self.line_traffic(back_host, far, [back_line]),
                                f"{plan}: host {far.upper()}'s first atomic never reached host {side.upper()}")
            parked = [self.waiting_request(far, back_line, index, False) for index in range(plan.orphans)]
            await self.wait_for(lambda: all(request.item.end_cycle is not None for request in parked),
                                f"{plan}: host {far.upper()} never sent its requests")
            orphans += [request.tag for request in parked]

        # same-line requests behind them, the link dropping around the last one
        self.env.ctl[side].tx_backpressure = Policy(self.rng, plan.stall, 4)
        # reads of the far host held at ours, answered in the beats of our requests
        replies = []
        if plan.replies:
            reply_host = self.far_hosts[far]
            reply_host.hold = True
            # A read that crosses 4 KiB is malformed and dropped without a completion, so the
            # reads start on a boundary of their own size.
            reply_base = -(-self.next_line[far] // REPLY_BYTES) * REPLY_BYTES
            self.next_line[far] = reply_base + REPLY_BYTES * plan.replies
            replies = [self.read(DIRECT, reply_base + REPLY_BYTES * index, REPLY_BYTES, side=far)
                       for index in range(plan.replies)]
            await self.wait_for(lambda: len(reply_host.reads) >= plan.replies,
                                f"{plan}: the reads of host {far.upper()} never reached host {side.upper()}")

        order = [(index, line) for index in range(plan.waiting) for line in lines]
        waiting = []
        for index, line in order[:-1]:
            waiting.append(self.waiting_request(side, line, index, plan.reads))
            if replies:
                await reply_host.release(limit=1)
        # reads of other lines just ahead of the last one
        others = [self.next_line[side] + LINE * index for index in range(plan.others)]
        self.next_line[side] += LINE * plan.others
        for line in others:
            tag = self.tag(side)
            item = self.send(side, mem_read(self.bar(side, 2) + self.bar2_offset(DIRECT, line), 64, HOST_ID, tag),
                             bar=2)
            waiting.append(Request(tag, line, f"read-64 of another line {line:#x}", item))
        if plan.delay >= 0:
            index, line = order[-1]
            waiting.append(self.waiting_request(side, line, index, plan.reads))
        await self.wait_for(lambda: all(request.item.end_cycle is not None for request in waiting),
                            f"{plan}: host {side.upper()} never sent its requests")
        if plan.delay >= 0:
            await self.cycles(plan.delay)

        # the first line changes hands just before the drop, while the others stay locked
        if plan.release is not None:
            head = self.far_address(side, DIRECT, lines[0])
            await far_host.release_atomics(predicate=lambda pending: pending.tlp.addr & ~(LINE - 1) == head)
            await far_host.release(predicate=lambda pending: pending.tlp.addr & ~(LINE - 1) == head)
            if plan.release:
                await self.cycles(plan.release)
        early = self.line_traffic(far_host, side, lines)[before:]
        if early and plan.release is None and plan.first not in ("backlog", "starved", "full"):
            self.problem(plan, f"{len(early)} requests left before the drop while their line was locked, first "
                               f"{early[0]}")
        ctl.set_link(0)
        down = self.cycle + 1
        if plan.delay < 0:
            await self.cycles(-plan.delay)
            index, line = order[-1]
            waiting.append(self.waiting_request(side, line, index, plan.reads))
        await self.cycles(max(down + plan.down - 1 - self.cycle, 1))
        ctl.set_link(1)
        ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
        ctl.starve("p", False)
        up = self.cycle + 1
        # nothing reaches the far host while its link is down
        sent = {"reads": len(far_host.reads), "atomics": len(far_host.atomics), "writes": len(far_host.writes)}

        # every request ends with Completer Abort, and none reaches the far host after the return
        requests = firsts + waiting
        tags = [request.tag for request in requests]
        await self.env.engine.wait_until(lambda: catcher.all_done(tags), CONTAINMENT + 200)
        await self.wait_side_back(side)
        self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.cycles(600)
        # the far host never answers what it took before the drop
        for name, count in sent.items():
            del getattr(far_host, name)[:count]
        leaked = self.line_traffic(far_host, side, lines + others)
        if leaked:
            arrivals = [pending.cycle - up for pending in far_host.reads + far_host.atomics]
            self.problem(plan, f"{len(leaked)} requests reached host {far.upper()} after the drop, {arrivals} "
                               f"cycles after link up, first {leaked[0]}")
            # the far host answers them, so the bridge can drain
            await far_host.release_atomics()
            await far_host.release()
        far_host.hold = far_host.hold_atomics = False
        await self.env.engine.wait_until(lambda: catcher.all_done(tags), 3000)
        if replies:
            reply_host.hold = False
            await self.env.quiesce(timeout=40000, credits=False)
            answered = [tag for tag in replies if self.catchers[far].got[tag]]
            self.log.info("%s: %d of %d reads of host %s answered", plan, len(answered), len(replies), far.upper())
            reply_host.reads.clear()
        if orphans:
            back_host.hold = back_host.hold_atomics = False
            await back_host.release_atomics()
            await back_host.release()
            await self.env.quiesce(timeout=40000, credits=False)
            answered = [tag for tag in orphans if self.catchers[far].got[tag]]
            if answered:
                self.problem(plan, f"{len(answered)} orphaned requests of host {far.upper()} were answered")
            back_memory = self.regions[(far, DIRECT)][1]
            errors = self.model.atomics.memory_errors(side, self.far_address(far, DIRECT, back_line),
                                                      bytes(back_memory[back_line:back_line + LINE]))
            if errors:
                self.problem(plan, f"orphaned line {back_line:#x}: {errors[0]}")
            self.shadow_of(far, DIRECT)[back_line:back_line + LINE] = back_memory[back_line:back_line + LINE]
            back_host.reads.clear()
            back_host.atomics.clear()
            back_host.writes.clear()
        last = waiting[-1].item.end_cycle
        self.log.info("%s: the last arrived in cycle %d, link down %d..%d", plan, last, down, up)
        for request in requests:
            self.check_abort(plan, request, down, catcher.got[request.tag])

        # the lines are free again and hold what the model says
        await self.env.quiesce(timeout=40000, credits=False)
        memory = self.regions[(side, DIRECT)][1]
        for line in lines:
            actual = bytes(memory[line:line + LINE])
            errors = self.model.atomics.memory_errors(far, self.far_address(side, DIRECT, line), actual)
            if errors:
                self.problem(plan, f"line {line:#x} after the drop: {errors[0]}")
            expected = bytes(shadow[line:line + LINE])
            if not (leaked or plan.release is not None or plan.first in ("backlog", "starved", "full")) \
                    and expected != actual:
                self.problem(plan, f"line {line:#x} after the drop holds {actual.hex()}, expected {expected.hex()}")
            shadow[line:line + LINE] = actual
        if plan.first in ("backlog", "starved", "full"):
            # writes flushed by the drop never land, so the model alone knows the area
            errors = self.model.atomics.memory_errors(far, self.far_address(side, DIRECT, BACKLOG[0]),
                                                      bytes(memory[BACKLOG[0]:BACKLOG[1]]))
            if errors:
                self.problem(plan, f"posted backlog after the drop: {errors[0]}")
            shadow[BACKLOG[0]:BACKLOG[1]] = memory[BACKLOG[0]:BACKLOG[1]]
        for number, line in enumerate(lines):
            await self.later_atomics(plan, number, line)
        far_host.reads.clear()
        far_host.atomics.clear()
        far_host.writes.clear()

    def check_abort(self, plan, request, down, got):
        statuses = [cpl.status for cpl, _ in got]
        let_go = plan.first in ("write", "backlog", "starved", "full") or plan.release is not None
        if request.old is not None and let_go and statuses == [CPL_SC]:
            # its old value had reached the bridge before the drop, so data is allowed
            value = bytes(got[0][0].data[:8])
            if value != request.old:
                self.problem(plan, f"{request.what} tag {request.tag} returned {value.hex()}, expected "
                                   f"{request.old.hex()}")
            return
        where = ""
        if request.item is not None:
            where = f" (arrived {down - request.item.end_cycle} cycles before the drop)"
        if statuses != [CPL_CA]:
            data = [bytes(cpl.data).hex() for cpl, _ in got if cpl.status == CPL_SC]
            self.problem(plan, f"{request.what} tag {request.tag}{where} ended with statuses {statuses} {data}, "
                               f"one Completer Abort expected")
        elif got[0][1] - down > CONTAINMENT and not plan.stall:
            self.problem(plan, f"{request.what} tag {request.tag}{where} aborted {got[0][1] - down} cycles after "
                               f"the drop")

    async def later_atomics(self, plan, number, line):
        side = plan.requester
        catcher = self.catchers[side]
        shadow = self.shadow_of(side, DIRECT)
        later = []
        for index, (kind, size, offset) in enumerate(LATER_KINDS):
            where = line + offset
            place = (DIRECT, FABRIC)[(number + index) % 2]
            payload = operands(self.rng, kind, size, shadow[where:where + size], hit=True)
            tag = self.issue(place, where, kind, payload, side=side)
            what = f"{MODE_OF[place]} {kind.name}-{8 * size} at {where:#x}"
            later.append((tag, self.expect(side, place, where, kind, payload), what))
        read = self.read(DIRECT, line, LINE, side=side)
        tags = [tag for tag, _, _ in later] + [read]
        done = await self.env.engine.wait_until(lambda: catcher.all_done(tags), 4000)
        if not done:
            self.problem(plan, f"{sum(not catcher.done(tag) for tag in tags)} of {len(tags)} requests to line "
                               f"{line:#x} after the return never completed")
            return
        for tag, expected, what in later:
            status, old, _ = self.result(tag, side)
            if status != CPL_SC or old != expected:
                self.problem(plan, f"later {what} tag {tag} ended with status {status}, value "
                                   f"{old.hex() if old else None}, expected {expected.hex()}")
        data, good = catcher.data(read)
        if not good or data != bytes(shadow[line:line + LINE]):
            self.problem(plan, f"read of line {line:#x} after the later atomics returned {data.hex()}, expected "
                               f"{bytes(shadow[line:line + LINE]).hex()}")
        await self.env.quiesce(timeout=40000, credits=False)


@case("test_atomics_parked_drop_link_a", timeout_us=200000)
class AtomicsParkedDropLinkA(ParkedDropBase):
    """Host B's first atomic on a line is held at host A (native or emulated), has its write held at
    egress A, or waits at egress A itself, and 1, 2 or 6 atomics of the line wait behind it.
    Link A drops 3 cycles before to 16 cycles after the last of them arrived, for 2, 6 or 16
    cycles. Every one of them ends with one Completer Abort within 400 cycles, none reaches host
    A after the return, and later atomics and a read of the line return the values of the model."""

    def plans(self):
        return sweep("b")


@case("test_atomics_parked_drop_link_b", timeout_us=200000)
class AtomicsParkedDropLinkB(ParkedDropBase):
    """The same with host A's atomics toward host B and link B dropping."""

    def plans(self):
        return sweep("a")


@case("test_atomics_parked_drop_reads", timeout_us=100000)
class AtomicsParkedDropReads(ParkedDropBase):
    """Reads of the line wait among the atomics, every second request, in both directions, and end
    with Completer Abort like them."""

    def plans(self):
        return [plan for side in ("b", "a")
                for plan in sweep(side, firsts=FIRSTS[:3], waiting=(2, 5), delays=(-1, 0, 4, 8, 12), reads=True)]


@case("test_atomics_parked_drop_busy", timeout_us=100000)
class AtomicsParkedDropBusy(ParkedDropBase):
    """The drop meets a busier bridge, in both directions: five atomics wait on each of three or
    four lines, often with eight reads of other lines just ahead of the last one. The first
    atomics' writes wait behind a posted backlog under TX backpressure, behind posted writes
    without credit or behind a full posted queue. Or the dropped host has its own atomics parked
    toward the live side, or the first line changes hands 0 to 12 cycles before the drop while the
    others stay locked."""

    def plans(self):
        plans = []
        for side in ("b", "a"):
            for delay in (0, 4, 8, 12):
                down = DOWN_CYCLES[delay // 4 % len(DOWN_CYCLES)]
                plans += [Plan(side, FABRIC, "backlog", 5, delay, down, lines=4, others=8, stall=0.25),
                          Plan(side, FABRIC, "starved", 5, delay, down, lines=3, others=8),
                          Plan(side, FABRIC, "full", 5, delay, down, lines=3, others=8),
                          Plan(side, FABRIC, "write", 5, delay, down, lines=3, others=8, orphans=4),
                          Plan(side, DIRECT, "held", 5, 4, down, lines=4, release=delay)]
        return plans


@case("test_atomics_parked_drop_replies", timeout_us=100000)
class AtomicsParkedDropReplies(ParkedDropBase):
    """Host B's atomics wait on three lines toward host A while host A has its own atomics parked
    toward B and eight reads held at host B, which answers them one completion per request of host
    B. Link A drops in three such rounds. Host A's reads reach host B in every round, also after a
    round whose atomics and reads of host A were orphaned, and host B's requests end as in the
    other cases."""

    def plans(self):
        return [Plan("b", DIRECT, "held", 5, delay, 6, lines=3, orphans=4, replies=8) for delay in (0, 4, 8)]


def sweep(requester, firsts=FIRSTS, waiting=(1, 2, 6), delays=DELAYS, reads=False):
    plans = []
    for place, first in firsts:
        for count in waiting:
            for delay in delays:
                # the drop length turns with every group, so each delay meets each length
                down = DOWN_CYCLES[(len(plans) + len(plans) // len(delays)) % len(DOWN_CYCLES)]
                plans.append(Plan(requester, place, first, count, delay, down, reads=reads))
    return plans
