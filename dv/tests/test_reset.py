"""Reset in mid-traffic and an access in the first cycle the bridge takes one."""

from env.controller import Policy
from model.regs import EDY_ID_VALUE, REG_ID
from bench import SIDES, case, random_bytes
from responders import Completer, CompletionCatcher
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
