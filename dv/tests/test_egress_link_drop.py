"""The egress toward a side whose link drops while it sends a long write."""

from env.controller import Policy
from bench import case, random_bytes
from test_posted import WIN_OFFSET, PostedBase

LONG_OFFSET = 0x2000
LEAD_OFFSET = 0x1000
# 127 dwords, so the lead ends in segment 0 and differs in length from every long write
LEAD_BYTES = 508
AFTER_OFFSET = 0x4000
SLACK = 3


class EgressDropBase(PostedBase):
    """Host B writes through its window to host A, and link A drops while TX A holds the write open.

    A round puts a long write on RX B, waits until TX A has begun it, optionally holds TX ready low
    from the next cycle, drops link A a few cycles later and brings it back after `bounce` cycles,
    and may hold TX ready low for a while after the return.
    For a start in segment 1, a 508-byte write goes just ahead of it. It ends in segment 0, and
    the egress then often begins the long write in segment 1 of the same beat.
    The controller checks the rule for TLPs open at a drop, the model checks every TLP, and a write
    after the return must land whole."""

    segment = 0
    backpressure = False
    host_options = {"a": {"max_payload": 2}, "b": {"max_payload": 2}}
    # payload bytes, cycles from the first beat to the drop, cycles down, RX stall of the source,
    # cycles of TX ready low after the return
    plan = [(184, 0, 60, None, 0), (184, 1, 60, None, 0), (184, 2, 60, None, 0), (512, 1, 60, None, 0),
            (512, 4, 60, None, 0), (512, 6, 60, None, 0), (184, 1, 2, None, 0), (512, 2, 16, None, 0),
            (184, 3, 60, 0.7, 0), (512, 8, 60, 0.7, 0), (184, 2, 16, 0.7, 0), (184, 1, 1, None, 12),
            (184, 1, 2, None, 12), (184, 0, 3, None, 12), (512, 2, 1, None, 12), (512, 4, 3, None, 12),
            (184, 2, 2, 0.7, 12)]

    async def scenario(self):
        await self.setup_windows()
        ctl_a = self.env.ctl["a"]
        _, memory, shadow = self.maps["b"]
        failures = []
        segments = []
        for number, (size, delay, bounce, stall, hold_after) in enumerate(self.plan):
            name = (f"round {number}: {size}-byte write, drop {delay} cycles after its first beat, "
                    f"{bounce} cycles down, {'ready held low' if self.backpressure else 'ready high'}"
                    f"{f', source stalled {stall}' if stall else ''}"
                    f"{f', ready low {hold_after} cycles after the return' if hold_after else ''}")
            errors_before = len(ctl_a.errors)
            model_before = len(self.model.errors)
            tx_before = len(self.scoreboard.tx_items["a"])
            original = bytes(memory[LONG_OFFSET:LONG_OFFSET + size])

            # the long write, behind one that ends in segment 0 for segment 1
            if self.segment:
                self.post("b", LEAD_OFFSET, random_bytes(self.rng, LEAD_BYTES))
            tlp = self.window_write_tlp("b", WIN_OFFSET + LONG_OFFSET, random_bytes(self.rng, size))
            write = self.send("b", tlp, bar=2, stall=stall)
            payload = bytes(tlp.data)

            def long_open():
                item = ctl_a.tx_open
                return item is not None and self.is_long(item, size)

            ok = await self.env.engine.wait_until(long_open, 5000)
            if not ok:
                failures.append(f"{name}: TX A never held the write open (sent on RX B in cycles "
                                f"{write.start_cycle}..{write.end_cycle})")
                await self.recover(shadow, memory, original, size)
                continue
            opened = ctl_a.tx_open
            segments.append(opened.start_segment)
            if self.backpressure:
                ctl_a.tx_backpressure = Policy(self.rng, 1.0, 1)
            await self.cycles(delay)
            still_open = ctl_a.tx_open is opened
            ctl_a.set_link(0)
            await self.cycles(1)
            down = ctl_a.link_down_cycle
            ctl_a.tx_backpressure = Policy(self.rng, 1.0 if hold_after else 0.0, 1)
            await self.cycles(bounce - 1)
            open_at_end = bounce > 8 and ctl_a.tx_open is opened
            ctl_a.set_link(1)
            await self.cycles(1 + hold_after)
            ctl_a.tx_backpressure = Policy(self.rng, 0.0, 1)
            await self.cycles(300)

            # the cut write never lands, later writes land whole
            shadow[LONG_OFFSET:LONG_OFFSET + size] = original
            memory_now = bytes(memory[LONG_OFFSET:LONG_OFFSET + size])
            if memory_now == payload and not still_open:
                shadow[LONG_OFFSET:LONG_OFFSET + size] = payload
            self.post("b", AFTER_OFFSET, random_bytes(self.rng, 512))
            try:
                await self.env.quiesce(timeout=20000)
            except AssertionError as error:
                failures.append(f"{name}: {error}")
            self.log.info("%s: write began in cycle %d in segment %d, link A dropped in cycle %s, "
                          "open at the drop %s", name, opened.start_cycle, opened.start_segment, down, still_open)
            ends = [item for item in self.scoreboard.tx_items["a"][tx_before:] if item is opened]
            if ends:
                item = ends[0]
                self.log.info("%s: write ended in cycle %d (%+d from the drop), nullified %s", name,
                              item.end_cycle, item.end_cycle - down, item.nullified)
                if item.end_cycle - down > SLACK and not item.nullified:
                    failures.append(f"{name}: the write ended without nullify {item.end_cycle - down} cycles "
                                    f"after link A dropped")
            if open_at_end:
                failures.append(f"{name}: the write was still open {bounce} cycles after link A dropped")
            if memory_now == payload and still_open:
                failures.append(f"{name}: the write that link A cut landed in host A's memory")
            new_errors = ctl_a.errors[errors_before:]
            if new_errors:
                failures.append(f"{name}: controller A: {new_errors[0]}")
            if len(self.model.errors) > model_before:
                failures.append(f"{name}: model: {self.model.errors[model_before]}")
            where = self.differs(memory, shadow)
            if where is not None:
                failures.append(f"{name}: host A's memory differs from the expected at offset {where:#x}")
                shadow[:] = bytes(memory[:len(shadow)])

        self.log.info("the long write began in segments %s", segments)
        if self.segment not in segments:
            failures.append(f"the long write never began in segment {self.segment} of TX A (segments {segments})")
        assert not failures, f"{len(failures)} of {len(self.plan)} rounds failed, first: {failures[0]}"

    @staticmethod
    def is_long(item, size):
        """The item is the long write: a memory write whose length field matches."""
        header = item.words[0]
        return header >> 30 & 1 and (header & 0x3FF) == size // 4

    @staticmethod
    def differs(memory, shadow):
        seen = bytes(memory[:len(shadow)])
        for index, (left, right) in enumerate(zip(seen, shadow)):
            if left != right:
                return index
        return None

    async def recover(self, shadow, memory, original, size):
        await self.env.quiesce(timeout=20000)
        shadow[LONG_OFFSET:LONG_OFFSET + size] = bytes(memory[LONG_OFFSET:LONG_OFFSET + size])


@case("test_egress_drop_open_write", timeout_us=20000)
class EgressDropOpenWrite(EgressDropBase):
    """Link A drops for 1 to 60 cycles while TX A sends a 184- or 512-byte write from host B that
    began in segment 0 with TX ready high, and some short drops are followed by 12 cycles of ready
    low. The write ends normally within three cycles of the drop or with nullify, it never lands,
    and a later write lands whole."""


@case("test_egress_drop_open_write_held", timeout_us=20000)
class EgressDropOpenWriteHeld(EgressDropBase):
    """The same with TX ready held low from the beat after the write's first until the drop."""

    backpressure = True


@case("test_egress_drop_open_write_seg1", timeout_us=20000)
class EgressDropOpenWriteSeg1(EgressDropBase):
    """The same for a write that begins in segment 1, behind a 508-byte write that ends in segment 0
    of the same beat."""

    segment = 1


@case("test_egress_drop_open_write_seg1_held", timeout_us=20000)
class EgressDropOpenWriteSeg1Held(EgressDropBase):
    """A write that begins in segment 1 with TX ready held low until the drop."""

    segment = 1
    backpressure = True
