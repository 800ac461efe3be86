"""Link drops of either side at random moments of mixed traffic."""

from bench import case
from test_atomics import DIRECT
from mix import MixBase


@case("test_link_drops_random", timeout_us=120000)
class LinkDropsRandom(MixBase):
    """The link of either side drops at a random moment of mixed traffic from both hosts, for 1 to
    300 cycles, eight times. Requests that meet a drop end as the specification allows, the
    model checks every TLP, and traffic after each drop is answered in full."""

    link_events = True

    async def scenario(self):
        await self.prepare()
        self.traffic_policies()
        for _ in range(8):
            await self.epoch(120, 0.0, link_at=self.random_drop(20, 100))
            self.check_memory()
            self.end_epoch()
        self.calm()
        await self.epoch(60, 0.0)
        self.log.info("operations %s", self.counts)
        self.finish()


@case("test_link_drops_random_native", timeout_us=120000)
class LinkDropsRandomNative(LinkDropsRandom):
    """The same with native atomics only, so the drops meet no emulated read-modify-write."""

    places = (DIRECT,)
