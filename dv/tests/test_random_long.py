"""A long random mix of everything from both hosts, on fixed seeds."""

from bench import FAR, HOST_ID, SIDES, case, random_bytes
from model import Tlp, mem_read, mem_write
from model.regs import REG_CPL_TIMEOUT, REG_DB_RING, REG_SPAD_OUT
from model.tlp import CPL_CA, CPL_CRS, CPL_SC, CPL_UR
from mix import DATA, MPS, NONE, POSTED, READ_ONLY, SYNC_AREA, MixBase
from test_atomics import DIRECT, FABRIC, LINE, LOOKUP, LOOKUP_FABRIC, REGION_LOG2
from test_posted import random_write

SILENT_PAGE = (0x7000, 0x8000)
FAULTY_PAGE = (0x6000, 0x7000)
FAULTY_LINE = 3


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
                link_at = self.random_drop(20, 150)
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
            await self.epoch(160, 0.05, link_at=self.random_drop(10, 120))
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
                link_at = self.random_drop(20, 150)
            await self.epoch(250, 0.05, link_at=link_at)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.finish()


@case("test_random_long_timeouts", timeout_us=200000)
class RandomLongTimeouts(MixBase):
    """The far hosts never answer reads of one 4 KiB page, so reads of it time out under the full
    random mix. The completion timeout is 10 us on both sides, and the silent reads of each host
    are few enough that the tags held in quarantine leave most of the tag table free."""

    timeout_us = 10

    async def scenario(self):
        await self.prepare()
        for side in SIDES:
            await self.reg_write(side, REG_CPL_TIMEOUT, self.timeout_us)
            self.far_hosts[side].shape = self.silence(side)
        self.silent_left = {side: max(1, self.env.params.n_tag // 8) for side in SIDES}
        self.traffic_policies()
        for _ in range(5):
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
        if self.silent_left[side] and self.rng.random() < 0.1:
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


@case("test_random_long_far_errors", timeout_us=200000)
class RandomLongFarErrors(MixBase):
    """The far hosts answer reads of one page and atomics of one hot line with UR, CA or CRS, or
    with poisoned data, now and then, under the full random mix with link drops. Such requests
    are checked by the model alone, and every other request as usual."""

    link_events = True

    async def scenario(self):
        await self.prepare()
        self.memory_exact = False
        for side in SIDES:
            far_host = self.far_hosts[side]
            far_host.shape = self.faults(side)
            far_host.atomic_status = self.atomic_status(side)
            far_host.atomic_poison = self.atomic_poison(side)
        self.traffic_policies()
        for number in range(12):
            link_at = None
            if number % 3 == 2:
                link_at = self.random_drop(20, 150)
            await self.epoch(250, 0.05, link_at=link_at)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.finish()

    def faulty(self, side, address):
        base = self.regions[(side, DIRECT)][0]
        line = base + LINE * FAULTY_LINE
        return base + FAULTY_PAGE[0] <= address < base + FAULTY_PAGE[1] or line <= address < line + LINE

    def faults(self, side):
        def shape(pending):
            if not self.faulty(side, pending.tlp.addr):
                return
            for chunk in pending.chunks:
                roll = self.rng.random()
                if roll < 0.1:
                    chunk.status = self.rng.choice((CPL_UR, CPL_CA, CPL_CRS))
                elif roll < 0.25:
                    chunk.poison = True
        return shape

    def atomic_status(self, side):
        def status(tlp):
            if self.faulty(side, tlp.addr) and self.rng.random() < 0.2:
                return self.rng.choice((CPL_UR, CPL_CA, CPL_CRS))
            return CPL_SC
        return status

    def atomic_poison(self, side):
        return lambda tlp: self.faulty(side, tlp.addr) and self.rng.random() < 0.15

    def record(self, side, tag, what, item, expect, compare=None):
        request = super().record(side, tag, what, item, expect, compare)
        address = Tlp.from_words(item.words).addr
        for place in (DIRECT, FABRIC):
            offset = address - self.window_address(side, 0, place)
            if FAULTY_PAGE[0] <= offset < FAULTY_PAGE[1] or LINE * FAULTY_LINE <= offset < LINE * (FAULTY_LINE + 1):
                request.exposed = True
        return request


@case("test_random_long_lookup", timeout_us=200000)
class RandomLongLookup(MixBase):
    """The full random mix with link drops, with writes, reads and atomics of both modes spread
    over a direct window and two lookup entries onto one segment, one of them fabric-only."""

    link_events = True
    places = (DIRECT, FABRIC, LOOKUP, LOOKUP_FABRIC)

    async def setup(self, side="a", lookup=False, **options):
        await super().setup(side, lookup=True, **options)

    async def scenario(self):
        await self.prepare()
        self.traffic_policies()
        for number in range(12):
            link_at = None
            if number % 3 == 2:
                link_at = self.random_drop(20, 150)
            await self.epoch(250, 0.05, link_at=link_at)
            self.check_memory()
            self.end_epoch()
        self.calm()
        self.log.info("operations %s", self.counts)
        self.finish()

    def place_address(self, side, place, offset):
        return self.bar(side, 2) + self.bar2_offset(place, offset)

    def op_write(self, side):
        place = self.rng.choice((DIRECT, LOOKUP))
        offset, count = random_write(self.rng, MPS[side], POSTED[1] - POSTED[0])
        offset += POSTED[0]
        data = random_bytes(self.rng, count)
        item = self.send(side, mem_write(self.place_address(side, place, offset), data, HOST_ID), bar=2)
        self.shadow_of(side, place)[offset:offset + count] = data
        self.record(side, None, f"{place} write", item, NONE)

    def op_read(self, side):
        place = self.rng.choice((DIRECT, LOOKUP))
        offset, count = self.read_span(*READ_ONLY)
        tag = self.take_tag(side)
        item = self.send(side, mem_read(self.place_address(side, place, offset), count, HOST_ID, tag), bar=2)
        self.record(side, tag, f"{place} read", item, DATA, bytes(self.shadow_of(side, place)[offset:offset + count]))

    def check_memory(self):
        super().check_memory()
        for side in SIDES:
            address, memory = self.regions[(side, LOOKUP)]
            actual = bytes(memory[:1 << REGION_LOG2])
            errors = self.model.atomics.memory_errors(FAR[side], address, actual)
            assert not errors, f"lookup segment of host {FAR[side]} differs from the model: {errors[0]}"


@case("test_random_long_short_drops", timeout_us=200000)
class RandomLongShortDrops(MixBase):
    """Mostly long reads from both hosts with heavy TX backpressure, so completions queue deep in
    the bridge, and a drop of 1 to 20 cycles of either link in every epoch. Completions of the old
    link must never reach its host after the drop."""

    link_events = True
    weights = {"write": 10, "read": 40, "read_posted": 10, "atomic": 8, "sync": 6, "register": 4, "bad": 0}

    async def scenario(self):
        await self.prepare()
        self.traffic_policies(tx=0.6)
        for _ in range(12):
            side = self.rng.choice(SIDES)
            await self.epoch(160, 0.0, link_at=(self.rng.randrange(40, 140), side, self.rng.randint(1, 20)))
            self.check_memory()
            self.end_epoch()
        self.calm()
        await self.epoch(60, 0.0)
        self.log.info("operations %s", self.counts)
        self.finish()

    def read_span(self, low, high, largest=512):
        while True:
            count = self.rng.choice((self.rng.randint(1, 64), self.rng.randint(256, largest), largest))
            offset = self.rng.randrange(low, high - count)
            if (offset & 0xFFF) + count + 3 <= 0x1000 and count not in (4, 8, 16):
                return offset, count
