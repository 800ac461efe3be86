"""Requests that meet a drop of the far side's link."""

from model import mem_read
from model.tlp import CPL_CA, CPL_UR
from bench import HOST_ID, case
from test_atomics import DIRECT
from test_linkdown import BounceBase


@case("test_poisoned_read_before_far_drop", timeout_us=30000)
class PoisonedReadBeforeFarDrop(BounceBase):
    """A poisoned read of host A through a window has just entered the bridge when link B drops,
    zero to four cycles after its last beat. The bridge may refuse it as peer down or as
    poisoned, so it ends with Completer Abort or Unsupported Request, and the model checks which
    outcomes are allowed."""

    async def scenario(self):
        await self.setup()
        for delay in range(5):
            tag = self.tag()
            address = self.bar("a", 2) + self.bar2_offset(DIRECT, 0x2000 + 0x100 * delay + 0x17)
            item = self.send("a", mem_read(address, 16, HOST_ID, tag, ep=1), bar=2)
            await self.wait_for(lambda: item.end_cycle is not None, "the read never entered the bridge")
            if delay:
                await self.cycles(delay)
            await self.bounce("b", 4)
            await self.wait([tag], timeout=5000)
            seen, _, _ = self.result(tag)
            assert seen in (CPL_UR, CPL_CA), f"{delay} cycles before the drop: status {seen}"
            await self.cycles(300)
        await self.quiet(timeout=60000)
        self.finish()
