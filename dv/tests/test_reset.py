"""Reset in mid-traffic and an access in the first cycle the bridge takes one."""

from env.controller import Policy
from model import Kind, atomic, mem_read, mem_write
from model.regs import EDY_ID_VALUE, REG_DB_RING, REG_DB_STATUS, REG_ID, REG_SPAD_IN, REG_SPAD_OUT
from model.tlp import CPL_UR
from bench import FAR, HOST_ID, SIDES, case, random_bytes
from responders import Completer, CompletionCatcher
from test_atomics import DIRECT, OFFSET_OF
from mix import MixBase
from test_posted import WIN_LOG2, WIN_OFFSET, PostedBase, random_write

READ_TAGS = list(range(32, 64))
PROBE_TAG = 100


@case("test_reset_mid_traffic", timeout_us=20000)
class ResetMidTraffic(PostedBase):
    """Reset while writes and reads run both ways. The bridge leaves reset empty, takes a register
    read in the first cycle init_done is high, and carries traffic again once windows are set."""

    async def scenario(self):
        for round_index in range(3):
            await self.setup_windows()
            completer = Completer(self, "b")
            catcher = CompletionCatcher(self, "a", READ_TAGS + [PROBE_TAG])
            for side in SIDES:
                self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.3, 3)
            for index in range(120):
                side = SIDES[index % 2]
                offset, count = random_write(self.rng, 512, 1 << WIN_LOG2)
                self.post(side, offset, random_bytes(self.rng, count))
                if index % 4 == 0:
                    tag = READ_TAGS[(index // 4) % len(READ_TAGS)]
                    self.send("a", self.window_read_tlp("a", WIN_OFFSET + offset, 64, tag), bar=2)
            await self.cycles(self.rng.randint(50, 800))

            completer.detach()
            catcher.detach()

            # TLPs still queued at the controllers are abandoned with the reset
            await self.env.reset(cycles=self.rng.randint(1, 20), flush=True)
            self.model.reset(self.cycle)
            catcher = CompletionCatcher(self, "a", [PROBE_TAG])
            probe = self.send("a", self.reg_read_tlp("a", REG_ID, PROBE_TAG), bar=0)
            ctl = self.env.ctl["a"]
            await self.env.engine.wait_until(lambda: ctl.init_done.get() == 1, 2000)
            first = self.cycle
            await self.sent(probe)
            assert probe.start_cycle == first, \
                f"probe sent in cycle {probe.start_cycle}, init_done first high in {first}"
            ok = await self.env.engine.wait_until(lambda: catcher.all_done(), 2000)
            assert ok, "no completion for the register read sent in the first cycle after reset"
            data, good = catcher.data(PROBE_TAG)
            assert good and int.from_bytes(data, "little") == EDY_ID_VALUE, f"probe after reset read {data.hex()}"
            catcher.detach()
            for side in SIDES:
                self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.env.wait_init()
            await self.quiet()
            self.check_credits()
        await self.setup_windows()
        for index in range(40):
            side = SIDES[index % 2]
            offset, count = random_write(self.rng, 512, 1 << WIN_LOG2)
            self.post(side, offset, random_bytes(self.rng, count))
        await self.quiet()
        self.check_memory()
        self.check_credits()


FIRST_KINDS = ("posted", "read", "atomic", "register", "sync", "doorbell")
FIRST_TAGS = list(range(100, 116))


@case("test_reset_every_port_and_first_access", timeout_us=40000)
class ResetEveryPortFirstAccess(MixBase):
    """Reset in the middle of mixed traffic from both hosts, six times. While rst_n is low and
    until init_done rises no port of either side moves: no TX beat, no MSI-X request, and the
    credit-return outputs at zero, as the interface specification requires (Clock and reset).
    Each round both hosts queue one access of every kind, and a different kind goes in the first
    cycle of init_done: a write and a read and an atomic through BAR2 (whose windows reset
    disabled), register and BAR4 accesses and a doorbell ring."""

    # emulated atomics from both hosts have a test of their own
    places = (DIRECT,)

    async def scenario(self):
        self.quiet_ports = []
        self.watched = 0
        self.spad, self.sync_data = {}, {}
        self.env.engine.add(self.watch_ports)
        for round_index, first in enumerate(FIRST_KINDS):
            await self.prepare()
            self.traffic_policies(rx=0.0)
            for _ in range(80):
                self.one_operation(self.rng.choice(SIDES))
                if self.rng.random() < 0.3:
                    await self.cycles(self.rng.randrange(1, 4))
            await self.cycles(self.rng.randint(20, 300))
            self.finish()

            watched = self.watched
            length = self.rng.randint(1, 20)
            await self.env.reset(cycles=length, flush=True)
            self.reset_model()
            self.calm()
            catchers = {side: CompletionCatcher(self, side, FIRST_TAGS) for side in SIDES}
            plans = {side: self.first_accesses(side, FIRST_KINDS.index(first) + offset)
                     for offset, side in enumerate(SIDES)}
            rise = {}
            for side in SIDES:
                ctl = self.env.ctl[side]
                await self.env.engine.wait_until(lambda: ctl.init_done.get() == 1, 2000)
                rise[side] = self.cycle
            for side in SIDES:
                item, kind = plans[side][0][0], plans[side][0][1]
                await self.sent(item)
                assert item.start_cycle == rise[side], (f"round {round_index}: the {kind} access of host {side} "
                                                        f"went in cycle {item.start_cycle}, init_done rose in "
                                                        f"{rise[side]}")
            await self.quiet()
            for side in SIDES:
                await self.check_first(side, plans[side], catchers[side])
                catchers[side].detach()
            assert self.watched - watched > length, "the ports were not watched through the reset"
            assert not self.quiet_ports, f"round {round_index}: {self.quiet_ports[0]}"
            self.check_credits()
            del self.regions

    def watch_ports(self, cycle):
        in_reset = not int(self.env.dut.rst_n.value)
        for side in SIDES:
            ctl = self.env.ctl[side]
            if not in_reset and ctl.init_done.get():
                continue
            self.watched += 1
            moving = [name for name, value in (("TX valid", ctl.tx_valid.get()), ("MSI-X valid", ctl.msix_valid.get()))
                      if value]
            moving += [f"{key} return" for key, pin in ctl.return_pins.items() if pin.get()]
            if in_reset and ctl.init_done.get():
                moving.append("init_done")
            if moving:
                state = "in reset" if in_reset else "before init_done"
                self.quiet_ports.append(f"side {side} cycle {cycle} {state}: {', '.join(moving)}")

    def first_accesses(self, side, start):
        """One access of every kind, queued during reset, the kind at `start` first."""
        window = self.bar(side, 2) + OFFSET_OF[DIRECT]
        sync = self.bar(side, 4) + 0x800 + 0x40 * SIDES.index(side)
        tags = iter(FIRST_TAGS)
        plan = []
        for kind in FIRST_KINDS[start % 6:] + FIRST_KINDS[:start % 6]:
            if kind == "posted":
                plan.append((self.send(side, mem_write(window + 0x100, random_bytes(self.rng, 32), HOST_ID), bar=2),
                             kind, None))
            elif kind == "read":
                tag = next(tags)
                plan.append((self.send(side, mem_read(window + 0x200, 64, HOST_ID, tag), bar=2), kind, tag))
            elif kind == "atomic":
                tag = next(tags)
                tlp = atomic(Kind.FETCHADD, window + 0x40, (1).to_bytes(8, "little"), HOST_ID, tag)
                plan.append((self.send(side, tlp, bar=2), kind, tag))
            elif kind == "register":
                self.spad[side] = self.rng.getrandbits(32)
                plan.append((self.send(side, self.reg_write_tlp(side, REG_SPAD_OUT + 4 * 5, self.spad[side]), bar=0),
                             kind, None))
                tag = next(tags)
                plan.append((self.send(side, self.reg_read_tlp(side, REG_ID, tag), bar=0), "register read", tag))
            elif kind == "sync":
                self.sync_data[side] = random_bytes(self.rng, 8)
                plan.append((self.send(side, mem_write(sync, self.sync_data[side], HOST_ID), bar=4), kind, None))
                tag = next(tags)
                plan.append((self.send(side, mem_read(sync, 8, HOST_ID, tag), bar=4), "BAR4 read", tag))
            else:
                plan.append((self.send(side, self.reg_write_tlp(side, REG_DB_RING, 1 << 9), bar=0), kind, None))
        return plan

    async def check_first(self, side, plan, catcher):
        for item, kind, tag in plan:
            if tag is None:
                continue
            got = catcher.got[tag]
            statuses = [cpl.status for cpl, _ in got]
            if kind in ("read", "atomic"):
                assert statuses == [CPL_UR], f"host {side}: {kind} through a disabled window ended with {statuses}"
            else:
                data, good = catcher.data(tag)
                assert good, f"host {side}: {kind} ended with {statuses}"
                if kind == "register read":
                    assert int.from_bytes(data, "little") == EDY_ID_VALUE, f"host {side}: ID read {data.hex()}"
                else:
                    assert data == self.sync_data[side], f"host {side}: BAR4 read {data.hex()} after its write"
        spad = await self.reg_read(FAR[side], REG_SPAD_IN + 4 * 5)
        assert spad == self.spad[side], f"side {FAR[side]}: SPAD_IN 5 reads {spad:#x}, host {side} wrote {self.spad[side]:#x}"
        status = await self.reg_read(FAR[side], REG_DB_STATUS)
        assert status >> 9 & 1, f"side {FAR[side]}: DB_STATUS {status:#x} without the ring of host {side}"
        await self.reg_write(FAR[side], REG_DB_STATUS, 1 << 9)
