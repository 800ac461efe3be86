"""RX sequences for the controllers' sequencers"""

import random

from pyuvm import uvm_sequence

from .items import RxTlpItem


class RxSequence(uvm_sequence):
    """Sends the given RxTlpItems in order; subclasses override make_items()"""

    def __init__(self, name="rx_seq", items=None, wait_sent=False):
        super().__init__(name)
        self.items = list(items or [])
        self.wait_sent = wait_sent

    def make_items(self):
        return self.items

    async def body(self):
        sent = []
        for item in self.make_items():
            await self.start_item(item)
            await self.finish_item(item)
            sent.append(item)
        if self.wait_sent:
            for item in sent:
                await item.done.wait()


class PostedStreamSequence(RxSequence):
    """A run of memory writes into one BAR of `side`, at random or fixed sizes and offsets"""

    def __init__(self, env, side, count, base, span, sizes=(4, 64, 512), bar_index=2,
                 aligned=False, seed=0, name="posted_stream"):
        super().__init__(name)
        self.env = env
        self.side = side
        self.count = count
        self.base = base
        self.span = span
        self.sizes = sizes
        self.bar_index = bar_index
        self.aligned = aligned
        self.rng = random.Random(seed)

    def make_items(self):
        for _ in range(self.count):
            size = self.rng.choice(self.sizes)
            page = self.rng.randrange(0, max(self.span // 0x1000, 1)) * 0x1000
            start = 0 if self.aligned else self.rng.randrange(0, 0x1000 - size + 1)
            if self.aligned:
                start = self.rng.randrange(0, (0x1000 - size) // 64 + 1) * 64
            data = bytes(self.rng.getrandbits(8) for _ in range(size))
            yield self.env.mem_write_item(self.side, self.bar_index, self.base + page + start, data)
