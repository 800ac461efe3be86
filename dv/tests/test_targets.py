"""Throughput and latency targets of posted writes through a window"""

import random
from collections import deque

import pyuvm
from pyuvm import uvm_subscriber

from env.env import EdyBaseTest

PREFERRED_WINDOW = 2
WINDOW_LOG2 = 20
WINDOW_OFFSET = 0x8000_0000
PEER = {"a": "b", "b": "a"}

THROUGHPUT_CYCLES = 20000
THROUGHPUT_WARMUP = 1000
THROUGHPUT_TARGET = 0.95
WRITE_BYTES = 512
LATENCY_TARGET = 12


def enabled_bytes(tlp):
    data = bytes(tlp.get_data())
    first = tlp.get_first_be_offset()
    return data[first:first + tlp.get_be_byte_count()]


class PostedMatcher(uvm_subscriber):
    """Pairs posted writes into BAR2 with the writes leaving the far egress, in order"""

    def __init__(self, name, parent, side, pending, translate):
        super().__init__(name, parent)
        self.side = side
        self.pending = pending
        self.translate = translate
        self.pairs = []
        self.errors = []

    def write(self, item):
        if item.nullified or item.link_down:
            self.errors.append(f"TX{item.side} dropped {item}")
            return
        if not self.pending[self.side]:
            self.errors.append(f"unexpected {item}")
            return
        sent = self.pending[self.side].popleft()
        seen = item.tlp
        if seen is None:
            self.errors.append(f"{item} could not be decoded: {item.decode_error}")
        elif enabled_bytes(seen) != enabled_bytes(sent.tlp):
            self.errors.append(f"{item} does not carry the payload of {sent}")
        elif seen.address + seen.get_first_be_offset() != \
                self.translate(PEER[self.side], sent.tlp.address + sent.tlp.get_first_be_offset()):
            self.errors.append(f"{item} is not at the translated address of {sent}")
        self.pairs.append((sent, item))


class RxRecorder(uvm_subscriber):
    def __init__(self, name, parent, pending, to_side):
        super().__init__(name, parent)
        self.pending = pending
        self.to_side = to_side

    def write(self, item):
        if item.bar == 2 and not (item.truncated or item.dropped):
            self.pending[self.to_side].append(item)


class TargetTestBase(EdyBaseTest):
    def build_scoreboard(self):
        self.pending = {"a": deque(), "b": deque()}
        self.matchers = {side: PostedMatcher(f"match{side}", self, side, self.pending, self.translate)
                         for side in PEER}
        self.recorders = {side: RxRecorder(f"record{side}", self, self.pending, PEER[side])
                          for side in PEER}

    def connect_phase(self):
        for side in PEER:
            self.env.ctl[side].rx_ap.connect(self.recorders[side].analysis_export)
            self.env.ctl[side].tx_ap.connect(self.matchers[side].analysis_export)

    def translate(self, side, address):
        offset = address - self.env.hosts[side].bar_addr[2] - WINDOW_OFFSET
        return self.buffers[side][0] + offset

    async def map_windows(self):
        window = min(PREFERRED_WINDOW, self.env.params.n_win - 1)
        self.buffers = {}
        for side, peer in PEER.items():
            address, memory = self.env.hosts[peer].alloc(1 << WINDOW_LOG2)
            self.buffers[side] = (address, memory)
            await self.env.hosts[side].program_window(window, WINDOW_OFFSET, address, WINDOW_LOG2)
        await self.env.quiesce()

    def check_matched(self):
        errors = [error for matcher in self.matchers.values() for error in matcher.errors]
        left = {side: len(queue) for side, queue in self.pending.items() if queue}
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
        assert not left, f"writes that never left the far egress: {left}"


@pyuvm.test(timeout_time=5000, timeout_unit="us")
class ThroughputTest(TargetTestBase):
    """512-byte writes both ways at once, every cycle offered, egress never short of credit"""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed)
        await self.map_windows()
        for ctl in env.ctl.values():
            ctl.set_tx_credits(init={"ph": 100, "pd": 1600})
            ctl.tx_release_delay = 2

        count = THROUGHPUT_CYCLES // 8 + 400
        pattern = bytes(rng.getrandbits(8) for _ in range(WRITE_BYTES + 64))
        for side in PEER:
            for index in range(count):
                offset = WINDOW_OFFSET + (index * WRITE_BYTES) % (1 << WINDOW_LOG2)
                data = pattern[index % 64:index % 64 + WRITE_BYTES]
                env.ctl[side].send(env.mem_write_item(side, 2, offset, data))

        await env.cycles(THROUGHPUT_WARMUP)
        start_cycle = env.cycle
        start_beats = {side: ctl.rx_beats for side, ctl in env.ctl.items()}
        start_tx = {side: ctl.tx_beats for side, ctl in env.ctl.items()}
        await env.cycles(THROUGHPUT_CYCLES)
        cycles = env.cycle - start_cycle
        ratio = {}
        egress = {}
        for side, ctl in env.ctl.items():
            assert ctl.rx_queue, f"side {side} ran out of offered writes during the window"
            ratio[side] = (ctl.rx_beats - start_beats[side]) / cycles
            egress[side] = (ctl.tx_beats - start_tx[side]) / cycles
        print(f"THROUGHPUT accepted beats A->B {100 * ratio['a']:.2f}% "
              f"B->A {100 * ratio['b']:.2f}% over {cycles} cycles (target 95%), egress busy "
              f"A {100 * egress['a']:.2f}% B {100 * egress['b']:.2f}%")

        for ctl in env.ctl.values():
            ctl.flush_rx()
        await env.quiesce(timeout=40000)
        self.check_matched()
        worst = min(ratio.values())
        assert worst >= THROUGHPUT_TARGET, \
            f"throughput target missed: {100 * worst:.2f}% of offered beats accepted"


@pyuvm.test(timeout_time=2000, timeout_unit="us")
class LatencyTest(TargetTestBase):
    """Header latency of single posted writes on a translation hit, idle bridge"""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed + 1)
        await self.map_windows()

        cases = []
        for align in (0x00, 0x40, 0x04, 0x3C, 0x22, 0x3F, 0x1E):
            for size in (1, 4, 8, 60, 64, 128, 257, 512):
                # the payload must stay within a max payload of 512 bytes
                size = min(size, 512 - (align & 3))
                cases.append((align, size))
        rng.shuffle(cases)

        page = 0
        for align, size in cases:
            for side in PEER:
                for second in (False, True):
                    page = (page + 1) % 64
                    offset = WINDOW_OFFSET + page * 0x1000 + align
                    data = bytes(rng.getrandbits(8) for _ in range(size))
                    if second:
                        # a one-dword write first, so the measured one starts in segment 1
                        env.ctl[side].send(env.mem_write_item(
                            side, 2, WINDOW_OFFSET + page * 0x1000 + 0x800, b"\x5a\x5a\x5a\x5a"))
                    item = env.ctl[side].send(env.mem_write_item(side, 2, offset, data))
                    await item.done.wait()
                    left = await env.engine.wait_until(lambda: not any(self.pending.values()), 2000)
                    assert left, f"{item} did not leave the far egress within 2000 cycles"
                    await env.cycles(4)

        worst = {"aligned": (0, None), "unaligned": (0, None)}
        spread = {}
        for matcher in self.matchers.values():
            for sent, seen in matcher.pairs:
                latency = seen.start_cycle - sent.start_cycle
                key = (sent.start_segment, sent.tlp.length)
                spread[key] = max(spread.get(key, 0), latency)
                aligned = (sent.tlp.address & 0x3F) == 0 and sent.tlp.first_be == 0xF
                kind = "aligned" if aligned else "unaligned"
                if latency > worst[kind][0]:
                    worst[kind] = (latency, f"{sent} starting in RX segment {sent.start_segment}")
        for kind, (latency, case) in worst.items():
            self.logger.info("worst %s latency %d cycles: %s", kind, latency, case)
        for segment in (0, 1):
            row = ", ".join(f"{length} DW: {latency}" for (seg, length), latency in sorted(spread.items())
                            if seg == segment)
            self.logger.info("worst latency by length, RX segment %d: %s", segment, row)
        print(f"LATENCY worst posted-write header RX start to TX start: aligned {worst['aligned'][0]} "
              f"cycles, unaligned {worst['unaligned'][0]} cycles (target {LATENCY_TARGET})")
        await env.quiesce()
        self.check_matched()
        for kind, (latency, case) in worst.items():
            assert latency <= LATENCY_TARGET, f"{kind} latency {latency} cycles over target: {case}"
