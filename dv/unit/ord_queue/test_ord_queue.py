"""Unit tests of edy_ord_queue against the TLP-level model in oq_model."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from oq_fields import (
    DEST_CROSS, DEST_REG, LOCAL_POST, NP_REQ, NPD_ADV, NPH_ADV, PD_ADV, PH_ADV, POST_HDR,
    ROW_BITS, TLP_HDR, XL_SLOT, XL_STEER, pack, steer_fields, unpack, width,
)
from oq_model import (
    TlpFactory, age_window, build_rows, expected_operand, has_data, row_matches,
)

SLOT_W = width(XL_SLOT)
STEER_W = width(XL_STEER)
ROW_MASK = (1 << ROW_BITS) - 1

MIX_ALL = {"XP": 6, "LP": 3, "PDROP": 1, "MSG": 1, "XN": 3, "LN": 3, "NDROP": 1, "CPL": 2}


def value(handle):
    return int(handle.value)


def flags(handle):
    """A flag vector with X or Z bits read as 0; the check only reads valid lanes."""
    return int(str(handle.value).replace("x", "0").replace("X", "0").replace("z", "0")
               .replace("Z", "0"), 2)


def lanes(handle, count):
    """Rows of a row bus, with lanes that hold X or Z read as None."""
    text = str(handle.value)
    out = []
    for j in range(count):
        bits = text[len(text) - ROW_BITS * (j + 1):len(text) - ROW_BITS * j]
        out.append(int(bits, 2) if set(bits) <= {"0", "1"} else None)
    return out


class Bench:
    """Drives translated slots, plays the four consumers and checks every output."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.factory = TlpFactory(self.rng)
        self.cycle = 0
        self.errors = []

        # Stimulus
        self.mix = MIX_ALL
        self.p_bad = 0.05
        self.p_idle = 0.15
        self.p_slot1 = 0.5
        self.generate = True
        self.source = deque()
        self.open = None
        self.sent = 0

        # Consumers
        self.p_tx_ready = 0.7
        self.p_tx_pop = 0.7
        # The egress drives its row pop as a ready from a flop, high for the
        # rows it has room for whether or not they are shown
        self.tx_pop_is_ready = False
        self.p_tx_two = 0.7
        self.p_regs_ready = 0.6
        self.p_np_ready = 0.6
        self.done_delay = (1, 20)
        self.done_due = deque()
        self.p_tick = 0.05
        self.p_atm = 0.1
        self.far_down = 0
        self.far_down_before = 0
        # Translation sends crossing headers only three cycles after it sees
        # the far side up again
        self.far_quiet = 0

        # Credits per class: consumed by starts, returned by the bridge
        self.consumed = {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
        self.returned = {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
        # Hold of the non-posted header credits from the request path, and the
        # credits returned while it was high
        self.np_hold = 0
        self.np_hold_before = 0
        self.returned_held = {"ph": 0, "pd": 0, "nph": 0, "npd": 0}

        # Expected queue contents
        self.xp_hdr = deque()
        self.xp_rows = deque()
        self.lp_hdr = deque()
        self.lp_rows = deque()
        self.xn = deque()
        self.ln = deque()
        self.local_enqueued = 0
        self.done_given = 0
        self.xp_started = 0
        self.xp_taken = 0
        self.xp_flushed = 0
        self.seq_counter = 0
        self.atm_taken = 0
        self.ticks = 0
        self.taken = {"XP": 0, "LP": 0, "XN": 0, "LN": 0}
        self.enqueued_xn = []
        self.accepted_xn = []
        self.rows_taken = 0

    def fail(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # Stimulus side

    def credits_free(self, tlp):
        cls = tlp.cls
        if cls == "P":
            return (self.consumed["ph"] - self.returned["ph"] < PH_ADV and
                    self.consumed["pd"] - self.returned["pd"] + tlp.data_credits <= PD_ADV)
        if cls == "NP":
            return (self.consumed["nph"] - self.returned["nph"] < NPH_ADV and
                    self.consumed["npd"] - self.returned["npd"] + tlp.data_credits <= NPD_ADV)
        return True

    def consume(self, tlp):
        if tlp.cls == "P":
            self.consumed["ph"] += 1
            self.consumed["pd"] += tlp.data_credits
        elif tlp.cls == "NP":
            self.consumed["nph"] += 1
            self.consumed["npd"] += tlp.data_credits

    def make_tlp(self):
        tlp = self.factory.random(self.mix)
        self.prepare(tlp)
        return tlp

    def prepare(self, tlp):
        """Fix the rows the parser will deliver, and whether the TLP ends bad."""
        rng = self.rng
        tlp.eop_bad = int(rng.random() < self.p_bad)
        rows = tlp.expected_rows
        if tlp.eop_bad and has_data(tlp.hdr["fmt"]):
            rows = rng.randrange(rows) if rng.random() < 0.6 else rows + rng.randint(1, 3)
        build_rows(tlp, rng, rows)

    def next_start(self):
        if not self.source and self.generate:
            self.source.append(self.make_tlp())
        if self.source and self.credits_free(self.source[0]):
            return self.source.popleft()
        return None

    def start(self, tlp):
        self.consume(tlp)
        self.sent += 1
        tlp.delivered = 0
        target = tlp.target
        if target == "XP":
            tlp.stamp = self.local_enqueued
            self.seq_counter += 1
            tlp.seq = self.seq_counter
            self.xp_started += 1
            self.xp_hdr.append(tlp)
            self.xp_rows.append([tlp, 0])
        return tlp

    def deliver(self, tlp, slot, new):
        """Rows of this TLP for one slot, and its end when all are out."""
        remaining = len(tlp.rows) - tlp.delivered
        count = min(remaining, self.rng.choice([1, 2, 2]) if remaining else 0)
        rows = tlp.rows[tlp.delivered:tlp.delivered + count]
        tlp.delivered += count
        eop = tlp.delivered == len(tlp.rows)
        if not new and count == 0 and not eop:
            return None, False
        fields = {
            "hdr_valid": int(new),
            "info": {"hdr": tlp.hdr, "kind": tlp.kind},
            "dest": tlp.dest, "rej_status": tlp.rej_status, "win": tlp.win,
            "lut_hit": tlp.lut_hit,
            "row_valid": (1 << count) - 1,
            "row": sum((r & ROW_MASK) << (ROW_BITS * i) for i, r in enumerate(rows)),
            "eop": int(eop), "eop_bad": tlp.eop_bad if eop else 0,
        }
        if eop:
            self.finish(tlp, slot)
        return fields, eop

    def finish(self, tlp, slot):
        """Model what the queues do at the TLP's end."""
        target = tlp.target
        good = not tlp.eop_bad
        if target == "LP" and good:
            self.lp_hdr.append(tlp)
            self.lp_rows.append([tlp, 0])
            self.local_enqueued += 1
        elif target in ("XN", "LN") and good:
            tlp.stamp = self.local_enqueued
            tlp.enq_ticks = None
            (self.xn if target == "XN" else self.ln).append(tlp)
            if target == "XN":
                self.enqueued_xn.append((slot, tlp))

    def slots_for_cycle(self):
        slots = [None, None]
        self.enqueued_xn = []
        quiet = self.far_down or self.far_quiet > 0
        self.far_quiet = 3 if self.far_down else max(self.far_quiet - 1, 0)
        if quiet and self.open is None:
            return slots
        if self.rng.random() < self.p_idle:
            return slots
        slot0_ends = True
        if self.open is not None:
            fields, eop = self.deliver(self.open, 0, False)
            slots[0] = fields
            if eop:
                self.open = None
            else:
                slot0_ends = False
        else:
            tlp = self.next_start()
            if tlp is not None:
                self.start(tlp)
                fields, eop = self.deliver(tlp, 0, True)
                slots[0] = fields
                if not eop:
                    self.open = tlp
                    slot0_ends = False
        if slot0_ends and not quiet and self.rng.random() < self.p_slot1:
            tlp = self.next_start()
            if tlp is not None:
                self.start(tlp)
                fields, eop = self.deliver(tlp, 1, True)
                slots[1] = fields
                if not eop:
                    self.open = tlp
        return slots

    # Consumer side

    def check_xp_header(self, word):
        got = unpack(POST_HDR, word)
        if not self.xp_hdr:
            self.fail("crossing header with none expected")
            return
        tlp = self.xp_hdr.popleft()
        if pack(TLP_HDR, got["hdr"]) != pack(TLP_HDR, tlp.hdr):
            self.fail(f"crossing header of TLP {tlp.index} differs")
        if got["win"] != tlp.win:
            self.fail(f"crossing window {got['win']} != {tlp.win}")
        if got["seq"] != tlp.seq:
            self.fail(f"crossing sequence {got['seq']} of TLP {tlp.index} != {tlp.seq}")
        if self.done_before < tlp.stamp:
            self.fail(f"crossing write {tlp.index} left before {tlp.stamp} local writes were done")
        self.xp_taken += 1
        self.taken["XP"] += 1

    def check_rows(self, rows_expected, name, valid, data, last, pops, done=None, bad=None):
        for j in range(2):
            if not (pops >> j) & 1:
                break
            if not (valid >> j) & 1:
                self.fail(f"{name} row {j} popped while not valid")
                return
            if not rows_expected:
                self.fail(f"{name} row with none expected")
                return
            entry = rows_expected[0]
            tlp, index = entry
            stored = tlp.stored_rows
            row = data[j]
            if row is None:
                self.fail(f"{name} row {j} holds X or Z")
                return
            is_last = (last >> j) & 1
            if index < min(len(tlp.rows), tlp.expected_rows) and not tlp.eop_bad:
                if not row_matches(tlp, index, row):
                    self.fail(f"{name} row {index} of TLP {tlp.index} differs")
            elif index < min(len(tlp.rows), tlp.expected_rows):
                if not row_matches(tlp, index, row):
                    self.fail(f"{name} row {index} of bad TLP {tlp.index} differs")
            if is_last != int(index == stored - 1):
                self.fail(f"{name} TLP {tlp.index} row {index}/{stored} last flag {is_last}")
            if j == 0 and done is not None and is_last:
                if not done:
                    self.fail(f"{name} TLP {tlp.index} last row without done")
                if bad != tlp.eop_bad:
                    self.fail(f"{name} TLP {tlp.index} bad flag {bad} != {tlp.eop_bad}")
            entry[1] += 1
            if entry[1] == stored:
                rows_expected.popleft()

    def check_np(self, word, queue, name):
        got = unpack(NP_REQ, word)
        if not queue:
            self.fail(f"{name} request with none expected")
            return
        tlp = queue.popleft()
        if pack(TLP_HDR, got["hdr"]) != pack(TLP_HDR, tlp.hdr):
            self.fail(f"{name} header of TLP {tlp.index} differs")
        for key, want in (("kind", tlp.kind), ("dest", tlp.dest), ("win", tlp.win),
                          ("lut_hit", tlp.lut_hit), ("rej_status", tlp.rej_status)):
            if got[key] != want:
                self.fail(f"{name} TLP {tlp.index} {key} {got[key]} != {want}")
        operand = expected_operand(tlp)
        got_bytes = got["operand"].to_bytes(32, "little")[:len(operand)]
        if got_bytes != operand:
            self.fail(f"{name} TLP {tlp.index} operand {got_bytes.hex()} != {operand.hex()}")
        # A crossing request ends with Completer Abort while the far side is
        # down, so it leaves without waiting for its local writes
        far_pass = name == "crossing np" and (self.far_down or self.far_down_before)
        if self.done_before < tlp.stamp and not far_pass:
            self.fail(f"{name} TLP {tlp.index} left before {tlp.stamp} local writes were done")
        if name == "crossing np":
            low, high = age_window(self.ticks_before - tlp.enq_ticks)
            if not low <= got["age"] <= high:
                self.fail(f"{name} TLP {tlp.index} age {got['age']} outside {low}..{high}")

    # One clock cycle

    async def step(self):
        dut = self.dut
        rng = self.rng
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.done_before = self.done_given
        self.ticks_before = self.ticks
        seq_before = self.seq_counter

        # Consumers decide on registered outputs
        tx_valid = value(dut.oq_tx_row_valid) if not self.far_down else 0
        tx_pop = 0
        if self.tx_pop_is_ready:
            if rng.random() < self.p_tx_pop:
                tx_pop = 3 if rng.random() < self.p_tx_two else 1
            tx_taken = tx_pop & tx_valid
        else:
            if tx_valid & 1 and rng.random() < self.p_tx_pop:
                tx_pop = 1
                if tx_valid & 2 and rng.random() < 0.7:
                    tx_pop = 3
            tx_taken = tx_pop
        regs_valid = value(dut.oq_regs_row_valid)
        regs_pop = 0
        if regs_valid & 1 and rng.random() < self.p_regs_ready:
            regs_pop = 1 if not (regs_valid & 2) or rng.random() < 0.5 else 3
        tx_ready = int(rng.random() < self.p_tx_ready)
        regs_ready = int(rng.random() < self.p_regs_ready)
        trk_ready = int(rng.random() < self.p_np_ready)
        lcq_ready = int(rng.random() < self.p_np_ready)
        done = 0
        if self.done_due and self.done_due[0] <= self.cycle:
            self.done_due.popleft()
            done = 1
        tick = int(rng.random() < self.p_tick)

        # The atomic engine's write takes the number after every crossing
        # write counted so far and before the ones that arrive now
        atm_take = int(rng.random() < self.p_atm)
        atm_seq = self.seq_counter + 1
        self.seq_counter += atm_take
        self.atm_taken += atm_take

        slots = self.slots_for_cycle()
        word = 0
        steer_word = 0
        for s in (1, 0):
            word = (word << SLOT_W) | (pack(XL_SLOT, slots[s]) if slots[s] else 0)
            steer = 0
            if slots[s] and slots[s].get("hdr_valid"):
                fields = steer_fields(slots[s]["info"]["hdr"], slots[s].get("dest", 0))
                steer = pack(XL_STEER, fields)
            steer_word = (steer_word << STEER_W) | steer
        dut.xl_oq_slot.value = word
        dut.xl_oq_steer.value = steer_word
        dut.tx_oq_post_ready.value = tx_ready
        dut.tx_oq_row_pop.value = tx_pop
        dut.regs_oq_post_ready.value = regs_ready
        dut.regs_oq_row_pop.value = regs_pop
        dut.regs_oq_post_done.value = done
        dut.trk_oq_np_ready.value = trk_ready
        dut.lcq_oq_np_ready.value = lcq_ready
        dut.trk_oq_age_tick.value = tick
        dut.err_oq_far_down.value = self.far_down
        dut.atm_oq_seq_take.value = atm_take
        dut.trk_oq_np_hold.value = self.np_hold

        await ReadOnly()

        if atm_take and not self.far_down and value(dut.oq_atm_seq) != atm_seq:
            self.fail(f"atomic sequence {value(dut.oq_atm_seq)} != {atm_seq}")

        # Handshakes at the coming edge
        if value(dut.oq_tx_post_valid) and tx_ready:
            self.check_xp_header(value(dut.oq_tx_post_hdr))
        if tx_taken:
            self.rows_taken += bin(tx_taken).count("1")
            self.check_rows(self.xp_rows, "crossing", tx_valid, lanes(dut.oq_tx_row, 2),
                            flags(dut.oq_tx_row_last), tx_taken,
                            value(dut.oq_tx_row_tlp_done), value(dut.oq_tx_row_tlp_bad))
        if value(dut.oq_regs_post_valid) and regs_ready:
            got = unpack(LOCAL_POST, value(dut.oq_regs_post))
            if not self.lp_hdr:
                self.fail("local header with none expected")
            else:
                tlp = self.lp_hdr.popleft()
                if pack(TLP_HDR, got["hdr"]) != pack(TLP_HDR, tlp.hdr) or got["dest"] != tlp.dest:
                    self.fail(f"local header of TLP {tlp.index} differs")
                lo, hi = self.done_delay
                due = max(self.cycle + rng.randint(lo, hi), self.done_due[-1] + 1 if self.done_due else 0)
                self.done_due.append(due)
                self.taken["LP"] += 1
        if regs_pop:
            self.check_rows(self.lp_rows, "local", regs_valid, lanes(dut.oq_regs_row, 2),
                            flags(dut.oq_regs_row_last), regs_pop)
        if value(dut.oq_trk_np_valid) and trk_ready:
            self.check_np(value(dut.oq_trk_np), self.xn, "crossing np")
            self.taken["XN"] += 1
        if value(dut.oq_err_flush_done) and value(dut.oq_trk_np_valid):
            self.fail("crossing request offered while the flush is reported done")
        if value(dut.oq_lcq_np_valid) and lcq_ready:
            self.check_np(value(dut.oq_lcq_np), self.ln, "local np")
            self.taken["LN"] += 1

        # Window counts of requests accepted in the cycle before
        inc = value(dut.oq_trk_inflight_inc)
        win = value(dut.oq_trk_inflight_win) if inc else 0
        want = 0
        for slot, tlp in self.accepted_xn:
            tlp.enq_ticks = self.ticks + tick
            if not tlp.lut_hit:
                want |= 1 << slot
                if (win >> (3 * slot)) & 7 != tlp.win:
                    self.fail(f"in-flight window of TLP {tlp.index} differs")
        if inc != want:
            self.fail(f"in-flight increments {inc:02b} != {want:02b}")
        self.accepted_xn = self.enqueued_xn

        # Sequence count, registered, so it includes the crossing starts up to
        # the cycle before
        if not self.far_down and value(dut.oq_seq_count) != seq_before:
            self.fail(f"sequence count {value(dut.oq_seq_count)} != {seq_before}")
        count = value(dut.oq_seq_count)
        for offset, port in ((1, dut.oq_tx_seq_next), (2, dut.oq_tx_seq_after)):
            if value(port) != (count + offset) & 0xFFFF_FFFF:
                self.fail(f"look-ahead {value(port)} != sequence count {count} + {offset}")

        # Credits never run ahead of what was received
        for key, port in (("ph", dut.oq_ctl_ph_return), ("pd", dut.oq_ctl_pd_return),
                          ("nph", dut.oq_ctl_nph_return), ("npd", dut.oq_ctl_npd_return)):
            self.returned[key] += value(port)
            if self.returned[key] > self.consumed[key]:
                self.fail(f"{key} credits returned {self.returned[key]} > received {self.consumed[key]}")
            if self.np_hold_before:
                self.returned_held[key] += value(port)
        if self.np_hold_before and value(dut.oq_ctl_nph_return):
            self.fail(f"{value(dut.oq_ctl_nph_return)} non-posted header credits returned while held")
        self.np_hold_before = self.np_hold

        self.done_given += done
        self.ticks += tick
        self.far_down_before = self.far_down

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def flush_far(self, limit=600):
        """Take the far side down until the crossing FIFO has flushed, then forget what it dropped."""
        self.generate = False
        self.source.clear()
        self.far_down = 1
        for _ in range(limit):
            await self.step()
            if self.open is None and value(self.dut.oq_err_flush_done):
                break
        assert value(self.dut.oq_err_flush_done), "flush did not finish"
        # The model forgets every crossing write the far egress never took
        self.xp_flushed += len(self.xp_hdr)
        self.seq_counter -= len(self.xp_hdr)
        self.xp_hdr.clear()
        self.xp_rows.clear()

    async def drain(self, limit=4000):
        """Stop new traffic and run until every queue is empty and every credit is back."""
        self.generate = False
        for _ in range(limit):
            await self.step()
            if (self.open is None and not self.source and not self.xp_hdr and not self.xp_rows
                    and not self.lp_hdr and not self.lp_rows and not self.xn and not self.ln
                    and not self.done_due and self.returned == self.consumed):
                return
        self.fail("queues did not drain: "
                  f"xp {len(self.xp_hdr)}/{len(self.xp_rows)} lp {len(self.lp_hdr)}/{len(self.lp_rows)} "
                  f"xn {len(self.xn)} ln {len(self.ln)} credits {self.returned} of {self.consumed}")


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.xl_oq_slot.value = 0
    dut.xl_oq_steer.value = 0
    for name in ("tx_oq_post_ready", "tx_oq_row_pop", "regs_oq_post_ready", "regs_oq_row_pop",
                 "regs_oq_post_done", "trk_oq_np_ready", "lcq_oq_np_ready", "trk_oq_age_tick",
                 "err_oq_far_down", "atm_oq_seq_take", "trk_oq_np_hold"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    assert dut.oq_ctl_init_done.value == 1, "init_done did not rise after reset"


def seed_of(name):
    return int(os.environ.get("OQ_SEED", "1")) * 1000 + sum(map(ord, name))


def finish(bench):
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


# Fixed parser latency and no ready: every case below must keep up with the stream


@cocotb.test()
async def test_random_mix(dut):
    """Random destinations, cut-through rows with backpressure, exact credit returns."""
    await reset(dut)
    bench = Bench(dut, seed_of("mix"))
    await bench.run(6000)
    await bench.drain()
    dut._log.info("sent %d TLPs, taken %s", bench.sent, bench.taken)
    assert bench.taken["XP"] > 50 and bench.taken["LN"] > 20, "mix did not exercise the queues"
    finish(bench)


@cocotb.test()
async def test_slow_consumers(dut):
    """Consumers that stall often, so every queue fills to its credit limit."""
    await reset(dut)
    bench = Bench(dut, seed_of("slow"))
    bench.p_tx_ready = bench.p_tx_pop = 0.15
    bench.p_regs_ready = 0.15
    bench.p_np_ready = 0.1
    bench.p_idle = 0.0
    bench.p_slot1 = 0.9
    await bench.run(5000)
    await bench.drain(8000)
    finish(bench)


@cocotb.test()
async def test_dr8_unaligned_fill(dut):
    """60 writes of 272 bytes at offset 0x3C fill within credits and all come out intact."""
    await reset(dut)
    bench = Bench(dut, seed_of("dr8"))
    bench.generate = False
    bench.p_bad = 0.0
    bench.p_idle = 0.0
    bench.p_tx_ready = bench.p_tx_pop = 0.0
    for _ in range(60):
        tlp = bench.factory.posted(DEST_CROSS, length_dw=68, offset=0x3C)
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
        bench.source.append(tlp)
    for _ in range(400):
        await bench.step()
        if not bench.source and bench.open is None:
            break
    assert not bench.source, "the 60 writes did not fit in the advertised credits"
    for _ in range(20):
        await bench.step()
    rows = value(dut.u_cross_post.u_row_queue.count_q)
    dut._log.info("crossing buffer holds %d rows", rows)
    assert rows == 360, f"expected 360 rows buffered, found {rows}"
    bench.p_tx_ready = bench.p_tx_pop = 1.0
    await bench.drain()
    assert bench.taken["XP"] == 60
    finish(bench)


@cocotb.test()
async def test_local_order_stamps(dut):
    """Local writes performed late hold back later crossing and local requests."""
    await reset(dut)
    bench = Bench(dut, seed_of("stamps"))
    bench.mix = {"LP": 3, "LN": 3, "XN": 2, "XP": 2}
    bench.done_delay = (40, 120)
    bench.p_np_ready = 0.9
    bench.p_tx_ready = 0.9
    await bench.run(4000)
    await bench.drain(8000)
    finish(bench)


@cocotb.test()
async def test_far_down_flush(dut):
    """Far side down: the crossing FIFO empties, its credits return, numbering resumes."""
    await reset(dut)
    bench = Bench(dut, seed_of("flush"))
    bench.mix = {"XP": 5, "LP": 1, "XN": 1}
    bench.p_bad = 0.0
    await bench.run(300)
    bench.p_tx_ready = bench.p_tx_pop = 0.0
    await bench.run(300)
    await bench.flush_far()
    assert value(dut.oq_seq_count) == bench.seq_counter
    bench.far_down = 0
    bench.p_tx_ready = bench.p_tx_pop = 0.8
    bench.generate = True
    await bench.run(1500)
    await bench.drain()
    finish(bench)


@cocotb.test()
async def test_atomic_numbers(dut):
    """A dense stream of atomic takes between crossing writes, two per beat and more."""
    await reset(dut)
    bench = Bench(dut, seed_of("atomic"))
    bench.mix = {"XP": 6, "LP": 1, "XN": 1}
    bench.p_atm = 0.6
    bench.p_idle = 0.0
    bench.p_slot1 = 0.9
    bench.p_bad = 0.0
    await bench.run(3000)
    await bench.drain()
    # The count shows a take from the cycle after it, so stop taking for one cycle first
    bench.p_atm = 0.0
    await bench.step()
    dut._log.info("crossing writes %d, atomic takes %d", bench.taken["XP"], bench.atm_taken)
    assert bench.seq_counter > 600, "numbering did not pass the low byte twice"
    assert value(dut.oq_seq_count) == bench.seq_counter
    finish(bench)


@cocotb.test()
async def test_cut_through_latency(dut):
    """A crossing write into empty queues is offered two cycles after it arrives, rows with it."""
    await reset(dut)
    bench = Bench(dut, seed_of("latency"))
    bench.generate = False
    bench.p_bad = 0.0
    bench.p_idle = 0.0
    bench.p_tx_ready = bench.p_tx_pop = 0.0
    for length in (1, 16, 128):
        tlp = bench.factory.posted(DEST_CROSS, length_dw=length, offset=0)
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
        bench.source.append(tlp)
        start = bench.cycle + 1
        seen = None
        for _ in range(10):
            await bench.step()
            if seen is None and value(dut.oq_tx_post_valid) and value(dut.oq_tx_row_valid) & 1:
                seen = bench.cycle
        assert seen is not None, "crossing write never offered"
        dut._log.info("length %d: header and first row offered %d cycles after arrival",
                      length, seen - start)
        assert seen - start <= 2, f"cut-through took {seen - start} cycles"
        bench.p_tx_ready = bench.p_tx_pop = 1.0
        await bench.drain()
        bench.p_tx_ready = bench.p_tx_pop = 0.0
    finish(bench)


@cocotb.test()
async def test_np_offer_timing(dut):
    """Requests into empty queues are offered two cycles after their end, and back to back with
    ready held high each queue takes one per cycle; then the same stream under backpressure."""
    await reset(dut)
    bench = Bench(dut, seed_of("np_offer"))
    bench.generate = False
    bench.p_bad = 0.0
    bench.p_idle = 0.0
    bench.p_slot1 = 0.0
    bench.p_np_ready = 1.0

    # One short read alone into each empty queue: the push and the offer's
    # take meet the empty head in the same cycle
    for dest, port in ((DEST_CROSS, dut.oq_trk_np_valid), (DEST_REG, dut.oq_lcq_np_valid)):
        tlp = bench.factory.read(dest)
        tlp.hdr["length"] = 1
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
        bench.source.append(tlp)
        start = bench.cycle + 1
        seen = None
        for _ in range(8):
            await bench.step()
            if seen is None and value(port):
                seen = bench.cycle
        assert seen is not None, f"request to dest {dest} never offered"
        assert seen - start == 2, f"request to dest {dest} offered {seen - start} cycles after arrival"

    # Back to back at full rate, one single-beat read per cycle alternating
    # between the queues, then with ready low a third of the time
    for p_ready in (1.0, 0.67):
        bench.p_np_ready = p_ready
        sent = 200
        for index in range(sent):
            tlp = bench.factory.read(DEST_CROSS if index % 2 else DEST_REG)
            tlp.hdr["length"] = 1
            bench.factory.count += 1
            tlp.index = bench.factory.count
            bench.prepare(tlp)
            bench.source.append(tlp)
        taken_before = bench.taken["XN"] + bench.taken["LN"]
        start = bench.cycle
        await bench.drain()
        taken = bench.taken["XN"] + bench.taken["LN"] - taken_before
        cycles = bench.cycle - start
        dut._log.info("ready %.2f: %d requests taken in %d cycles", p_ready, taken, cycles)
        assert taken == sent, f"{taken} of {sent} requests taken"
        if p_ready == 1.0:
            assert cycles <= sent + 8, f"{sent} back-to-back requests took {cycles} cycles"
    finish(bench)


@cocotb.test()
async def test_tx_pop_as_ready(dut):
    """The egress's row pop as a ready: rows shown under it are taken, also into an empty FIFO
    and at full rate, under backpressure, and across a far-side drop with the ready high."""
    await reset(dut)
    bench = Bench(dut, seed_of("tx_ready"))
    bench.tx_pop_is_ready = True
    bench.mix = {"XP": 6, "LP": 1, "XN": 1}
    bench.p_bad = 0.0

    # Ready held high into empty queues: the first row goes the cycle it is shown
    bench.generate = False
    bench.p_idle = 0.0
    bench.p_tx_ready = bench.p_tx_pop = 1.0
    tlp = bench.factory.posted(DEST_CROSS, length_dw=16, offset=0)
    bench.factory.count += 1
    tlp.index = bench.factory.count
    bench.prepare(tlp)
    bench.source.append(tlp)
    for _ in range(6):
        await bench.step()
    assert bench.rows_taken == 1 and not bench.xp_rows, "row not taken as it was shown"

    # Back to back at full rate: 64 aligned writes of 512 bytes, two rows a cycle
    bench.p_slot1 = 0.0
    bench.p_tx_two = 1.0
    for _ in range(64):
        tlp = bench.factory.posted(DEST_CROSS, length_dw=128, offset=0)
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
        bench.source.append(tlp)
    start, rows_before = bench.cycle, bench.rows_taken
    while bench.source or bench.open is not None:
        await bench.step()
    delivered = bench.cycle
    while bench.xp_rows:
        await bench.step()
        assert bench.cycle - delivered <= 6, "rows piled up behind a ready held high"
    rows = bench.rows_taken - rows_before
    dut._log.info("full rate: %d rows delivered in %d cycles, the last taken %d cycles later",
                  rows, delivered - start, bench.cycle - delivered)
    assert rows == 64 * 8, f"{rows} rows taken"
    await bench.drain()

    # Backpressure, then a far-side drop with the ready high and rows queued
    bench.generate = True
    bench.p_idle = 0.15
    bench.p_slot1 = 0.5
    bench.p_tx_ready = bench.p_tx_pop = 0.4
    bench.p_tx_two = 0.5
    await bench.run(800)
    bench.p_tx_pop = 0.0
    await bench.run(100)
    bench.p_tx_ready = bench.p_tx_pop = 1.0
    await bench.flush_far()
    bench.far_down = 0
    bench.generate = True
    await bench.run(600)
    await bench.drain()
    finish(bench)


@cocotb.test()
async def test_far_down_requests_behind_local_writes(dut):
    """Crossing requests that wait behind local writes not yet performed all leave while the far
    side is down, at full rate, and the flush is reported done only once none is left. Requests
    that arrive once it is back wait for their local writes again."""
    await reset(dut)
    bench = Bench(dut, seed_of("far_np"))
    bench.generate = False
    bench.p_bad = 0.0
    bench.p_idle = 0.0
    bench.p_np_ready = 1.0
    bench.p_regs_ready = 1.0
    # The register file takes the local writes but reports none performed
    bench.done_delay = (10**9, 10**9)
    for _ in range(30):
        bench.source.append(bench.factory.posted(DEST_REG, length_dw=1, offset=0))
    for index in range(40):
        if index % 4 == 3:
            bench.source.append(bench.factory.atomic(DEST_CROSS))
        else:
            tlp = bench.factory.read(DEST_CROSS)
            tlp.hdr["length"] = 4
            bench.source.append(tlp)
    for tlp in bench.source:
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
    while bench.source or bench.open is not None:
        await bench.step()
    for _ in range(20):
        await bench.step()
    assert len(bench.xn) == 40 and bench.taken["XN"] == 0, "requests did not wait for the writes"

    start = bench.cycle
    await bench.flush_far(limit=200)
    cycles = bench.cycle - start
    dut._log.info("far side down: %d requests left in %d cycles, then flush done",
                  bench.taken["XN"], cycles)
    assert not bench.xn, f"flush done with {len(bench.xn)} requests still queued"
    assert cycles <= 40 + 8, f"40 requests took {cycles} cycles to leave"

    # The far side returns. Requests of the new link wait for their local
    # writes again, and the model fails any that leaves before them.
    bench.far_down = 0
    for index in range(10):
        if index % 2:
            tlp = bench.factory.read(DEST_CROSS)
        else:
            tlp = bench.factory.posted(DEST_REG, length_dw=1, offset=0)
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
        bench.source.append(tlp)
    for _ in range(100):
        await bench.step()
    assert len(bench.xn) == 5 and bench.taken["XN"] == 40, "requests of the new link did not wait"
    bench.done_due = deque(bench.cycle + 1 + k for k in range(len(bench.done_due)))
    await bench.drain()
    finish(bench)


@cocotb.test()
async def test_posted_header_room(dut):
    """The egress takes rows ahead of the headers: header credits come back only once the header
    has left too, so the queue never holds more than the 64 headers advertised."""
    await reset(dut)
    bench = Bench(dut, seed_of("hdr_room"))
    bench.generate = False
    bench.p_bad = 0.0
    bench.p_idle = 0.0
    bench.p_slot1 = 1.0
    bench.tx_pop_is_ready = True
    bench.p_tx_pop = 1.0
    bench.p_tx_ready = 0.0
    for _ in range(80):
        tlp = bench.factory.posted(DEST_CROSS, length_dw=1, offset=0)
        bench.factory.count += 1
        tlp.index = bench.factory.count
        bench.prepare(tlp)
        bench.source.append(tlp)
    most = 0
    for _ in range(300):
        await bench.step()
        held = (value(dut.u_cross_post.hdr_queue_count) +
                value(dut.u_cross_post.head_valid_q))
        most = max(most, held)
        assert held <= PH_ADV, f"crossing FIFO holds {held} headers"
    dut._log.info("headers held at most %d, %d writes sent, %d rows taken",
                  most, bench.sent, bench.rows_taken)
    assert bench.sent == PH_ADV, f"{bench.sent} writes sent with no header taken"

    bench.p_tx_ready = 1.0
    await bench.drain()
    assert bench.taken["XP"] == 80
    finish(bench)


@cocotb.test()
async def test_np_credit_hold(dut):
    """Non-posted header credits stop while the request path holds them and all come back after,
    with posted and non-posted data credits flowing meanwhile."""
    await reset(dut)
    bench = Bench(dut, seed_of("np_hold"))
    bench.mix = {"XP": 2, "LP": 1, "XN": 6, "LN": 3, "NDROP": 1}
    bench.p_np_ready = 0.8
    await bench.run(300)

    # Each hold lasts long enough that the controller runs out of header credits. The
    # credits freed meanwhile must all be pending, and come back at three a cycle.
    for hold_cycles in (400, 37, 250):
        before = dict(bench.returned_held)
        bench.np_hold = 1
        await bench.run(hold_cycles)
        held = {key: bench.returned_held[key] - before[key] for key in before}
        outstanding = bench.consumed["nph"] - bench.returned["nph"]
        dut._log.info("hold of %d cycles: %d headers outstanding, returned meanwhile %s",
                      hold_cycles, outstanding, held)
        if hold_cycles >= 250:
            assert outstanding == NPH_ADV, f"only {outstanding} headers outstanding after a long hold"
            assert held["npd"] > 0 and held["ph"] > 0, "data or posted credits stopped with the hold"
        bench.np_hold = 0
        queued = len(bench.xn) + len(bench.ln)
        start = bench.returned["nph"]
        await bench.run(2)
        back = 0
        for _ in range((NPH_ADV + 2) // 3 + 2):
            await bench.step()
            back = bench.returned["nph"] - start
        if hold_cycles >= 250:
            want = NPH_ADV - queued
            assert back >= want, f"{back} of {want} freed headers back after the hold"
        await bench.run(200)

    # A hold that toggles every few cycles loses or repeats nothing
    for cycle in range(1500):
        bench.np_hold = int((cycle // bench.rng.choice((1, 2, 5))) % 2 == 0)
        await bench.step()
    bench.np_hold = 0
    await bench.drain()
    assert bench.returned == bench.consumed, f"credits {bench.returned} of {bench.consumed}"
    finish(bench)
