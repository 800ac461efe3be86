"""Link-down containment on either side."""

from env.controller import Policy
from model import Err, Tlp
from model.regs import REG_ERR_COUNT, REG_ERR_STATUS, REG_ID
from model.tlp import CPL_CA, CPL_SC, FMT_3DW_DATA, TYPE_CPL
from bench import FAR, HOST_ID, SIDES, case, random_bytes
from test_posted import WIN_OFFSET, PostedBase
from test_reads import WIN_OFFSET as READ_OFFSET
from test_reads import ReadBase

CONTAINMENT = 400


@case("test_link_down_full_tags", timeout_us=30000)
class LinkDownFullTags(ReadBase):
    """Link B drops with every tag in use, a full crossing queue and a posted backlog at egress A:
    every read of host A completes with Completer Abort within 400 cycles."""

    async def scenario(self):
        queued = 64
        await self.setup_reads(tags=self.env.params.n_tag + queued, hold=True)
        back_address, back_memory = self.env.hosts["a"].alloc(1 << 16)
        for tlp in self.window_regs("b", 1, 0x60_0000, back_address, 16):
            self.send("b", tlp, bar=0)
        await self.quiet()

        for index, tag in enumerate(self.tags):
            self.issue(0x1000 * (index % 256) + 0x40 * (index // 256), 64, tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) >= self.env.params.n_tag, 60000)
        await self.cycles(100)

        # posted backlog toward A
        ctl_a = self.env.ctl["a"]
        ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
        for index in range(48):
            self.send("b", self.window_write_tlp("b", 0x60_0000 + 0x200 * index, random_bytes(self.rng, 512)),
                      bar=2)
        await self.cycles(400)
        ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
        self.env.ctl["b"].set_link(0)
        down = self.cycle
        ok = await self.env.engine.wait_until(lambda: self.catcher.all_done(self.tags), 20 * CONTAINMENT)
        late = [tag for tag in self.tags if not self.catcher.done(tag)]
        assert ok and not late, f"{len(late)} reads never aborted after the link drop"
        ends = sorted(self.catcher.got[tag][-1][1] - down for tag in self.tags)
        within = sum(1 for end in ends if end <= CONTAINMENT)
        self.log.info("first abort %d, last abort %d cycles after the link drop", ends[0], ends[-1])
        assert ends[-1] <= CONTAINMENT, (f"last abort {ends[-1]} cycles after the link drop, "
                                         f"{within} of {len(ends)} within {CONTAINMENT}")
        for tag in self.tags:
            assert self.catcher.status(tag) == CPL_CA, f"read tag {tag} ended with {self.catcher.status(tag)}"
        self.completer.reads.clear()
        await self.env.quiesce(timeout=50000, credits=False)
        self.env.ctl["b"].set_link(1)
        self.completer.hold = False
        await self.cycles(200)
        status = await self.reg_read("b", REG_ERR_STATUS)
        assert status >> Err.LINK_DOWN & 1, f"side B ERR_STATUS {status:#x} without link down"
        self.issue(0x40, 64, self.tags[0])
        await self.wait_done(self.tags[:1])
        self.check_data(self.tags[:1])
        await self.quiet(timeout=60000)
        self.finish()


@case("test_r2_orphaned_completion", timeout_us=10000)
class R2OrphanedCompletion(ReadBase):
    """Link A drops and returns while host A's read is outstanding at B. Host A reuses the tag, and
    the old completion is never delivered."""

    async def scenario(self):
        await self.setup_reads(tags=1, hold=True)
        tag = self.tags[0]
        self.issue(0x3000, 64, tag)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) == 1, 5000)
        self.env.ctl["a"].set_link(0)
        await self.cycles(100)
        self.env.ctl["a"].set_link(1)
        await self.cycles(200)
        self.expect[tag] = (0x5000, 64)
        tlp = self.window_read_tlp("a", READ_OFFSET + 0x5000, 64, tag)
        self.send("a", tlp, bar=2)
        await self.env.engine.wait_until(lambda: len(self.completer.reads) == 2, 5000)
        await self.completer.release(predicate=lambda pending: pending is self.completer.reads[0])
        await self.cycles(300)
        await self.completer.release()
        await self.wait_done([tag])
        self.check_data([tag])
        await self.cycles(200)
        assert len(self.catcher.got[tag]) == 1, f"tag {tag} got {len(self.catcher.got[tag])} completions"
        await self.quiet()
        self.finish()


class LinkDropBase(PostedBase):
    async def open_write(self, source, destination_open=True, stall=0.8):
        """A 512-byte write from `source` that is on its way. Returns once the far TX has begun it,
        or (for destination_open False, or a bridge that stores before it forwards) once most of
        it has been received."""
        offset = 0x2000
        tlp = self.window_write_tlp(source, WIN_OFFSET + offset, random_bytes(self.rng, 512))
        item = self.send(source, tlp, bar=2, stall=stall)
        far_ctl = self.env.ctl[FAR[source]]
        source_ctl = self.env.ctl[source]
        def received(dwords):
            return source_ctl.rx_current is item and source_ctl.rx_position >= dwords

        if destination_open == "either":
            condition = lambda: far_ctl.tx_open is not None or received(100)
        elif destination_open:
            condition = lambda: far_ctl.tx_open is not None
        else:
            condition = lambda: received(64)
        ok = await self.env.engine.wait_until(condition, 5000)
        assert ok, (f"the write from {source} never reached the point to cut it (sent in cycles "
                    f"{item.start_cycle}..{item.end_cycle}, far TX open {far_ctl.tx_open is not None})")
        return item, offset

    async def check_far_alive(self, source):
        far = FAR[source]
        value = await self.reg_read(far, REG_ID)
        assert value == 0xED70_0100, f"host {far} register read returned {value:#x}"


@case("test_dr6_link_down_mid_write", timeout_us=10000)
class Dr6LinkDownMidWrite(LinkDropBase):
    """Link A drops after egress B has begun a cut-through write from A: TX B ends it with
    nullify, host B keeps working and nothing of the write lands."""

    async def scenario(self):
        await self.setup_windows()
        item, offset = await self.open_write("a", destination_open="either")
        began = self.env.ctl["b"].tx_open is not None
        self.env.ctl["a"].set_link(0)
        await self.cycles(50)
        assert self.env.ctl["b"].tx_open is None, "TX B still holds the write open 50 cycles after link A dropped"
        self.log.info("egress B had begun the write: %s", began)
        await self.check_far_alive("a")
        _, memory, _ = self.maps["a"]
        assert bytes(memory[offset:offset + 512]) == bytes(512), "part of the cut write landed in node B"
        self.env.ctl["a"].set_link(1)
        await self.cycles(200)
        self.post("a", 0x4000, random_bytes(self.rng, 512))
        await self.quiet()
        self.maps["a"][2][offset:offset + 512] = bytes(512)
        self.check_memory(["a"])
        status = await self.reg_read("a", REG_ERR_STATUS)
        assert status >> Err.LINK_DOWN & 1, f"side A ERR_STATUS {status:#x} without link down"


@case("test_link_down_mid_tlp_both_sides", timeout_us=20000)
class LinkDownMidTlpBothSides(LinkDropBase):
    """For each side: its link drops while it sends a write, and while the bridge sends to it.
    Later traffic is whole in both cases."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 2}}

    async def scenario(self):
        await self.setup_windows()
        for source in SIDES:
            far = FAR[source]
            _, memory, shadow = self.maps[source]

            # source link drops in mid-TLP
            await self.open_write(source, destination_open=False)
            self.env.ctl[source].set_link(0)
            await self.cycles(100)
            self.env.ctl[source].set_link(1)
            await self.cycles(200)
            assert bytes(memory[0x2000:0x2200]) == bytes(512), f"cut write from {source} landed"

            # destination link drops while the bridge sends to it
            self.env.ctl[far].tx_backpressure = Policy(self.rng, 0.5, 2)
            await self.open_write(source, destination_open=True, stall=0.0)
            self.env.ctl[far].set_link(0)
            await self.cycles(100)
            self.env.ctl[far].set_link(1)
            self.env.ctl[far].tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.cycles(200)
            memory[0x2000:0x2200] = bytes(512)
            shadow[0x2000:0x2200] = bytes(512)
            for index in range(8):
                self.post(source, 0x4000 + 0x200 * index, random_bytes(self.rng, 512))
            await self.quiet(timeout=60000)
            self.check_memory([source])
            await self.check_far_alive(source)


@case("test_link_down_mid_completion", timeout_us=10000)
class LinkDownMidCompletion(ReadBase):
    """Link B drops while host B sends the completion of a 512-byte read of host A. The cut
    completion is dropped and logged as link down along with the drop, and never as an unexpected
    or bad completion. The read ends with Completer Abort, and a read after the link returns gets
    its data."""

    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 2}}

    async def scenario(self):
        await self.setup_reads(tags=2, hold=True)
        first, second = self.tags
        self.issue(0x1000, 512, first)
        ok = await self.env.engine.wait_until(lambda: len(self.completer.reads) == 1, 5000)
        assert ok, "the read never reached host B"
        pending = self.completer.reads[0]
        pending.dropped = True
        read = pending.tlp
        before = [await self.reg_read("b", REG_ERR_COUNT + 4 * typ) for typ in range(12)]

        # completion cut halfway
        ctl_b = self.env.ctl["b"]
        cpl = Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, length=128, req_id=read.req_id, tag=read.tag, cpl_id=HOST_ID,
                  status=CPL_SC, byte_count=512, addr=read.addr & 0x7F, data=bytes(self.memory[0x1000:0x1200]))
        item = self.send("b", cpl, stall=0.8)
        ok = await self.env.engine.wait_until(lambda: ctl_b.rx_current is item and ctl_b.rx_position >= 64, 5000)
        assert ok, f"the completion was not cut (sent in cycles {item.start_cycle}..{item.end_cycle})"
        ctl_b.set_link(0)
        down = self.cycle
        await self.wait_done([first], timeout=2 * CONTAINMENT)
        assert self.catcher.status(first) == CPL_CA, f"the cut read ended with {self.catcher.status(first)}"
        ended = self.catcher.got[first][-1][1] - down
        assert ended <= CONTAINMENT, f"the cut read ended {ended} cycles after the link drop"
        assert len(self.catcher.got[first]) == 1, "the cut read got data and an abort"

        # link back
        await self.cycles(100)
        ctl_b.set_link(1)
        await self.cycles(200)
        self.completer.hold = False
        self.issue(0x1200, 64, second)
        await self.wait_done([second])
        self.check_data([second])
        await self.quiet()
        after = [await self.reg_read("b", REG_ERR_COUNT + 4 * typ) for typ in range(12)]
        moved = {Err(typ).name: after[typ] - before[typ] for typ in range(12) if after[typ] != before[typ]}
        assert moved == {"LINK_DOWN": 2}, f"side B counted {moved}, two link-down errors expected"
        self.finish()
