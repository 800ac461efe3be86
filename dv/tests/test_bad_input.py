"""Bad input of every kind from both hosts under load."""

from bench import case
from mix import MixBase


@case("test_bad_input_under_load", timeout_us=60000)
class BadInputUnderLoad(MixBase):
    """Both hosts send writes, reads, atomics, BAR4 and register traffic with backpressure, and a
    quarter of their TLPs are bad input of every kind. Every good request is answered with its own
    data, every bad one as the classification table says, and the far memories end as expected."""

    async def scenario(self):
        await self.prepare()
        self.traffic_policies()
        for _ in range(4):
            await self.epoch(150, 0.25)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.check_credits()
        self.finish()
