"""Synchronization memory behind BAR4: atomics, reads and writes from both hosts."""

import cocotb

from env.controller import Policy
from model import Kind, Tlp, atomic, mem_read, mem_write
from model.regs import REG_CAPS, REG_ERR_COUNT, REG_ERR_MASK, REG_ERR_STATUS, REG_STATUS
from model.tlp import CPL_SC, CPL_UR
from bench import SIDES, NtbTest, case, random_bytes

# Raw requests carry their own requester ID, so their completions never reach the root complex
RAW_ID = 0x0008
HOT_OFFSET = 0x100
HOT_COUNT = 1024
HOT_TARGET = 2.0
MASK64 = (1 << 64) - 1
STATUS_FAR_DOWN = 1 << 3


class Collector:
    """Takes the completions of raw requests on one side, in the order they leave the bridge."""

    def __init__(self, test, side):
        self.env = test.env
        self.ctl = test.env.ctl[side]
        self.by_tag = {}
        self.items = []
        self.other = self.ctl.tx_forward
        self.ctl.tx_forward = self.take

    def detach(self):
        self.ctl.tx_forward = self.other

    def take(self, item):
        seen = Tlp.from_words(item.words)
        if seen.is_cpl and seen.req_id == RAW_ID:
            self.by_tag.setdefault(seen.tag, []).append((seen, self.env.cycle))
            self.items.append((seen, self.env.cycle))
        else:
            self.other(item)

    def forget(self, tag):
        self.by_tag.pop(tag, None)

    def done(self, tag):
        for cpl, _ in self.by_tag.get(tag, []):
            if cpl.status != CPL_SC or not cpl.has_data:
                return True
            if (cpl.byte_count or 4096) <= cpl.len_dw * 4 - (cpl.addr & 3):
                return True
        return False

    def data(self, tag):
        out = bytearray()
        for cpl, _ in self.by_tag.get(tag, []):
            if cpl.status != CPL_SC:
                return None
            first = cpl.addr & 3
            out += bytes(cpl.data[first:first + min(cpl.byte_count or 4096, cpl.len_dw * 4 - first)])
        return bytes(out)

    def status(self, tag):
        found = self.by_tag.get(tag, [])
        return found[-1][0].status if found else None

    def old_value(self, tag, size):
        cpl = self.by_tag[tag][0][0]
        return int.from_bytes(bytes(cpl.data[:size]), "little") if cpl.status == CPL_SC else None


class SyncBase(NtbTest):
    async def prepare(self):
        """Error requests are masked so that these tests do not depend on the doorbell unit."""
        for side in SIDES:
            await self.reg_write(side, REG_ERR_MASK, 0xFFF)
        caps = await self.reg_read("a", REG_CAPS)
        self.sync_bytes = (1 << ((caps >> 28) + 4)) * 1024
        assert self.sync_bytes == self.env.params.sync_kib * 1024, f"CAPS {caps:#x} against the build's SYNC_KIB"
        self.collect = {side: Collector(self, side) for side in SIDES}
        self.next_tag = {side: 0 for side in SIDES}
        self.items = {side: {} for side in SIDES}

    def tag(self, side):
        tag = self.next_tag[side]
        self.next_tag[side] = (tag + 1) % 256
        self.collect[side].forget(tag)
        return tag

    def address(self, side, offset):
        return self.bar(side, 4) + offset

    def write(self, side, offset, data, **options):
        return self.send(side, mem_write(self.address(side, offset), data, RAW_ID), bar=4, **options)

    def read(self, side, offset, count, **options):
        tag = self.tag(side)
        self.items[side][tag] = self.send(side, mem_read(self.address(side, offset), count, RAW_ID, tag), bar=4,
                                          **options)
        return tag

    def atomic(self, side, kind, offset, operand, **options):
        tag = self.tag(side)
        self.items[side][tag] = self.send(side, atomic(kind, self.address(side, offset), operand, RAW_ID, tag),
                                          bar=4, **options)
        return tag

    def fetchadd(self, side, offset, value, size=8, **options):
        return self.atomic(side, Kind.FETCHADD, offset, (value & ((1 << 8 * size) - 1)).to_bytes(size, "little"),
                           **options)

    async def wait_tags(self, side, tags, timeout=20000):
        ok = await self.env.engine.wait_until(lambda: all(self.collect[side].done(tag) for tag in tags), timeout)
        missing = [tag for tag in tags if not self.collect[side].done(tag)]
        assert ok, f"side {side}: no completion for tags {missing[:8]} ({len(missing)} in all)"

    async def read_now(self, side, offset, count):
        tag = self.read(side, offset, count)
        await self.wait_tags(side, [tag])
        data = self.collect[side].data(tag)
        assert data is not None, f"read of BAR4 offset {offset:#x} failed with status {self.collect[side].status(tag)}"
        return data

    async def value(self, side, offset, size=8):
        return int.from_bytes(await self.read_now(side, offset, size), "little")

    def detach(self):
        for collector in self.collect.values():
            collector.detach()


@case("test_sync_fetchadd_example", timeout_us=5000)
class SyncFetchAddExample(SyncBase):
    """A 64-bit FetchAdd of 1 to BAR4 offset 0x100 returns the old value and the counter moves on."""

    async def scenario(self):
        await self.prepare()
        host = self.host("a")
        start = self.rng.getrandbits(64)
        await host.sync_write(HOT_OFFSET, start.to_bytes(8, "little"))
        await self.flush_host("a")

        # the root complex does not route AtomicOps to the bridge, so they go on RX directly
        tag = self.fetchadd("a", HOT_OFFSET, 1)
        await self.wait_tags("a", [tag])
        old = self.collect["a"].old_value(tag, 8)
        assert old == start, f"FetchAdd returned {old} with status {self.collect['a'].status(tag)}, counter held {start}"
        tag = self.fetchadd("b", HOT_OFFSET, 1)
        await self.wait_tags("b", [tag])
        old = self.collect["b"].old_value(tag, 8)
        assert old == (start + 1) & MASK64, f"host B's FetchAdd returned {old}, expected {start + 1}"
        seen = int.from_bytes(await host.sync_read(HOT_OFFSET, 8), "little")
        assert seen == (start + 2) & MASK64, f"counter reads {seen}, expected {start + 2}"
        self.detach()
        await self.quiet()


@case("test_sync_hot_address", timeout_us=20000)
class SyncHotAddress(SyncBase):
    """Back-to-back 64-bit FetchAdds of one host to one address: one per two cycles or better,
    every returned value distinct and the final sum exact."""

    async def scenario(self):
        await self.prepare()
        start = self.rng.getrandbits(64)
        self.write("a", HOT_OFFSET, start.to_bytes(8, "little"))
        await self.quiet()
        tags = [self.fetchadd("a", HOT_OFFSET, 1) for _ in range(HOT_COUNT)]
        ok = await self.env.engine.wait_until(lambda: len(self.collect["a"].items) >= HOT_COUNT, 40000)
        assert ok, f"{len(self.collect['a'].items)} of {HOT_COUNT} FetchAdds completed"
        items = self.collect["a"].items[:HOT_COUNT]
        assert all(cpl.status == CPL_SC for cpl, _ in items), "a FetchAdd failed"
        returned = [int.from_bytes(bytes(cpl.data[:8]), "little") for cpl, _ in items]
        cycles = [cycle for _, cycle in items]
        rate = (cycles[-1] - cycles[0]) / (HOT_COUNT - 1)
        print(f"HOT ADDRESS {HOT_COUNT} FetchAdds of 64 bits to one BAR4 address: {rate:.3f} cycles each "
              f"from the first completion to the last (target {HOT_TARGET})")
        assert len(set(returned)) == HOT_COUNT, "a FetchAdd value was returned twice"
        assert returned == [(start + index) & MASK64 for index in range(HOT_COUNT)], \
            "FetchAdds did not return the counter in request order"
        final = await self.value("a", HOT_OFFSET)
        assert final == (start + HOT_COUNT) & MASK64, f"counter ends at {final}, expected {start + HOT_COUNT}"
        assert len(tags) == HOT_COUNT
        self.detach()
        await self.quiet()
        assert rate <= HOT_TARGET, f"hot-address target missed: {rate:.3f} cycles per FetchAdd"


@case("test_sync_fetchadd_both_hosts", timeout_us=20000)
class SyncFetchAddBothHosts(SyncBase):
    """Interleaved FetchAdds to one address from both hosts. Host A adds 1 and host B adds 2^32,
    so every returned value tells how many of each host's FetchAdds came before it."""

    async def scenario(self):
        await self.prepare()
        counts = {"a": 300, "b": 300}
        step = {"a": 1, "b": 1 << 32}
        self.write("a", HOT_OFFSET, bytes(8))
        await self.quiet()
        for side in SIDES:
            self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.2, 3)
        returned = {side: [] for side in SIDES}
        for first in range(0, max(counts.values()), 64):
            tags = {side: [] for side in SIDES}
            for index in range(first, first + 64):
                for side in SIDES:
                    if index < counts[side]:
                        tags[side].append(self.fetchadd(side, HOT_OFFSET, step[side]))
            for side in SIDES:
                await self.wait_tags(side, tags[side])
                returned[side] += [self.collect[side].old_value(tag, 8) for tag in tags[side]]
        every = returned["a"] + returned["b"]
        assert len(set(every)) == len(every), "two FetchAdds returned the same value"
        for index, old in enumerate(returned["a"]):
            assert old & 0xFFFF_FFFF == index, f"host A's FetchAdd {index} saw {old & 0xFFFF_FFFF} of its own"
        for index, old in enumerate(returned["b"]):
            assert old >> 32 == index, f"host B's FetchAdd {index} saw {old >> 32} of its own"
        for side, other in (("a", "b"), ("b", "a")):
            seen = [(old >> 32 if side == "a" else old & 0xFFFF_FFFF) for old in returned[side]]
            assert seen == sorted(seen), f"host {side} saw the other host's count go backwards"
        final = await self.value("a", HOT_OFFSET)
        assert final == counts["a"] + (counts["b"] << 32), f"counter ends at {final:#x}"
        mixed = sum(1 for old in returned["a"] if 0 < old >> 32 < counts["b"])
        self.log.info("%d of host A's FetchAdds saw part of host B's", mixed)
        self.detach()
        for side in SIDES:
            self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.quiet()


@case("test_sync_cas128_queue_head", timeout_us=20000)
class SyncCas128QueueHead(SyncBase):
    """Both hosts move a 16-byte queue head with competing CAS-128: each success takes the next
    ticket, a failed CAS writes nothing and returns the head to retry from."""

    async def scenario(self):
        await self.prepare()
        head_offset = self.sync_bytes - 16
        wins = {side: [] for side in SIDES}
        attempts = {side: 0 for side in SIDES}
        target = 40
        self.write("a", head_offset, bytes(16))
        await self.quiet()

        async def worker(side):
            expected = 0
            while len(wins[side]) < target:
                owner = 1 if side == "a" else 2
                swap = (expected + 1) | owner << 120
                operand = expected.to_bytes(16, "little") + swap.to_bytes(16, "little")
                tag = self.atomic(side, Kind.CAS, head_offset, operand)
                await self.wait_tags(side, [tag])
                attempts[side] += 1
                old = self.collect[side].old_value(tag, 16)
                assert old is not None, f"host {side}: CAS-128 failed with status {self.collect[side].status(tag)}"
                if old == expected:
                    wins[side].append(old & ((1 << 120) - 1))
                    expected = swap
                else:
                    expected = old

        workers = [cocotb.start_soon(worker(side)) for side in SIDES]
        for task in workers:
            await task
        tickets = sorted(wins["a"] + wins["b"])
        assert tickets == list(range(2 * target)), "a queue position was taken twice or skipped"
        final = int.from_bytes(await self.read_now("a", head_offset, 16), "little")
        assert final & ((1 << 120) - 1) == 2 * target, f"queue head ends at {final:#x}"
        self.log.info("CAS-128 attempts: A %d, B %d for %d wins each", attempts["a"], attempts["b"], target)
        self.detach()
        await self.quiet()


@case("test_sync_swap", timeout_us=5000)
class SyncSwap(SyncBase):
    """Swap of 4 and 8 bytes and CAS of 4 and 8 bytes return the old value and write as specified."""

    async def scenario(self):
        await self.prepare()
        base = 0x800
        start = random_bytes(self.rng, 16)
        self.write("b", base, start)
        await self.quiet()
        new4, new8 = self.rng.getrandbits(32), self.rng.getrandbits(64)
        swap4 = self.atomic("a", Kind.SWAP, base + 4, new4.to_bytes(4, "little"))
        swap8 = self.atomic("a", Kind.SWAP, base + 8, new8.to_bytes(8, "little"))
        await self.wait_tags("a", [swap4, swap8])
        fail = self.atomic("b", Kind.CAS, base + 8, (new8 ^ 1).to_bytes(8, "little") + bytes(8))
        await self.wait_tags("b", [fail])
        assert self.collect["a"].old_value(swap4, 4) == int.from_bytes(start[4:8], "little")
        assert self.collect["a"].old_value(swap8, 8) == int.from_bytes(start[8:16], "little")
        assert self.collect["b"].old_value(fail, 8) == new8, "a failed CAS did not return the current value"
        win = self.atomic("b", Kind.CAS, base, start[:4] + b"\x5a\x5a\x5a\x5a")
        await self.wait_tags("b", [win])
        assert self.collect["b"].old_value(win, 4) == int.from_bytes(start[:4], "little")
        seen = await self.read_now("a", base, 16)
        expected = b"\x5a" * 4 + new4.to_bytes(4, "little") + new8.to_bytes(8, "little")
        assert seen == expected, f"word reads {seen.hex()}, expected {expected.hex()}"
        self.detach()
        await self.quiet()


def random_access(rng, mps, region, hot):
    """One random request: (kind, offset, size or data or operand)."""
    roll = rng.random()
    if roll < 0.3:
        count = rng.choice((1, 2, 3, 4, 5, 8, 12, 16, 17, 31, 64, rng.randint(1, mps - 3)))
        offset = rng.randrange(0, region - count)
        if (offset & 0xFFF) + count + 3 > 0x1000:
            offset &= ~0xFFF
        return "write", offset, count
    if roll < 0.55:
        count = rng.choice((1, 2, 4, 8, 16, 33, 64, 200, rng.randint(1, 1024)))
        offset = rng.randrange(0, region - count)
        if (offset & 0xFFF) + count + 3 > 0x1000:
            offset &= ~0xFFF
        return "read", offset, count
    word = rng.choice(hot)
    kind = rng.choice((Kind.FETCHADD, Kind.FETCHADD, Kind.SWAP, Kind.CAS))
    size = rng.choice((4, 8, 16) if kind == Kind.CAS else (4, 8))
    offset = word + rng.randrange(0, 16 // size) * size
    return kind, offset, size


@case("test_sync_random_mix", timeout_us=40000)
class SyncRandomMix(SyncBase):
    """Reads and writes of random sizes and alignments mixed with atomics on a few hot words, from
    both hosts at once, with TX backpressure and different payload limits on the two sides."""

    host_options = {"a": {"max_payload": 2, "max_read_req": 5}, "b": {"max_payload": 0, "max_read_req": 5,
                                                                      "rcb_128": True}}
    mps = {"a": 512, "b": 128}

    async def scenario(self):
        await self.prepare()
        region = 0x2000
        hot = [0x200, 0x210, 0x1000, 0x1FF0]
        self.write("a", 0, random_bytes(self.rng, 256))
        await self.quiet()
        for side in SIDES:
            ctl = self.env.ctl[side]
            ctl.tx_backpressure = Policy(self.rng, 0.3, 6)
            ctl.rx_idle = Policy(self.rng, 0.2, 3)
        for batch in range(12):
            tags = {side: [] for side in SIDES}
            for _ in range(24):
                side = self.rng.choice(SIDES)
                kind, offset, size = random_access(self.rng, self.mps[side], region, hot)
                if kind == "write":
                    self.write(side, offset, random_bytes(self.rng, size))
                elif kind == "read":
                    tags[side].append(self.read(side, offset, size))
                elif kind == Kind.CAS:
                    if self.rng.random() < 0.5:
                        compare = bytes(size)
                    else:
                        compare = random_bytes(self.rng, size)
                    tags[side].append(self.atomic(side, kind, offset, compare + random_bytes(self.rng, size)))
                elif kind == Kind.SWAP:
                    tags[side].append(self.atomic(side, kind, offset, random_bytes(self.rng, size)))
                else:
                    tags[side].append(self.fetchadd(side, offset, self.rng.choice((1, 3, 0xFF, -1)), size))
            for side in SIDES:
                await self.wait_tags(side, tags[side], timeout=40000)
                failed = [tag for tag in tags[side] if self.collect[side].status(tag) != CPL_SC]
                assert not failed, f"host {side}: BAR4 requests failed, tags {failed}"
            self.assert_model()
        for side in SIDES:
            self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.quiet(timeout=100000)
        for start in range(0, region, 512):
            await self.read_now("b", start, 512)
        self.detach()
        await self.quiet()


@case("test_dr7_sync_partial_store_then_fetchadd", timeout_us=10000)
class Dr7SyncPartialStoreThenFetchAdd(SyncBase):
    """A partial store to a word and then a FetchAdd of the same word from one host, in one beat
    and in consecutive beats: the FetchAdd always sees the store."""

    async def scenario(self):
        await self.prepare()
        for round_index in range(32):
            offset = 0x300 + 16 * (round_index % 8)
            self.write("a", offset, bytes(8))
            await self.quiet()
            byte = 1 + round_index % 7
            value = self.rng.randint(1, 255)
            # odd rounds put the FetchAdd in the beat after the store
            self.env.ctl["a"].rx_second_start = round_index % 2 == 0
            store = self.write("a", offset + byte, bytes([value]))
            tag = self.fetchadd("a", offset, 1)
            await self.wait_tags("a", [tag])
            add = self.items["a"][tag]
            assert add.start_cycle - store.start_cycle == round_index % 2, \
                f"round {round_index}: FetchAdd started {add.start_cycle - store.start_cycle} beats after the store"
            old = self.collect["a"].old_value(tag, 8)
            assert old == value << (8 * byte), \
                f"round {round_index}: FetchAdd returned {old} after a store of {value:#x} to byte {byte}"
        self.env.ctl["a"].rx_second_start = True
        self.detach()
        await self.quiet()


@case("test_sync_access_then_store", timeout_us=10000)
class SyncAccessThenStore(SyncBase):
    """A read or atomic and then a store to the same word from one host, in one beat and with the
    read's completion held back by TX backpressure. The store may pass the read or atomic, so it
    returns either the old contents or the stored ones, never a mix."""

    async def scenario(self):
        await self.prepare()
        ctl = self.env.ctl["a"]
        for round_index in range(16):
            offset = 0x500 + 16 * (round_index % 4)
            old = random_bytes(self.rng, 16)
            self.write("a", offset, old)
            await self.quiet()
            held = round_index >= 8
            if held:
                ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
            if round_index % 2:
                tag = self.fetchadd("a", offset, 1)
                expected = old[:8]
            else:
                tag = self.read("a", offset, 16)
                expected = old
            stored = random_bytes(self.rng, 16)
            store = self.write("a", offset, stored)
            access = self.items["a"][tag]
            await self.sent(store)
            if held:
                await self.cycles(200)
                ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.wait_tags("a", [tag])
            seen = self.collect["a"].data(tag)
            passed = stored[:len(expected)]
            assert seen in (expected, passed), (
                f"round {round_index}: {'FetchAdd' if round_index % 2 else 'read'} in cycle {access.start_cycle} "
                f"returned {seen.hex()} around a store in cycle {store.start_cycle}, expected {expected.hex()} "
                f"(before the store) or {passed.hex()} (after it)")
        self.detach()
        await self.quiet()


@case("test_sync_no_error_logged", timeout_us=5000)
class SyncNoErrorLogged(SyncBase):
    """Legal writes, reads and atomics to BAR4 from both hosts log no error: ERR_STATUS and the
    error counters stay at zero."""

    async def scenario(self):
        await self.prepare()
        for side in SIDES:
            self.write(side, 0x700, random_bytes(self.rng, 16))
            tags = [self.read(side, 0x700, 16), self.fetchadd(side, 0x708, 1),
                    self.atomic(side, Kind.SWAP, 0x700, bytes(4)),
                    self.atomic(side, Kind.CAS, 0x700, bytes(32))]
            await self.wait_tags(side, tags)
        await self.quiet()
        for side in SIDES:
            status = await self.reg_read(side, REG_ERR_STATUS)
            counts = [await self.reg_read(side, REG_ERR_COUNT + 4 * kind) for kind in range(12)]
            assert status == 0 and not any(counts), \
                f"side {side}: ERR_STATUS {status:#x}, counters {counts} after legal BAR4 accesses"
        self.detach()
        await self.quiet()


@case("test_sync_last_bytes", timeout_us=5000)
class SyncLastBytes(SyncBase):
    """Every BAR4 request lies inside the memory, so the last bytes are ordinary: writes, reads and
    atomics there do not reach offset 0."""

    async def scenario(self):
        await self.prepare()
        last = self.sync_bytes - 16
        low = random_bytes(self.rng, 16)
        high = random_bytes(self.rng, 16)
        self.write("a", 0, low)
        self.write("b", last, high)
        await self.quiet()
        assert await self.read_now("a", last, 16) == high, "the last word of the memory does not hold its write"
        tail = await self.read_now("b", self.sync_bytes - 4096, 4096)
        assert tail[-16:] == high
        swap = self.atomic("a", Kind.CAS, last, high + low)
        await self.wait_tags("a", [swap])
        assert self.collect["a"].old_value(swap, 16) == int.from_bytes(high, "little")
        add = self.fetchadd("b", self.sync_bytes - 8, 1)
        await self.wait_tags("b", [add])
        assert self.collect["b"].old_value(add, 8) == int.from_bytes(low[8:], "little")
        assert await self.read_now("b", 0, 16) == low, "an access at the end of the memory changed offset 0"
        self.detach()
        await self.quiet()


@case("test_sync_poisoned_malformed", timeout_us=5000)
class SyncPoisonedMalformed(SyncBase):
    """Poisoned writes are dropped and poisoned reads and atomics get Unsupported Request;
    malformed requests are dropped without a completion. The memory keeps its contents."""

    async def scenario(self):
        await self.prepare()
        base = 0x600
        start = random_bytes(self.rng, 32)
        self.write("a", base, start)
        await self.quiet()
        self.send("a", mem_write(self.address("a", base), bytes(16), RAW_ID, ep=1), bar=4)
        poisoned_read = self.tag("a")
        self.send("a", mem_read(self.address("a", base), 8, RAW_ID, poisoned_read, ep=1), bar=4)
        poisoned_add = self.tag("a")
        add = atomic(Kind.FETCHADD, self.address("a", base), (1).to_bytes(8, "little"), RAW_ID, poisoned_add)
        self.send("a", add.copy(ep=1), bar=4)
        odd = self.tag("a")
        self.send("a", atomic(Kind.FETCHADD, self.address("a", base + 4), bytes(8), RAW_ID, odd), bar=4)
        wide = self.tag("a")
        self.send("a", atomic(Kind.FETCHADD, self.address("a", base), bytes(12), RAW_ID, wide), bar=4)
        short = mem_write(self.address("a", base + 16), bytes(8), RAW_ID)
        self.send("a", short.copy(length=3), bar=4)
        await self.wait_tags("a", [poisoned_read, poisoned_add])
        assert self.collect["a"].status(poisoned_read) == CPL_UR
        assert self.collect["a"].status(poisoned_add) == CPL_UR
        await self.quiet()
        assert not self.collect["a"].done(odd) and not self.collect["a"].done(wide), \
            "a malformed AtomicOp was completed"
        assert await self.read_now("b", base, 32) == start, "a dropped request changed the memory"
        self.detach()
        await self.quiet()


@case("test_sync_link_down", timeout_us=40000)
class SyncLinkDown(SyncBase):
    """Each side's link drops while its host's FetchAdds and reads are in the memory's pipeline.
    The other host goes on, the dropped host gets none of its old completions, and the counter
    ends with every accepted FetchAdd, answered or not."""

    async def scenario(self):
        await self.prepare()
        self.write("a", HOT_OFFSET, bytes(8))
        await self.quiet()
        step = {"a": 1, "b": 1 << 32}
        accepted = {side: 0 for side in SIDES}
        completed = {side: 0 for side in SIDES}
        for down in SIDES:
            up = "b" if down == "a" else "a"
            adds = {side: [] for side in SIDES}
            reads = {side: [] for side in SIDES}
            for index in range(160):
                for side in SIDES:
                    adds[side].append(self.fetchadd(side, HOT_OFFSET, step[side]))
                    if index % 8 == 0:
                        reads[side].append(self.read(side, self.rng.randrange(0, 0x400), 64))
            await self.cycles(self.rng.randint(40, 120))
            self.env.ctl[down].set_link(False)
            drop_cycle = self.cycle + 1
            await self.cycles(300)
            await self.wait_tags(up, adds[up] + reads[up], timeout=40000)
            self.env.ctl[down].set_link(True)
            await self.cycles(4)
            for _ in range(100):
                if not await self.reg_read(up, REG_STATUS) & STATUS_FAR_DOWN:
                    break
                await self.cycles(50)
            else:
                raise AssertionError(f"side {down} stayed in its down state")
            late = [tag for tag in adds[down] + reads[down]
                    if self.collect[down].by_tag.get(tag) and self.collect[down].by_tag[tag][0][1] > drop_cycle + 2]
            assert not late, f"host {down} got completions of requests it sent before its link dropped: {late[:8]}"
            for side in SIDES:
                items = [self.items[side][tag] for tag in adds[side]]
                accepted[side] += sum(1 for item in items if not item.dropped and not item.truncated)
                completed[side] += sum(1 for tag in adds[side] if self.collect[side].done(tag))
        value = await self.value("a", HOT_OFFSET)
        for side, shift in (("a", 0), ("b", 32)):
            count = value >> shift & 0xFFFF_FFFF
            assert count == accepted[side], \
                f"host {side}: counter holds {count} FetchAdds, {completed[side]} completed and {accepted[side]} accepted"
        self.detach()
        await self.quiet()


@case("test_sync_reset_mid_traffic", timeout_us=20000)
class SyncResetMidTraffic(SyncBase):
    """Reset while both hosts use the memory. Accesses in the first cycle after init_done work,
    and the memory keeps the words that no access in flight could change."""

    async def scenario(self):
        await self.prepare()
        keep = random_bytes(self.rng, 16)
        self.write("b", 0xF00, keep)
        await self.quiet()
        for round_index in range(2):
            for side in SIDES:
                self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.3, 3)
            for _ in range(80):
                side = self.rng.choice(SIDES)
                self.fetchadd(side, HOT_OFFSET, 1)
                self.write(side, self.rng.randrange(0x400, 0x800), random_bytes(self.rng, 16))
                self.read(side, self.rng.randrange(0x400, 0x800), 32)
            await self.cycles(self.rng.randint(30, 300))
            self.detach()
            await self.env.reset(cycles=self.rng.randint(1, 20), flush=True)
            self.model.reset(self.cycle)
            for side in SIDES:
                self.env.ctl[side].tx_backpressure = Policy(self.rng, 0.0, 1)
            self.collect = {side: Collector(self, side) for side in SIDES}

            # queued now, so the first of them goes in the first cycle of init_done
            value = self.rng.getrandbits(64)
            first = self.write("a", 0x200, value.to_bytes(8, "little"))
            tag = self.fetchadd("a", 0x200, 5)
            probe = self.read("a", 0x200, 8)
            other = self.read("b", 0xF00, 16)
            ctl = self.env.ctl["a"]
            await self.env.engine.wait_until(lambda: ctl.init_done.get() == 1, 2000)
            rise = self.cycle
            await self.sent(first)
            assert first.start_cycle == rise, f"write sent in cycle {first.start_cycle}, init_done rose in {rise}"
            await self.wait_tags("a", [tag, probe])
            await self.wait_tags("b", [other])
            assert self.collect["a"].old_value(tag, 8) == value
            assert self.collect["a"].data(probe) == ((value + 5) & MASK64).to_bytes(8, "little")
            assert self.collect["b"].data(other) == keep, "a word that no access touched changed in the reset"
            for side in SIDES:
                status = await self.reg_read(side, REG_ERR_STATUS)
                assert status == 0, f"side {side}: ERR_STATUS {status:#x} after the first accesses after reset"
            await self.env.wait_init()
            for side in SIDES:
                await self.reg_write(side, REG_ERR_MASK, 0xFFF)
            await self.quiet()
        self.detach()
        await self.quiet()
