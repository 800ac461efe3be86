"""Cases of the message model for atomics, as top-level tests."""

from env.controller import Policy
from model import Kind
from model.regs import REG_CPL_TIMEOUT
from model.tlp import CPL_CA, CPL_SC
from bench import case, random_bytes
from test_atomics import DIRECT, FABRIC, LINE, OFFSET_OF, AtomicBase

ONE = (1).to_bytes(8, "little")


def amount(value):
    return value.to_bytes(8, "little")


class ProtocolBase(AtomicBase):
    def held_reads(self, far_host, size=8):
        return [pending for pending in far_host.reads if not pending.finished and pending.tlp.len_dw * 4 == size]

    async def wait_for(self, condition, what, timeout=3000):
        ok = await self.env.engine.wait_until(condition, timeout)
        assert ok, what

    def check_sequence(self, plan, offset, place=DIRECT):
        """Atomics of one address that executed in arrival order."""
        for tag, payload in plan:
            expected = self.expect("a", place, offset, Kind.FETCHADD, payload)
            self.check_old(tag, expected, what=f"FetchAdd of {int.from_bytes(payload, 'little')}")


@case("test_m1_restamp_at_lock_exit", timeout_us=30000)
class M1RestampAtLockExit(ProtocolBase):
    """An emulated FetchAdd and then a native one to the same line. The native one waits at the
    head of the crossing queue for a lock entry until the emulated one's write has its number, and
    must still leave after that write. A second round parks the native one in the side queue."""

    async def scenario(self):
        entries = await self.lock_entries()
        await self.setup(hold=True, hold_atomics=True, tags=list(range(128, 128 + entries + 16)))
        far_host = self.far_hosts["a"]
        offset = 0

        # lock table full: the emulated one and natives on other lines
        emulated = self.issue(FABRIC, offset, Kind.FETCHADD, amount(3))
        await self.wait_for(lambda: self.held_reads(far_host), "the emulated FetchAdd's read never reached host B")
        others = [(self.issue(DIRECT, LINE * line, Kind.FETCHADD, ONE), LINE * line) for line in range(1, entries)]
        spare = self.issue(DIRECT, LINE * (entries + 4), Kind.FETCHADD, ONE)
        native = self.issue(DIRECT, offset, Kind.FETCHADD, amount(5))
        await self.wait_for(lambda: len(far_host.atomics) >= entries - 1, "the lock table never filled")
        await self.cycles(200)
        assert len(far_host.atomics) == entries - 1, f"{len(far_host.atomics)} natives sent with the table full"

        # the emulated one finishes, the spare one takes its entry, the native one needs another
        await far_host.release(predicate=lambda pending: pending.tlp.len_dw == 2)
        await self.wait_for(lambda: len(far_host.atomics) >= entries, "no atomic took the freed entry")
        await far_host.release_atomics(limit=1)
        await self.wait_for(lambda: len(far_host.atomics) >= entries + 1, "the native FetchAdd never left")
        far_host.hold = far_host.hold_atomics = False
        await far_host.release()
        await far_host.release_atomics()
        await self.wait([emulated, native, spare] + [tag for tag, _ in others])
        self.check_sequence([(emulated, amount(3)), (native, amount(5))], offset)
        for tag, other in others:
            self.check_sequence([(tag, ONE)], other)
        self.check_sequence([(spare, ONE)], LINE * (entries + 4))

        # second round through the side queue
        far_host.hold = far_host.hold_atomics = True
        emulated = self.issue(FABRIC, offset, Kind.FETCHADD, amount(7))
        await self.wait_for(lambda: self.held_reads(far_host), "the second emulated read never reached host B")
        native = self.issue(DIRECT, offset, Kind.FETCHADD, amount(11))
        await self.cycles(300)
        assert not far_host.held_atomics(), "the native FetchAdd left while the line was locked"
        far_host.hold = far_host.hold_atomics = False
        await self.wait([emulated, native])
        self.check_sequence([(emulated, amount(7)), (native, amount(11))], offset)
        await self.quiet()
        self.check_far_memory()
        self.finish()


@case("test_m2_engine_write_in_sequence", timeout_us=30000)
class M2EngineWriteInSequence(ProtocolBase):
    """Egress B is short of posted data credit with a backlog of long writes when an emulated
    FetchAdd's write gets its number. The native FetchAdd to the line parked behind it leaves after
    the engine's write, and a flag write posted later may leave on either side of it."""

    async def scenario(self):
        ctl_b = self.env.ctl["b"]
        ctl_b.set_tx_credits(init={"ph": 8, "pd": 64})
        await self.setup(hold=True)
        far_host = self.far_hosts["a"]
        offset = 0x400
        ctl_b.starve("p", True)

        emulated = self.issue(FABRIC, offset, Kind.FETCHADD, amount(2))
        await self.wait_for(lambda: self.held_reads(far_host), "the emulated FetchAdd's read never reached host B")
        native = self.issue(DIRECT, offset, Kind.FETCHADD, amount(9))
        shadow = self.shadow_of("a", DIRECT)
        for index in range(12):
            data = random_bytes(self.rng, 256)
            where = 0x4000 + 0x100 * index
            self.send("a", self.window_write_tlp("a", OFFSET_OF[DIRECT] + where, data), bar=2)
            shadow[where:where + 256] = data
        await self.cycles(200)
        await far_host.release(predicate=lambda pending: pending.tlp.len_dw == 2)
        await self.cycles(100)
        flag = random_bytes(self.rng, 4)
        self.send("a", self.window_write_tlp("a", OFFSET_OF[DIRECT] + 0x8000, flag), bar=2)
        shadow[0x8000:0x8004] = flag
        await self.cycles(200)
        assert not self.catchers["a"].got[emulated], "the emulated FetchAdd completed before its write could leave"

        ctl_b.starve("p", False)
        ctl_b.set_tx_credits(init={"ph": 32, "pd": 512})
        far_host.hold = False
        await self.wait([emulated, native])
        self.check_sequence([(emulated, amount(2)), (native, amount(9))], offset)
        await self.quiet()
        self.check_far_memory()
        self.finish()


@case("test_m3_timed_out_native_keeps_line", timeout_us=30000)
class M3TimedOutNativeKeepsLine(ProtocolBase):
    """A native FetchAdd times out at 1 us while host B holds its completion, and an emulated
    FetchAdd to the line is parked behind it. The emulated one stays parked until the late
    completion arrives, then reads the value the native one left."""

    async def scenario(self):
        await self.setup(hold_atomics=True)
        far_host = self.far_hosts["a"]
        await self.reg_write("a", REG_CPL_TIMEOUT, 1)
        offset = 0x500
        native = self.issue(DIRECT, offset, Kind.FETCHADD, amount(6))
        await self.wait_for(lambda: far_host.atomics, "the native FetchAdd never reached host B")
        start = far_host.atomics[0].cycle
        await self.cycles(350 - (self.cycle - start))
        emulated = self.issue(FABRIC, offset, Kind.FETCHADD, amount(10))
        await self.wait([native], timeout=2000)
        status, _, _ = self.result(native)
        assert status == CPL_CA, f"the held native FetchAdd ended with {status}"
        await self.cycles(60)
        assert not self.held_reads(far_host) and not far_host.writes, \
            "the emulated FetchAdd took the line while the timed-out native one could still execute"
        await far_host.release_atomics()
        await self.wait([emulated], timeout=2000)

        # the late native one executed at host B before the emulated one read the line
        self.expect("a", DIRECT, offset, Kind.FETCHADD, amount(6))
        self.check_sequence([(emulated, amount(10))], offset)
        await self.quiet()
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)
        self.check_far_memory()
        self.finish()


@case("test_m4_native_timeout_tag_quarantine", timeout_us=60000)
class M4NativeTimeoutTagQuarantine(ProtocolBase):
    """A native FetchAdd times out at 1 us after host B executed it. Reads through more than the
    tag count then pass, and none is issued on the atomic's tag before its late completion, which
    never reaches host A."""

    async def scenario(self):
        await self.setup(hold_atomics=True)
        far_host = self.far_hosts["a"]
        await self.reg_write("a", REG_CPL_TIMEOUT, 1)
        native = self.issue(DIRECT, 0x600, Kind.FETCHADD, amount(4))
        self.free_tags["a"].remove(native)
        await self.wait([native], timeout=2000)
        assert self.result(native)[0] == CPL_CA, f"the held native FetchAdd ended with {self.result(native)[0]}"
        stale_tag = far_host.atomics[0].tlp.tag
        await self.reg_write("a", REG_CPL_TIMEOUT, 50000)

        wave = 48
        waves = (2 * self.env.params.n_tag + wave - 1) // wave
        for number in range(waves):
            tags = [self.read(DIRECT, 0x1000 + 0x40 * ((number * wave + index) % 512), 32) for index in range(wave)]
            await self.wait(tags)
            for tag in tags:
                assert self.result_ok(tag), f"read tag {tag} failed"
        reused = [pending for pending in far_host.reads if pending.tlp.tag == stale_tag]
        assert not reused, f"bridge tag {stale_tag} was reused at cycle {reused[0].cycle} before its late completion"

        await far_host.release_atomics()
        await self.cycles(300)
        assert len(self.catchers["a"].got[native]) == 1, "the late completion reached host A"
        self.expect("a", DIRECT, 0x600, Kind.FETCHADD, amount(4))
        await self.quiet()
        self.check_far_memory()
        self.finish()

    def result_ok(self, tag):
        got = self.catchers["a"].got[tag]
        return got and all(cpl.status == CPL_SC for cpl, _ in got)


@case("test_m5_requester_drop_with_atomics", timeout_us=30000)
class M5RequesterDropWithAtomics(ProtocolBase):
    """A native FetchAdd, an emulated FetchAdd and a read of host A are held at host B when link A
    drops. After the link returns host A reuses the tags. The held completions are then released:
    none reaches host A, the emulated one still writes, and the new requests get their own values."""

    async def scenario(self):
        await self.setup(hold=True, hold_atomics=True)
        far_host = self.far_hosts["a"]
        native = self.issue(DIRECT, 0x700, Kind.FETCHADD, amount(3))
        emulated = self.issue(FABRIC, 0x740, Kind.FETCHADD, amount(5))
        read = self.read(DIRECT, 0x2000, 64)
        await self.wait_for(lambda: far_host.atomics and len(far_host.reads) >= 2, "requests never reached host B")
        self.env.ctl["a"].set_link(0)
        await self.cycles(100)
        self.env.ctl["a"].set_link(1)
        await self.cycles(200)

        fresh = [self.issue(DIRECT, 0x780, Kind.FETCHADD, amount(7), tag=native),
                 self.issue(FABRIC, 0x7C0, Kind.FETCHADD, amount(9), tag=emulated)]
        await self.cycles(100)
        await far_host.release(predicate=lambda pending: pending is far_host.reads[0] or pending is far_host.reads[1])
        await far_host.release_atomics(predicate=lambda pending: pending is far_host.atomics[0])
        await self.cycles(300)
        leaked = [tag for tag in (native, emulated, read) if self.catchers["a"].got[tag]]
        assert not leaked, f"completions of orphaned requests reached host A: tags {leaked}"

        far_host.hold = far_host.hold_atomics = False
        await self.wait(fresh)
        self.expect("a", DIRECT, 0x700, Kind.FETCHADD, amount(3))
        self.expect("a", FABRIC, 0x740, Kind.FETCHADD, amount(5))
        self.check_sequence([(fresh[0], amount(7))], 0x780)
        self.check_sequence([(fresh[1], amount(9))], 0x7C0, FABRIC)
        await self.quiet()
        self.check_far_memory()
        self.finish()


@case("test_m6_far_drop_before_engine_write", timeout_us=30000)
class M6FarDropBeforeEngineWrite(ProtocolBase):
    """An emulated FetchAdd has its read data while TX B takes nothing, so its write cannot leave.
    Host A gets no old value, and when link B drops it gets Completer Abort within 400 cycles. The
    line keeps its old value."""

    async def scenario(self):
        await self.setup(hold=True)
        far_host = self.far_hosts["a"]
        ctl_b = self.env.ctl["b"]
        offset = 0x800
        emulated = self.issue(FABRIC, offset, Kind.FETCHADD, amount(12))
        await self.wait_for(lambda: self.held_reads(far_host), "the emulated FetchAdd's read never reached host B")
        ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
        await far_host.release()
        await self.cycles(300)
        assert not self.catchers["a"].got[emulated], "the old value left before the engine's write"
        ctl_b.set_link(0)
        down = self.cycle
        ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.wait([emulated], timeout=2000)
        status, _, _ = self.result(emulated)
        _, cycle = self.catchers["a"].got[emulated][0]
        assert status == CPL_CA, f"the emulated FetchAdd ended with {status} after link B dropped"
        assert cycle - down <= 400, f"Completer Abort {cycle - down} cycles after the link drop"
        await self.cycles(200)
        ctl_b.set_link(1)
        await self.cycles(300)
        await self.quiet(credits=False)
        self.check_far_memory()
        self.finish()
