"""Errors of atomics through a window, link drops in the middle of an atomic, and reset."""

from env.controller import Policy
from model import Err, Kind, Tlp
from model.regs import REG_CPL_TIMEOUT, REG_ERR_COUNT
from model.tlp import CPL_CA, CPL_CRS, CPL_SC, CPL_UR, FMT_3DW_DATA, TYPE_CPL
from bench import HOST_ID, SIDES, case, random_bytes
from responders import CompletionCatcher
from test_atomics import DIRECT, FABRIC, LINE, OFFSET_OF, AtomicBase, operands

PROBE_TAG = 250


def amount(value):
    return value.to_bytes(8, "little")


class ErrorBase(AtomicBase):
    async def counts(self, side="b"):
        return [await self.reg_read(side, REG_ERR_COUNT + 4 * typ) for typ in range(12)]

    async def counted(self, before, typ, side="b", count=1):
        after = await self.counts(side)
        assert after[typ] - before[typ] == count, \
            f"side {side} counted {after[typ] - before[typ]} errors of type {Err(typ).name}, {count} expected"
        return after

    def emulated_reads(self, far_host, offset=None):
        return [pending for pending in far_host.reads
                if offset is None or pending.tlp.addr & 0xFFFF == offset]

    def adopt_far_memory(self, offset, count):
        memory = self.regions[("a", DIRECT)][1]
        self.shadow_of("a", DIRECT)[offset:offset + count] = bytes(memory[offset:offset + count])

    async def wait_for(self, condition, what, timeout=3000):
        ok = await self.env.engine.wait_until(condition, timeout)
        assert ok, what

    def check_status(self, tag, status, what):
        seen, _, _ = self.result(tag)
        assert seen == status, f"{what}: status {seen}, expected {status}"


@case("test_atomic_error_table", timeout_us=40000)
class AtomicErrorTable(ErrorBase):
    """Each completion the far host can give an emulated read or a native atomic, including one
    with the wrong byte count, a poisoned AtomicOp, one past the window end and a far side with
    Bus Master Enable clear: the status toward host A, whether the line was written and the error
    counter."""

    async def scenario(self):
        await self.setup()
        far_host = self.far_hosts["a"]
        before = await self.counts()

        # status of an emulated read
        for index, (given, seen) in enumerate(((CPL_UR, CPL_UR), (CPL_CA, CPL_CA), (CPL_CRS, CPL_UR))):
            offset = 0x1000 + LINE * index

            def shape(pending, status=given, offset=offset):
                if pending.tlp.addr & 0xFFFF == offset:
                    for chunk in pending.chunks:
                        chunk.status = status

            far_host.shape = shape
            tag = self.issue(FABRIC, offset, Kind.FETCHADD, amount(1))
            await self.wait([tag])
            self.check_status(tag, seen, f"emulated read answered with status {given}")
            before = await self.counted(before, Err.CPL_STATUS)

        # poisoned read data
        offset = 0x1100

        def poison(pending):
            if pending.tlp.addr & 0xFFFF == offset:
                for chunk in pending.chunks:
                    chunk.poison = True

        far_host.shape = poison
        tag = self.issue(FABRIC, offset, Kind.SWAP, amount(0x55))
        await self.wait([tag])
        status, old, poisoned = self.result(tag)
        assert status == CPL_SC and poisoned, f"poisoned read data: status {status}, EP {poisoned}"
        assert old == bytes(self.shadow_of("a", FABRIC)[offset:offset + 8]), "poisoned read returned another value"
        before = await self.counted(before, Err.POISONED)
        far_host.shape = None

        # status of a native atomic
        for index, (given, seen) in enumerate(((CPL_UR, CPL_UR), (CPL_CA, CPL_CA), (CPL_CRS, CPL_UR))):
            far_host.atomic_status = lambda tlp, given=given: given
            tag = self.issue(DIRECT, 0x1200 + LINE * index, Kind.FETCHADD, amount(1))
            await self.wait([tag])
            self.check_status(tag, seen, f"native atomic answered with status {given}")
            before = await self.counted(before, Err.CPL_STATUS)
        far_host.atomic_status = None

        # poisoned completion of a native atomic
        far_host.atomic_poison = lambda tlp: True
        offset = 0x1300
        payload = operands(self.rng, Kind.CAS, 8, self.shadow_of("a", DIRECT)[offset:offset + 8], True)
        expected = self.expect("a", DIRECT, offset, Kind.CAS, payload)
        tag = self.issue(DIRECT, offset, Kind.CAS, payload)
        await self.wait([tag])
        status, old, poisoned = self.result(tag)
        assert status == CPL_SC and poisoned and old == expected, \
            f"poisoned native completion: status {status}, EP {poisoned}, value {old.hex() if old else None}"
        before = await self.counted(before, Err.POISONED)
        far_host.atomic_poison = None

        # completion of a native atomic with the wrong byte count
        far_host.atomic_mangle = lambda cpl: cpl.copy(byte_count=4)
        tag = self.issue(DIRECT, 0x1340, Kind.FETCHADD, amount(1))
        self.expect("a", DIRECT, 0x1340, Kind.FETCHADD, amount(1))
        await self.wait([tag])
        self.check_status(tag, CPL_CA, "native FetchAdd completed with a byte count of 4")
        before = await self.counted(before, Err.BAD_CPL)
        far_host.atomic_mangle = None

        # poisoned request, past the window end
        before_a = await self.counts("a")
        tag = self.tag()
        self.send("a", self.atomic_tlp("a", DIRECT, 0x1400, Kind.FETCHADD, amount(1), tag, ep=1), bar=2)
        await self.wait([tag])
        self.check_status(tag, CPL_UR, "poisoned AtomicOp")
        before_a = await self.counted(before_a, Err.POISONED, "a")
        tag = self.issue(DIRECT, 1 << 16, Kind.FETCHADD, amount(1))
        await self.wait([tag])
        self.check_status(tag, CPL_UR, "FetchAdd past the window end")
        before_a = await self.counted(before_a, Err.UNSUPPORTED, "a")

        # far side with Bus Master Enable clear
        self.env.ctl["b"].override_cfg(bus_master_en=0)
        await self.cycles(8)
        tag = self.issue(DIRECT, 0x1500, Kind.FETCHADD, amount(1))
        await self.wait([tag])
        self.check_status(tag, CPL_CA, "FetchAdd toward a far side without Bus Master Enable")
        await self.counted(before_a, Err.PEER_DOWN, "a")
        self.env.ctl["b"].clear_override()
        await self.cycles(8)

        await self.quiet()
        self.check_far_memory()
        self.finish()


@case("test_atomic_timeouts", timeout_us=40000)
class AtomicTimeouts(ErrorBase):
    """At a 1 us timeout: an emulated atomic whose read is never answered ends with Completer
    Abort and writes nothing, even when the read data comes late. A native one ends the same way
    and still executes. One whose write cannot leave ends with Completer Abort once the timeout
    passes, and its write is sent when credit returns."""

    async def scenario(self):
        ctl_b = self.env.ctl["b"]
        ctl_b.set_tx_credits(init={"ph": 8, "pd": 64})
        await self.setup(hold=True, hold_atomics=True)
        far_host = self.far_hosts["a"]
        await self.reg_write("a", REG_CPL_TIMEOUT, 1)
        before = await self.counts()

        # no read data
        emulated = self.issue(FABRIC, 0x2000, Kind.FETCHADD, amount(5))
        await self.wait([emulated], timeout=2000)
        self.check_status(emulated, CPL_CA, "emulated FetchAdd without read data")
        await far_host.release()
        await self.cycles(200)
        assert not far_host.writes, "the timed-out emulated FetchAdd wrote the line when its data came late"
        before = await self.counted(before, Err.CPL_TIMEOUT)

        # native, with atomics parked behind it timing out from acceptance
        native = self.issue(DIRECT, 0x2040, Kind.FETCHADD, amount(6))
        await self.cycles(100)
        parked = [self.issue((DIRECT, FABRIC)[index % 2], 0x2048 + 8 * index, Kind.FETCHADD, amount(index + 1))
                  for index in range(3)]
        await self.wait([native] + parked, timeout=2000)
        for tag in [native] + parked:
            self.check_status(tag, CPL_CA, f"atomic tag {tag} held behind a native FetchAdd without completion")
        await far_host.release_atomics()
        await self.cycles(300)
        await far_host.release_atomics()
        await far_host.release()
        await self.quiet()
        # parked atomics that timed out may still run, so the model alone knows this line
        self.adopt_far_memory(0x2040, LINE)
        before = await self.counted(before, Err.CPL_TIMEOUT, count=4)

        # write held for credit past the timeout
        late = self.issue(FABRIC, 0x2080, Kind.FETCHADD, amount(7))
        await self.wait_for(lambda: self.emulated_reads(far_host, 0x2080), "the read never reached host B")
        ctl_b.starve("p", True)
        for index in range(10):
            data = random_bytes(self.rng, 64)
            where = 0x3000 + 0x40 * index
            self.send("a", self.window_write_tlp("a", OFFSET_OF[DIRECT] + where, data), bar=2)
            self.shadow_of("a", DIRECT)[where:where + 64] = data
        await self.cycles(100)
        await far_host.release()
        far_host.hold = False
        await self.wait([late], timeout=2000)
        self.check_status(late, CPL_CA, "emulated FetchAdd whose write waited for credit")
        ctl_b.starve("p", False)
        ctl_b.set_tx_credits(init={"ph": 32, "pd": 512})
        self.expect("a", FABRIC, 0x2080, Kind.FETCHADD, amount(7))
        await self.quiet()
        await self.counted(before, Err.CPL_TIMEOUT)
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.check_far_memory()
        self.finish()


@case("test_atomic_link_down_mid_rmw", timeout_us=40000)
class AtomicLinkDownMidRmw(ErrorBase):
    """Emulated and native FetchAdds with their far requests held at host B when a link drops.
    Link B: each ends with Completer Abort within 400 cycles and nothing is written. Link A:
    nothing reaches host A, and the emulated one still writes once its read is answered."""

    async def scenario(self):
        await self.setup(hold=True, hold_atomics=True)
        far_host = self.far_hosts["a"]
        for dropped in ("b", "a"):
            base = 0x4000 if dropped == "b" else 0x4400
            emulated = self.issue(FABRIC, base, Kind.FETCHADD, amount(3))
            native = self.issue(DIRECT, base + LINE, Kind.FETCHADD, amount(4))
            parked = self.issue(DIRECT, base, Kind.FETCHADD, amount(5))
            await self.wait_for(lambda: far_host.held_atomics() and self.emulated_reads(far_host, base),
                                "requests never reached host B")
            await self.cycles(50)
            ctl = self.env.ctl[dropped]
            ctl.set_link(0)
            down = self.cycle
            if dropped == "b":
                await self.wait([emulated, native, parked], timeout=2000)
                for tag in (emulated, native, parked):
                    status, _, _ = self.result(tag)
                    _, cycle = self.catchers["a"].got[tag][0]
                    assert status == CPL_CA, f"tag {tag} ended with {status} after link B dropped"
                    assert cycle - down <= 400, f"tag {tag} aborted {cycle - down} cycles after the drop"
                far_host.reads.clear()
                far_host.atomics.clear()
                # the native one had executed at host B before the drop
                self.expect("a", DIRECT, base + LINE, Kind.FETCHADD, amount(4))
            else:
                await self.cycles(100)
            ctl.set_link(1)
            await self.cycles(300)
            if dropped == "a":
                await far_host.release()
                await far_host.release_atomics()
                far_host.hold = far_host.hold_atomics = False
                await self.cycles(3000)
                leaked = [tag for tag in (emulated, native, parked) if self.catchers["a"].got[tag]]
                assert not leaked, f"completions of orphaned atomics reached host A: {leaked}"
                # parked atomics of a dropped host may or may not still run, so the model alone knows
                self.adopt_far_memory(base, 2 * LINE)
            await self.quiet(credits=dropped == "a")
        self.check_far_memory()
        self.finish()


@case("test_atomic_link_down_side_queue_full", timeout_us=60000)
class AtomicLinkDownSideQueueFull(ErrorBase):
    """A native FetchAdd held at host B locks a line, 32 atomics and reads of that line fill the
    side queue and more wait behind them, with TX backpressure on A. When link B drops every one
    ends with Completer Abort within 400 cycles. When link A drops none of them reaches host A,
    and the queue drains once the first one is released. Later atomics run normally."""

    async def scenario(self):
        await self.setup(hold_atomics=True, tags=list(range(128, 240)))
        far_host = self.far_hosts["a"]
        for dropped, offset in (("b", 0x5000), ("a", 0x5400)):
            self.env.ctl["a"].tx_backpressure = Policy(self.rng, 0.3, 2)
            far_host.hold_atomics = True
            first = self.issue(DIRECT, offset, Kind.FETCHADD, amount(1))
            await self.wait_for(lambda: far_host.held_atomics(), "the first FetchAdd never reached host B")
            sent = len(far_host.atomics)
            reads = len(far_host.reads)
            tags = [first]
            for index in range(44):
                if index % 3 == 2:
                    tags.append(self.read(DIRECT, offset, 12))
                else:
                    place = FABRIC if index % 2 else DIRECT
                    tags.append(self.issue(place, offset + 8 * (index % 4), Kind.FETCHADD, amount(index + 2)))
            await self.cycles(400)
            assert len(far_host.atomics) == sent and len(far_host.reads) == reads, \
                "a request passed the locked line"
            self.env.ctl[dropped].set_link(0)
            down = self.cycle
            if dropped == "b":
                await self.wait(tags, timeout=2000)
                ends = [self.catchers["a"].got[tag][0][1] - down for tag in tags]
                statuses = {self.result(tag)[0] for tag in tags}
                assert statuses == {CPL_CA}, f"statuses after link B dropped: {statuses}"
                assert max(ends) <= 400, f"last abort {max(ends)} cycles after the link drop"
                far_host.atomics.clear()
                self.expect("a", DIRECT, offset, Kind.FETCHADD, amount(1))
            else:
                await self.cycles(100)
            self.env.ctl["a"].tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.cycles(200)
            self.env.ctl[dropped].set_link(1)
            await self.cycles(300)
            far_host.hold_atomics = False
            await far_host.release_atomics()
            await self.quiet(credits=False, timeout=60000)
            if dropped == "a":
                leaked = [tag for tag in tags if self.catchers["a"].got[tag]]
                assert not leaked, f"completions of orphaned requests reached host A: {len(leaked)}"
                self.adopt_far_memory(offset, LINE)

            again = self.issue(DIRECT, offset, Kind.FETCHADD, amount(9))
            await self.wait([again])
            self.check_old(again, self.expect("a", DIRECT, offset, Kind.FETCHADD, amount(9)))
            await self.quiet(credits=False)
            self.check_far_memory()
        self.finish()


@case("test_atomic_reset_mid_traffic", timeout_us=40000)
class AtomicResetMidTraffic(AtomicBase):
    """Reset while atomics, reads and writes run. An AtomicOp in the first cycle init_done is high
    gets Unsupported Request because reset disabled the windows, and atomics run normally once
    the windows are set again."""

    async def scenario(self):
        for round_index in range(2):
            await self.setup()
            for side in SIDES:
                self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.3, 3)
            for index in range(40):
                place = (DIRECT, FABRIC)[index % 2]
                offset = LINE * self.rng.randrange(8) + 8 * self.rng.randrange(8)
                self.issue(place, offset, Kind.FETCHADD, amount(index + 1))
                if index % 5 == 0:
                    self.read(DIRECT, offset & ~0x3F, 64)
                if index % 3 == 0:
                    self.send("a", self.window_write_tlp("a", OFFSET_OF[DIRECT] + 0x8000 + 0x40 * index,
                                                          random_bytes(self.rng, 64)), bar=2)
            await self.cycles(self.rng.randint(50, 400))
            self.finish()

            await self.env.reset(cycles=self.rng.randint(1, 20), flush=True)
            self.reset_model()
            catcher = CompletionCatcher(self, "a", [PROBE_TAG])
            probe = self.send("a", self.atomic_tlp("a", DIRECT, 0x40, Kind.FETCHADD, amount(1), PROBE_TAG), bar=2)
            ctl = self.env.ctl["a"]
            await self.env.engine.wait_until(lambda: ctl.init_done.get() == 1, 2000)
            first = self.cycle
            await self.sent(probe)
            assert probe.start_cycle == first, \
                f"probe sent in cycle {probe.start_cycle}, init_done first high in {first}"
            ok = await self.env.engine.wait_until(lambda: catcher.all_done(), 2000)
            assert ok, "no completion for the AtomicOp sent in the first cycle after reset"
            assert catcher.status(PROBE_TAG) == CPL_UR, f"AtomicOp after reset ended with {catcher.status(PROBE_TAG)}"
            catcher.detach()
            for side in SIDES:
                self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.env.wait_init()
            await self.quiet()
            self.check_credits()
            del self.regions

        await self.setup()
        tags = []
        for index in range(16):
            offset = LINE * (index % 4)
            payload = amount(index + 1)
            tags.append((self.issue((DIRECT, FABRIC)[index % 2], offset, Kind.FETCHADD, payload), offset, payload))
        await self.wait([tag for tag, _, _ in tags])
        for tag, offset, payload in tags:
            self.check_old(tag, self.expect("a", DIRECT, offset, Kind.FETCHADD, payload))
        await self.quiet()
        self.check_far_memory()
        self.finish()


@case("test_atomic_emulated_bad_completion", timeout_us=20000)
class AtomicEmulatedBadCompletion(ErrorBase):
    """Host B answers the read of an emulated FetchAdd with a wrong byte count, and that of
    another with a wrong lower address. Each ends with Completer Abort toward host A, writes
    nothing and is counted as a bad completion on side B. A FetchAdd on the same line afterwards
    returns the untouched value, so the lock was released."""

    async def scenario(self):
        await self.setup(hold=True)
        far_host = self.far_hosts["a"]
        before = await self.counts()

        def completion(read, **changes):
            size = 4 * read.len_dw
            fields = dict(fmt=FMT_3DW_DATA, typ=TYPE_CPL, tc=read.tc, attr=read.attr, length=read.len_dw,
                          req_id=read.req_id, tag=read.tag, cpl_id=HOST_ID, status=CPL_SC, byte_count=size,
                          addr=read.addr & 0x7F, data=bytes(size))
            fields.update(changes)
            return Tlp(**fields)

        cases = [(0x4000, "byte count 4", lambda read: dict(byte_count=4)),
                 (0x4048, "lower address off by 8", lambda read: dict(addr=(read.addr ^ 8) & 0x7F))]
        for offset, what, change in cases:
            tag = self.issue(FABRIC, offset, Kind.FETCHADD, amount(3))
            await self.wait_for(lambda: self.emulated_reads(far_host, offset), "the read never reached host B")
            pending = self.emulated_reads(far_host, offset)[0]
            pending.dropped = True
            far_host.send_raw(completion(pending.tlp, **change(pending.tlp)))
            await self.wait([tag])
            self.check_status(tag, CPL_CA, f"emulated FetchAdd whose read got a completion with {what}")
            before = await self.counted(before, Err.BAD_CPL)
        await self.cycles(200)
        assert not far_host.writes, f"{len(far_host.writes)} writes reached host B after bad completions"

        # same line again
        far_host.hold = False
        for offset, _, _ in cases:
            payload = amount(5)
            expected = self.expect("a", FABRIC, offset, Kind.FETCHADD, payload)
            tag = self.issue(FABRIC, offset, Kind.FETCHADD, payload)
            await self.wait([tag])
            self.check_old(tag, expected, what="FetchAdd after a bad completion")
        await self.quiet()
        self.check_far_memory()
        self.finish()
