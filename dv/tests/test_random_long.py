"""A long random mix of everything from both hosts, on fixed seeds."""

from bench import SIDES, case
from mix import MixBase


@case("test_random_long", timeout_us=400000)
class RandomLong(MixBase):
    """Everything at once for about a minute: writes, reads, atomics of both modes, BAR4 and
    register traffic, doorbells, a tenth of bad input, backpressure everywhere and a link drop in
    every third epoch, on fixed seeds. The model checks every TLP end to end."""

    link_events = True
    epochs = 40

    async def scenario(self):
        await self.prepare()
        self.traffic_policies()
        for number in range(self.epochs):
            link_at = None
            if number % 3 == 2:
                side = self.rng.choice(SIDES)
                down = self.rng.choice((self.rng.randint(1, 8), self.rng.randint(9, 300)))
                link_at = (self.rng.randrange(20, 150), side, down)
            await self.epoch(250, 0.1, link_at=link_at)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.finish()
