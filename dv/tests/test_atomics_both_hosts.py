"""Atomics and reads from both hosts at once."""

from bench import case
from mix import MixBase


@case("test_atomics_and_reads_both_hosts", timeout_us=60000)
class AtomicsAndReadsBothHosts(MixBase):
    """Native and emulated atomics on hot lines and reads of other lines from both hosts at once,
    with TX backpressure on both sides. Each host's atomics return the values of its arrival order
    and both far memories end as expected."""

    weights = {"write": 0, "read": 18, "read_posted": 0, "atomic": 14, "sync": 0, "register": 0, "bad": 0}

    async def scenario(self):
        await self.prepare()
        self.traffic_policies(rx=0.0, msix=0.0)
        for _ in range(4):
            await self.epoch(120, 0.0)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.finish()
