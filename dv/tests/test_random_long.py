"""A long random mix of everything from both hosts, on fixed seeds."""

from bench import HOST_ID, SIDES, case, random_bytes
from model import mem_read, mem_write
from model.regs import REG_CPL_TIMEOUT, REG_DB_RING, REG_SPAD_OUT
from model.tlp import CPL_CA
from mix import DATA, NONE, READ_ONLY, SYNC_AREA, MixBase
from test_atomics import DIRECT

SILENT_PAGE = (0x7000, 0x8000)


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


@case("test_random_long_atomic_bounces", timeout_us=200000)
class RandomLongAtomicBounces(MixBase):
    """Mostly atomics of both modes on the hot lines, with reads and writes among them, and a link
    drop of either side in every epoch, so drops meet locked lines, parked requests and emulated
    read-modify-writes at every stage."""

    link_events = True
    weights = {"write": 12, "read": 8, "read_posted": 2, "atomic": 40, "sync": 6, "register": 2, "bad": 0}

    async def scenario(self):
        await self.prepare()
        self.traffic_policies()
        for _ in range(12):
            side = self.rng.choice(SIDES)
            down = self.rng.choice((self.rng.randint(1, 8), self.rng.randint(9, 300)))
            await self.epoch(160, 0.05, link_at=(self.rng.randrange(10, 120), side, down))
            self.check_memory()
            self.end_epoch()
        self.calm()
        await self.epoch(60, 0.0)
        self.log.info("operations %s", self.counts)
        self.finish()


@case("test_random_long_local_burst", timeout_us=200000)
class RandomLongLocalBurst(MixBase):
    """Local posted writes at full rate: BAR4 stores, scratchpad writes of one and two dwords and
    doorbell rings back to back with no idle RX beat, mixed with BAR4 atomics and reads, register
    reads and crossing traffic, so reads and crossing TLPs keep waiting behind local writes."""

    weights = {"write": 10, "read": 6, "read_posted": 2, "atomic": 6, "sync": 14, "register": 8, "local": 50,
               "bad": 0}

    async def scenario(self):
        await self.prepare()
        self.traffic_policies(rx=0.0)
        for _ in range(10):
            await self.epoch(300, 0.02, gap=0.0)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.check_credits()
        self.finish()

    def op_local(self, side):
        roll = self.rng.random()
        if roll < 0.6:
            offset = self.rng.randrange(SYNC_AREA[0], SYNC_AREA[1] - 64)
            data = random_bytes(self.rng, self.rng.randint(1, 64))
            item = self.send(side, mem_write(self.bar(side, 4) + offset, data, HOST_ID), bar=4)
            self.record(side, None, "BAR4 write", item, NONE)
        elif roll < 0.9:
            wide = self.rng.random() < 0.5
            offset = REG_SPAD_OUT + (8 * self.rng.randrange(8) if wide else 4 * self.rng.randrange(16))
            value = self.rng.getrandbits(64 if wide else 32)
            self.send(side, self.reg_write_tlp(side, offset, value, wide=wide), bar=0)
        else:
            self.send(side, self.reg_write_tlp(side, REG_DB_RING, 1 << self.rng.randrange(32)), bar=0)


@case("test_random_long_far_splits", timeout_us=200000)
class RandomLongFarSplits(MixBase):
    """The far hosts answer reads with completions cut at random Read Completion Boundaries and
    interleaved between reads, under the full random mix with link drops, so the bridge's
    reassembly and rewriting see every legal shape."""

    link_events = True

    async def scenario(self):
        await self.prepare()
        for side in SIDES:
            self.far_hosts[side].mode = self.rng.choice(("random", "rcb"))
            self.far_hosts[side].interleave = True
        self.traffic_policies()
        for number in range(12):
            link_at = None
            if number % 3 == 2:
                side = self.rng.choice(SIDES)
                down = self.rng.choice((self.rng.randint(1, 8), self.rng.randint(9, 300)))
                link_at = (self.rng.randrange(20, 150), side, down)
            await self.epoch(250, 0.05, link_at=link_at)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.finish()


@case("test_random_long_timeouts", timeout_us=200000)
class RandomLongTimeouts(MixBase):
    """The far hosts never answer reads of one 4 KiB page, so reads of it time out under the full
    random mix. The completion timeout is 20 us on both sides, and the silent reads of each host
    are few enough that the tags held in quarantine leave most of the tag table free."""

    timeout_us = 20

    async def scenario(self):
        await self.prepare()
        for side in SIDES:
            await self.reg_write(side, REG_CPL_TIMEOUT, self.timeout_us)
            self.far_hosts[side].shape = self.silence(side)
        self.silent_left = {side: max(1, self.env.params.n_tag // 8) for side in SIDES}
        self.traffic_policies()
        for _ in range(10):
            await self.epoch(250, 0.05)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.check_credits()
        self.finish()

    def silence(self, side):
        base = self.regions[(side, DIRECT)][0]

        def shape(pending):
            if base + SILENT_PAGE[0] <= pending.tlp.addr < base + SILENT_PAGE[1]:
                pending.dropped = True
        return shape

    def op_read(self, side):
        if self.silent_left[side] and self.rng.random() < 0.05:
            self.silent_left[side] -= 1
            offset, count = self.read_span(*SILENT_PAGE)
            tag = self.take_tag(side)
            item = self.send(side, mem_read(self.window_address(side, offset), count, HOST_ID, tag), bar=2)
            self.record(side, tag, "silent read", item, CPL_CA)
            return
        offset, count = self.read_span(READ_ONLY[0], SILENT_PAGE[0])
        tag = self.take_tag(side)
        item = self.send(side, mem_read(self.window_address(side, offset), count, HOST_ID, tag), bar=2)
        self.record(side, tag, "read", item, DATA, bytes(self.shadow_of(side, DIRECT)[offset:offset + count]))
