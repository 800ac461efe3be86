"""Unit tests of the tracker and completion rewriter against the read path model."""

import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

import np_model as model
from np_atomic import AtomicBench, atomic_result
from np_env import Bench, completion_tlp, write_tlp
from np_pack import (CPL_CA, CPL_CRS, CPL_SC, CPL_UR, ERR_BAD_CPL, ERR_CPL_STATUS, ERR_CPL_TIMEOUT,
                     ERR_POISONED, ERR_UNEXP_CPL, FRAG_DW, KIND_CAS, KIND_FETCHADD, KIND_SWAP,
                     REG_WIN_BASE, REG_WIN_STRIDE, RW_WR, TYPE_FETCHADD, TYPE_SWAP,
                     WIN_OFS_INFLIGHT)

N_TAG = int(os.environ.get("NP_TAGS", "256"))
SELECTED = os.environ.get("NP_TESTS", "").split()
US = 533
PKG = Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "edy_pkg.sv"
AGE_EXPIRED = int(re.search(r"AGE_EXPIRED\s*=\s*AGE_W'\((\d+)\)", PKG.read_text()).group(1))


def np_test(function):
    """Register a test when this build runs it; each build names its own list."""
    if not SELECTED or function.__name__ in SELECTED:
        return cocotb.test()(function)
    return function


def random_read(bench, len_dw, base=0x1_2345_0000):
    page = bench.rng.randrange(0, 64) * 4096
    address = base + page + bench.rng.randrange(0, 4096 - len_dw * 4 + 1, 4)
    if len_dw == 1:
        first_be = bench.rng.choice((0xF, 0x1, 0x2, 0x4, 0x8, 0x6, 0x9, 0x0))
        last_be = 0
    else:
        first_be = bench.rng.choice((0xF, 0xE, 0xC, 0x8))
        last_be = bench.rng.choice((0xF, 0x7, 0x3, 0x1))
    return address, len_dw, first_be, last_be


def events_of(bench, kind):
    return [event for event in bench.events if event[1] == kind]


@np_test
async def test_reads_basic(dut):
    """Reads of assorted sizes and alignments, completer splitting at random RCB points."""
    bench = Bench(dut, seed=11, n_tag=N_TAG)
    await bench.reset()
    for _ in range(60):
        len_dw = bench.rng.choice((1, 2, 3, 16, 31, 32, 33, 64, 100, 128, 129, 200, 256, 1024))
        bench.add_read(*random_read(bench, len_dw))
    assert await bench.run_until(bench.all_done, 20000), "reads did not finish"
    await bench.run(20)
    bench.finish()
    assert not bench.events, f"unexpected error events {bench.events[:4]}"


@np_test
async def test_row_pop_as_ready(dut):
    """The egress holds its row pop high whenever it owes rows, whether or not the rewriter has
    them yet, and also takes completion headers only now and then."""
    bench = Bench(dut, seed=13, n_tag=N_TAG)
    bench.row_pop_ready = True
    bench.cpl_ready_prob = 0.5
    await bench.reset()
    for _ in range(60):
        len_dw = bench.rng.choice((1, 3, 16, 17, 32, 64, 100, 128, 256))
        bench.add_read(*random_read(bench, len_dw))
    assert await bench.run_until(bench.all_done, 20000), "reads did not finish"
    await bench.run(20)
    bench.finish()
    assert not bench.events, f"unexpected error events {bench.events[:4]}"


@np_test
async def test_reads_every_size(dut):
    """Every length from 1 DW to 4 KiB, under four settings of max payload, max read request and
    RCB, with backpressure, idle beats and posted writes mixed into the completion stream."""
    bench = Bench(dut, seed=23, n_tag=N_TAG)
    await bench.reset()
    settings = [
        dict(mps=0, mrrs=0, rcb_req=0, rcb_cpl=0),
        dict(mps=1, mrrs=1, rcb_req=1, rcb_cpl=1),
        dict(mps=2, mrrs=2, rcb_req=0, rcb_cpl=1),
        dict(mps=5, mrrs=5, rcb_req=1, rcb_cpl=0),
    ]
    lengths = list(range(1, 1025))
    bench.rng.shuffle(lengths)
    default_policy = bench.default_policy

    def policy_with_writes(piece):
        plan = default_policy(piece)
        if bench.rng.random() < 0.2:
            plan.insert(0, (plan[0][0], write_tlp(0x8000_0000, bench.rng.choice((1, 5, 16, 33)))))
        return plan

    bench.far_policy = policy_with_writes
    for phase, setting in enumerate(settings):
        bench.cfg_req.update(max_payload=setting["mps"], rcb_128=setting["rcb_req"])
        bench.cfg_cpl.update(max_read_req=setting["mrrs"], rcb_128=setting["rcb_cpl"])
        bench.np_ready_prob = (1.0, 0.7, 0.9, 0.5)[phase]
        bench.cpl_ready_prob = (1.0, 0.6, 0.9, 0.8)[phase]
        bench.row_pop_prob = (1.0, 0.7, 0.5, 0.9)[phase]
        bench.idle_prob = (0.0, 0.2, 0.1, 0.3)[phase]
        for len_dw in lengths[phase * 256:(phase + 1) * 256]:
            bench.add_read(*random_read(bench, len_dw), tc=phase, attr=phase & 3)
        assert await bench.run_until(bench.all_done, 200000), f"phase {phase} did not finish"
        await bench.run(20)
    bench.finish()
    assert not bench.events, f"unexpected error events {bench.events[:4]}"


@np_test
async def test_small_alignments(dut):
    """Reads of 1 to 40 dwords at every dword offset of a 128-byte line, with all byte enables
    of one dword, completions of one and two rows in both lanes."""
    bench = Bench(dut, seed=5, n_tag=N_TAG)
    await bench.reset()
    for offset in range(0, 128, 4):
        for len_dw in (1, 2, 3, 4, 5, 6, 15, 16, 17, 40):
            first_be = bench.rng.randrange(0, 16) if len_dw == 1 else 0xF
            bench.add_read(0x4000_0000 + offset, len_dw, first_be, 0xF)
    assert await bench.run_until(bench.all_done, 40000), "reads did not finish"
    bench.finish()


@np_test
async def test_one_tag_per_512_byte_read(dut):
    """A 512-byte read at offset 0x40 takes one tag, so a full table holds N_TAG of them."""
    bench = Bench(dut, seed=3, n_tag=N_TAG)
    await bench.reset()
    held = []
    default_policy = bench.default_policy
    bench.far_policy = lambda piece: held.append(piece) or []
    usable = N_TAG if N_TAG <= 256 else 256
    bench.cfg_cpl["ext_tag_en"] = 0
    for index in range(usable):
        bench.add_read(0x2_0000_0000 + index * 4096 + 0x40, 128)
    await bench.run_until(lambda: len(bench.piece_log) == usable, 4 * usable + 100)
    await bench.run(50)
    assert len(bench.piece_log) == usable, f"{len(bench.piece_log)} pieces for {usable} reads"
    assert {piece["tag"] for piece in bench.piece_log} == set(range(usable)), "tags not all used"
    for piece in held:
        plan = default_policy(piece)
        bench.finished_marker(plan, piece)
        for delay, tlp in plan:
            bench.schedule(delay, tlp)
    assert await bench.run_until(bench.all_done, 40000), "reads did not finish"
    bench.finish()


@np_test
async def test_staging_worst_order(dut):
    """A full table of four-byte reads, answered two per beat in the order that puts every row
    into one bank (tags 0, 4, 8, ...), then tiny completions that span two rows in lane 1."""
    bench = Bench(dut, seed=9, n_tag=N_TAG)
    await bench.reset()
    held = {}
    bench.far_policy = lambda piece: held.__setitem__(piece["tag"], piece) or []
    for index in range(N_TAG):
        bench.add_read(0x3_0000_0000 + index * 512, 1, 0xF, 0)
    await bench.run_until(lambda: len(held) == N_TAG, 4 * N_TAG + 100)
    assert len(held) == N_TAG, f"only {len(held)} of {N_TAG} reads issued"
    order = [tag for start in range(4) for tag in range(start, N_TAG, 4)]
    for tag in order:
        piece = held[tag]
        tlp = completion_tlp(piece, model.completer_split(piece, 64, "whole", bench.rng)[0])
        tlp["finishes"] = piece
        bench.schedule(1, tlp)
    assert await bench.run_until(bench.all_done, 20000), "reads did not finish"
    # Eight bytes across a row boundary, and twenty bytes ending in the next row
    def whole(piece):
        cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
        return [(1, completion_tlp(piece, cpl))]

    bench.far_policy = whole
    for index in range(64):
        offset = (60, 56, 52, 48)[index % 4]
        bench.add_read(0x3_1000_0000 + index * 4096 + offset, (2, 5, 5, 5)[index % 4])
    assert await bench.run_until(bench.all_done, 20000), "reads did not finish"
    bench.finish()
    assert not bench.events, f"unexpected error events {bench.events[:4]}"


@np_test
async def test_unexpected_and_bad_completions(dut):
    """Unknown tag and foreign requester ID are dropped and logged; a wrong byte count on a live
    tag ends that read with completer abort, and its late data is dropped."""
    bench = Bench(dut, seed=17, n_tag=N_TAG)
    await bench.reset()
    stray = dict(addr=0x100, len=1, first_be=0xF, last_be=0, tag=N_TAG - 1, req_id=0x0208, tc=0, attr=0)
    bench.schedule(1, completion_tlp(stray, model.completer_split(stray, 64, "whole", bench.rng)[0]))
    await bench.run(20)
    assert len(events_of(bench, ERR_UNEXP_CPL)) == 1, "unknown tag not logged"

    # Foreign requester ID first, then the right completion
    default_policy = bench.default_policy

    def foreign_first(piece):
        plan = default_policy(piece)
        cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
        return [(1, completion_tlp(piece, cpl, req_id=0x0777))] + [(d + 2, t) for d, t in plan]

    bench.far_policy = foreign_first
    bench.add_read(0x5000_0000, 16)
    assert await bench.run_until(bench.all_done, 2000)
    assert len(events_of(bench, ERR_UNEXP_CPL)) == 2, "foreign requester ID not logged"

    # Wrong byte count on a live tag, then the real data late
    def bad_count(piece):
        cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
        wrong = dict(cpl, byte_count=cpl["byte_count"] + 4)
        return [(1, completion_tlp(piece, wrong)), (40, completion_tlp(piece, cpl))]

    bench.far_policy = bad_count
    bench.add_read(0x5000_1000, 16, expect_status=CPL_CA, status_at=0, bridge_status=True)
    assert await bench.run_until(bench.all_done, 2000)
    await bench.run(80)
    assert len(events_of(bench, ERR_BAD_CPL)) == 1, "bad completion not logged"
    assert len(events_of(bench, ERR_UNEXP_CPL)) == 3, "late data after the abort not logged"

    # Wrong lower address and a non-final piece off the RCB boundary
    def bad_address(piece):
        cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
        return [(1, completion_tlp(piece, dict(cpl, lower=(cpl["lower"] + 4) & 0x7F)))]

    bench.far_policy = bad_address
    bench.add_read(0x5000_2000, 8, expect_status=CPL_CA, status_at=0, bridge_status=True)

    def bad_split(piece):
        cpls = model.completer_split(piece, 64, "rcb", bench.rng)
        first = cpls[0]
        short = dict(first, len=first["len"] - 1, payload=first["payload"][:-4])
        return [(1, completion_tlp(piece, short))]

    assert await bench.run_until(bench.all_done, 2000)
    bench.far_policy = bad_split
    bench.add_read(0x5000_3000 + 0x20, 64, expect_status=CPL_CA, status_at=0, bridge_status=True)
    assert await bench.run_until(bench.all_done, 2000)
    await bench.run(20)
    assert len(events_of(bench, ERR_BAD_CPL)) == 3, "address and split errors not logged"

    # A long completion that the parser finds bad at its end, then a good read on a fresh tag
    def bad_end(piece):
        cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
        tlp = completion_tlp(piece, cpl)
        tlp["eop_bad"] = 1
        return [(1, tlp)]

    bench.far_policy = bad_end
    bench.add_read(0x5000_4000, 100, expect_status=CPL_CA, status_at=0, bridge_status=True)
    assert await bench.run_until(bench.all_done, 2000)
    bench.far_policy = default_policy
    bench.add_read(0x5000_5000, 100)
    assert await bench.run_until(bench.all_done, 2000)
    bench.check_pieces = False
    bench.finish()


@np_test
async def test_status_and_poison(dut):
    """UR and CA from the completer end the read for its remaining bytes, and a poisoned last
    completion is forwarded with EP on its piece."""
    bench = Bench(dut, seed=29, n_tag=N_TAG)
    await bench.reset()
    bench.cfg_cpl["max_read_req"] = 0
    default_policy = bench.default_policy
    start = 0x6000_0000

    for status in (CPL_UR, CPL_CA):
        # 1 KiB in eight pieces of 128 bytes, the fourth answers with an error
        def fail_fourth(piece, status=status):
            if piece["index"] == 3:
                cpl = dict(lower=piece["addr"] & 0x7F, byte_count=128, len=0, payload=b"")
                return [(2, completion_tlp(piece, cpl, status=status))]
            return default_policy(piece)

        bench.far_policy = fail_fourth
        bench.add_read(start, 256, expect_status=status, status_at=3 * 128)
        assert await bench.run_until(bench.all_done, 5000), "status read did not finish"
        start += 0x1000
    await bench.run(40)
    assert len(events_of(bench, ERR_CPL_STATUS)) == 2, "status completions not logged"

    # Poisoned last completion of the last piece
    def poison_last(piece):
        plan = default_policy(piece)
        if piece["index"] == 2:
            cpls = model.completer_split(piece, 64, "rcb", bench.rng)
            plan = [(2 + i, completion_tlp(piece, cpl, poisoned=(i == len(cpls) - 1)))
                    for i, cpl in enumerate(cpls)]
        return plan

    bench.far_policy = poison_last
    bench.add_read(start, 96, poisoned_from=256)
    assert await bench.run_until(bench.all_done, 5000), "poisoned read did not finish"
    await bench.run(20)
    assert len(events_of(bench, ERR_POISONED)) == 1, "poisoned completion not logged"
    bench.check_pieces = False
    bench.finish()


@np_test
async def test_timeout_short(dut):
    """A 1 us timeout fires at its real cycle count, in the tick after AGE_EXPIRED - 1 eighths
    of the period, and an entry that arrives already expired is aborted without a tag."""
    bench = Bench(dut, seed=31, n_tag=N_TAG)
    await bench.reset()
    bench.timeout_us = 1
    bench.far_policy = lambda piece: []
    idents = [bench.add_read(0x7000_0000 + i * 0x1000, 200, expect_status=CPL_CA, status_at=0,
                             bridge_status=True) for i in range(4)]
    late = bench.add_read(0x7100_0000, 16, age=AGE_EXPIRED, expect_status=CPL_CA, status_at=0, bridge_status=True,
                          pieces=False)
    assert await bench.run_until(bench.all_done, 3000), "timeouts did not fire"
    for ident in idents:
        check = bench.checks[ident]
        elapsed = check.done_cycle - check.accept_cycle
        earliest = (AGE_EXPIRED - 1) * US // 8 - 2
        latest = AGE_EXPIRED * US // 8 + 20
        assert earliest <= elapsed <= latest, f"request {ident} timed out after {elapsed} cycles"
    check = bench.checks[late]
    assert check.done_cycle - check.accept_cycle < 20, "expired entry not aborted at once"
    assert len(events_of(bench, ERR_CPL_TIMEOUT)) >= len(idents), "timeouts not logged"
    bench.finish()


@np_test
async def test_expired_behind_held_splitter(dut):
    """Reads that arrive expired behind reads whose pieces the far egress does not take are
    answered from the input buffer at once, and the reads ahead finish once the egress moves."""
    bench = Bench(dut, seed=71, n_tag=N_TAG)
    await bench.reset()
    bench.np_ready_prob = 0.0
    held = [bench.add_read(0x7700_0000, 300), bench.add_read(0x7701_0000, 16)]
    expired = [bench.add_read(0x7702_0000 + index * 4096, 16, age=AGE_EXPIRED, expect_status=CPL_CA,
                              status_at=0, bridge_status=True, pieces=False) for index in range(3)]
    assert await bench.run_until(lambda: all(bench.checks[ident].done for ident in expired), 200), \
        "expired reads not answered while the reads ahead were held"
    for ident in expired:
        check = bench.checks[ident]
        assert check.done_cycle - check.accept_cycle < 20, \
            f"expired read {ident} answered {check.done_cycle - check.accept_cycle} cycles after acceptance"
    assert not any(bench.checks[ident].done for ident in held), "a held read ended"

    bench.np_ready_prob = 1.0
    assert await bench.run_until(bench.all_done, 3000), "held reads did not finish"
    assert len(events_of(bench, ERR_CPL_TIMEOUT)) == len(expired), "timeouts not logged once each"
    bench.finish()


@np_test
async def test_timeout_not_behind_landings(dut):
    """A read whose second piece times out is answered within 64 cycles of its expiring tick,
    although 28 reads on lower tags land just before that tick. Those expire in the same tick,
    so each is either forwarded or ends with Completer Abort, and every one of them within 64
    cycles as well."""
    bench = Bench(dut, seed=5, n_tag=N_TAG)
    await bench.reset()
    bench.timeout_us = 1
    rng = random.Random(3)
    held = []
    ticks = []

    # Start right after an age tick, so every request ages from the same interval
    while not ticks:
        await bench.step()
        if int(dut.trk_oq_age_tick.value):
            ticks.append(bench.cycle)
    fillers = [bench.add_read(0x4000_0000 + index * 0x1000, 128, bridge_status=True) for index in range(28)]
    for ident in fillers:
        bench.checks[ident].abort_anywhere = True
    victim = bench.add_read(0x5000_0000, 256, expect_status=CPL_CA, status_at=512, bridge_status=True)

    # The victim's first piece is answered whole and its second never. Each filler is answered
    # on its RCB but for its last completion, which is held back.
    def policy(piece):
        if piece["ident"] == victim:
            if piece["index"] == 0:
                return [(3, completion_tlp(piece, cpl)) for cpl in model.completer_split(piece, 64, "whole", rng)]
            return []
        plan = model.completer_split(piece, 64, "rcb", rng)
        held.append((piece, completion_tlp(piece, plan[-1])))
        return [(4 + index, completion_tlp(piece, cpl)) for index, cpl in enumerate(plan[:-1])]

    bench.far_policy = policy
    bench.finished_marker = lambda tlps, piece: None
    accept = None
    released = False
    for _ in range(3000):
        await bench.step()
        check = bench.checks[victim]
        if accept is None and getattr(check, "accept_cycle", None) is not None:
            accept = check.accept_cycle
            ticks = []
        if accept is not None and int(dut.trk_oq_age_tick.value):
            ticks.append(bench.cycle)
        # The held completions land two per beat, 10 to 25 cycles before the victim expires
        if len(ticks) == 8 and not released and bench.cycle >= ticks[7] + 40:
            for index, (piece, tlp) in enumerate(held):
                tlp["finishes"] = piece
                bench.schedule(1 + index // 2, tlp)
            released = True
        if check.done and all(bench.checks[ident].done for ident in fillers):
            break
    check = bench.checks[victim]
    assert len(ticks) > 8 and check.done, f"victim not answered, age ticks {ticks}"
    waited = check.done_cycle - ticks[8]
    last = max(bench.checks[ident].done_cycle for ident in fillers) - ticks[8]
    aborted = sum(bench.checks[ident].received < bench.checks[ident].total for ident in fillers)
    dut._log.info("victim answered %d cycles after its expiring tick, the last other read %d, "
                  "%d of them with Completer Abort", waited, last, aborted)
    assert waited <= 64, f"victim answered {waited} cycles after its expiring tick"
    assert last <= 64, f"another read answered {last} cycles after the expiring tick"
    bench.finish()


@np_test
async def test_timeout_64ms(dut):
    """At the longest timeout, 65535 us, the age tick comes every eighth of the period at its
    real count: 65535 eighths of a microsecond of 66.625 cycles each."""
    bench = Bench(dut, seed=37, n_tag=N_TAG)
    bench.timeout_us = 65535
    await bench.reset()
    await FallingEdge(dut.clk)
    dut.regs_trk_timeout_us.value = 65535
    ticks = []
    expected = 65535 * US / 8
    while len(ticks) < 2:
        await RisingEdge(dut.trk_oq_age_tick)
        ticks.append(get_sim_time(unit="ns") / 2)
    period = ticks[1] - ticks[0]
    assert abs(period - expected) <= 1, f"age tick every {period} cycles, expected {expected}"


@np_test
async def test_tag_quarantine(dut):
    """Review case 3: a timed-out tag is not reused while its late completion may still come, the
    late data is dropped, and the tag returns once that data has arrived or the quarantine ends."""
    bench = Bench(dut, seed=41, n_tag=N_TAG)
    await bench.reset()
    bench.timeout_us = 1
    default_policy = bench.default_policy
    late_tags = []

    def slow_first(piece):
        if piece["ident"] == 0:
            late_tags.append(piece["tag"])
            cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
            return [(int(2.5 * US) - 5, completion_tlp(piece, cpl))]
        if piece["ident"] == 1:
            return []
        return default_policy(piece)

    bench.far_policy = slow_first
    bench.add_read(0x7300_0000, 16, tag=9, expect_status=CPL_CA, status_at=0, bridge_status=True)
    bench.add_read(0x7300_1000, 16, tag=10, expect_status=CPL_CA, status_at=0, bridge_status=True)
    await bench.run(int(2.3 * US))
    assert bench.checks[0].done and bench.checks[1].done, "reads not aborted"
    second = bench.add_read(0x7300_0000, 16, tag=9)
    await bench.run(int(0.5 * US))
    reused = [p for p in bench.piece_log if p["ident"] == second]
    assert reused and reused[0]["tag"] not in late_tags, "quarantined tag reused"
    assert len(events_of(bench, ERR_UNEXP_CPL)) == 1, "late completion not logged as unexpected"
    # The late data has arrived, so its tag may come back; the silent tag waits for its epochs
    third = bench.add_read(0x7300_2000, 16)
    assert await bench.run_until(bench.all_done, 2000)
    tags_now = [p["tag"] for p in bench.piece_log if p["ident"] == third]
    assert tags_now == [late_tags[0]], f"tag {late_tags[0]} not returned after its late data ({tags_now})"
    silent = [p["tag"] for p in bench.piece_log if p["ident"] == 1][0]
    for piece in bench.piece_log:
        if piece["ident"] == 1:
            piece["finished"] = True
    epoch = 1 << int(os.environ.get("QUAR_LOG2", "14"))
    await bench.run(2 * epoch + 100)
    fourth = bench.add_read(0x7300_3000, 16)
    fifth = bench.add_read(0x7300_4000, 16)
    assert await bench.run_until(bench.all_done, 2000)
    tags_now = [p["tag"] for p in bench.piece_log if p["ident"] in (fourth, fifth)]
    assert silent in tags_now, f"tag {silent} still held after the quarantine ({tags_now})"
    bench.finish()


@np_test
async def test_requester_down_orphans(dut):
    """Review case 4: reads of a host whose link drops are never answered, even after the link
    returns and the host reuses the same tag."""
    bench = Bench(dut, seed=43, n_tag=N_TAG)
    await bench.reset()
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []
    old = bench.add_read(0x7400_0000, 64, tag=5, win=2, expect_nothing=True)
    await bench.run(30)
    bench.req_down = 1
    await bench.run(10)
    bench.req_down = 0
    await bench.run(10)
    new = bench.add_read(0x7400_1000, 16, tag=5, win=2)
    await bench.run(30)
    # The old completion arrives after the new read went out
    for piece in held:
        plan = model.completer_split(piece, 64, "rcb", bench.rng)
        for i, cpl in enumerate(plan):
            tlp = completion_tlp(piece, cpl)
            if i == len(plan) - 1:
                tlp["finishes"] = piece
            bench.schedule(1 + i, tlp)
    assert await bench.run_until(lambda: bench.checks[new].done, 2000), "new read did not finish"
    await bench.run(50)
    count = await bench.read_register(REG_WIN_BASE + 2 * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
    assert count == 0, f"in-flight count of window 2 is {count}"
    del old
    bench.finish()


@np_test
async def test_requester_down_input_buffer(dut):
    """The requester drops while reads wait in the input buffer behind a stalled egress: every
    read it had queued or outstanding is answered by the far side but never reaches it, and reads
    sent after the link returns complete normally."""
    bench = Bench(dut, seed=67, n_tag=N_TAG)
    await bench.reset()
    bench.np_ready_prob = 0.0

    # Two pieces in the egress queue, one read in the splitter, two in the input buffer, the
    # ones held in the lock stage, and the last one waiting in the crossing queue
    orphans = []
    for index in range(40):
        len_dw = (16, 8, 200, 16, 300, 4, 12, 20)[index % 8]
        orphans.append(bench.add_read(0x7500_0000 + index * 4096, len_dw, win=3, expect_nothing=True))
        await bench.run(10)
        if bench.current is not None and bench.current["id"] == orphans[-1]:
            break
    taken = [ident for _, ident in bench.accepted]
    assert len(taken) >= 5 and taken == orphans[:-1], f"accepted {bench.accepted}"
    assert not bench.piece_log, "pieces left with the egress stalled"
    assert bench.current is not None and bench.current["id"] == orphans[-1]
    assert int(dut.trk_oq_np_ready.value) == 0, "input buffer not full"

    # Requester down for a few cycles with the buffer still full
    bench.req_down = 1
    for _ in range(4):
        await bench.step()
        assert int(dut.trk_oq_np_ready.value) == 0, "input buffer drained while the requester was down"
    bench.req_down = 0
    await bench.run(10)

    # Egress back, then fresh reads of the same window
    bench.np_ready_prob = 1.0
    fresh = [bench.add_read(0x7600_0000 + index * 4096, len_dw, win=3)
             for index, len_dw in enumerate((16, 200, 1, 64))]
    assert await bench.run_until(bench.all_done, 3000), "reads after the link returned did not finish"
    assert await bench.run_until(lambda: all(piece["finished"] for piece in bench.piece_log), 500), \
        "far completions of the old reads not delivered"
    await bench.run(100)

    issued = {piece["ident"] for piece in bench.piece_log}
    assert set(orphans) <= issued, f"old reads {sorted(set(orphans) - issued)} never reached the far side"
    answered = {ident for _, ident, _ in bench.cpl_log}
    assert answered == set(fresh), f"completions toward the requester for {sorted(answered)}"
    assert bench.aborts_taken == 0, f"{bench.aborts_taken} aborts toward the requester"
    count = await bench.read_register(REG_WIN_BASE + 3 * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
    assert count == 0, f"in-flight count of window 3 is {count}"
    bench.finish()
    assert not bench.events, f"unexpected error events {bench.events[:4]}"


@np_test
async def test_requester_down_at_command(dut):
    """The requester drops for one cycle exactly when the rewriter takes a command of a live read,
    which the tracker turns into a drop. Reads after the drops complete normally."""
    bench = Bench(dut, seed=71, n_tag=N_TAG)
    await bench.reset()
    drops = 0

    def drop_at_command(bench):
        nonlocal drops
        bench.req_down = 0
        if drops < 8 and int(dut.trk_rw_cmd_valid.value) and int(dut.rw_trk_cmd_ready.value):
            bench.req_down = 1
            drops += 1
            # Completions the rewriter made already may still leave, because the egress drops them
            for check in bench.checks.values():
                if not check.done:
                    check.expect_nothing = True

    for round_index in range(8):
        for index in range(6):
            bench.add_read(0x7700_0000 + (round_index * 8 + index) * 4096, (1, 16, 40, 128, 3, 64)[index], win=1)
        start = bench.cycle
        for cycle in range(start + 1, start + 200):
            bench.hooks[cycle] = drop_at_command
        await bench.run(200)
        bench.req_down = 0
    assert drops == 8, f"requester dropped {drops} times at a command"

    fresh = [bench.add_read(0x7800_0000 + index * 4096, len_dw, win=1) for index, len_dw in enumerate((16, 200, 1))]
    assert await bench.run_until(bench.all_done, 3000), "reads after the drops did not finish"
    await bench.run(100)
    assert all(bench.checks[ident].done for ident in fresh)
    bench.finish()


@np_test
async def test_requester_down_buffered_commands(dut):
    """The requester drops for four cycles while the rewriter holds two buffered commands, a piece
    whose rows were read ahead of its headers and an engine completion, all behind an egress that
    takes no completions. None
    of those requests is answered once the side is up again, the atomic's write is still made,
    every tag is freed and reads sent afterwards complete normally."""
    bench = AtomicBench(dut, seed=83, n_tag=N_TAG)
    await bench.reset()
    bench.discard_while_down = True
    bench.cpl_ready_prob = 0.0
    # The swap's write leaves late, so its completion comes after the reads filled the rewriter
    bench.write_delay = (150, 150)
    bench.ordered = False
    rw = dut.u_rw

    address = 0x8900_0000 + 16
    swap = bench.add_atomic(address, KIND_SWAP, bench.rng.randbytes(8), False, win=4)
    await bench.run(30)
    # Four reads answered with UR fill the header queue with ends, so the rows of the next
    # read are read ahead of its headers
    for index in range(4):
        bench.far_answer[0x7800_0000 + index * 4096] = CPL_UR
    orphans = [bench.add_read(0x7800_0000 + index * 4096, 4, win=4, expect_nothing=True)
               for index in range(4)]
    orphans += [bench.add_read(0x7900_0000 + index * 4096, 256, win=4, expect_nothing=True)
                for index in range(8)]

    def held():
        return int(rw.u_cmd_buf.valid_q.value) == 3 and int(rw.u_engine_buf.valid_q.value) & 1 and \
            int(rw.piece_valid_q.value)
    assert await bench.run_until(held, 2000), "the rewriter never held two commands and an engine completion"
    bench.checks[swap].expect_nothing = True

    # The egress takes and drops whatever is offered while the side is down
    bench.req_down = 1
    bench.cpl_ready_prob = 1.0
    trimmed = 0
    for cycle in range(8):
        if cycle == 4:
            bench.req_down = 0
            up_cycle = bench.cycle
        await bench.step()
        trimmed += int(rw.row_trim_q.value)
    dut._log.info("%d rows read ahead of their headers were trimmed", trimmed)
    assert trimmed, "no rows were read ahead of their headers at the drop"
    await bench.run(392)

    fresh = [bench.add_read(0x7A00_0000 + index * 4096, len_dw, win=4) for index, len_dw in enumerate((16, 200, 1))]
    assert await bench.run_until(lambda: all(bench.checks[ident].done for ident in fresh), 3000), \
        "reads after the drop did not finish"
    await bench.run(100)

    late = [(cycle, ident) for cycle, ident, _ in bench.cpl_log if ident in orphans and cycle > up_cycle]
    assert not late, f"completions of orphaned reads after the drop: {late[:4]}"
    assert not bench.atomic(swap)["done"], f"orphaned swap answered in cycle {bench.atomic(swap)['cycle']}"
    assert any(entry[0] == "write" and entry[1] == address for entry in bench.executed), \
        "orphaned swap never wrote"
    count = await bench.read_register(REG_WIN_BASE + 4 * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
    assert count == 0, f"in-flight count of window 4 is {count}"
    errors = [error for error in bench.errors if "unknown request" not in error]
    unknown = [error for error in bench.errors if "unknown request" in error]
    assert not unknown, f"completions toward the requester for orphaned requests: {unknown[:4]}"
    assert not errors, "\n".join(errors[:8])


@np_test
async def test_requester_down_held_headers(dut):
    """The requester drops while the rewriter holds four completions of 256 bytes and the egress
    takes neither headers nor rows. The rewriter's flush flag stays low while anything of the old
    link is queued, rises within 40 cycles once the egress drains, and reads that reuse the old
    tags after the side is up get only their own completions."""
    bench = Bench(dut, seed=89, n_tag=N_TAG)
    await bench.reset()
    bench.discard_while_down = True
    bench.cpl_ready_prob = 0.0
    bench.row_pop_prob = 0.0
    rw = dut.u_rw

    # Two 1 KiB reads give four pieces of 512 bytes and eight completions of 256 bytes
    orphans = [bench.add_read(0x7B00_0000 + index * 4096, 256, tag=20 + index, expect_nothing=True)
               for index in range(2)]

    def held():
        return int(rw.u_hdr_fifo.fifo_count.value) == 4 and int(rw.u_rows.u_row_fifo.fifo_count.value) == 8
    assert await bench.run_until(held, 3000), "the rewriter never held four headers and eight rows"

    # The egress stays stalled for a while after the drop
    bench.req_down = 1
    for _ in range(100):
        await bench.step()
        assert not bench.rw_flush_done, f"cycle {bench.cycle}: flush reported with four headers queued"

    # Once it drains, the flag rises only when the rewriter holds nothing for it
    bench.cpl_ready_prob = 1.0
    bench.row_pop_prob = 1.0
    start = bench.cycle
    while not bench.rw_flush_done:
        assert bench.cycle - start <= 40, "flush not reported within 40 cycles of the egress draining"
        await bench.step()
    dut._log.info("flush reported %d cycles after the egress started to drain", bench.cycle - start)
    for _ in range(50):
        assert not int(dut.rw_tx_cpl_valid.value), f"cycle {bench.cycle}: header shown with the flush reported"
        assert not int(dut.rw_tx_row_valid.value), f"cycle {bench.cycle}: row shown with the flush reported"
        assert bench.rows_owed() == 0, f"cycle {bench.cycle}: the egress is owed rows with the flush reported"
        assert bench.rw_flush_done, f"cycle {bench.cycle}: flush withdrawn while the side is down"
        await bench.step()
    bench.req_down = 0
    up_cycle = bench.cycle

    # Fresh reads with the old tags
    fresh = [bench.add_read(0x7C00_0000 + index * 4096, 256, tag=20 + index) for index in range(2)]
    assert await bench.run_until(lambda: all(bench.checks[ident].done for ident in fresh), 3000), \
        "reads after the drop did not finish"
    await bench.run(100)
    late = [(cycle, ident) for cycle, ident, _ in bench.cpl_log if ident in orphans and cycle > up_cycle]
    assert not late, f"completions of orphaned reads after the drop: {late[:4]}"
    bench.finish()


@np_test
async def test_requester_down_rows_fetched_ahead(dut):
    """Like the egress, the bench fetches up to four rows it is shown, whether or not it has their
    headers. Four data-less ends fill the header queue, so the next read's piece reads rows ahead
    of its headers, and the requester then drops. The rows read ahead are never shown, no row of
    the old link is left behind, the flush is reported, and reads after the side is up get their
    own data."""
    bench = AtomicBench(dut, seed=97, n_tag=N_TAG)
    await bench.reset()
    bench.fetch_depth = 4
    bench.discard_while_down = True
    bench.cpl_ready_prob = 0.0
    rw = dut.u_rw

    for index in range(4):
        bench.far_answer[0x7D00_0000 + index * 4096] = CPL_UR
    orphans = [bench.add_read(0x7D00_0000 + index * 4096, 4, win=5, expect_nothing=True)
               for index in range(4)]
    orphans += [bench.add_read(0x7E00_0000 + index * 4096, 256, win=5, expect_nothing=True)
                for index in range(2)]

    def held():
        return int(rw.u_hdr_fifo.fifo_count.value) == 4 and \
            int(rw.u_rows.u_row_fifo.fifo_count.value) + len(bench.fetched) >= 4
    assert await bench.run_until(held, 3000), "the rewriter never read rows ahead of its headers"
    await bench.run(20)
    assert not bench.fetched, f"the egress fetched {len(bench.fetched)} rows read ahead of their headers"

    bench.req_down = 1
    bench.cpl_ready_prob = 1.0
    start = bench.cycle
    while not bench.rw_flush_done:
        assert bench.cycle - start <= 200, "flush not reported within 200 cycles"
        await bench.step()
    await bench.run(20)
    bench.req_down = 0
    up_cycle = bench.cycle
    assert not bench.fetched, f"{len(bench.fetched)} rows of the old link left in the egress's fetch buffer"

    fresh = [bench.add_read(0x7F00_0000 + index * 4096, len_dw, win=5) for index, len_dw in enumerate((16, 200, 1))]
    assert await bench.run_until(lambda: all(bench.checks[ident].done for ident in fresh), 3000), \
        "reads after the drop did not finish"
    await bench.run(100)
    late = [(cycle, ident) for cycle, ident, _ in bench.cpl_log if ident in orphans and cycle > up_cycle]
    assert not late, f"completions of orphaned reads after the drop: {late[:4]}"
    count = await bench.read_register(REG_WIN_BASE + 5 * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
    assert count == 0, f"in-flight count of window 5 is {count}"
    errors = [error for error in bench.errors if "unknown request" not in error]
    unknown = [error for error in bench.errors if "unknown request" in error]
    assert not unknown, f"completions toward the requester for orphaned requests: {unknown[:4]}"
    assert not errors, "\n".join(errors[:8])
    for ident in fresh:
        assert not bench.checks[ident].errors, "\n".join(bench.checks[ident].errors[:4])


async def full_table_far_down(dut, bound):
    """Fill the tag table toward a side that goes down; return the cycles to the last abort."""
    bench = Bench(dut, seed=47, n_tag=N_TAG)
    await bench.reset()
    bench.far_policy = lambda piece: []
    for index in range(N_TAG):
        bench.add_read(0x8000_0000 + index * 4096, 8, expect_status=CPL_CA, status_at=0, bridge_status=True)
    await bench.run_until(lambda: len(bench.piece_log) == N_TAG, 4 * N_TAG + 100)
    assert len(bench.piece_log) == N_TAG
    await bench.run(20)
    bench.cpl_down = 1
    for piece in bench.piece_log:
        piece["finished"] = True
    down_cycle = bench.cycle
    assert await bench.run_until(bench.all_done, 2000), "aborts did not finish"
    last = max(check.done_cycle for check in bench.checks.values())
    assert bound is None or last - down_cycle <= bound, f"last abort after {last - down_cycle} cycles"
    assert bench.aborts_taken == N_TAG, f"{bench.aborts_taken} of {N_TAG} aborts on the abort path"
    assert bench.abort_pairs >= N_TAG // 2 - 8, f"only {bench.abort_pairs} abort pairs"
    await bench.run(5)
    assert bench.flush_done, "flush not reported done"
    for index in range(8):
        bench.add_read(0x8100_0000 + index * 4096, 8, expect_status=CPL_CA, status_at=0,
                       bridge_status=True, pieces=False)
    assert await bench.run_until(bench.all_done, 200)
    bench.cpl_down = 0
    bench.far_policy = bench.default_policy
    for index in range(8):
        bench.add_read(0x8200_0000 + index * 4096, 40)
    assert await bench.run_until(bench.all_done, 2000), "reads after the link returned did not finish"
    bench.finish()
    return last - down_cycle


@np_test
async def test_full_table_far_down(dut):
    """A full tag table toward a side that goes down is answered with completer abort, within
    400 cycles, requests arriving meanwhile are aborted without a tag, and reads work again once
    the side is back."""
    cycles = await full_table_far_down(dut, 400)
    dut._log.info("last abort %d cycles after the far side went down", cycles)


@np_test
async def test_flush_512_tags_in_400_cycles(dut):
    """The 400-cycle containment target with the largest tag table."""
    await full_table_far_down(dut, 400)


# Cycles from the drop to the first abort at the egress: the drop delay of 5, the abort
# picker's two registers, the lane stage and the rewriter's buffer and output
ABORT_LATENCY = 12


@np_test
async def test_far_down_waiting_requests_share_abort_rate(dut):
    """A full tag table toward a side that goes down, and an eighth as many reads still waiting
    for a tag. The reads without a tag are answered on the abort path among the aborts of the
    outstanding tags, so the whole stream leaves at two aborts per cycle and the last one within
    half the number of requests, plus the path's latency, after the drop."""
    bench = Bench(dut, seed=149, n_tag=N_TAG)
    await bench.reset()
    bench.far_policy = lambda piece: []
    waiting = N_TAG // 8
    for index in range(N_TAG):
        bench.add_read(0x8800_0000 + index * 4096, 1 + index % 16, expect_status=CPL_CA,
                       status_at=0, bridge_status=True)
    for index in range(waiting):
        bench.add_read(0x9800_0000 + index * 4096, 1 + index % 16, expect_status=CPL_CA,
                       status_at=0, bridge_status=True, pieces=False)
    assert await bench.run_until(lambda: len(bench.piece_log) == N_TAG, 4 * N_TAG + 100), \
        f"only {len(bench.piece_log)} pieces issued"
    await bench.run(40)
    assert len(bench.piece_log) == N_TAG, "a read got a tag beyond the table"
    assert any(not bench.checks[ident].done for ident in range(N_TAG, N_TAG + waiting))
    down_at = far_drop_with_free_egress(bench)
    assert await bench.run_until(bench.all_done, 2000), "aborts did not finish"
    total = N_TAG + waiting
    done = sorted(check.done_cycle - down_at for check in bench.checks.values())
    bound = max((total + 1) // 2, waiting) + ABORT_LATENCY
    dut._log.info("%d aborts, first %d and last %d cycles after the drop, bound %d", total,
                  done[0], done[-1], bound)
    assert bench.aborts_taken == total, f"{bench.aborts_taken} of {total} aborts on the abort path"
    assert done[-1] <= bound, f"last abort {done[-1]} cycles after the drop, bound {bound}"
    assert await bench.run_until(lambda: bench.flush_done, 100), "flush not reported done"
    bench.finish()


@np_test
async def test_far_down_mixed_paths(dut):
    """Far side down while some long reads have their first piece answered: those end behind
    their data on the completion path, the untouched reads on the abort path, with the egress
    holding off both paths at random."""
    bench = Bench(dut, seed=59, n_tag=N_TAG)
    await bench.reset()
    bench.abort_ready_prob = 0.5
    bench.cpl_ready_prob = 0.7
    limit = model.piece_limit(bench.cfg_cpl["max_read_req"])
    answered = set()

    def policy(piece):
        if piece["index"] == 0 and piece["ident"] in answered:
            plan = model.completer_split(piece, 64, "rcb", bench.rng)
            return [(2 + i, completion_tlp(piece, cpl)) for i, cpl in enumerate(plan)]
        return []

    bench.far_policy = policy
    part = []
    for index in range(48):
        len_dw = 200 if index % 2 else bench.rng.choice((1, 8, 64))
        address = 0xA000_0000 + index * 4096 + (index % 4) * 0x44
        first = model.split_request(address, len_dw, 0xF, 0xF, limit)[0]
        first_bytes = model.read_byte_count(first["len"], first["first_be"], first["last_be"])
        ident = len(bench.checks)
        if index % 4 == 1:
            answered.add(ident)
            part.append(ident)
        bench.add_read(address, len_dw, expect_status=CPL_CA,
                       status_at=first_bytes if ident in answered else 0, bridge_status=True)
    pieces = len(bench.expected_pieces)
    assert await bench.run_until(lambda: len(bench.piece_log) == pieces, 2000), "pieces not issued"
    assert await bench.run_until(
        lambda: all(bench.checks[i].received == bench.checks[i].status_at for i in part), 2000), \
        "first pieces not forwarded"
    bench.cpl_down = 1
    for piece in bench.piece_log:
        piece["finished"] = True
    assert await bench.run_until(bench.all_done, 2000), "aborts did not finish"
    assert bench.aborts_taken == 48 - len(part), f"{bench.aborts_taken} aborts on the abort path"
    dut._log.info("%d reads ended on the completion path, %d on the abort path", len(part),
                  bench.aborts_taken)
    done_at = bench.cycle
    assert await bench.run_until(lambda: bench.flush_done, 400), "flush not reported done"
    dut._log.info("flush done %d cycles after the last end", bench.cycle - done_at)
    bench.finish()


def far_drop_with_free_egress(bench):
    """Drops the far side with every issued piece finished there, lets the egress take every
    header and row from then on, and returns the cycle of the drop."""
    bench.cpl_down = 1
    for piece in bench.piece_log:
        piece["finished"] = True
    bench.cpl_ready_prob = 1.0
    bench.row_pop_prob = 1.0
    return bench.cycle


@np_test
async def test_far_down_partly_answered_read(dut):
    """Up to 100 reads of 512 bytes are answered in full and wait behind a stalled egress, with a
    1 KiB read whose first piece is answered and whose second is held. The far side drops and the
    egress takes everything from then on. The service has not reached the 1 KiB read, so it ends
    with one Completer Abort for all its bytes on the abort path, ahead of the reads still waiting
    in the tracker: at most seven of them, the ones already handed on, leave before it, and it
    ends within 400 cycles."""
    bench = Bench(dut, seed=101, n_tag=N_TAG)
    bench.cfg_req["max_payload"] = 2
    await bench.reset()
    bench.cpl_ready_prob = 0.0
    bench.row_pop_prob = 0.0
    waiting = [bench.add_read(0x9000_0000 + index * 4096, 128) for index in range(min(100, N_TAG - 2))]
    victim = bench.add_read(0x9800_0000, 256, expect_status=CPL_CA, status_at=0, bridge_status=True)

    def policy(piece):
        if piece["ident"] == victim and piece["index"] == 1:
            return []
        plan = model.completer_split(piece, 64, "whole", bench.rng)
        return [(2 + index, completion_tlp(piece, cpl)) for index, cpl in enumerate(plan)]

    bench.far_policy = policy
    pieces = len(bench.expected_pieces)
    assert await bench.run_until(lambda: len(bench.piece_log) == pieces, 4 * N_TAG + 400), "pieces not issued"
    assert await bench.run_until(lambda: not bench.release and not bench.beats, 12 * pieces + 400), \
        "completions not sent"
    await bench.run(20)

    down_at = far_drop_with_free_egress(bench)
    assert await bench.run_until(lambda: bench.checks[victim].done, 3000), "the 1 KiB read did not end"
    check = bench.checks[victim]
    passed = {ident for cycle, ident, _ in bench.cpl_log if ident in waiting and cycle < check.done_cycle}
    dut._log.info("the 1 KiB read ended %d cycles after the drop, after %d of %d waiting reads",
                  check.done_cycle - down_at, len(passed), len(waiting))
    assert len(passed) <= 7, f"{len(passed)} waiting reads left ahead of the 1 KiB read's abort"
    assert check.done_cycle - down_at <= 400, f"abort {check.done_cycle - down_at} cycles after the drop"
    assert await bench.run_until(bench.all_done, 3000), "waiting reads did not finish"
    await bench.run(5)
    assert bench.flush_done, "flush not reported done"
    bench.finish()


@np_test
async def test_far_down_rest_after_served_piece(dut):
    """A 1 KiB read gets the last free tag for its first piece, which is answered and handed to
    the rewriter behind a stalled egress, while its second piece waits for a tag. The other reads
    of 512 bytes are answered in full after it, and the far side then drops. The splitter's abort
    for the rest of the 1 KiB read leaves ahead of the reads still waiting in the tracker: at most
    seven of them leave before it."""
    bench = Bench(dut, seed=103, n_tag=N_TAG)
    bench.cfg_req["max_payload"] = 2
    await bench.reset()
    bench.cpl_ready_prob = 0.0
    bench.row_pop_prob = 0.0
    waiting = [bench.add_read(0xA800_0000 + index * 4096, 128) for index in range(N_TAG - 1)]
    address = 0xB000_0000
    victim = bench.add_read(address, 256, expect_status=CPL_CA, status_at=512, bridge_status=True,
                            pieces=False)
    first = model.split_request(address, 256, 0xF, 0xF, model.piece_limit(bench.cfg_cpl["max_read_req"]))[0]
    bench.expected_pieces.append((victim, 0, first))
    held = []

    def policy(piece):
        plan = model.completer_split(piece, 64, "whole", bench.rng)
        tlps = [completion_tlp(piece, cpl) for cpl in plan]
        if piece["ident"] == victim:
            return [(2 + index, tlp) for index, tlp in enumerate(tlps)]
        held.extend(tlps)
        return []

    bench.far_policy = policy
    bench.finished_marker = lambda tlps, piece: None
    assert await bench.run_until(lambda: len(bench.piece_log) == N_TAG, 4 * N_TAG + 400), "pieces not issued"
    await bench.run(40)
    for index, tlp in enumerate(held):
        bench.schedule(1 + index, tlp)
    assert await bench.run_until(lambda: not bench.release and not bench.beats, 12 * N_TAG + 400), \
        "completions not sent"
    await bench.run(20)

    down_at = far_drop_with_free_egress(bench)
    assert await bench.run_until(lambda: bench.checks[victim].done, 12 * N_TAG + 400), "the 1 KiB read did not end"
    check = bench.checks[victim]
    passed = {ident for cycle, ident, _ in bench.cpl_log if ident in waiting and cycle < check.done_cycle}
    dut._log.info("the 1 KiB read ended %d cycles after the drop, after %d of %d waiting reads",
                  check.done_cycle - down_at, len(passed), len(waiting))
    assert len(passed) <= 7, f"{len(passed)} waiting reads left ahead of the 1 KiB read's abort"
    assert await bench.run_until(bench.all_done, 12 * N_TAG + 400), "waiting reads did not finish"
    await bench.run(5)
    assert bench.flush_done, "flush not reported done"
    bench.finish()


async def cut_reads_full_table(dut, len_dw, landed):
    """Fill the tag table with reads of len_dw dwords whose first `landed` pieces of 512 bytes are
    answered behind a stalled egress and whose other pieces are held, then drop the far side with
    the egress taking everything. Return the cycles from the drop to the last abort."""
    bench = Bench(dut, seed=107, n_tag=N_TAG)
    await bench.reset()
    bench.cpl_ready_prob = 0.0
    bench.row_pop_prob = 0.0
    count = N_TAG // (len_dw // 128)
    reads = []
    for index in range(count):
        ident = bench.add_read(0xC000_0000 + index * 4096, len_dw, bridge_status=True)
        # Every read ends with a Completer Abort, after its data only if the service had reached it
        bench.checks[ident].abort_anywhere = True
        reads.append(ident)

    def policy(piece):
        if piece["index"] >= landed:
            return []
        plan = model.completer_split(piece, 64, "whole", bench.rng)
        return [(2 + index, completion_tlp(piece, cpl)) for index, cpl in enumerate(plan)]

    bench.far_policy = policy
    assert await bench.run_until(lambda: len(bench.piece_log) == N_TAG, 4 * N_TAG + 400), "pieces not issued"
    assert await bench.run_until(lambda: not bench.release and not bench.beats, 12 * N_TAG + 400), \
        "completions not received"
    await bench.run(20)

    down_at = far_drop_with_free_egress(bench)
    assert await bench.run_until(bench.all_done, 40 * N_TAG + 400), "reads did not end"
    last = max(bench.checks[ident].done_cycle for ident in reads) - down_at
    with_data = {ident for _, ident, hdr in bench.cpl_log if hdr["cpl_status"] == CPL_SC}
    dut._log.info("%d reads of %d bytes, %d of %d pieces landed: last abort %d cycles after the "
                  "drop, %d reads sent data first, %d aborts on the abort path", count, 4 * len_dw,
                  landed, len_dw // 128, last, len(with_data), bench.aborts_taken)
    assert len(with_data) <= 7, f"{len(with_data)} reads sent data before their abort"
    assert bench.aborts_taken >= count - 7, f"only {bench.aborts_taken} aborts on the abort path"
    assert last <= 400, f"last abort {last} cycles after the drop"
    assert await bench.run_until(lambda: bench.flush_done, 2 * N_TAG), "flush not reported done"
    dut._log.info("flush done %d cycles after the drop", bench.cycle - down_at)
    bench.finish()
    return last


@np_test
async def test_far_down_cut_reads_full_table(dut):
    """Every tag holds a piece of a 1 KiB read whose first piece is answered and waits behind a
    stalled egress, and whose second piece the far host holds. At the drop, the reads that the
    service has not reached end with one Completer Abort for all their bytes on the abort path,
    their landed data dropped, and the last abort leaves within 400 cycles."""
    await cut_reads_full_table(dut, 256, 1)


@np_test
async def test_far_down_cut_long_reads_full_table(dut):
    """As above with 4 KiB reads, seven of whose eight pieces are answered."""
    await cut_reads_full_table(dut, 1024, 7)


@np_test
async def test_slot_held_while_rows_wait(dut):
    """The egress takes rows slowly while tags recycle fast: a tag is not given to a new read
    before the rewriter has read the rows of its last piece out of the buffer."""
    bench = Bench(dut, seed=61, n_tag=N_TAG)
    await bench.reset()
    bench.row_pop_prob = 0.12
    # Reads come slower than the rewriter finishes them, so the lowest tags come back at any
    # table size. The egress takes about one row in five cycles, and each read has nine rows.
    for index in range(64):
        bench.add_read(0x6000_0020 + index * 4096, 128)
        await bench.run(40)
    assert await bench.run_until(bench.all_done, 12000), "reads did not finish"
    bench.finish()


@np_test
async def test_inflight_counts(dut):
    """In-flight counts per window rise at acceptance and fall with each read's last completion."""
    bench = Bench(dut, seed=53, n_tag=N_TAG)
    await bench.reset()
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []
    expected = [0] * 8
    for index in range(20):
        window = index % 3 + 1
        bench.add_read(0x9000_0000 + index * 4096, 4, win=window)
        expected[window] += 1
    await bench.run(100)
    for window in range(4):
        value = await bench.read_register(REG_WIN_BASE + window * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
        assert value == expected[window], f"window {window}: {value}, expected {expected[window]}"
    value = await bench.read_register(REG_WIN_BASE + 1 * REG_WIN_STRIDE + 0x10, wide=1)
    assert value == expected[1] << 32, f"wide read gave {value:#x}"
    value = await bench.read_register(REG_WIN_BASE + 1 * REG_WIN_STRIDE + 0x08)
    assert value == 0, "register outside the in-flight counts is not zero"
    for piece in held:
        plan = model.completer_split(piece, 64, "whole", bench.rng)
        tlp = completion_tlp(piece, plan[0])
        tlp["finishes"] = piece
        bench.schedule(1, tlp)
    assert await bench.run_until(bench.all_done, 2000)
    await bench.run(10)
    for window in range(4):
        value = await bench.read_register(REG_WIN_BASE + window * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
        assert value == 0, f"window {window} still counts {value}"
    bench.finish()



# Atomics through a window: native when the window allows it, emulated by the engine otherwise

def atomic_payload(rng, kind, size, compare=None):
    operand = bytes(rng.randrange(256) for _ in range(size))
    if kind != KIND_CAS:
        return operand
    return (compare if compare is not None else bytes(rng.randrange(256) for _ in range(size))) + operand


@np_test
async def test_atomic_ops(dut):
    """Every AtomicOp and size, native and emulated, each on a line of its own: the old value and
    the far memory afterwards are those of a serial execution, a failed CAS writes nothing."""
    bench = AtomicBench(dut, seed=71, n_tag=N_TAG)
    await bench.reset()
    # Native completions come back with any lower address
    bench.native_lower = lambda address: bench.rng.randrange(128)
    cases = [(KIND_FETCHADD, 4, True), (KIND_FETCHADD, 8, True), (KIND_SWAP, 4, True),
             (KIND_SWAP, 8, True), (KIND_CAS, 4, True), (KIND_CAS, 4, False), (KIND_CAS, 8, True),
             (KIND_CAS, 16, True), (KIND_CAS, 16, False)]
    expected = {}
    line = 0
    for native in (True, False):
        for kind, size, hit in cases:
            base = (0x2_0000_0000 if line % 2 else 0x4000_0000) + 0x1000 * line
            address = base + bench.rng.randrange(0, 64, size)
            line += 1
            old = bench.far_read(address, size)
            payload = atomic_payload(bench.rng, kind, size, old if hit else None)
            new = atomic_result(kind, size, int.from_bytes(old, "little"), payload)
            ident = bench.add_atomic(address, kind, payload, native, win=line % 8)
            expected[ident] = (address, size, old, new)
    assert await bench.run_until(bench.all_done, 4000), "atomics did not finish"
    await bench.run(50)
    for item in bench.atomics.values():
        address, size, old, new = expected[item["ident"]]
        assert item["status"] == CPL_SC, f"atomic {item['ident']} status {item['status']}"
        assert item["old"] == old, f"atomic {item['ident']} returned {item['old'].hex()}, expected {old.hex()}"
        after = bench.far_read(address, size)
        want = old if new is None else new.to_bytes(size, "little")
        assert after == want, f"atomic {item['ident']} left {after.hex()}, expected {want.hex()}"
    writes = sum(1 for entry in bench.executed if entry[0] == "write")
    assert writes == sum(1 for kind, _, hit in cases if kind != KIND_CAS or hit), f"{writes} engine writes"
    for w in range(8):
        count = await bench.read_register(REG_WIN_BASE + w * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
        assert count == 0, f"in-flight count of window {w} is {count}"
    bench.finish()


@np_test
async def test_atomic_hot_line(dut):
    """FetchAdds to one address and its line, native and emulated mixed, with reads of the line
    between them: the final sum is exact and every old value is one the far memory held."""
    bench = AtomicBench(dut, seed=73, n_tag=N_TAG)
    await bench.reset()
    bench.native_lower = lambda address: bench.rng.choice((0, address & 0x7F, 0x7C))
    address = 0x1_8000_0040
    total = int.from_bytes(bench.far_read(address, 8), "little")
    for index in range(40):
        addend = bench.rng.randrange(1 << 40)
        total += addend
        bench.add_atomic(address, KIND_FETCHADD, addend.to_bytes(8, "little"), bench.rng.random() < 0.5)
        if index % 5 == 4:
            bench.add_atomic(address + 8, KIND_FETCHADD, (1).to_bytes(4, "little"), index % 2 == 0)
    assert await bench.run_until(bench.all_done, 20000), "atomics did not finish"
    await bench.run(50)
    assert int.from_bytes(bench.far_read(address, 8), "little") == total & ((1 << 64) - 1), "lost update"
    olds = bench.observed_olds()
    returned = {}
    for item in bench.atomics.values():
        assert item["status"] == CPL_SC, f"atomic {item['ident']} status {item['status']}"
        returned.setdefault(item["address"], []).append(item["old"])
    for where, values in returned.items():
        assert sorted(values) == sorted(olds[where]), f"old values at {where:#x} differ from the far node's"
        assert len(set(values)) == len(values), f"repeated old value at {where:#x}"
    assert not bench.replay({}), bench.replay({})[:4]
    bench.finish()


@np_test
async def test_atomic_reads_slow_egress(dut):
    """Emulated atomics among 512-byte reads while the egress takes few rows: the engine's read
    data passes a full row queue, every read returns its data and every atomic its old value."""
    bench = AtomicBench(dut, seed=101, n_tag=N_TAG)
    await bench.reset()
    bench.row_pop_prob = 0.1
    expected = {}
    for index in range(24):
        bench.add_read(0x8000_0000 + 0x1000 * index, 128)
        address = 0x8800_0000 + 0x1000 * index + 8 * (index % 8)
        old = bench.far_read(address, 8)
        addend = bench.rng.randrange(1 << 40)
        ident = bench.add_atomic(address, KIND_FETCHADD, addend.to_bytes(8, "little"), False)
        expected[ident] = (address, old, (int.from_bytes(old, "little") + addend) & ((1 << 64) - 1))

    # Engine rows read while the row queue is full and the egress pops nothing
    passed_full_queue = 0
    for _ in range(20000):
        if bench.all_done():
            break
        await bench.step()
        if int(dut.u_rw.rw_atm_data_valid.value) and int(dut.u_rw.row_count.value) == 8 and \
                int(dut.tx_rw_row_pop.value) == 0:
            passed_full_queue += 1
    assert bench.all_done(), "reads and atomics did not finish"
    assert passed_full_queue, "no engine row was read beside a full row queue"
    dut._log.info("%d engine rows passed a full row queue", passed_full_queue)

    await bench.run(50)
    for item in bench.atomics.values():
        address, old, new = expected[item["ident"]]
        assert item["status"] == CPL_SC, f"atomic {item['ident']} status {item['status']}"
        assert item["old"] == old, f"atomic {item['ident']} returned {item['old'].hex()}, expected {old.hex()}"
        after = int.from_bytes(bench.far_read(address, 8), "little")
        assert after == new, f"atomic {item['ident']} left {after:#x}, expected {new:#x}"
    bench.finish()


@np_test
async def test_atomic_errors(dut):
    """Far answers that end an atomic: UR, CA and CRS give that status (CRS as UR) with no write,
    poisoned data is returned with EP and written nowhere, natively and emulated alike."""
    bench = AtomicBench(dut, seed=79, n_tag=N_TAG)
    await bench.reset()
    expect = {}
    for native in (True, False):
        for answer, status in ((CPL_UR, CPL_UR), (CPL_CA, CPL_CA), (CPL_CRS, CPL_UR), ("poison", CPL_SC)):
            address = 0x5000_0000 + 0x1000 * len(expect) + 0x18
            bench.far_answer[address] = answer
            before = bench.far_read(address, 8)
            ident = bench.add_atomic(address, KIND_FETCHADD, (5).to_bytes(8, "little"), native)
            expect[ident] = (address, status, answer == "poison", before)
    assert await bench.run_until(bench.all_done, 4000), "atomics did not finish"
    await bench.run(50)
    for item in bench.atomics.values():
        address, status, poisoned, before = expect[item["ident"]]
        assert item["status"] == status, f"atomic {item['ident']} status {item['status']}, expected {status}"
        if poisoned:
            assert item["ep"] == 1 and item["old"] == before, f"atomic {item['ident']} poisoned data"
        if not item["native"]:
            assert bench.far_read(address, 8) == before, f"atomic {item['ident']} wrote the far memory"
    assert not any(entry[0] == "write" for entry in bench.executed), "an ended atomic was written"
    assert len(events_of(bench, ERR_CPL_STATUS)) == 6 and len(events_of(bench, ERR_POISONED)) == 2
    bench.finish()


@np_test
async def test_atomic_timeout(dut):
    """An emulated atomic whose read is never answered, and one whose write is held at the far
    egress past the timeout, both end with Completer Abort. The second, whose write was numbered
    before the timeout, is still written. A write that the far egress still refuses when its
    atomic times out is withdrawn and never sent."""
    bench = AtomicBench(dut, seed=83, n_tag=N_TAG)
    bench.timeout_us = 1
    await bench.reset()
    silent = 0x6000_0010
    bench.far_answer[silent] = "silent"
    first = bench.add_atomic(silent, KIND_FETCHADD, (1).to_bytes(8, "little"), False)
    held = 0x6000_1020
    before = int.from_bytes(bench.far_read(held, 8), "little")
    bench.write_delay = (3 * US, 3 * US)
    second = bench.add_atomic(held, KIND_FETCHADD, (9).to_bytes(8, "little"), False)
    assert await bench.run_until(bench.all_done, 4 * US), "atomics did not finish"
    done = {item["ident"]: item for item in bench.atomics.values()}
    assert done[first]["status"] == CPL_CA and done[second]["status"] == CPL_CA
    for item in done.values():
        assert item["cycle"] < 9 * US // 8 + 200, f"atomic {item['ident']} answered at {item['cycle']}"
    await bench.run(3 * US)
    assert int.from_bytes(bench.far_read(held, 8), "little") == before + 9, "write of the timed-out atomic"
    assert not bench.far_memory.get(silent), "write for an atomic without data"
    assert events_of(bench, ERR_CPL_TIMEOUT), "timeout not logged"

    # The egress refuses the engine's write past the timeout: the answer still comes in time
    bench.write_delay = (1, 20)
    stuck = 0x6000_2030
    before = int.from_bytes(bench.far_read(stuck, 8), "little")
    bench.atm_post_ready = False
    start = bench.cycle
    third = bench.add_atomic(stuck, KIND_FETCHADD, (3).to_bytes(8, "little"), False)
    assert await bench.run_until(lambda: bench.atomics_done(third), 2 * US), "no answer while the write is held"
    assert bench.atomic(third)["status"] == CPL_CA
    assert bench.atomic(third)["cycle"] - start < 9 * US // 8 + 200, "answered late"
    await bench.run(2 * US)
    assert int.from_bytes(bench.far_read(stuck, 8), "little") == before, "write sent while the egress refused it"
    bench.atm_post_ready = True
    await bench.run(200)
    assert int.from_bytes(bench.far_read(stuck, 8), "little") == before, "write sent after its timeout"
    bench.finish()


@np_test
async def test_atomic_far_down(dut):
    """The far side drops with native and emulated atomics at every step and reads parked behind
    them: each is answered with Completer Abort, every lock entry is released, and the flush ends."""
    bench = AtomicBench(dut, seed=89, n_tag=N_TAG)
    await bench.reset()
    bench.write_delay = (20, 60)
    for index in range(24):
        address = 0x7000_0000 + 0x40 * (index % 6) + 8 * (index % 3)
        bench.add_atomic(address, KIND_FETCHADD, (index + 1).to_bytes(8, "little"), index % 3 == 0)
    await bench.run(60)
    bench.cpl_down = 1
    down_at = bench.cycle
    assert await bench.run_until(bench.all_done, 400), "atomics not answered after the far side dropped"
    last = max(item["cycle"] for item in bench.atomics.values())
    dut._log.info(f"last atomic answered {last - down_at} cycles after the drop")
    assert await bench.run_until(lambda: bench.flush_done, 200), "flush not done"
    statuses = {item["status"] for item in bench.atomics.values()}
    assert statuses <= {CPL_SC, CPL_CA}, f"statuses {statuses}"
    bench.finish()


@np_test
async def test_engine_ends_pass_tracker_ends(dut):
    """The far side drops with every lock entry's atomic waiting for its write and with reads
    that have sent their first piece, while the egress takes few headers. The engine's Completer
    Aborts go ahead of the tracker's ends, at most ENGINE_END_RUN of them per waiting end, and
    every request ends once with its status."""
    bench = AtomicBench(dut, seed=103, n_tag=N_TAG)
    await bench.reset()
    n_lock = len(dut.u_atm.busy)
    checker = dut.u_rw.u_edy_cpl_rewrite_chk

    # Reads answered for their first piece only
    limit = model.piece_limit(bench.cfg_cpl["max_read_req"])
    reads = []
    answered = set()
    for index in range(n_lock // model.ENGINE_END_RUN):
        address = 0x9000_0000 + 0x1000 * index + 0x40 * (index % 4)
        first = model.split_request(address, 200, 0xF, 0xF, limit)[0]
        status_at = model.read_byte_count(first["len"], first["first_be"], first["last_be"])
        answered.add(first["addr"])
        reads.append(bench.add_read(address, 200, expect_status=CPL_CA, status_at=status_at,
                                    bridge_status=True, pieces=False))

    # Emulated atomics are answered late, so that every read is stamped ahead of the first
    # write, and the far egress holds the writes, so the atomics wait in the completion queue
    atomic_base = 0x9800_0000

    def policy(piece):
        if piece["addr"] >= atomic_base:
            return [(delay + 150, tlp) for delay, tlp in bench.far_execute(piece)]
        if piece["addr"] in answered:
            plan = model.completer_split(piece, 64, "rcb", bench.rng)
            return [(2 + i, completion_tlp(piece, cpl)) for i, cpl in enumerate(plan)]
        return []

    bench.far_policy = policy
    bench.write_delay = (20 * US, 20 * US)
    assert await bench.run_until(
        lambda: all(bench.checks[i].received == bench.checks[i].status_at for i in reads), 2000), \
        "first pieces not forwarded"
    atomics = [bench.add_atomic(atomic_base + 0x40 * index + 8 * (index % 8), KIND_FETCHADD,
                                (index + 1).to_bytes(8, "little"), False) for index in range(n_lock)]
    assert await bench.run_until(lambda: bench.post_seq == n_lock, 3000), \
        f"{bench.post_seq} of {n_lock} atomic writes numbered"
    await bench.run(20)

    # Far side down with the egress slow, so both ends queue at the piece stage
    bench.cpl_ready_prob = 0.3
    bench.cpl_down = 1
    for piece in bench.piece_log:
        piece["finished"] = True
    engine_ends = 0
    run = 0
    runs = []
    for _ in range(3000):
        if bench.all_done():
            break
        await bench.step()
        engine_load = int(dut.u_rw.engine_load.value)
        engine_ends += engine_load and int(dut.u_rw.engine_end.value)
        if int(dut.u_rw.cmd_accept.value):
            runs.append(run)
            run = 0
        elif not int(dut.u_rw.cmd_valid.value):
            run = 0
        elif engine_load:
            run += 1
            assert run <= model.ENGINE_END_RUN, \
                f"cycle {bench.cycle}: engine end {run} passed a waiting command"
    assert bench.all_done(), "requests not answered after the far side dropped"
    dut._log.info("%d engine ends, tracker commands taken after runs of %s", engine_ends, runs)

    assert engine_ends == n_lock, f"{engine_ends} engine ends, expected {n_lock}"
    for ident in atomics:
        status = bench.atomic(ident)["status"]
        assert status == CPL_CA, f"atomic {ident} status {status}"
    for ident in reads:
        assert bench.checks[ident].done, f"read {ident} did not end"
    assert bench.aborts_taken == 0, f"{bench.aborts_taken} ends on the abort path"
    assert len(runs) == len(reads), f"{len(runs)} tracker commands taken, expected {len(reads)}"
    assert runs.count(model.ENGINE_END_RUN) >= 1, "no tracker command waited for a full run of engine ends"
    full_hits = int(checker.engine_run_full_hits_q.value)
    taken_hits = int(checker.cmd_after_engine_run_hits_q.value)
    dut._log.info("cover hits: run at its cap %d, command taken after the run %d", full_hits, taken_hits)
    assert full_hits and taken_hits, "engine run cap not covered"
    assert await bench.run_until(lambda: bench.flush_done, 200), "flush not done"
    assert bench.post_seq == n_lock, "atomic write taken after the drop"
    bench.finish()


def timeout_bound(timeout_us, entered):
    """Latest cycle at which the rewriter may hand over the Completer Abort of a request that
    entered the crossing queue at cycle entered. At the ports the bound is nine eighths of the
    period plus 64 cycles after the last dword, with 533 cycles to the microsecond. A request
    enters the queue up to 8 cycles after its last dword, and the completion takes 5 cycles
    from the rewriter to the port, so the path has 51 of those 64 cycles."""
    return entered + timeout_us * US * 9 // 8 + 64 - 8 - 5


def late_ends(bench, entered):
    """Ends taken in cycle order, each with how far past its bound plus its place it came. The
    k-th request to end may start its Completer Abort up to k cycles past its bound."""
    ends = sorted((bench.atomic(ident)["cycle"], ident) for ident in entered)
    return [(cycle - timeout_bound(bench.timeout_us, entered[ident]) - place, ident)
            for place, (cycle, ident) in enumerate(ends, start=1)]


async def atomics_expiring_together(dut, seed, numbered):
    """One emulated atomic on every lock entry, FetchAdds, Swaps and CASes that hit, on lines of
    their own, entering the crossing queue two per cycle at a 2 us timeout, so that all of them
    expire at one age tick. The far host answers every read 4 to 8 cycles after it leaves, and the
    far egress takes no write until every read has left. With numbered false it takes none at
    all, so the atomics time out in the engine's entries and stages. With numbered true it then
    takes every write but reports none sent, so they time out in the completion queue. The burst
    starts 1, 50 and 100 cycles after a tick. Every atomic must end with Completer Abort, the
    k-th of them to end at most k cycles past its bound."""
    bench = AtomicBench(dut, seed=seed, n_tag=N_TAG)
    bench.timeout_us = 2
    bench.age_limit = AGE_EXPIRED
    await bench.reset()
    n_lock = len(dut.u_atm.busy)
    bench.far_policy = lambda piece: [(delay + bench.rng.randint(3, 7), tlp)
                                      for delay, tlp in bench.far_execute(piece)]
    bench.write_delay = (100 * US, 100 * US)
    kinds = ((KIND_FETCHADD, 8), (KIND_SWAP, 4), (KIND_CAS, 8))
    errors = []
    for offset in (1, 50, 100):
        bench.atm_post_ready = False
        assert await bench.run_until(lambda: int(dut.trk_oq_age_tick.value), 2 * US), "no age tick"
        await bench.run(offset)
        base = 0x5_0000_0000 + 0x100_0000 * offset
        numbered_before = bench.post_seq
        pieces_before = len(bench.piece_log)
        entered = {}
        for index in range(n_lock):
            kind, size = kinds[index % 3]
            address = base + 0x40 * index + size * (index % (64 // size))
            payload = atomic_payload(bench.rng, kind, size, bench.far_read(address, size))
            entered[bench.add_atomic(address, kind, payload, False)] = bench.cycle + 1 + index // 2
        assert await bench.run_until(lambda: len(bench.piece_log) - pieces_before == n_lock, US), \
            "reads not sent"
        bench.atm_post_ready = numbered
        assert await bench.run_until(lambda: all(bench.atomics_done(i) for i in entered), 4 * US), \
            "atomics did not end"
        writes = bench.post_seq - numbered_before
        late = late_ends(bench, entered)
        worst, _ = max(late)
        last_cycle, last = max((bench.atomic(ident)["cycle"], ident) for ident in entered)
        dut._log.info("burst %d cycles after a tick: %d writes numbered, the last end %d cycles "
                      "past its bound, the worst end %d cycles past its bound and place",
                      offset, writes, last_cycle - timeout_bound(bench.timeout_us, entered[last]), worst)
        for over, ident in late:
            if over > 0:
                errors.append(f"burst at {offset}: atomic {ident} ended {over} cycles past its "
                              f"bound and place")
        for ident in entered:
            if bench.atomic(ident)["status"] != CPL_CA:
                errors.append(f"burst at {offset}: atomic {ident} status {bench.atomic(ident)['status']}")
        if writes != (n_lock if numbered else 0):
            errors.append(f"burst at {offset}: {writes} writes numbered")
        # The far egress sends the numbered writes, so the next burst's reads may pass them
        bench.writes = type(bench.writes)((bench.cycle, seq, address, data)
                                          for _, seq, address, data in bench.writes)
        await bench.run(50)
    assert not errors, "\n".join(errors[:20])
    bench.finish()


@np_test
async def test_atomic_timeouts_together_in_engine(dut):
    """Atomics whose writes the far egress refuses expire together in the engine."""
    await atomics_expiring_together(dut, seed=151, numbered=False)


@np_test
async def test_atomic_timeouts_together_in_queue(dut):
    """Atomics whose writes were numbered but never reported sent expire together in the
    completion queue."""
    await atomics_expiring_together(dut, seed=157, numbered=True)


@np_test
async def test_atomic_timeouts_together_behind_waiting_head(dut):
    """Atomics on all lock entries but one enter right after an age tick, and the last one right
    after the next tick. The far host answers the last one's read at once and the others' 200
    cycles later, so the last one's write is numbered first and heads the completion queue. No
    write is reported sent. The others expire together one tick before the head, so the abort
    lane answers them behind it, the k-th to end at most k cycles past its bound."""
    bench = AtomicBench(dut, seed=163, n_tag=N_TAG)
    bench.timeout_us = 2
    bench.age_limit = AGE_EXPIRED
    await bench.reset()
    n_lock = len(dut.u_atm.busy)
    base = 0x5_8000_0000
    last_line = base + 0x40 * (n_lock - 1)

    def policy(piece):
        wait = 0 if piece["addr"] >= last_line else 200
        return [(delay + wait + bench.rng.randint(3, 7), tlp) for delay, tlp in bench.far_execute(piece)]

    bench.far_policy = policy
    bench.write_delay = (100 * US, 100 * US)
    bench.atm_post_ready = False
    kinds = ((KIND_FETCHADD, 8), (KIND_SWAP, 4), (KIND_CAS, 8))
    entered = {}
    for group in (range(n_lock - 1), range(n_lock - 1, n_lock)):
        assert await bench.run_until(lambda: int(dut.trk_oq_age_tick.value), 2 * US), "no age tick"
        await bench.run(1)
        for order, index in enumerate(group):
            kind, size = kinds[index % 3]
            address = base + 0x40 * index + size * (index % (64 // size))
            payload = atomic_payload(bench.rng, kind, size, bench.far_read(address, size))
            entered[bench.add_atomic(address, kind, payload, False)] = bench.cycle + 1 + order // 2
        await bench.step()
    assert await bench.run_until(lambda: len(bench.piece_log) == n_lock, US), "reads not sent"
    bench.atm_post_ready = True
    assert await bench.run_until(lambda: bench.post_seq == n_lock, US), "writes not numbered"
    first_write = bench.writes[0][2]
    assert first_write >= last_line, f"the first write went to {first_write:#x}"
    assert await bench.run_until(lambda: all(bench.atomics_done(i) for i in entered), 4 * US), \
        "atomics did not end"
    late = late_ends(bench, entered)
    worst, _ = max(late)
    dut._log.info("the worst end %d cycles past its bound and place", worst)
    errors = [f"atomic {ident} ended {over} cycles past its bound and place"
              for over, ident in late if over > 0]
    errors += [f"atomic {ident} status {bench.atomic(ident)['status']}"
               for ident in entered if bench.atomic(ident)["status"] != CPL_CA]
    assert not errors, "\n".join(errors[:20])
    bench.finish()


@np_test
async def test_atomic_timeouts_alternating_behind_waiting_head(dut):
    """Atomics on half the lock entries enter right after an age tick, on the other half but
    two right after the next tick, and the last one right after the tick after that. The far
    host answers the last one's read at once and the others' in turn, one of the first tick
    and one of the second, so the completion queue holds a waiting head and then words of one
    slot that expires at the first tick and one that expires a tick later. No write is
    reported sent. Every word is answered by the abort lane for one slot, and the k-th atomic
    to end must start its Completer Abort at most k cycles past its bound."""
    bench = AtomicBench(dut, seed=167, n_tag=N_TAG)
    bench.timeout_us = 2
    bench.age_limit = AGE_EXPIRED
    await bench.reset()
    n_lock = len(dut.u_atm.busy)
    base = 0x5_c000_0000
    first = list(range(n_lock // 2))
    second = list(range(n_lock // 2, n_lock - 1))
    head = n_lock - 1
    # Queue order after the head: first[0], second[0], first[1], second[1], ...
    order = [head]
    for index in range(n_lock // 2):
        order.append(first[index])
        if index < len(second):
            order.append(second[index])
    rank = {base + 0x40 * index: place for place, index in enumerate(order)}
    held = []

    # The answers wait for the head's read, then come 6 cycles apart in queue order
    def policy(piece):
        place = rank[piece["addr"] & ~0x3F]
        plan = bench.far_execute(piece)
        if place != 0:
            bench.finished_marker(plan, piece)
            held.extend((place, tlp) for _, tlp in plan)
            return []
        for later, tlp in held:
            bench.schedule(40 + 6 * later + bench.rng.randint(3, 7), tlp)
        return [(delay + bench.rng.randint(3, 7), tlp) for delay, tlp in plan]

    bench.far_policy = policy
    bench.write_delay = (100 * US, 100 * US)
    kinds = ((KIND_FETCHADD, 8), (KIND_SWAP, 4), (KIND_CAS, 8))
    entered = {}
    tick_of = {}
    for group, indices in enumerate((first, second, [head])):
        assert await bench.run_until(lambda: int(dut.trk_oq_age_tick.value), 2 * US), "no age tick"
        await bench.run(1)
        for position, index in enumerate(indices):
            kind, size = kinds[index % 3]
            address = base + 0x40 * index + size * (index % (64 // size))
            payload = atomic_payload(bench.rng, kind, size, bench.far_read(address, size))
            ident = bench.add_atomic(address, kind, payload, False)
            entered[ident] = bench.cycle + 1 + position // 2
            tick_of[ident] = group
        await bench.step()
    assert await bench.run_until(lambda: len(bench.piece_log) == n_lock, US), "reads not sent"
    assert await bench.run_until(lambda: bench.post_seq == n_lock, 2 * US), "writes not numbered"
    numbered = [address & ~0x3F for _, _, address, _ in bench.writes]
    expected = [base + 0x40 * index for index in order]
    assert numbered == expected, "writes not numbered in the planned order"
    assert await bench.run_until(lambda: all(bench.atomics_done(i) for i in entered), 4 * US), \
        "atomics did not end"
    late = late_ends(bench, entered)
    worst, _ = max(late)
    firsts = sorted(bench.atomic(i)["cycle"] for i in entered if tick_of[i] == 0)
    dut._log.info("the worst end %d cycles past its bound and place, the first tick's %d atomics "
                  "ended over %d cycles", worst, len(firsts), firsts[-1] - firsts[0] + 1)
    errors = [f"atomic {ident} ended {over} cycles past its bound and place"
              for over, ident in late if over > 0]
    errors += [f"atomic {ident} status {bench.atomic(ident)['status']}"
               for ident in entered if bench.atomic(ident)["status"] != CPL_CA]
    assert not errors, "\n".join(errors[:20])
    bench.finish()


@np_test
async def test_atomic_and_read_timeouts_together(dut):
    """Emulated atomics on every lock entry, each followed by a 64-byte read that the far host
    never answers, enter two per cycle right after an age tick, and again 44 and 88 cycles
    after one. The far host answers the atomics' reads 4 to 8 cycles after they leave, and
    once they have all left the far side takes no more requests and no write. All of them
    expire at one tick and end with Completer Abort, the engine's and the tracker's ends
    mixed, the k-th of them at most k cycles past its bound, and no checker fires."""
    bench = AtomicBench(dut, seed=173, n_tag=N_TAG)
    bench.timeout_us = 2
    bench.age_limit = AGE_EXPIRED
    await bench.reset()
    n_lock = len(dut.u_atm.busy)
    kinds = ((KIND_FETCHADD, 8), (KIND_SWAP, 4), (KIND_CAS, 8))
    errors = []
    for offset in (1, 44, 88):
        base = 0x6_0000_0000 + 0x100_0000 * offset
        read_base = base + 0x80_0000
        bench.np_ready_prob = 1.0
        bench.atm_post_ready = False
        bench.far_policy = lambda piece, base=base, read_base=read_base: (
            [] if piece["addr"] >= read_base else
            [(delay + bench.rng.randint(3, 7), tlp) for delay, tlp in bench.far_execute(piece)])
        assert await bench.run_until(lambda: int(dut.trk_oq_age_tick.value), 2 * US), "no age tick"
        await bench.run(offset)
        pieces_before = len(bench.piece_log)
        atomics = {}
        reads = {}
        for index in range(n_lock):
            kind, size = kinds[index % 3]
            address = base + 0x40 * index + size * (index % (64 // size))
            payload = atomic_payload(bench.rng, kind, size, bench.far_read(address, size))
            atomics[bench.add_atomic(address, kind, payload, False)] = bench.cycle + 1 + index
            ident = bench.add_read(read_base + 0x40 * index, 16, expect_status=CPL_CA, status_at=0,
                                   bridge_status=True, pieces=False)
            reads[ident] = bench.cycle + 1 + index
        assert await bench.run_until(
            lambda: sum(piece["addr"] < read_base for piece in bench.piece_log[pieces_before:])
            == n_lock, US), "atomic reads not sent"
        bench.np_ready_prob = 0.0
        assert await bench.run_until(
            lambda: all(bench.atomics_done(i) for i in atomics) and
            all(bench.checks[i].done for i in reads), 4 * US), "requests did not end"
        ends = {ident: bench.atomic(ident)["cycle"] for ident in atomics}
        for cycle, ident, _ in bench.cpl_log:
            if ident in reads:
                ends[ident] = cycle
        entered = {**atomics, **reads}
        order = sorted((cycle, ident) for ident, cycle in ends.items())
        late = [(cycle - timeout_bound(bench.timeout_us, entered[ident]) - place, ident)
                for place, (cycle, ident) in enumerate(order, start=1)]
        worst, _ = max(late)
        dut._log.info("burst %d cycles after a tick: the worst end %d cycles past its bound and "
                      "place", offset, worst)
        errors += [f"burst at {offset}: request {ident} ended {over} cycles past its bound and "
                   f"place" for over, ident in late if over > 0]
        errors += [f"burst at {offset}: atomic {ident} status {bench.atomic(ident)['status']}"
                   for ident in atomics if bench.atomic(ident)["status"] != CPL_CA]
        await bench.run(50)
    assert not errors, "\n".join(errors[:20])
    bench.finish()


@np_test
async def test_containment_full_tables(dut):
    """The far side drops with every tag taken, every lock entry held by an atomic the far host
    never answers, and the side queue full of requests parked behind them: everything is answered
    with Completer Abort within 400 cycles and the flush ends."""
    bench = AtomicBench(dut, seed=97, n_tag=N_TAG)
    await bench.reset()
    bench.far_policy = lambda piece: []
    n_lock = len(dut.u_atm.busy)
    lines = [0x3_0000_0000 + 0x40 * index for index in range(n_lock)]
    for index, line in enumerate(lines):
        bench.add_atomic(line + 8 * (index % 8), KIND_FETCHADD, (1).to_bytes(8, "little"), index % 2 == 0)
    for index in range(32):
        line = lines[index % n_lock]
        if index % 2:
            bench.add_atomic(line, KIND_SWAP, (7).to_bytes(4, "little"), True)
        else:
            bench.add_read(line + 4, 2, expect_status=CPL_CA, status_at=0, bridge_status=True, pieces=False)
    for index in range(N_TAG - n_lock // 2):
        bench.add_read(0x4_0000_0000 + 0x1000 * index, 1, expect_status=CPL_CA, status_at=0,
                       bridge_status=True, pieces=False)
    full = lambda: len(bench.piece_log) >= N_TAG
    assert await bench.run_until(full, 4 * N_TAG + 400), f"only {len(bench.piece_log)} pieces left"
    await bench.run(100)
    bench.cpl_down = 1
    down_at = bench.cycle
    assert await bench.run_until(bench.all_done, 400), "requests not answered within 400 cycles"
    last = max([item["cycle"] for item in bench.atomics.values()] +
               [check.done_cycle for check in bench.checks.values() if check.done_cycle is not None])
    dut._log.info(f"last answer {last - down_at} cycles after the far side dropped")
    assert await bench.run_until(lambda: bench.flush_done, 100), "flush not done"
    assert {item["status"] for item in bench.atomics.values()} == {CPL_CA}
    bench.finish()


@np_test
async def test_far_down_flush_counts_input_buffer(dut):
    """Far side down with the abort path held by 0 to 5 earlier reads, then one more read after
    a gap of 0 to 6 cycles. The down state ends a cycle after the flush is reported, as the error
    unit does. Every read must still end with Completer Abort and none may reach the far side."""
    bench = Bench(dut, seed=83, n_tag=N_TAG)
    await bench.reset()
    bench.far_policy = lambda piece: []
    address = 0x8000_0000
    for blockers in range(6):
        for gap in range(7):
            bench.cpl_down = 1
            bench.abort_ready_prob = 0.0
            await bench.run(4)
            for _ in range(blockers):
                bench.add_read(address, 8, expect_status=CPL_CA, status_at=0, bridge_status=True,
                               pieces=False)
                address += 4096
            await bench.run(gap)
            bench.add_read(address, 8, expect_status=CPL_CA, status_at=0, bridge_status=True,
                           pieces=False)
            address += 4096
            assert await bench.run_until(lambda: not bench.requests and bench.current is None, 100)
            # The last take is at the next rising edge, and the flag falls after it
            await bench.run(1)
            if not await bench.run_until(lambda: bench.flush_done, 40):
                bench.abort_ready_prob = 1.0
                assert await bench.run_until(lambda: bench.flush_done, 200), "flush not reported"
            bench.cpl_down = 0
            bench.abort_ready_prob = 1.0
            assert await bench.run_until(bench.all_done, 400), \
                f"{blockers} blockers, gap {gap}: reads not ended"
            assert not bench.errors, f"{blockers} blockers, gap {gap}: {bench.errors[:2]}"
    bench.finish()


@np_test
async def test_native_bad_completion_releases_line(dut):
    """A native FetchAdd answered with a byte count of 12 ends with Completer Abort and a bad
    completion log, and its line is free again at once: a read of the line sent 100 cycles after
    the abort gets its data, long before the quarantine of the FetchAdd's tag ends. The same
    holds for a native Swap that times out and whose late completion is bad."""
    bench = AtomicBench(dut, seed=109, n_tag=N_TAG)
    await bench.reset()
    bad_lines = {0x6100_0040, 0x6100_1040}
    tags = {}

    def policy(piece):
        if piece["typ"] in (TYPE_FETCHADD, TYPE_SWAP) and piece["addr"] & ~0x3F in bad_lines:
            tags[piece["addr"] & ~0x3F] = piece["tag"]
            old = bench.far_read(piece["addr"], 8)
            cpl = dict(lower=piece["addr"] & 0x7F, byte_count=12, len=2, payload=old)
            delay = 3 if piece["typ"] == TYPE_FETCHADD else int(1.3 * US)
            return [(delay, completion_tlp(piece, cpl))]
        return bench.far_execute(piece)

    bench.far_policy = policy
    quarantine = 1 << int(os.environ.get("QUAR_LOG2", "14"))
    for line, kind, timeout in ((0x6100_0040, KIND_FETCHADD, 50000), (0x6100_1040, KIND_SWAP, 1)):
        bench.timeout_us = timeout
        atomic = bench.add_atomic(line + 8, kind, (5).to_bytes(8, "little"), True)
        assert await bench.run_until(lambda: bench.atomics_done(atomic), 3 * US), "atomic not answered"
        assert bench.atomic(atomic)["status"] == CPL_CA, f"atomic status {bench.atomic(atomic)['status']}"
        if timeout == 1:
            # The late completion arrives after the abort
            await bench.run(int(0.5 * US))
        await bench.run(100)
        read = bench.add_read(line, 2)
        assert await bench.run_until(lambda: bench.checks[read].done, 2000), \
            f"read of line {line:#x} not answered within 2000 cycles (quarantine {quarantine})"
        check = bench.checks[read]
        assert check.received == check.total, \
            f"read of line {line:#x} ended without its data, so it timed out behind the line"
        pieces = [piece for piece in bench.piece_log if piece["addr"] == line]
        assert pieces and pieces[-1]["tag"] != tags[line], "the atomic's tag was used again"
    assert len(events_of(bench, ERR_BAD_CPL)) == 1, "bad completion not logged once"
    assert len(events_of(bench, ERR_UNEXP_CPL)) == 1, "late completion not logged as unexpected"
    bench.finish()


@np_test
async def test_inflight_counts_lookup(dut):
    """Reads and native atomics through a lookup entry arrive with window field 0 and are not
    counted by the ordering queue, so no window count may fall when they finish."""
    bench = AtomicBench(dut, seed=113, n_tag=N_TAG)
    await bench.reset()
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []
    expected = [0] * 8
    for index in range(8):
        bench.add_read(0x9100_0000 + index * 4096, 2, win=0)
        bench.requests[-1]["lut_hit"] = 1
    for index in range(3):
        bench.add_read(0x9200_0000 + index * 4096, 2, win=0)
        expected[0] += 1
        bench.add_read(0x9300_0000 + index * 4096, 2, win=2)
        expected[2] += 1
    for index in range(2):
        bench.add_atomic(0x9400_0000 + index * 4096, KIND_FETCHADD, (1).to_bytes(8, "little"), True)
        bench.requests[-1]["lut_hit"] = 1
    await bench.run(100)
    for window in range(3):
        value = await bench.read_register(REG_WIN_BASE + window * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
        assert value == expected[window], f"window {window}: {value} while held, expected {expected[window]}"
    for piece in held:
        for delay, tlp in bench.far_execute(piece):
            tlp["finishes"] = piece
            bench.schedule(delay, tlp)
    assert await bench.run_until(bench.all_done, 2000)
    await bench.run(10)
    for window in range(3):
        value = await bench.read_register(REG_WIN_BASE + window * REG_WIN_STRIDE + WIN_OFS_INFLIGHT)
        assert value == 0, f"window {window} counts {value} after the answers"
    bench.finish()


@np_test
async def test_timeout_log_has_no_header(dut):
    """Every completion timeout is logged without a header, from each of its three sources: a
    read that timed out with a tag, a read that arrived expired, and an emulated atomic whose
    write the far egress holds past the timeout."""
    bench = AtomicBench(dut, seed=127, n_tag=N_TAG)
    bench.timeout_us = 1
    await bench.reset()
    bench.far_answer[0x6200_0010] = "silent"
    bench.add_read(0x6200_0010, 16, expect_status=CPL_CA, status_at=0, bridge_status=True)
    bench.add_read(0x6200_1000, 16, age=AGE_EXPIRED, expect_status=CPL_CA, status_at=0,
                   bridge_status=True)
    assert await bench.run_until(bench.all_done, 3 * US), "reads did not time out"
    bench.atm_post_ready = False
    stuck = bench.add_atomic(0x6200_2030, KIND_FETCHADD, (3).to_bytes(8, "little"), False)
    assert await bench.run_until(lambda: bench.atomics_done(stuck), 2 * US), "atomic not answered"
    bench.atm_post_ready = True
    await bench.run(200)
    timeouts = events_of(bench, ERR_CPL_TIMEOUT)
    assert len(timeouts) == 3, f"{len(timeouts)} timeout logs, expected 3"
    for cycle, _, hdr in timeouts:
        assert not any(hdr.values()), f"cycle {cycle}: timeout logged with header {hdr}"
    bench.finish()


@np_test
async def test_completion_just_before_far_drop(dut):
    """A good completion that the parser and translation still hold when the far side's drop
    reaches the tracker was received before the drop. It is not logged, and its read ends with
    its data or with Completer Abort. At the ports the drop is seen one cycle after link_up
    falls and a completion five cycles after its last beat, so a completion reaches us up to
    four cycles after the drop."""
    bench = Bench(dut, seed=131, n_tag=N_TAG)
    await bench.reset()
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []
    for lead in range(-4, 3):
        bench.cpl_down = 0
        ident = bench.add_read(0x6300_0000 + (lead + 4) * 4096, 2, bridge_status=True)
        bench.checks[ident].abort_anywhere = True
        assert await bench.run_until(lambda: held, 100), "read not issued"
        piece = held.pop()
        tlp = completion_tlp(piece, model.completer_split(piece, 64, "whole", bench.rng)[0])
        tlp["finishes"] = piece
        bench.schedule(6, tlp)
        # The completion is on the slot in cycle now + 6, the drop from cycle now + 6 + lead
        drop_cycle = bench.cycle + 6 + lead

        def drop(bench):
            bench.cpl_down = 1

        bench.hooks[drop_cycle] = drop
        assert await bench.run_until(lambda: bench.checks[ident].done, 400), f"lead {lead}: read not ended"
        assert await bench.run_until(lambda: bench.flush_done, 100), f"lead {lead}: flush not done"
        await bench.run(4)
        unexpected = events_of(bench, ERR_UNEXP_CPL)
        assert not unexpected, f"drop {lead} cycles after the completion: logged as unexpected"
    bench.cpl_down = 0
    bench.finish()


@np_test
async def test_timeouts_waiting_for_tags(dut):
    """N_TAG + 68 one-dword reads, one per cycle, that the far host never answers, at a 2 us
    timeout, with an egress that takes no completion in a cycle in which it takes aborts. The
    reads that find no tag free age in the crossing queue and reach us expired, and every read
    must end within the timeout bound and the tracker's share of it."""
    bench = Bench(dut, seed=137, n_tag=N_TAG)
    bench.timeout_us = 2
    bench.age_limit = AGE_EXPIRED
    bench.aborts_first = True
    bench.check_pieces = False
    await bench.reset()
    bench.far_policy = lambda piece: []
    # Start 100 cycles after an age tick, so the reads enter the queue across later ticks
    assert await bench.run_until(lambda: int(dut.trk_oq_age_tick.value), 2 * US)
    await bench.run(100)
    entered = {}
    for index in range(N_TAG + 68):
        ident = bench.add_read(0x6400_0000 + index * 64, 1, expect_status=CPL_CA, status_at=0,
                               bridge_status=True, pieces=False)
        entered[ident] = bench.cycle + 1
        await bench.step()
    assert await bench.run_until(bench.all_done, 8 * US), "reads did not end"
    latest = max(bench.checks[ident].done_cycle - cycle for ident, cycle in entered.items())
    dut._log.info("latest Completer Abort %d cycles after its read entered the queue, "
                  "9/8 of the period is %d", latest, 9 * 2 * US // 8)
    bench.finish()


@np_test
async def test_completion_cut_in_header_beat(dut):
    """A completion whose header is in segment 1 and that ends bad in the same beat, as the
    parser ends a TLP that a link drop cut or that is shorter than its length. Its read ends
    with Completer Abort, and every fragment write toward the rewriter holds one to five
    dwords. Cases: the far side up, and the drop reaching the tracker one to four cycles ahead
    of the completion, when the tag is still outstanding."""
    bench = Bench(dut, seed=139, n_tag=N_TAG)
    await bench.reset()
    assert len(dut.trk_rw_wr) == RW_WR.width, f"trk_rw_wr is {len(dut.trk_rw_wr)} bits"
    bad_writes = []

    async def watch_fragments():
        while True:
            await RisingEdge(dut.clk)
            write = RW_WR.unpack(int(dut.trk_rw_wr.value))
            if write["frag_valid"] and not 1 <= write["frag_count"] <= FRAG_DW:
                bad_writes.append((bench.cycle, write["frag_slot"], write["frag_count"]))

    cocotb.start_soon(watch_fragments())
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []
    for index, (lead, len_dw) in enumerate(((None, 16), (None, 14), (None, 7), (1, 16), (2, 32),
                                            (3, 14), (4, 8))):
        bench.cpl_down = 0
        ident = bench.add_read(0x6600_0000 + index * 4096, len_dw, expect_status=CPL_CA, status_at=0,
                               bridge_status=True)
        assert await bench.run_until(lambda: held, 100), f"case {index}: read not issued"
        piece = held.pop()
        cpl = model.completer_split(piece, 64, "whole", bench.rng)[0]
        tlp = completion_tlp(piece, cpl)
        # A posted write fills segment 0, so the completion's header and five dwords take
        # segment 1 and the TLP ends bad there
        tlp["payload"] = tlp["payload"][:4 * 5]
        tlp["eop_bad"] = 1
        tlp["finishes"] = piece
        bench.schedule(6, write_tlp(0x7000_0000, 4))
        bench.schedule(6, tlp)
        if lead is not None:
            def drop(bench):
                bench.cpl_down = 1

            bench.hooks[bench.cycle + 6 - lead] = drop
        assert await bench.run_until(lambda: bench.checks[ident].done, 400), f"case {index}: read not ended"
        if lead is not None:
            assert await bench.run_until(lambda: bench.flush_done, 100), f"case {index}: flush not done"
        await bench.run(4)
        assert not bad_writes, f"case {index}: fragment writes (cycle, tag, dwords) {bad_writes}"
        assert not events_of(bench, ERR_UNEXP_CPL), f"case {index}: completion logged as unexpected"
    bench.cpl_down = 0
    bench.finish()


# Open requests and the hold of the requester's non-posted header credits

PKG_TEXT = PKG.read_text()
NP_OPEN_HOLD = int(re.search(r"NP_OPEN_HOLD\s*=\s*(\d+)", PKG_TEXT).group(1))


def open_count(dut):
    return int(dut.u_trk.u_inflight.open_q.value)


async def settle_open(bench, want, what, cycles=12):
    """Run a few cycles, then the count must be the test's own tally."""
    await bench.run(cycles)
    got = open_count(bench.dut)
    assert got == want, f"{what}: {got} requests counted open, expected {want}"
    hold = int(bench.dut.trk_oq_np_hold.value)
    assert hold == int(want >= NP_OPEN_HOLD), f"{what}: hold {hold} with {want} requests open"


def forget_held(held):
    """Pieces that the bridge ended itself are never answered, and their tags are free again."""
    for piece in held:
        piece["finished"] = True
    held.clear()


def answer_held(bench, held):
    for piece in held:
        for delay, tlp in bench.far_execute(piece):
            tlp["finishes"] = piece
            bench.schedule(delay, tlp)
    held.clear()


@np_test
async def test_open_count_every_end(dut):
    """The count of open requests takes every crossing request, through a window or a lookup
    entry, and gives it back once at its end: reads and native and emulated atomics answered by
    the far host, the same aborted by a far drop, reads that time out with a tag or arrive
    expired, and reads orphaned by a requester drop."""
    bench = AtomicBench(dut, seed=149, n_tag=N_TAG)
    await bench.reset()
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []

    def add_mix(base, lookup_too=True):
        added = 0
        for lut_hit in ((0, 1) if lookup_too else (0,)):
            for index in range(5):
                bench.add_read(base + 0x10_0000 * lut_hit + index * 4096, 1 + 40 * (index % 3),
                               win=0 if lut_hit else 1 + index % 3)
                bench.requests[-1]["lut_hit"] = lut_hit
                added += 1
            for index in range(4):
                native = index % 2 == 0
                bench.add_atomic(base + 0x10_0000 * lut_hit + 0x8_0000 + index * 4096,
                                 KIND_FETCHADD, (index + 1).to_bytes(8, "little"), native,
                                 win=0 if lut_hit else 2)
                bench.requests[-1]["lut_hit"] = lut_hit
                added += 1
        return added

    # Answered by the far host
    total = add_mix(0x5_0000_0000)
    await settle_open(bench, total, "held by the far host", 150)
    answer_held(bench, held)
    assert await bench.run_until(bench.all_done, 3000), "answered requests did not finish"
    await settle_open(bench, 0, "after the answers")

    # Aborted by a far drop
    total = add_mix(0x6_0000_0000)
    for check in list(bench.checks.values())[-total:]:
        check.expect_status = CPL_CA
        check.status_at = 0
        check.bridge_status = True
        check.abort_anywhere = True
    await settle_open(bench, total, "before the far drop", 150)
    bench.cpl_down = 1
    assert await bench.run_until(bench.all_done, 2000), "far drop did not end the requests"
    await settle_open(bench, 0, "after the far drop")
    forget_held(held)
    assert await bench.run_until(lambda: bench.flush_done, 200), "flush not done"
    bench.cpl_down = 0
    await bench.run(20)

    # Timeouts, with a tag and on arrival
    bench.timeout_us = 1
    for lut_hit in (0, 1):
        bench.add_read(0x7_0000_0000 + lut_hit * 4096, 8, win=3, expect_status=CPL_CA, status_at=0,
                       bridge_status=True)
        bench.requests[-1]["lut_hit"] = lut_hit
        bench.add_read(0x7_0001_0000 + lut_hit * 4096, 8, win=3, age=AGE_EXPIRED,
                       expect_status=CPL_CA, status_at=0, bridge_status=True, pieces=False)
        bench.requests[-1]["lut_hit"] = lut_hit
    await settle_open(bench, 2, "waiting for their timeout", 100)
    assert await bench.run_until(bench.all_done, 4 * US), "reads did not time out"
    await settle_open(bench, 0, "after the timeouts")
    bench.timeout_us = 50000
    forget_held(held)
    await bench.run(20)

    # Orphans of a requester drop, answered after it
    for lut_hit in (0, 1):
        for index in range(3):
            bench.add_read(0x8_0000_0000 + lut_hit * 0x10_0000 + index * 4096, 16, win=1,
                           expect_nothing=True)
            bench.requests[-1]["lut_hit"] = lut_hit
    await settle_open(bench, 6, "before the requester drop", 60)
    bench.req_down = 1
    await bench.run(10)
    bench.req_down = 0
    answer_held(bench, held)
    await settle_open(bench, 0, "after the orphans' answers", 300)
    bench.finish()


@np_test
async def test_open_hold_level(dut):
    """The hold rises when the NP_OPEN_HOLD-th open request enters the crossing queue and falls when the
    first of them ends. Every read holds a tag, so the build needs 512."""
    assert N_TAG >= NP_OPEN_HOLD, f"{N_TAG} tags cannot hold {NP_OPEN_HOLD} reads"
    bench = Bench(dut, seed=151, n_tag=N_TAG)
    await bench.reset()
    held = []
    bench.far_policy = lambda piece: held.append(piece) or []
    for index in range(NP_OPEN_HOLD - 1):
        bench.add_read(0x9_0000_0000 + index * 4096, 1, win=index % 2)
        bench.requests[-1]["lut_hit"] = index % 3 == 0
    await settle_open(bench, NP_OPEN_HOLD - 1, "one short of the hold", 2 * NP_OPEN_HOLD)
    bench.add_read(0x9_1000_0000, 1, win=1)
    await settle_open(bench, NP_OPEN_HOLD, "at the hold", 6)
    first = held.pop(0)
    for delay, tlp in model_answer(bench, first):
        bench.schedule(delay, tlp)
    assert await bench.run_until(lambda: not int(dut.trk_oq_np_hold.value), 100), "hold stayed up"
    await settle_open(bench, NP_OPEN_HOLD - 1, "after one end", 4)
    while held or not bench.all_done():
        for piece in held:
            for delay, tlp in model_answer(bench, piece):
                bench.schedule(delay, tlp)
        held.clear()
        await bench.run(50)
        assert bench.cycle < 200_000, "reads did not finish"
    await settle_open(bench, 0, "after every answer")
    bench.finish()


def model_answer(bench, piece):
    plan = model.completer_split(piece, 64, "whole", bench.rng)
    tlp = completion_tlp(piece, plan[0])
    tlp["finishes"] = piece
    return [(1, tlp)]
