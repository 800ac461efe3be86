"""Unit tests of the lock stage against the lock model."""

import os
import re
from pathlib import Path

import cocotb

from lock_env import Bench

N_LOCK = int(os.environ.get("LOCK_ENTRIES", "32"))
SELECTED = os.environ.get("LOCK_TESTS", "").split()
N_PARK = 32
PKG = Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "edy_pkg.sv"
AGE_EXPIRED = int(re.search(r"AGE_EXPIRED\s*=\s*AGE_W'\((\d+)\)", PKG.read_text()).group(1))

HOT = [0x8_0000_0000 + 0x40 * i for i in range(4)]


def lock_test(function):
    """Register a test when this build runs it; each build names its own list."""
    if not SELECTED or function.__name__ in SELECTED:
        return cocotb.test()(function)
    return function


async def new_bench(dut, seed):
    bench = Bench(dut, N_LOCK, AGE_EXPIRED, seed=seed)
    await bench.start()
    return bench


def cold_line(bench, index=None):
    index = bench.rng.getrandbits(40) if index is None else index
    return 0x1_0000_0000_0000 + 0x40 * index + bench.rng.randrange(0, 64, 8)


def held_atomic(bench, address):
    request = bench.atomic(address)
    bench.manual_hold.add(request.ident)
    return request


async def settle(bench, limit=4000):
    assert await bench.run_until(bench.all_done, limit), \
        f"{len(bench.model.inside)} requests still inside after {limit} cycles"
    bench.finish()


@lock_test
async def test_no_park_throughput(dut):
    """Requests to distinct lines flow one per cycle, atomics among them taking and giving back
    entries, and nothing parks."""
    bench = await new_bench(dut, seed=1)
    bench.hold = lambda request: 1
    count = 400
    for index in range(count):
        if bench.rng.random() < 0.25:
            bench.atomic(cold_line(bench, index))
        else:
            bench.read(cold_line(bench, index))
    await settle(bench)
    first = bench.accepted[0][0]
    last = bench.outputs[-1][0]
    assert last - first <= count + 8, f"{count} requests took {last - first} cycles"
    for name, cycles in (("input", [cycle for cycle, _ in bench.accepted]),
                         ("output", [cycle for cycle, _ in bench.outputs])):
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        assert max(gaps) == 1, f"a gap of {max(gaps)} cycles in the {name} stream"


@lock_test
async def test_random_mix(dut):
    """Atomics and reads on four hot lines and on unrelated lines, random hold times of the
    downstream, random backpressure on both sides and occasional age ticks."""
    bench = await new_bench(dut, seed=7)
    phases = [(1.0, 1.0, 0.0, 20), (0.7, 0.6, 0.0, 60), (0.9, 0.9, 0.002, 5), (0.5, 0.3, 0.0, 200),
              (1.0, 0.9, 0.0, 4 * N_LOCK)]
    for in_prob, out_prob, tick_prob, hold in phases:
        bench.in_valid_prob = in_prob
        bench.out_ready_prob = out_prob
        bench.tick_prob = tick_prob
        bench.hold = lambda request, hold=hold: bench.rng.randrange(0, hold + 1)
        for _ in range(500):
            hot = bench.rng.random() < 0.6
            address = bench.rng.choice(HOT) + bench.rng.randrange(0, 64, 8) if hot else cold_line(bench)
            if bench.rng.random() < 0.5:
                bench.atomic(address)
            else:
                bench.read(address)
        await settle(bench, 60000)
    assert await bench.run_until(lambda: not bench.releases, 1000)
    bench.finish()


@lock_test
async def test_random_down_and_expiry(dut):
    """Random traffic on hot lines with short down periods of the far side at random times and
    frequent age ticks, so requests expire in every place and parked requests drain in part."""
    bench = await new_bench(dut, seed=13)
    bench.in_valid_prob = 0.9
    bench.out_ready_prob = 0.8
    bench.tick_prob = 0.02
    bench.hold = lambda request: bench.rng.randrange(0, 3 * N_LOCK)

    def pulse(bench):
        if bench.far_down:
            bench.far_down = bench.rng.random() < 0.8
        else:
            bench.far_down = bench.rng.random() < 0.005

    bench.hooks.append(pulse)
    for _ in range(1500):
        hot = bench.rng.random() < 0.7
        address = bench.rng.choice(HOT) + bench.rng.randrange(0, 64, 8) if hot else cold_line(bench)
        age = bench.rng.choice((0, 0, 0, AGE_EXPIRED - 3, AGE_EXPIRED - 1))
        bench.atomic(address, age) if bench.rng.random() < 0.5 else bench.read(address, age)
    await settle(bench, 40000)
    expired = sum(r.out["req"]["age"] == AGE_EXPIRED for r in bench.model.done)
    doomed = sum(r.doomed for r in bench.model.done)
    dut._log.info(f"{expired} expired and {doomed} doomed of {len(bench.model.done)} requests")
    assert expired > 50 and doomed > 50, "too few expired or doomed requests to mean anything"
    bench.hooks.clear()
    bench.far_down = False
    assert await bench.run_until(lambda: not bench.releases, 1000)
    bench.finish()


@lock_test
async def test_unrelated_pass(dut):
    """Requests to other lines pass requests parked behind a held atomic."""
    bench = await new_bench(dut, seed=3)
    owner = held_atomic(bench, HOT[0])
    parked = [bench.atomic(HOT[0] + 8) if i % 2 else bench.read(HOT[0] + 16) for i in range(10)]
    others = [bench.read(cold_line(bench)) if i % 2 else bench.atomic(cold_line(bench)) for i in range(20)]
    assert await bench.run_until(lambda: all(bench.left(r) for r in others), 200), \
        "unrelated requests did not pass the parked ones"
    assert bench.left(owner)
    assert not any(bench.left(r) for r in parked), "a parked request left while its line was held"
    bench.release_now(owner.ident)
    await settle(bench)
    order = [r.ident for r in sorted(parked, key=lambda r: r.left_at)]
    assert order == [r.ident for r in parked], "parked requests left out of arrival order"


@lock_test
async def test_full_table_holds_head(dut):
    """With every entry held, an atomic to a free line holds the crossing head, while an atomic
    to a held line still parks."""
    bench = await new_bench(dut, seed=5)
    owners = [held_atomic(bench, cold_line(bench, i)) for i in range(N_LOCK)]
    assert await bench.run_until(lambda: all(bench.left(r) for r in owners), 4 * N_LOCK + 20)
    behind = bench.atomic(owners[0].fields["hdr"]["addr"])
    stuck = bench.atomic(cold_line(bench, 1000))
    after = [bench.read(cold_line(bench, 2000 + i)) for i in range(4)]
    await bench.run(100)
    assert not bench.left(behind) and not bench.left(stuck)
    assert not any(bench.left(r) for r in after), "a read passed an atomic held for want of an entry"
    assert bench.ready_log[-1] == 0, "ready stayed high behind the held head"
    bench.release_now(owners[5].ident)
    assert await bench.run_until(lambda: bench.left(stuck) and all(bench.left(r) for r in after), 50)
    assert not bench.left(behind)
    for owner in owners:
        if owner is not owners[5]:
            bench.release_now(owner.ident)
    await settle(bench)


@lock_test
async def test_p1_back_to_back_atomics(dut):
    """Two atomics to one free line in consecutive cycles: the second parks until the first
    releases, for both the last free entry and a table with room."""
    for free in (1, 3):
        bench = await new_bench(dut, seed=11 + free)
        fillers = [held_atomic(bench, cold_line(bench, i)) for i in range(N_LOCK - free)]
        assert await bench.run_until(lambda: all(bench.left(r) for r in fillers), 4 * N_LOCK + 20)
        first = held_atomic(bench, HOT[1])
        second = held_atomic(bench, HOT[1] + 32)
        third = bench.read(cold_line(bench, 5000))
        assert await bench.run_until(lambda: bench.left(third), 40), "the compare stage stalled"
        assert bench.left(first) and not bench.left(second)
        await bench.run(20)
        assert not bench.left(second)
        bench.release_now(first.ident)
        assert await bench.run_until(lambda: bench.left(second), 20)
        bench.release_now(second.ident)
        for filler in fillers:
            bench.release_now(filler.ident)
        await settle(bench)


@lock_test
async def test_p2_release_meets_new_atomic(dut):
    """A0 and A1 to a line, a read elsewhere, then A3 to the line, with A0's release placed at
    every cycle around A3's arrival at the stage: A3 never passes the parked A1. With a full
    table the line is free for a few cycles while A1 waits for an entry, and a read A3 must
    still park behind it."""
    for full in (False, True):
        for offset in range(0, 9):
            bench = await new_bench(dut, seed=20 + offset + 10 * full)
            bench.hold = lambda request: 3
            fillers = [held_atomic(bench, cold_line(bench, i)) for i in range(N_LOCK - 1)] if full else []
            a0 = held_atomic(bench, HOT[2])
            a1 = bench.atomic(HOT[2] + 8)
            bench.read(cold_line(bench, 77))
            await bench.run(12 + 2 * len(fillers))
            assert bench.left(a0) and not bench.left(a1)
            a3 = bench.read(HOT[2] + 16) if full else bench.atomic(HOT[2] + 16)
            await bench.run(offset)
            bench.release_now(a0.ident)
            await bench.run(30)
            for filler in fillers:
                bench.release_now(filler.ident)
            await settle(bench)
            assert a3.left_at > a1.left_at, f"A3 passed A1 with the release {offset} cycles after it"


@lock_test
async def test_p3_parked_leave_in_order(dut):
    """A0 holds a line, atomics A1 and A2 park behind it and more requests of the line follow.
    After A0's release A1 takes the line, A2 waits for A1's release, and the rest follow in
    arrival order."""
    bench = await new_bench(dut, seed=31)
    a0 = held_atomic(bench, HOT[3])
    a1 = held_atomic(bench, HOT[3] + 8)
    a2 = held_atomic(bench, HOT[3] + 16)
    rest = [bench.read(HOT[3]), bench.atomic(HOT[3] + 24), bench.read(HOT[3] + 40)]
    await bench.run(20)
    assert bench.left(a0) and not any(bench.left(r) for r in [a1, a2] + rest)
    bench.release_now(a0.ident)
    assert await bench.run_until(lambda: bench.left(a1), 20)
    await bench.run(20)
    assert not bench.left(a2), "A2 left while A1 held the line"
    bench.release_now(a1.ident)
    assert await bench.run_until(lambda: bench.left(a2), 20)
    await bench.run(10)
    assert not any(bench.left(r) for r in rest)
    bench.release_now(a2.ident)
    await settle(bench)
    order = [r.ident for r in sorted([a1, a2] + rest, key=lambda r: r.left_at)]
    assert order == [r.ident for r in [a1, a2] + rest]


@lock_test
async def test_park_beside_leave(dut):
    """Parked reads of one line are freed while requests of another held line park, so a park
    and the pick of a parked request fall in one cycle on the side queue's RAM. The pick then
    leaves a cycle late, and every request leaves as it entered and in order on its line."""
    bench = await new_bench(dut, seed=53)
    bench.hold = lambda request: bench.rng.randrange(1, 6)
    beside = []
    late = []

    def watch(bench):
        if int(dut.park_push.value) and int(dut.u_park.pick.value) and int(dut.u_park.pick_allowed.value):
            beside.append(bench.cycle)
        if int(dut.exit_valid.value) and not int(dut.exit_ready.value):
            late.append(bench.cycle)

    bench.hooks.append(watch)
    blocker = held_atomic(bench, HOT[1])
    assert await bench.run_until(lambda: bench.left(blocker), 20)
    freed = []
    for turn in range(8):
        line = 0x2_0000_0000 + 0x40 * turn
        holder = held_atomic(bench, line)
        parked = [bench.read(line + 8), bench.read(line + 16)]
        assert await bench.run_until(lambda: bench.left(holder), 40)
        await bench.run(6)
        assert not any(bench.left(r) for r in parked)
        for index in range(3):
            bench.read(HOT[1] + 8 * index)
        await bench.run(turn % 4)
        bench.release_now(holder.ident)
        await bench.run(12)
        freed.append(parked)
    for parked in freed:
        assert all(bench.left(r) for r in parked), "a freed read stayed parked"
    bench.release_now(blocker.ident)
    await settle(bench)
    assert beside, "no park fell in the cycle of a pick"
    assert late, "no exit waited for its read"


@lock_test
async def test_p4_full_side_queue_drains(dut):
    """A0 holds a line, the side queue fills with requests of that line and the next ones wait
    at the head. After A0's release everything drains."""
    bench = await new_bench(dut, seed=41)
    bench.hold = lambda request: bench.rng.randrange(0, 4)
    a0 = held_atomic(bench, HOT[0])
    line = [bench.atomic(HOT[0] + 8 * (i % 8)) if i % 3 == 0 else bench.read(HOT[0])
            for i in range(N_PARK + 6)]
    await bench.run(N_PARK + 40)
    assert not any(bench.left(r) for r in line)
    assert bench.ready_log[-1] == 0, "ready high with a full side queue and a full input buffer"
    bench.release_now(a0.ident)
    await settle(bench, 2000)
    order = [r.ident for r in sorted(line, key=lambda r: r.left_at)]
    assert order == [r.ident for r in line]


@lock_test
async def test_p4_exit_without_entry(dut):
    """A1 holds line 1 and A2 of line 1 parks. A1 releases while atomics to lines 0 and 2 arrive
    and the table has two free entries. No request is lost or granted twice, and once the
    entries come back everything drains."""
    for delay in range(0, 6):
        bench = await new_bench(dut, seed=50 + delay)
        fillers = [held_atomic(bench, cold_line(bench, i)) for i in range(N_LOCK - 2)]
        a1 = held_atomic(bench, HOT[1])
        a2 = held_atomic(bench, HOT[1] + 8)
        assert await bench.run_until(lambda: bench.left(a1), 4 * N_LOCK + 20)
        await bench.run(6)
        others = [held_atomic(bench, HOT[0]), held_atomic(bench, HOT[2])]
        reads = [bench.read(cold_line(bench, 900 + i)) for i in range(4)]
        await bench.run(delay)
        bench.release_now(a1.ident)
        await bench.run(40)
        winners = [r for r in [a2] + others if bench.left(r)]
        assert len(winners) == 2, f"{len(winners)} atomics got the two entries"
        for request in [a2] + others + fillers:
            bench.manual_hold.discard(request.ident)
        bench.hold = lambda request: 3
        for filler in fillers + winners:
            bench.release_now(filler.ident)
        await settle(bench)
        assert all(bench.left(r) for r in reads)


@lock_test
async def test_parked_atomic_first(dut):
    """Every entry held, A1 parked behind A0 on one line and atomics of other lines waiting at
    the head. When A0 releases, A1 takes the entry ahead of the atomics that arrived after it,
    for releases at several offsets from their arrival."""
    for offset in range(0, 5):
        bench = await new_bench(dut, seed=90 + offset)
        fillers = [held_atomic(bench, cold_line(bench, i)) for i in range(N_LOCK - 1)]
        a0 = held_atomic(bench, HOT[3])
        a1 = held_atomic(bench, HOT[3] + 8)
        assert await bench.run_until(lambda: bench.left(a0), 4 * N_LOCK + 20)
        await bench.run(8)
        later = [held_atomic(bench, cold_line(bench, 500 + i)) for i in range(3)]
        await bench.run(offset)
        bench.release_now(a0.ident)
        assert await bench.run_until(lambda: bench.left(a1) or any(bench.left(r) for r in later), 40)
        assert bench.left(a1), f"an atomic that arrived later took the entry (offset {offset})"
        await bench.run(10)
        assert not any(bench.left(r) for r in later)
        for request in fillers + [a1]:
            bench.release_now(request.ident)
        for request in later:
            bench.manual_hold.discard(request.ident)
        bench.hold = lambda request: 2
        await settle(bench)


@lock_test
async def test_expiry_while_parked(dut):
    """Requests parked behind a held atomic expire and leave at once without a lock, while the
    line stays held and the order of the others is kept."""
    bench = await new_bench(dut, seed=61)
    owner = held_atomic(bench, HOT[2])
    early = [bench.atomic(HOT[2] + 8, age=AGE_EXPIRED - 2), bench.read(HOT[2], age=AGE_EXPIRED - 2)]
    late = [bench.read(HOT[2] + 8), bench.atomic(HOT[2] + 16)]
    await bench.run(20)
    assert not any(bench.left(r) for r in early + late)
    for _ in range(2):
        bench.tick_next = True
        await bench.run(3)
    assert await bench.run_until(lambda: all(bench.left(r) for r in early), 6), \
        "expired requests did not leave at once"
    assert all(not r.out["locked"] for r in early)
    assert not any(bench.left(r) for r in late)
    bench.release_now(owner.ident)
    await settle(bench)
    assert late[0].left_at < late[1].left_at


@lock_test
async def test_far_down_full_side_queue(dut):
    """The far side goes down with a full side queue behind held atomics and traffic arriving.
    Parked requests leave without locks at one a cycle or better, new requests pass, and the
    flush completes well inside 400 cycles."""
    bench = await new_bench(dut, seed=71)
    owners = [held_atomic(bench, HOT[i]) for i in range(4)]
    for i in range(N_PARK + 4):
        line = HOT[i % 4] + 8 * (i % 3)
        bench.atomic(line) if i % 2 else bench.read(line)
    await bench.run(N_PARK + 40)
    inside = len(bench.model.inside)
    assert inside >= N_PARK, f"only {inside} requests inside"
    for i in range(20):
        bench.read(cold_line(bench, 7000 + i)) if i % 2 else bench.atomic(HOT[i % 4])
    bench.far_down = True
    down_at = bench.cycle
    assert await bench.run_until(lambda: not bench.model.inside and not bench.pending
                                 and bench.current is None, 400)
    assert await bench.run_until(lambda: bench.flush_log[-1] == 1, 10), "flush done did not rise"
    flushed = bench.cycle - down_at
    assert flushed <= 2 * (inside + 20) + 20, f"flush took {flushed} cycles"
    late = [r for r in bench.model.done if r.left_at > down_at + 1]
    assert late and not any(r.out["locked"] for r in late)
    bench.far_down = False
    await bench.run(4)
    for owner in owners:
        bench.release_now(owner.ident)
    await bench.run(4)
    for i in range(40):
        bench.atomic(HOT[i % 4]) if i % 3 else bench.read(HOT[i % 4])
    bench.hold = lambda request: 2
    await settle(bench)
    dut._log.info(f"flush of {inside} parked and queued requests took {flushed} cycles")


def passed_orphans(bench):
    """Live requests that left ahead of an orphan which entered the crossing queue before them."""
    done = bench.model.done
    return sum(1 for live in done if not live.orphan
               for old in done if old.orphan and old.entry_order < live.entry_order
               and old.left_at > live.left_at)


@lock_test
async def test_requester_down_orphans(dut):
    """The requester's link drops and returns within three cycles while requests of one line
    are parked behind a held atomic and more wait in the crossing queue. Requests of other lines
    sent after the link returns pass the parked ones, and exactly the requests that entered the
    queue before the drop leave marked as orphans."""
    bench = await new_bench(dut, seed=91)
    bench.queue_ahead = True
    owner = held_atomic(bench, HOT[0])
    parked = [bench.atomic(HOT[0] + 8) if i % 2 else bench.read(HOT[0] + 16) for i in range(8)]
    await bench.run(30)
    assert not any(bench.left(r) for r in parked)
    bench.in_valid_prob = 0.0
    queued = [bench.read(cold_line(bench, 100 + i)) if i % 2 else bench.atomic(HOT[1])
              for i in range(6)]
    await bench.run(5)
    assert len(bench.queue) == len(queued), "requests did not wait in the crossing queue"
    bench.req_down = True
    await bench.run(3)
    bench.req_down = False
    bench.in_valid_prob = 1.0
    fresh = [bench.read(cold_line(bench, 200 + i)) if i % 2 else bench.atomic(cold_line(bench, 300 + i))
             for i in range(10)]
    fresh_same = [bench.atomic(HOT[0]), bench.read(HOT[0] + 32)]
    assert await bench.run_until(lambda: all(bench.left(r) for r in fresh), 200), \
        "requests of the new link did not pass the parked ones"
    assert not any(bench.left(r) for r in parked + fresh_same)
    bench.release_now(owner.ident)
    await settle(bench)
    assert all(r.out["orphan"] for r in parked + queued), "an old request left live"
    assert not any(r.out["orphan"] for r in [owner] + fresh + fresh_same), "a new request left orphaned"
    assert passed_orphans(bench) >= len(fresh)


@lock_test
async def test_random_requester_down(dut):
    """Random traffic through a crossing queue that fills ahead of the stage, with short down
    periods of the requester's link at random times, down periods of the far side and expiry.
    The model checks the orphan flag of every request that leaves."""
    bench = await new_bench(dut, seed=97)
    bench.queue_ahead = True
    bench.enq_prob = 0.6
    bench.in_valid_prob = 0.8
    bench.out_ready_prob = 0.8
    bench.tick_prob = 0.005
    bench.hold = lambda request: bench.rng.randrange(0, 3 * N_LOCK)

    def pulse(bench):
        if bench.req_down:
            bench.req_down = bench.rng.random() < 0.5
        else:
            bench.req_down = bench.rng.random() < 0.004
        if bench.far_down:
            bench.far_down = bench.rng.random() < 0.7
        else:
            bench.far_down = bench.rng.random() < 0.001

    bench.hooks.append(pulse)
    for _ in range(40):
        for _ in range(50):
            hot = bench.rng.random() < 0.6
            address = bench.rng.choice(HOT) + bench.rng.randrange(0, 64, 8) if hot else cold_line(bench)
            bench.atomic(address) if bench.rng.random() < 0.5 else bench.read(address)
        await bench.run(bench.rng.randrange(40, 120))
    await settle(bench, 60000)
    orphans = sum(r.orphan for r in bench.model.done)
    passed = passed_orphans(bench)
    dut._log.info(f"{orphans} orphans of {len(bench.model.done)} requests, {passed} passes")
    assert orphans > 100 and len(bench.model.done) - orphans > 100, "too few orphans or live requests"
    assert passed > 20, "too few live requests passed an orphan"
    bench.hooks.clear()
    bench.req_down = False
    bench.far_down = False
    assert await bench.run_until(lambda: not bench.releases, 1000)
    bench.finish()


@lock_test
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic with parked requests and held entries, then a request in
    the first cycle after reset, which must wait for ready."""
    bench = await new_bench(dut, seed=81)
    bench.in_valid_prob = 0.8
    for i in range(200):
        address = bench.rng.choice(HOT) if i % 2 else cold_line(bench)
        bench.atomic(address) if i % 3 else bench.read(address)
    bench.hold = lambda request: bench.rng.randrange(0, 40)
    await bench.run(120)
    assert bench.model.inside, "nothing inside at the reset"
    bench.pending.clear()
    await bench.reset(3)
    first = bench.atomic(HOT[0])
    bench.in_valid_prob = 1.0
    await bench.step()
    assert bench.ready_log[-1] == 0, "ready high in the first cycle after reset"
    await bench.step()
    assert bench.ready_log[-1] == 1, "ready low in the second cycle after reset"
    assert bench.accepted[-1][1] is first
    second = bench.atomic(HOT[0])
    bench.hold = lambda request: 5
    await settle(bench)
    assert first.out["locked"] and second.left_at > first.left_at
