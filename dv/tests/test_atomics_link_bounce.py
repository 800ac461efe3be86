"""Emulated atomics toward host B while link B drops for a few cycles, then the same line again."""

from env.controller import Policy
from model import Kind
from model.tlp import CPL_CA, CPL_SC
from bench import case
from test_atomics import FABRIC, LINE, AtomicBase, operands

FIRST_KINDS = [(Kind.SWAP, 8), (Kind.CAS, 8), (Kind.FETCHADD, 4), (Kind.SWAP, 4), (Kind.FETCHADD, 8),
               (Kind.CAS, 4)]
LATER_KINDS = [(Kind.FETCHADD, 8), (Kind.CAS, 8), (Kind.SWAP, 8)]


@case("test_atomics_link_bounce", timeout_us=60000)
class AtomicsLinkBounce(AtomicBase):
    """An emulated atomic through the fabric-only window has its read held at host B. The read
    data is let go 0 to 15 cycles before link B drops for 3 to 6 cycles, or the atomic's write
    waits at egress B when it drops. The atomic must end with its old value or with Completer
    Abort, once, and a write that was not sent before the drop must never reach host B. Three
    atomics to the same line follow once the side is up again and must see the line as the
    model has it."""

    async def scenario(self):
        await self.setup(hold=True)
        far_host = self.far_hosts["a"]
        ctl_b = self.env.ctl["b"]
        plan = [("read", delay, 3 + delay % 4) for delay in range(16)]
        plan += [("write", delay, 3 + delay % 4) for delay in range(0, 8, 2)]
        for index, (wait, delay, bounce) in enumerate(plan):
            offset = 0x6000 + LINE * index + 8 * (index % 4)
            kind, size = FIRST_KINDS[index % len(FIRST_KINDS)]
            old = bytes(self.shadow_of("a", FABRIC)[offset:offset + size])
            first = self.issue(FABRIC, offset, kind, operands(self.rng, kind, size, old, hit=True))
            await self.wait_for(lambda: far_host.reads, "the atomic's read never reached host B")
            if wait == "write":
                ctl_b.tx_backpressure = Policy(self.rng, 1.0, 1)
            await far_host.release()
            await self.cycles(delay)

            ctl_b.set_link(0)
            down = self.cycle
            await self.cycles(bounce)
            ctl_b.set_link(1)
            ctl_b.tx_backpressure = Policy(self.rng, 0.0, 1)
            far_host.reads.clear()
            await self.wait([first], timeout=2000)
            _, cycle = self.catchers["a"].got[first][0]
            name = f"{kind.name}-{8 * size} {wait} {delay} {bounce}"
            assert cycle - down <= 400, f"{name}: answered {cycle - down} cycles after the drop"
            await self.cycles(300)
            status, _, _ = self.result(first)
            assert status in (CPL_SC, CPL_CA), f"{name}: status {status}"
            await self.quiet()

            # the model knows whether the write landed
            errors = self.model.atomics.memory_errors("b", self.far_address("a", FABRIC, offset & ~(LINE - 1)),
                                                      bytes(self.line_of(offset)))
            assert not errors, f"{name}: {errors[0]}"
            self.adopt_line(offset)

            far_host.hold = False
            later = []
            for later_kind, later_size in LATER_KINDS:
                where = offset & ~(LINE - 1) | (0x20 if later_size == 8 else 0x30)
                current = bytes(self.shadow_of("a", FABRIC)[where:where + later_size])
                payload = operands(self.rng, later_kind, later_size, current, hit=True)
                later.append((self.issue(FABRIC, where, later_kind, payload),
                              self.expect("a", FABRIC, where, later_kind, payload)))
            await self.wait([tag for tag, _ in later], timeout=4000)
            for tag, expected in later:
                self.check_old(tag, expected, what=f"{name}: later atomic")
            await self.quiet()
            assert len(self.catchers["a"].got[first]) == 1, f"{name}: the first atomic was answered twice"
            far_host.hold = True

        # Refused in the down state: X comes right after the link returns and is refused, Y comes
        # once the side is up and runs. X's Completer Abort is held at TX A until Y's write has left.
        ctl_a = self.env.ctl["a"]
        far_host.hold = False
        for index, (kind, size) in enumerate(((Kind.SWAP, 4), (Kind.SWAP, 8), (Kind.FETCHADD, 8))):
            offset = 0x7000 + LINE * index
            ctl_b.set_link(0)
            await self.cycles(4)
            ctl_b.set_link(1)
            ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
            refused = self.issue(FABRIC, offset, kind, operands(self.rng, kind, size))
            await self.cycles(150)
            payload = operands(self.rng, kind, size)
            taken = self.issue(FABRIC, offset, kind, payload)
            await self.cycles(150)
            ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.wait([refused, taken], timeout=2000)
            name = f"{kind.name}-{8 * size} refused in the down state"
            assert self.result(refused)[0] == CPL_CA, f"{name}: status {self.result(refused)[0]}"
            self.check_old(taken, self.expect("a", FABRIC, offset, kind, payload), what=name)
            await self.quiet()
        self.check_far_memory()
        self.finish()

    async def wait_for(self, condition, what, timeout=3000):
        ok = await self.env.engine.wait_until(condition, timeout)
        assert ok, what

    def line_of(self, offset):
        address, memory = self.regions[("a", FABRIC)]
        begin = offset & ~(LINE - 1)
        return memory[begin:begin + LINE]

    def adopt_line(self, offset):
        begin = offset & ~(LINE - 1)
        self.shadow_of("a", FABRIC)[begin:begin + LINE] = bytes(self.line_of(offset))
