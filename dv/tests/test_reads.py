"""Reads through a window: splitting, completion rewriting and the reassembly buffer."""

from env.controller import Policy
from model import Err, Kind, Tlp
from model.regs import REG_ERR_COUNT, REG_ERR_STATUS, WIN_OFS_CTRL, WIN_OFS_INFLIGHT, win_reg
from model.tlp import CPL_CA, CPL_CRS, CPL_SC, CPL_UR, FMT_3DW_DATA, TYPE_CPL
from bench import FAR, SIDES, NtbTest, case, random_bytes
from responders import Completer, CompletionCatcher

WIN = 1
WIN_OFFSET = 0x20_0000
WIN_LOG2 = 20
FIRST_TAG = 32
SIZES = [1, 2, 3, 4, 5, 7, 8, 12, 16, 31, 32, 60, 64, 65, 100, 127, 128, 129, 200, 255, 256, 257, 384, 511,
         512, 513, 640, 1000, 1023, 1024, 1536, 2048, 3000, 4092, 4096]


class ReadBase(NtbTest):
    max_tags = 256
    requester = "a"

    async def setup_reads(self, tags=None, **completer_options):
        self.translated, self.memory = await self.map_window(self.requester, WIN, WIN_OFFSET, WIN_LOG2)
        self.memory[:1 << WIN_LOG2] = random_bytes(self.rng, 1 << WIN_LOG2)
        await self.quiet()
        count = tags if tags is not None else min(self.max_tags, self.env.params.n_tag)
        self.tags = list(range(FIRST_TAG, FIRST_TAG + count))
        self.completer = Completer(self, FAR[self.requester], **completer_options)
        self.catcher = CompletionCatcher(self, self.requester, self.tags)
        self.expect = {}

    def issue(self, offset, count, tag, **options):
        self.catcher.got[tag] = []
        self.expect[tag] = (offset, count)
        tlp = self.window_read_tlp(self.requester, WIN_OFFSET + offset, count, tag)
        return self.send(self.requester, tlp, bar=2, **options)

    async def wait_done(self, tags, timeout=100000):
        ok = await self.env.engine.wait_until(lambda: self.catcher.all_done(tags), timeout)
        missing = [tag for tag in tags if not self.catcher.done(tag)]
        assert ok, f"{len(missing)} reads never completed, first tag {missing[:1]}"

    def check_data(self, tags):
        for tag in tags:
            offset, count = self.expect[tag]
            data, good = self.catcher.data(tag)
            assert good, f"read tag {tag} ended with status {self.catcher.status(tag)}"
            if count == 0:
                continue
            want = bytes(self.memory[offset:offset + count])
            assert data == want, f"read tag {tag} of {count} bytes at {offset:#x} returned wrong data"

    def finish(self):
        self.completer.detach()
        self.catcher.detach()


def place(rng, index, dword, size):
    """Offset of a read of `size` bytes starting at dword `dword` of a 64-byte row, inside one page."""
    start = dword * 4 + rng.randrange(4)
    if start + size > 0x1000:
        start = (0x1000 - size) & ~3
    return (index % 256) * 0x1000 + start


@case("test_read_sizes_alignments", timeout_us=40000)
class ReadSizesAlignments(ReadBase):
    """Reads of 1 byte to 4 KiB at every dword alignment of a row, 64 in flight at a time."""

    async def scenario(self):
        await self.setup_reads(tags=64)
        self.env.ctl["a"].tx_backpressure = Policy(self.rng, 0.2, 3)
        plan = [(size, dword) for size in SIZES for dword in range(16)]
        for start in range(0, len(plan), len(self.tags)):
            batch = plan[start:start + len(self.tags)]
            for tag, (size, dword) in zip(self.tags, batch):
                self.issue(place(self.rng, start + tag, dword, size), size, tag)
            used = self.tags[:len(batch)]
            await self.wait_done(used)
            self.check_data(used)
        await self.quiet(timeout=100000)
        self.finish()
        self.check_credits()


@case("test_read_zero_length", timeout_us=2000)
class ReadZeroLength(ReadBase):
    """Zero-length reads through a window complete with one dword and a byte count of 1."""

    async def scenario(self):
        await self.setup_reads(tags=8)
        for tag in self.tags:
            tlp = self.window_read_tlp("a", WIN_OFFSET + 0x40 * tag, 0, tag)
            self.catcher.got[tag] = []
            self.expect[tag] = (0, 0)
            self.send("a", tlp, bar=2)
        await self.wait_done(self.tags)
        for tag in self.tags:
            cpls = [tlp for tlp, _ in self.catcher.got[tag]]
            assert len(cpls) == 1 and cpls[0].status == CPL_SC and cpls[0].len_dw == 1 and cpls[0].byte_count == 1, \
                f"zero-length read tag {tag} got {[str(c) for c in cpls]}"
        await self.quiet()
        self.finish()


@case("test_read_completion_split_64_128", timeout_us=40000)
class ReadCompletionSplit(ReadBase):
    """Completions split at 64 and 128 bytes by the completer, and split again by the bridge to a
    smaller max payload on the requester's side."""

    phases = [
        # far RCB 128, completer mode, requester MPS code, requester RCB 128
        (False, "rcb", 2, False),
        (True, "rcb", 2, False),
        (False, "max", 0, False),
        (True, "random", 1, True),
        (False, "max", 1, True),
    ]

    async def scenario(self):
        await self.setup_reads(tags=48)
        for far_rcb, mode, mps_code, near_rcb in self.phases:
            self.env.hosts["b"].function.pcie_cap.read_completion_boundary = far_rcb
            self.env.hosts["a"].function.pcie_cap.max_payload_size = mps_code
            self.env.hosts["a"].function.pcie_cap.read_completion_boundary = near_rcb
            for side in SIDES:
                self.env.ctl[side].cfg_dirty = True
            self.completer.mode = mode
            await self.cycles(8)
            for tag in self.tags:
                size = self.rng.choice((4, 64, 100, 128, 200, 256, 300, 448, 512, 700, 1024, 2048))
                self.issue(place(self.rng, tag * 3, self.rng.randrange(16), size), size, tag)
            await self.wait_done(self.tags)
            self.check_data(self.tags)
            await self.quiet()
        self.finish()


@case("test_read_interleaved_tags", timeout_us=20000)
class ReadInterleavedTags(ReadBase):
    """Completions of 48 reads arrive interleaved piece by piece."""

    async def scenario(self):
        await self.setup_reads(tags=48, mode="rcb", hold=True, interleave=True)
        for tag in self.tags:
            size = self.rng.choice((4, 64, 100, 128, 256, 448, 512))
            self.issue(place(self.rng, tag, self.rng.randrange(16), size), size, tag)
        # wait until forwarding stops
        seen = -1
        while seen != len(self.completer.reads):
            seen = len(self.completer.reads)
            await self.cycles(300)
        await self.completer.release()
        self.completer.hold = False
        await self.wait_done(self.tags)
        self.check_data(self.tags)
        await self.quiet()
        self.finish()


@case("test_read_host_ur_ca", timeout_us=10000)
class ReadHostErrorStatus(ReadBase):
    """UR, CA and CRS from the completing host, on the first piece or after a good one, end the
    read with that status (CRS as UR) and are logged on the side they arrive."""

    async def scenario(self):
        await self.setup_reads(tags=20, mode="rcb")
        def shape(pending):
            kind = ((pending.tlp.addr - self.translated) >> 12) % 5
            if kind == 1:
                pending.chunks[0].status = CPL_UR
            elif kind == 2:
                pending.chunks[0].status = CPL_CA
            elif kind == 3 and len(pending.chunks) > 1:
                pending.chunks[1].status = CPL_UR
            elif kind == 4:
                pending.chunks[0].status = CPL_CRS

        self.completer.shape = shape
        outcome = {}
        for index, tag in enumerate(self.tags):
            kind = index % 5
            outcome[tag] = {0: CPL_SC, 1: CPL_UR, 2: CPL_CA, 3: CPL_UR, 4: CPL_UR}[kind]
            self.issue(0x1000 * index + 0x40, 256, tag)
        await self.wait_done(self.tags)
        for tag in self.tags:
            status = self.catcher.status(tag)
            assert status == outcome[tag], f"read tag {tag} ended with status {status}, expected {outcome[tag]}"
        await self.quiet()
        errors = sum(1 for value in outcome.values() if value != CPL_SC)
        count = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.CPL_STATUS)
        assert count == errors, f"side B counted {count} completion-status errors, {errors} expected"
        self.finish()


@case("test_read_status_behind_posted", timeout_us=10000)
class ReadStatusBehindPosted(ReadBase):
    """Host B posts writes toward host A while egress A is held, then answers a read of host A
    with UR. The UR completion leaves egress A only after those writes."""

    async def scenario(self):
        await self.setup_reads(tags=1, hold=True)
        await self.map_window("b", 0, 0x10_0000, 16)
        tag = self.tags[0]
        self.issue(0x4000, 128, tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) == 1, 5000)
        assert ok, "the read never reached host B"

        ctl_a = self.env.ctl["a"]
        ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
        writes = [self.send("b", self.window_write_tlp("b", 0x10_0000 + 0x100 * index, random_bytes(self.rng, 256)),
                            bar=2) for index in range(8)]
        await self.sent(*writes)
        self.completer.reads[0].chunks[0].status = CPL_UR
        await self.completer.release()
        await self.cycles(200)
        ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
        await self.wait_done([tag])
        assert self.catcher.status(tag) == CPL_UR, f"read tag {tag} ended with {self.catcher.status(tag)}"

        sent = self.scoreboard.tx_items["a"]
        done = self.catcher.got[tag][-1][1]
        last_write = max(item.end_cycle for item in sent if Tlp.from_words(item.words).kind == Kind.MWR)
        assert last_write <= done, f"UR completion sent in cycle {done}, before the last write in {last_write}"
        await self.quiet()
        self.finish()


@case("test_read_poisoned_last_piece", timeout_us=10000)
class ReadPoisonedLastPiece(ReadBase):
    """A split completion whose last piece is poisoned: the data arrives and only the last
    piece toward the requester carries EP."""

    async def scenario(self):
        await self.setup_reads(tags=10, mode="rcb")
        reads = [(0x1020 * index, 64 * (index + 1)) for index in range(8)] + [(0x9000, 1024), (0xA200, 1024)]
        ends = {self.translated + offset + count for offset, count in reads}

        # only the completion that carries the last bytes of the whole read is poisoned
        def shape(pending):
            if pending.chunks[-1].end in ends:
                pending.chunks[-1].poison = True

        self.completer.shape = shape
        for tag, (offset, count) in zip(self.tags, reads):
            self.issue(offset, count, tag)
        await self.wait_done(self.tags)
        for tag, (offset, count) in zip(self.tags, reads):
            got = self.catcher.got[tag]
            assert got[-1][0].ep, f"last completion of tag {tag} not poisoned"
            if count > 512:
                clean = [tlp.ep for tlp, _ in got if tlp.byte_count > 512]
                assert not any(clean), f"tag {tag}: the unpoisoned first half came back poisoned"
        self.check_data(self.tags)
        await self.quiet()
        self.finish()


@case("test_read_unexpected_and_bad_completions", timeout_us=10000)
class ReadUnexpectedAndBad(ReadBase):
    """Completions with an unknown tag or a foreign requester ID are dropped and logged. A wrong
    byte count, lower address or split point ends its read with Completer Abort."""

    async def scenario(self):
        await self.setup_reads(tags=4, hold=True, mode="rcb")
        for index, tag in enumerate(self.tags):
            self.issue(0x1000 * (index + 1), 128, tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) == 4, 5000)
        by_index = {((p.tlp.addr - self.translated) >> 12) - 1: p for p in self.completer.reads}
        first, second, third, fourth = (by_index[index] for index in range(4))
        used = {p.tlp.tag for p in self.completer.reads}
        bdf = self.bdf("b")

        def cpl(pending, data_bytes, byte_count, lower, **changes):
            tlp = pending.tlp
            body = bytes(self.memory[:data_bytes])
            fields = dict(fmt=FMT_3DW_DATA, typ=TYPE_CPL, length=data_bytes // 4, req_id=bdf, tag=tlp.tag,
                          status=CPL_SC, byte_count=byte_count, addr=lower, data=body)
            fields.update(changes)
            return Tlp(**fields)

        # foreign requester ID on a live tag, then an unused tag
        self.completer.send_raw(cpl(first, 128, 128, 0, req_id=0x0777))
        unused = next(t for t in range(256) if t not in used)
        self.completer.send_raw(cpl(first, 4, 4, 0, tag=unused))
        # wrong byte count, wrong lower address, split off the boundary
        self.completer.send_raw(cpl(second, 128, 96, 0))
        self.completer.send_raw(cpl(third, 128, 128, 0x10))
        self.completer.send_raw(cpl(fourth, 48, 128, 0))
        for pending in (second, third, fourth):
            pending.dropped = True
        await self.cycles(200)
        await self.completer.release()
        await self.wait_done(self.tags)
        assert self.catcher.status(self.tags[0]) == CPL_SC
        for tag in self.tags[1:]:
            assert self.catcher.status(tag) == CPL_CA, f"read tag {tag} ended with {self.catcher.status(tag)}"
        self.check_data(self.tags[:1])
        await self.quiet(credits=True)
        status = await self.reg_read("b", REG_ERR_STATUS)
        assert status >> Err.UNEXP_CPL & 1 and status >> Err.BAD_CPL & 1, f"side B ERR_STATUS {status:#x}"
        unexpected = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.UNEXP_CPL)
        bad = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.BAD_CPL)
        assert (unexpected, bad) == (2, 3), f"side B counted {unexpected} unexpected and {bad} bad completions"
        self.finish()


@case("test_window_disable_100_reads", timeout_us=20000)
class WindowDisable100Reads(ReadBase):
    """A window disabled with 100 reads in flight: all of them complete normally, the in-flight
    count falls to zero and later reads get Unsupported Request."""

    async def scenario(self):
        count = min(100, self.env.params.n_tag)
        await self.setup_reads(tags=count + 4, hold=True)
        reads = self.tags[:count]
        for index, tag in enumerate(reads):
            self.issue(0x1000 * index + 0x80, 64, tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= count, 50000)
        inflight = await self.reg_read("a", win_reg(WIN, WIN_OFS_INFLIGHT))
        assert inflight == count, f"WIN_INFLIGHT reads {inflight} with {count} reads outstanding"
        await self.reg_write("a", win_reg(WIN, WIN_OFS_CTRL), 0)
        await self.cycles(50)
        await self.completer.release()
        await self.wait_done(reads)
        self.check_data(reads)
        await self.quiet()
        inflight = await self.reg_read("a", win_reg(WIN, WIN_OFS_INFLIGHT))
        assert inflight == 0, f"WIN_INFLIGHT reads {inflight} after every read completed"
        late = self.tags[count:]
        for tag in late:
            self.issue(0x80, 4, tag)
        await self.wait_done(late)
        for tag in late:
            assert self.catcher.status(tag) == CPL_UR, f"read after the disable ended with {self.catcher.status(tag)}"
        await self.quiet()
        self.finish()


@case("test_dr11_reassembly_bank_conflict", timeout_us=20000)
class Dr11ReassemblyBankConflict(ReadBase):
    """256 flag reads at 512-byte-aligned addresses, answered together two per beat."""

    async def scenario(self):
        await self.setup_reads(hold=True)
        for index, tag in enumerate(self.tags):
            self.issue(0x200 * index, 4 * (1 + index % 2), tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= len(self.tags), 50000)
        await self.completer.release()
        await self.wait_done(self.tags)
        self.check_data(self.tags)
        await self.quiet()
        overrun = await self.reg_read("a", REG_ERR_COUNT + 4 * Err.CPL_OVERRUN)
        assert overrun == 0
        self.finish()


@case("test_dr12_unaligned_512_one_tag", timeout_us=30000)
class Dr12Unaligned512OneTag(ReadBase):
    """N_TAG reads of 512 bytes at offset 0x40 are all outstanding at once, one tag each."""

    async def scenario(self):
        await self.setup_reads(hold=True)
        for index, tag in enumerate(self.tags):
            self.issue(0x1000 * index + 0x40, 512, tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) >= len(self.tags), 50000)
        pieces = [(p.tlp.len_dw, p.tlp.addr & 0xFFF) for p in self.completer.reads]
        assert ok, f"only {len(pieces)} of {len(self.tags)} reads were forwarded while none completed"
        assert all(piece == (128, 0x40) for piece in pieces), "a 512-byte read at 0x40 was split"
        await self.completer.release()
        await self.wait_done(self.tags)
        self.check_data(self.tags)
        await self.quiet()
        self.finish()


@case("test_r2_staging_worst_order", timeout_us=20000)
class R2StagingWorstOrder(ReadBase):
    """Row 0 of 64 reads back to back, then row 1 of each, and so on: no read may be aborted."""

    async def scenario(self):
        await self.setup_reads(tags=min(64, self.env.params.n_tag), hold=True, mode="rcb", interleave=True)
        for index, tag in enumerate(self.tags):
            self.issue(0x200 * index, 512, tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= len(self.tags), 50000)
        await self.completer.release()
        await self.wait_done(self.tags)
        self.check_data(self.tags)
        await self.quiet()
        overrun = await self.reg_read("b", REG_ERR_COUNT + 4 * Err.CPL_OVERRUN)
        assert overrun == 0, f"{overrun} completion overruns logged"
        self.finish()


@case("test_full_tags_posted_flow", timeout_us=30000)
class FullTagsPostedFlow(ReadBase):
    """With every tag in use and the crossing queue full of reads, posted writes keep flowing both
    ways. Reads of two pieces fill the tag table, so that it fills with half as many requests open
    as tags and the non-posted credits are never held back for open requests."""

    async def scenario(self):
        extra = 64
        table = self.env.params.n_tag // 2
        size = 2 * self.read_piece("b")
        await self.setup_reads(tags=table + extra, hold=True)
        for index, tag in enumerate(self.tags):
            self.issue(0x1000 * (index % 256) + 0x800 * (index // 256 % 2), size if index < table else 64, tag)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) >= self.env.params.n_tag, 50000)
        assert ok, f"{len(self.completer.reads)} pieces reached host B, {self.env.params.n_tag} expected"
        await self.cycles(200)
        ctl_a = self.env.ctl["a"]
        assert ctl_a.rx_idle_now(), f"RX A still holds {len(ctl_a.rx_queue)} reads with every tag in use"
        write_a, memory_b = await self.map_window_raw("a", 0, 0x40_0000)
        write_b, memory_a = await self.map_window_raw("b", 0, 0x40_0000)
        payload = {side: random_bytes(self.rng, 256) for side in SIDES}
        for index in range(32):
            for side in SIDES:
                offset = 0x40_0000 + 0x200 * index
                self.send(side, self.window_write_tlp(side, offset, payload[side]), bar=2)
        ok = await self.env.engine.wait_until(
            lambda: bytes(memory_b[0x200 * 31:0x200 * 31 + 256]) == payload["a"] and
            bytes(memory_a[0x200 * 31:0x200 * 31 + 256]) == payload["b"], 20000)
        assert ok, "posted writes stalled behind a full tag table"
        for index in range(32):
            assert bytes(memory_b[0x200 * index:0x200 * index + 256]) == payload["a"]
            assert bytes(memory_a[0x200 * index:0x200 * index + 256]) == payload["b"]
        await self.completer.release()
        self.completer.hold = False
        await self.wait_done(self.tags)
        self.check_data(self.tags)
        await self.quiet()
        self.finish()

    async def map_window_raw(self, side, window, offset):
        """Window set-up by raw register writes, so no host read waits behind the full table."""
        far = "b" if side == "a" else "a"
        translated, memory = self.env.hosts[far].alloc(1 << 16)
        for tlp in self.window_regs(side, window, offset, translated, 16):
            self.send(side, tlp, bar=0)
        return translated, memory


@case("test_window_disable_mid_read_stream", timeout_us=30000)
class WindowDisableMidReadStream(ReadBase):
    """100 reads, of which egress B can issue only 40 for want of non-posted credit, then the write
    that disables their window, then 16 more reads right behind it in the same stream. The 100
    finish normally whether they were at host B or still queued, the 16 get Unsupported Request,
    and WIN_INFLIGHT counts down to zero."""

    async def scenario(self):
        count, after, issued = 100, 16, 40
        ctl_b = self.env.ctl["b"]
        ctl_b.set_tx_credits(init={"nph": issued})
        await self.setup_reads(tags=count + after, hold=True)
        ctl_b.starve("np", True)
        before_tags, after_tags = self.tags[:count], self.tags[count:]
        before = [self.issue(0x1000 * index + 0x40, self.rng.randint(1, 256), tag)
                  for index, tag in enumerate(before_tags)]
        # the write would pass reads that wait for credit at the controller
        await self.sent(*before)
        disable = self.send("a", self.reg_write_tlp("a", win_reg(WIN, WIN_OFS_CTRL), WIN_LOG2 << 8), bar=0)
        for index, tag in enumerate(after_tags):
            self.issue(0x1000 * index + 0x800, 64, tag)
        await self.sent(disable)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= issued, 5000)
        await self.cycles(100)
        assert len(self.completer.reads) == issued, f"{len(self.completer.reads)} reads left with {issued} credits"
        inflight = await self.reg_read("a", win_reg(WIN, WIN_OFS_INFLIGHT))
        assert inflight == count, f"WIN_INFLIGHT reads {inflight} with {count} reads accepted before the disable"

        # half of those at host B answered, then credit for the rest
        await self.completer.release(limit=issued // 2)
        await self.cycles(200)
        inflight = await self.reg_read("a", win_reg(WIN, WIN_OFS_INFLIGHT))
        done = sum(1 for tag in before_tags if self.catcher.done(tag))
        assert inflight == count - done, f"WIN_INFLIGHT reads {inflight} with {count - done} reads still open"
        ctl_b.starve("np", False)
        ctl_b.set_tx_credits(init={"nph": 64})
        self.completer.hold = False
        await self.completer.release()
        await self.wait_done(self.tags, timeout=20000)
        self.check_data(before_tags)
        for tag in after_tags:
            assert self.catcher.status(tag) == CPL_UR, f"read behind the disable ended with {self.catcher.status(tag)}"
        await self.quiet()
        inflight = await self.reg_read("a", win_reg(WIN, WIN_OFS_INFLIGHT))
        assert inflight == 0, f"WIN_INFLIGHT reads {inflight} after every read completed"
        self.finish()
