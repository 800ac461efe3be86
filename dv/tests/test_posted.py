"""Posted writes through the direct windows."""

from env.controller import Policy
from env.tlp_stream import FC_CPL, FC_NP, FC_P
from model import Dest, Err
from model.regs import REG_CAPS, REG_ERR_COUNT, win_reg, WIN_OFS_CTRL, WIN_OFS_BASE_LO
from bench import SIDES, NtbTest, case, random_bytes
from responders import Completer, CompletionCatcher

WIN = 0
WIN_OFFSET = 0x10_0000
WIN_LOG2 = 16
MPS_CODE = {128: 0, 256: 1, 512: 2}


def random_write(rng, mps, span):
    """Byte offset and length of a write inside `span` that crosses no 4 KiB boundary."""
    roll = rng.random()
    if roll < 0.3:
        count = rng.randint(1, 8)
    elif roll < 0.6:
        count = rng.randint(9, 64)
    else:
        count = rng.randint(65, mps)
    while True:
        offset = rng.randrange(0, span - count)
        head = offset & 3
        dwords = (head + count + 3) // 4
        if dwords * 4 > mps:
            count = mps - head - 3
            continue
        start = offset & ~3
        if (start & 0xFFF) + dwords * 4 <= 0x1000:
            return offset, count


def first_difference(seen, expected):
    for index, (left, right) in enumerate(zip(seen, expected)):
        if left != right:
            return index
    return None


class PostedBase(NtbTest):
    async def setup_windows(self, window=WIN, offset=WIN_OFFSET, size_log2=WIN_LOG2):
        self.maps = {}
        for side in SIDES:
            translated, memory = await self.map_window(side, window, offset, size_log2)
            self.maps[side] = (translated, memory, bytearray(bytes(memory[:1 << size_log2])))
        await self.quiet()

    def post(self, side, offset, data, **options):
        """Raw write from host `side` through its window, mirrored in the expected far memory."""
        tlp = self.window_write_tlp(side, WIN_OFFSET + offset, data)
        item = self.send(side, tlp, bar=2, **options)
        self.maps[side][2][offset:offset + len(data)] = data
        return item

    def check_memory(self, sides=SIDES):
        for side in sides:
            _, memory, shadow = self.maps[side]
            seen = bytes(memory[:len(shadow)])
            where = first_difference(seen, shadow)
            assert where is None, (f"writes from {side}: far memory differs at offset {where:#x}: "
                                   f"{seen[where:where + 8].hex()} against {bytes(shadow[where:where + 8]).hex()}")


@case("test_posted_random_mix", timeout_us=20000)
class PostedRandomMix(PostedBase):
    """Random sizes and alignments both ways, MPS 512 on A and 128 on B, with backpressure."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 0}}

    async def scenario(self):
        await self.setup_windows()
        for side in SIDES:
            ctl = self.env.ctl[side]
            ctl.tx_backpressure = Policy(self.rng, 0.3, 4)
            ctl.rx_idle = Policy(self.rng, 0.2, 3)
            ctl.rx_stall = Policy(self.rng, 0.1, 2)
        mps = {"a": 512, "b": 128}
        for _ in range(200):
            side = self.rng.choice(SIDES)
            offset, count = random_write(self.rng, mps[side], 1 << WIN_LOG2)
            self.post(side, offset, random_bytes(self.rng, count))
        await self.quiet(timeout=200000)
        self.check_memory()
        self.check_credits()


@case("test_posted_credit_starvation", timeout_us=20000)
class PostedCreditStarvation(PostedBase):
    """Egress credits for one TLP at a time, starved classes and reads behind writes. Posted
    writes never wait for a starved non-posted class."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 0}}

    async def scenario(self):
        await self.setup_windows()
        completer = Completer(self, "b")
        tags = list(range(40, 72))
        catcher = CompletionCatcher(self, "a", tags)
        self.env.ctl["b"].set_tx_credits(init={"ph": 1, "pd": 8, "nph": 1, "npd": 0})
        self.env.ctl["a"].set_tx_credits(init={"ph": 2, "pd": 32, "cplh": 4, "cpld": 64},
                                         inf={"cplh": False, "cpld": False})

        # reads target a region that no write touches
        _, memory, shadow = self.maps["a"]
        fill = random_bytes(self.rng, 0x2000)
        memory[0x8000:0xA000] = fill
        shadow[0x8000:0xA000] = fill

        # non-posted class starved at B while writes keep going
        self.env.ctl["b"].starve(FC_NP, True)
        reads = []
        for index, tag in enumerate(tags[:8]):
            offset = 0x8000 + 0x200 * index
            reads.append((tag, offset, 64))
            self.send("a", self.window_read_tlp("a", WIN_OFFSET + offset, 64, tag), bar=2)
        for _ in range(40):
            offset, count = random_write(self.rng, 512, 0x8000)
            self.post("a", offset, random_bytes(self.rng, count))
            offset, count = random_write(self.rng, 128, 0x8000)
            self.post("b", offset, random_bytes(self.rng, count))
        await self.env.quiesce(timeout=100000, credits=False)
        self.check_memory()
        done = sum(1 for tag, _, _ in reads if catcher.got[tag])
        assert done <= 1, f"{done} reads completed while egress B had one non-posted credit, starved"
        self.env.ctl["b"].starve(FC_NP, False)

        # toggle the starved classes at random while both kinds flow
        for index, tag in enumerate(tags[8:]):
            offset = 0x9000 + 0x100 * index
            reads.append((tag, offset, self.rng.choice((4, 60, 128, 256))))
            self.send("a", self.window_read_tlp("a", WIN_OFFSET + offset, reads[-1][2], tag), bar=2)
            write_offset, count = random_write(self.rng, 512, 0x8000)
            self.post("a", write_offset, random_bytes(self.rng, count))
        for _ in range(30):
            for side in SIDES:
                ctl = self.env.ctl[side]
                for cls in (FC_P, FC_NP, FC_CPL):
                    ctl.starve(cls, self.rng.random() < 0.4)
            await self.cycles(self.rng.randint(20, 200))
        for side in SIDES:
            for cls in (FC_P, FC_NP, FC_CPL):
                self.env.ctl[side].starve(cls, False)
        await self.quiet(timeout=200000)
        self.check_memory()
        for tag, offset, count in reads:
            data, good = catcher.data(tag)
            _, memory, _ = self.maps["a"]
            assert good and data == bytes(memory[offset:offset + count]), f"read tag {tag} returned wrong data"
        completer.detach()
        catcher.detach()
        self.check_credits()


@case("test_dr1_split_write_stamp", timeout_us=10000)
class Dr1SplitWriteStamp(PostedBase):
    """A read behind a 512-byte write that egress B splits in four and sends one piece at a time
    must leave after the last piece, and then returns the written data."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 0}}

    async def scenario(self):
        await self.setup_windows()
        completer = Completer(self, "b")
        catcher = CompletionCatcher(self, "a", [50, 51])
        ctl = self.env.ctl["b"]
        ctl.set_tx_credits(init={"ph": 1, "pd": 8})
        ctl.tx_release_delay = 150
        payload = random_bytes(self.rng, 512)
        start = len(self.scoreboard.tx_items["b"])
        self.post("a", 0x400, payload)
        self.send("a", self.window_read_tlp("a", WIN_OFFSET + 0x400, 512, 50), bar=2)
        self.post("a", 0x1004, payload[:8])
        self.send("a", self.window_read_tlp("a", WIN_OFFSET + 0x1000, 16, 51), bar=2)

        def carried():
            kinds = [(item.words[0] >> 24 & 0xFF) for item in self.scoreboard.tx_items["b"][start:]]
            writes = [index for index, kind in enumerate(kinds) if kind in (0x40, 0x60)]
            reads = [index for index, kind in enumerate(kinds) if kind in (0x00, 0x20)]
            return kinds, writes, reads

        # The last piece can wait in the egress for its header credit after every RX credit is
        # home, so we wait for the TLPs themselves before the streams settle
        for _ in range(50000):
            kinds, writes, reads = carried()
            if len(writes) >= 5 and len(reads) >= 2:
                break
            await self.cycles(1)
        await self.quiet(timeout=50000)
        kinds, writes, reads = carried()
        assert len(writes) == 5 and len(reads) >= 2, f"TX B carried {kinds}"
        assert reads[0] > writes[3], f"the read left at position {reads[0]}, before the last piece {writes[3]}"
        data, good = catcher.data(50)
        assert good and data == payload, "read after the split write returned stale data"
        data, good = catcher.data(51)
        assert good and data == bytes(self.maps["a"][2][0x1000:0x1010]), "second read returned stale data"
        self.check_memory()
        completer.detach()
        catcher.detach()


@case("test_dr8_unaligned_writes_fill_buffer", timeout_us=10000)
class Dr8UnalignedWritesFillBuffer(PostedBase):
    """60 writes of 272 bytes at offset 0x3C, held at egress B, all within the advertised credits."""

    async def scenario(self):
        await self.setup_windows(size_log2=20)
        ctl = self.env.ctl["b"]
        ctl.tx_backpressure = Policy(self.rng, 1.0, 1)
        items = [self.post("a", page * 0x1000 + 0x3C, random_bytes(self.rng, 272)) for page in range(60)]
        await self.sent(*items)
        await self.cycles(200)
        ctl.tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.quiet(timeout=50000)
        self.check_memory(["a"])
        self.check_credits()


@case("test_dr9_window_then_store", timeout_us=5000)
class Dr9WindowThenStore(PostedBase):
    """Window set-up followed by a store in the same beat, in the next beat, and a disable
    followed by a store in the same beat."""

    async def scenario(self):
        translated, memory = self.env.hosts["b"].alloc(1 << 16)
        await self.quiet()
        for gap, window in ((0, 0), (1, 1)):
            offset = WIN_OFFSET * (window + 1)
            for tlp in self.window_regs("a", window, offset, translated, 16):
                self.send("a", tlp, bar=0)
            store = self.window_write_tlp("a", offset + 0x80 * window, bytes([window] * 4))
            item = self.send("a", store, bar=2, idle_before=gap)
            await self.sent(item)
        await self.quiet()
        for window in (0, 1):
            assert bytes(memory[0x80 * window:0x80 * window + 4]) == bytes([window] * 4), \
                f"store right after the set-up of window {window} was lost"

        # a disable and a store in one beat: the store must be dropped
        disable = self.reg_write_tlp("a", win_reg(0, WIN_OFS_CTRL), 0)
        store = self.window_write_tlp("a", WIN_OFFSET + 0x300, b"\xAA\xBB\xCC\xDD")
        first = self.send("a", disable, bar=0)
        second = self.send("a", store, bar=2)
        await self.sent(first, second)
        await self.quiet()
        assert getattr(second, "verdict").dest == Dest.DROP
        assert bytes(memory[0x300:0x304]) == bytes(4), "store after the disable in the same beat landed"
        assert first.start_cycle == second.start_cycle, "the two TLPs did not share a beat"


@case("test_window_disable_reenable", timeout_us=10000)
class WindowDisableReenable(PostedBase):
    """A stream of writes with a disable and a re-enable of its window in the middle: exactly the
    writes between the two register writes are dropped."""

    async def scenario(self):
        await self.setup_windows()
        ctrl = win_reg(WIN, WIN_OFS_CTRL)
        enabled = WIN_LOG2 << 8 | 1
        _, memory, shadow = self.maps["a"]
        for index in range(120):
            if index == 40:
                self.send("a", self.reg_write_tlp("a", ctrl, 0), bar=0)
            if index == 80:
                self.send("a", self.reg_write_tlp("a", ctrl, enabled), bar=0)
            data = random_bytes(self.rng, self.rng.choice((4, 32, 100, 256)))
            offset = index * 0x100
            tlp = self.window_write_tlp("a", WIN_OFFSET + offset, data)
            self.send("a", tlp, bar=2, idle_before=self.rng.choice((0, 0, 1)))
            if not 40 <= index < 80:
                shadow[offset:offset + len(data)] = data
        await self.quiet(timeout=50000)
        self.check_memory(["a"])
        count = await self.reg_read("a", REG_ERR_COUNT + 4 * Err.UNSUPPORTED)
        assert count == 40, f"{count} writes logged as outside every window, 40 expected"


@case("test_all_windows", timeout_us=10000)
class AllWindows(PostedBase):
    """Every direct window of the build carries writes to its own buffer, and the register slots
    past N_WIN are reserved."""

    async def scenario(self):
        caps = await self.reg_read("a", REG_CAPS)
        count = caps & 0xF
        assert count == self.env.params.n_win, f"CAPS gives {count} windows, the build has {self.env.params.n_win}"
        buffers = []
        for window in range(count):
            offset = WIN_OFFSET * (window + 1)
            translated, memory = await self.map_window("a", window, offset, 12)
            buffers.append((offset, memory))
        for window, (offset, _) in enumerate(buffers):
            self.send("a", self.window_write_tlp("a", offset + 0x10, bytes([0x11 * (window + 1)] * 8)), bar=2)
        await self.quiet()
        for window, (_, memory) in enumerate(buffers):
            assert bytes(memory[0x10:0x18]) == bytes([0x11 * (window + 1)] * 8), f"window {window} missed"
        if count < 8:
            await self.reg_write("a", win_reg(count, WIN_OFS_BASE_LO), 0x1234_5000)
            value = await self.reg_read("a", win_reg(count, WIN_OFS_BASE_LO))
            assert value == 0, f"register of absent window {count} reads {value:#x}"


@case("test_r2_split_bad_write", timeout_us=5000)
class R2SplitBadWrite(PostedBase):
    """MPS 512 on A and 256 on B: a 512-byte write that proves bad at its end never reaches node B
    in part, neither with err from the controller nor with a short payload."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 1}}

    async def scenario(self):
        await self.setup_windows()
        _, memory, shadow = self.maps["a"]
        bad = self.window_write_tlp("a", WIN_OFFSET + 0x1000, random_bytes(self.rng, 512))
        self.send("a", bad, bar=2, err=True, stall=0.5)
        short = self.window_write_tlp("a", WIN_OFFSET + 0x2000, random_bytes(self.rng, 512))
        short.data = short.data[:-4]
        self.send("a", short, bar=2, stall=0.5)
        self.post("a", 0x3000, random_bytes(self.rng, 512))
        await self.quiet()
        self.check_memory(["a"])
        assert bytes(memory[0x1000:0x1200]) == bytes(512) and bytes(memory[0x2000:0x2200]) == bytes(512)


@case("test_dr13_back_to_back_512", timeout_us=10000)
class Dr13BackToBack512(PostedBase):
    """100 aligned 512-byte writes back to back leave egress B at 8.5 beats each."""

    async def scenario(self):
        await self.setup_windows()
        self.env.ctl["b"].set_tx_credits(inf={"ph": True, "pd": True})
        start = len(self.scoreboard.tx_items["b"])
        for index in range(100):
            self.post("a", (index % 120) * 0x200, random_bytes(self.rng, 512))
        await self.quiet(timeout=50000)
        items = self.scoreboard.tx_items["b"][start:]
        beats = items[-1].end_cycle - items[0].start_cycle + 1
        self.log.info("100 writes of 512 bytes took %d TX beats", beats)
        assert beats <= 850 + 20, f"100 writes of 512 bytes took {beats} cycles at egress B"
        self.check_memory(["a"])
