"""Checks of the atomics model against hand-worked cases and a slow bridge that keeps every rule."""

import random

import pytest

from .atomics import operate
from .ntb import BAR_WINDOWS, Dest, NtbModel, SideCfg
from .regs import Err, N_ERR_TYPE, Params, REG_ERR_MASK, REG_ERR_STATUS, REG_LUT_BASE
from .test_model import program_window
from .tlp import (CPL_CA, CPL_CRS, CPL_SC, CPL_UR, FMT_3DW_DATA, FMT_3DW_NODATA, TYPE_CPL, TYPE_MEM, Kind, Tlp,
                  atomic, completion, mem_read, mem_write)

HOST_A = 0x0010
HOST_B = 0x0020
BRIDGE_A = 0x0100
BRIDGE_B = 0x0200
WINDOW = 0x4000_0000
FABRIC_WINDOW = 0x5000_0000
TARGET = 0x1000_0000


def make_model(native=False, n_lock=32):
    model = NtbModel(Params(n_lock=n_lock), SideCfg(bdf=BRIDGE_A), SideCfg(bdf=BRIDGE_B, atomic_en=native))
    program_window(model, 0, 0, WINDOW, TARGET, 20)
    program_window(model, 0, 1, FABRIC_WINDOW, TARGET, 20)
    model.write_reg(0, 0x0110 + 32, 20 << 8 | 3)
    model.atomics.preset(1, TARGET, bytes(range(256)))
    # Errors raise no MSI-X request here, because these checks give the model none
    for side in (0, 1):
        model.write_reg(side, REG_ERR_MASK, (1 << N_ERR_TYPE) - 1)
    return model


def value(number, size=8):
    return number.to_bytes(size, "little")


def old_at(offset, size=8):
    return bytes(range(offset, offset + size))


def fetchadd(offset, operand, tag, size=8, window=WINDOW):
    return atomic(Kind.FETCHADD, window + offset, value(operand, size), HOST_A, tag)


def far_read(offset, tag, size=8):
    return Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_MEM, length=size // 4, req_id=BRIDGE_B, tag=tag, first_be=0xF,
               last_be=0xF if size > 4 else 0, addr=TARGET + offset)


def far_native(request, tag):
    return request.copy(req_id=BRIDGE_B, tag=tag, addr=TARGET + (request.addr & 0xFFFFF))


def atomic_cpl(request, old, status=CPL_SC, ep=0):
    if status != CPL_SC:
        return Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_CPL, tc=request.tc, attr=request.attr, req_id=request.req_id,
                   tag=request.tag, cpl_id=BRIDGE_A, status=status, byte_count=4)
    return Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, tc=request.tc, attr=request.attr, ep=ep, length=len(old) // 4,
               req_id=request.req_id, tag=request.tag, cpl_id=BRIDGE_A, byte_count=len(old),
               addr=request.addr & 0x7F, data=old)


def run_emulated(model, request, read_tag, cycle, data=None, operand=None):
    """Read, its data and the write of one emulated FetchAdd; returns the old value."""
    offset = request.addr & 0xFFFFF
    size = len(request.data)
    read = far_read(offset, read_tag, size)
    model.tx(1, read, cycle=cycle)
    old = data if data is not None else old_at(offset, size)
    model.rx(1, completion(read, HOST_B, data=old), cycle=cycle + 10)
    new, _ = operate(Kind.FETCHADD, old, bytes(request.data))
    model.tx(1, mem_write(TARGET + offset, new, BRIDGE_B), cycle=cycle + 20)
    return old


def test_operations():
    assert operate(Kind.FETCHADD, value(0xFFFF_FFFF, 4), value(2, 4)) == (value(1, 4), True)
    assert operate(Kind.SWAP, value(5), value(9)) == (value(9), True)
    assert operate(Kind.CAS, value(5), value(5) + value(7)) == (value(7), True)
    assert operate(Kind.CAS, value(5), value(6) + value(7)) == (value(5), False)
    wide = bytes(range(16))
    assert operate(Kind.CAS, wide, wide + bytes(16)) == (bytes(16), True)


def test_cas128_in_last_16_bytes_crosses():
    model = make_model()
    inside = model.classify(0, atomic(Kind.CAS, WINDOW + (1 << 20) - 16, bytes(32), HOST_A), BAR_WINDOWS)
    outside = model.classify(0, atomic(Kind.CAS, WINDOW + (1 << 20), bytes(32), HOST_A), BAR_WINDOWS)
    assert inside.dest == Dest.CROSS and inside.out_addr == TARGET + (1 << 20) - 16
    assert outside.dest == Dest.REJECT and outside.status == CPL_UR and outside.error == Err.UNSUPPORTED


def test_emulated_fetchadd():
    model = make_model()
    request = fetchadd(0x40, 3, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    old = run_emulated(model, request, 7, 10)
    model.tx(0, atomic_cpl(request, old), cycle=40)
    assert model.finish(50) == []
    expected, _ = operate(Kind.FETCHADD, old_at(0x40), value(3))
    assert model.atomics.memory_errors(1, TARGET + 0x40, expected) == []
    assert model.atomics.memory_errors(1, TARGET + 0x40, old_at(0x40))


def test_old_value_before_the_write_is_caught():
    model = make_model()
    request = fetchadd(0x40, 3, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=25)
    assert any("before the write left" in text for text in model.errors)


def test_failed_cas_sends_no_write():
    model = make_model()
    request = atomic(Kind.CAS, WINDOW + 0x80, value(1) + value(2), HOST_A, 4)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x80, 9)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x80)), cycle=20)
    model.tx(0, atomic_cpl(request, old_at(0x80)), cycle=25)
    assert model.finish(30) == []
    model.tx(1, mem_write(TARGET + 0x80, value(2), BRIDGE_B), cycle=40)
    assert any("posted write with none expected" in text for text in model.errors)


def test_native_fetchadd_and_far_memory():
    model = make_model(native=True)
    request = fetchadd(0xC0, 5, 2)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.tx(1, far_native(request, 11), cycle=10)
    model.rx(1, completion(far_native(request, 11), HOST_B, data=old_at(0xC0), byte_count=8), cycle=30)
    model.tx(0, atomic_cpl(request, old_at(0xC0)), cycle=40)
    assert model.finish(50) == []
    expected, _ = operate(Kind.FETCHADD, old_at(0xC0), value(5))
    assert model.atomics.memory_errors(1, TARGET + 0xC0, expected) == []


def test_native_wrong_old_value_is_caught():
    model = make_model(native=True)
    request = fetchadd(0xC0, 5, 2)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.tx(1, far_native(request, 11), cycle=10)
    model.rx(1, completion(far_native(request, 11), HOST_B, data=value(0), byte_count=8), cycle=30)
    assert any("far memory held" in text for text in model.errors)


def test_fabric_only_window_is_emulated_with_requester_enable():
    model = make_model(native=True)
    request = fetchadd(0x40, 1, 3, window=FABRIC_WINDOW)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    old = run_emulated(model, request, 5, 10)
    model.tx(0, atomic_cpl(request, old), cycle=40)
    assert model.finish(50) == []


def test_lookup_entry_fabric_only_bit():
    model = make_model(native=True)
    segment = (1 << 35) // 128
    model.write_reg(0, REG_LUT_BASE + 8 * 2, TARGET | 3)
    address = (1 << 35) + 2 * segment + 0x40
    request = atomic(Kind.SWAP, address, value(9), HOST_A, 6)
    verdict = model.rx(0, request, BAR_WINDOWS, cycle=1)
    assert verdict.dest == Dest.CROSS and verdict.out_addr == TARGET + 0x40
    model.tx(1, far_read(0x40, 8), cycle=10)
    assert model.errors == []


def test_dr2_second_read_before_first_write_is_caught():
    model = make_model()
    first = fetchadd(0x40, 1, 1)
    second = fetchadd(0x48, 1, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, second, BAR_WINDOWS, cycle=2)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    model.tx(1, far_read(0x48, 8), cycle=22)
    assert any("is not finished" in text for text in model.errors)


def test_dr2_in_order_passes():
    model = make_model()
    first = fetchadd(0x40, 1, 1)
    second = fetchadd(0x40, 1, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, second, BAR_WINDOWS, cycle=2)
    old = run_emulated(model, first, 7, 10)
    new, _ = operate(Kind.FETCHADD, old, value(1))
    run_emulated(model, second, 8, 40, data=new)
    model.tx(0, atomic_cpl(first, old), cycle=70)
    model.tx(0, atomic_cpl(second, new), cycle=71)
    assert model.finish(80) == []


def test_dr3_emulated_beside_native_is_caught():
    model = make_model(native=True)
    native = fetchadd(0x40, 1, 1)
    emulated = fetchadd(0x40, 1, 2, window=FABRIC_WINDOW)
    model.rx(0, native, BAR_WINDOWS, cycle=1)
    model.rx(0, emulated, BAR_WINDOWS, cycle=2)
    model.tx(1, far_native(native, 3), cycle=10)
    model.tx(1, far_read(0x40, 4), cycle=12)
    assert any("is not finished" in text for text in model.errors)


def test_lock_table_size_is_checked():
    model = make_model(native=True, n_lock=2)
    requests = [fetchadd(0x40 * index, 1, index) for index in range(3)]
    for cycle, request in enumerate(requests, 1):
        model.rx(0, request, BAR_WINDOWS, cycle=cycle)
    for tag, request in enumerate(requests):
        model.tx(1, far_native(request, 20 + tag), cycle=10 + tag)
    assert any("hold lock entries" in text for text in model.errors)


def test_read_after_atomic_waits_and_sees_result():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    read = mem_read(WINDOW + 0x40, 64, HOST_A, tag=2)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.rx(0, read, BAR_WINDOWS, cycle=2)
    issued = Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_MEM, length=16, req_id=BRIDGE_B, tag=9, first_be=0xF, last_be=0xF,
                 addr=TARGET + 0x40)
    model.tx(1, issued, cycle=5)
    assert any("sent before the earlier" in text for text in model.errors)


def test_read_returning_the_old_value_is_caught():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    read = mem_read(WINDOW + 0x40, 64, HOST_A, tag=2)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.rx(0, read, BAR_WINDOWS, cycle=2)
    run_emulated(model, request, 7, 10)
    issued = Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_MEM, length=16, req_id=BRIDGE_B, tag=9, first_be=0xF, last_be=0xF,
                 addr=TARGET + 0x40)
    model.tx(1, issued, cycle=40)
    assert model.errors == []
    model.rx(1, completion(issued, HOST_B, data=bytes(range(0x40, 0x80))), cycle=50)
    assert any("older than the result" in text for text in model.errors)


@pytest.mark.parametrize("status, seen", [(CPL_UR, CPL_UR), (CPL_CA, CPL_CA), (CPL_CRS, CPL_UR)])
def test_emulated_read_status(status, seen):
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, status=status), cycle=20)
    model.tx(0, atomic_cpl(request, None, status=seen), cycle=25)
    assert model.finish(30) == []
    assert model.read_reg(1, REG_ERR_STATUS) == 1 << Err.CPL_STATUS


def test_poisoned_read_data_returns_ep_without_write():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40), ep=1), cycle=20)
    model.tx(0, atomic_cpl(request, old_at(0x40), ep=1), cycle=25)
    assert model.finish(30) == []
    assert model.read_reg(1, REG_ERR_STATUS) == 1 << Err.POISONED


@pytest.mark.parametrize("data_cycle", [20, 530])
@pytest.mark.parametrize("written", [False, True])
def test_timeout_after_read_data_may_write(data_cycle, written):
    """The write of a timed-out atomic is sent only if the far egress numbered it before the
    timeout, which the ports do not show, so both outcomes pass."""
    model = make_model()
    model.write_reg(0, 0x0010, 1)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=data_cycle)
    model.tx(0, atomic_cpl(request, None, status=CPL_CA), cycle=560)
    if written:
        new, _ = operate(Kind.FETCHADD, old_at(0x40), value(1))
        model.tx(1, mem_write(TARGET + 0x40, new, BRIDGE_B), cycle=565)
    assert model.finish(590) == []
    assert model.errors == []
    assert model.read_reg(1, REG_ERR_STATUS) == 1 << Err.CPL_TIMEOUT


def test_early_abort_is_caught():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.tx(0, atomic_cpl(request, None, status=CPL_CA), cycle=100)
    assert any("no cause" in text for text in model.errors)


@pytest.mark.parametrize("status", [CPL_SC, CPL_CA])
def test_m6_far_link_down_before_write(status):
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    model.link_down(1, cycle=30)
    model.tx(0, atomic_cpl(request, old_at(0x40) if status == CPL_SC else None, status=status), cycle=40)
    assert model.finish(50) == []


def test_far_link_down_value_and_abort_is_caught():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    model.link_down(1, cycle=30)
    model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=40)
    model.tx(0, atomic_cpl(request, None, status=CPL_CA), cycle=45)
    assert model.errors


def test_far_link_down_before_read_data_aborts():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.tx(1, far_read(0x40, 7), cycle=10)
    model.link_down(1, cycle=30)
    model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=40)
    assert any("expected status" in text for text in model.errors)


def test_far_link_down_aborts_parked_and_outstanding():
    model = make_model(native=True)
    first = fetchadd(0x40, 1, 1)
    second = fetchadd(0x40, 1, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, second, BAR_WINDOWS, cycle=2)
    model.tx(1, far_native(first, 3), cycle=10)
    model.link_down(1, cycle=20)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=100)
    model.tx(0, atomic_cpl(second, None, status=CPL_CA), cycle=430)
    assert any("after its deadline" in text for text in model.errors)
    assert len(model.errors) == 1



@pytest.mark.parametrize("window", [WINDOW, FABRIC_WINDOW])
def test_parked_atomic_sent_after_far_link_return_is_caught(window):
    """A parked atomic that the far link's drop ended with Completer Abort never reaches the far
    host, not even once the link is back."""
    model = make_model(native=True)
    first = fetchadd(0x40, 1, 1)
    parked = fetchadd(0x48, 2, 2, size=4, window=window)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, parked, BAR_WINDOWS, cycle=2)
    model.tx(1, far_native(first, 3), cycle=10)
    model.link_down(1, cycle=20)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=30)
    model.tx(0, atomic_cpl(parked, None, status=CPL_CA), cycle=31)
    model.link_up(1, cycle=36)
    if window == WINDOW:
        model.tx(1, far_native(parked, 4), cycle=500)
    else:
        model.tx(1, far_read(0x48, 4, size=4), cycle=500)
    assert any("ended by the drop of link B" in text for text in model.errors), model.errors


def test_parked_atomic_answered_after_far_link_return_is_caught():
    model = make_model(native=True)
    first = fetchadd(0x40, 1, 1)
    parked = fetchadd(0x48, 2, 2, size=4)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, parked, BAR_WINDOWS, cycle=2)
    model.tx(1, far_native(first, 3), cycle=10)
    model.link_down(1, cycle=20)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=30)
    model.link_up(1, cycle=36)
    issued = far_native(parked, 4)
    model.tx(1, issued, cycle=500)
    model.rx(1, completion(issued, HOST_B, data=old_at(0x48, 4), byte_count=4), cycle=510)
    model.tx(0, atomic_cpl(parked, old_at(0x48, 4)), cycle=520)
    assert any("expected status" in text for text in model.errors), model.errors

def test_requester_link_down_orphans():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.link_down(0, cycle=15)
    model.link_up(0, cycle=40)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=50)
    new, _ = operate(Kind.FETCHADD, old_at(0x40), value(1))
    model.tx(1, mem_write(TARGET + 0x40, new, BRIDGE_B), cycle=60)
    assert model.finish(70) == []
    model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=80)
    assert any("orphaned" in text for text in model.errors)


@pytest.mark.parametrize("received", [5, 15, 200])
def test_atomic_write_free_against_later_host_writes(received):
    """Host writes received after the atomic may leave on either side of its write."""
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    flag = mem_write(WINDOW + 0x800, value(1, 4), HOST_A)
    model.rx(0, flag, BAR_WINDOWS, cycle=received)
    model.tx(1, mem_write(TARGET + 0x800, value(1, 4), BRIDGE_B), cycle=received + 10)
    new, _ = operate(Kind.FETCHADD, old_at(0x40), value(1))
    model.tx(1, mem_write(TARGET + 0x40, new, BRIDGE_B), cycle=received + 20)
    model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=received + 30)
    assert model.finish(received + 40) == []


def test_atomic_write_passing_an_earlier_host_write_is_caught():
    model = make_model()
    model.rx(0, mem_write(WINDOW + 0x800, value(1, 4), HOST_A), BAR_WINDOWS, cycle=0)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    new, _ = operate(Kind.FETCHADD, old_at(0x40), value(1))
    model.tx(1, mem_write(TARGET + 0x40, new, BRIDGE_B), cycle=30)
    assert any("write of" in text and "received before the atomic" in text for text in model.errors)


def test_read_is_ordered_by_its_first_line_only():
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    read = mem_read(WINDOW + 0x00, 128, HOST_A, tag=2)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.rx(0, read, BAR_WINDOWS, cycle=2)
    issued = Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_MEM, length=32, req_id=BRIDGE_B, tag=9, first_be=0xF, last_be=0xF,
                 addr=TARGET)
    model.tx(1, issued, cycle=5)
    assert model.errors == []


def test_timed_out_native_keeps_its_line():
    model = make_model(native=True)
    model.write_reg(0, 0x0010, 1)
    native = fetchadd(0x40, 1, 1)
    emulated = fetchadd(0x40, 1, 2, window=FABRIC_WINDOW)
    model.rx(0, native, BAR_WINDOWS, cycle=1)
    model.tx(1, far_native(native, 3), cycle=10)
    model.rx(0, emulated, BAR_WINDOWS, cycle=300)
    model.tx(0, atomic_cpl(native, None, status=CPL_CA), cycle=560)
    model.tx(1, far_read(0x40, 4), cycle=600)
    assert any("is not finished" in text for text in model.errors)


def test_late_native_completion_frees_the_line():
    model = make_model(native=True)
    model.write_reg(0, 0x0010, 1)
    native = fetchadd(0x40, 1, 1)
    emulated = fetchadd(0x40, 2, 2, window=FABRIC_WINDOW)
    model.rx(0, native, BAR_WINDOWS, cycle=1)
    model.tx(1, far_native(native, 3), cycle=10)
    model.rx(0, emulated, BAR_WINDOWS, cycle=300)
    model.tx(0, atomic_cpl(native, None, status=CPL_CA), cycle=560)
    model.rx(1, completion(far_native(native, 3), HOST_B, data=old_at(0x40), byte_count=8), cycle=600)
    after, _ = operate(Kind.FETCHADD, old_at(0x40), value(1))
    read = far_read(0x40, 4)
    model.tx(1, read, cycle=610)
    model.rx(1, completion(read, HOST_B, data=after), cycle=620)
    new, _ = operate(Kind.FETCHADD, after, value(2))
    model.tx(1, mem_write(TARGET + 0x40, new, BRIDGE_B), cycle=630)
    model.tx(0, atomic_cpl(emulated, after), cycle=640)
    assert model.finish(650) == []
    assert model.atomics.memory_errors(1, TARGET + 0x40, new) == []


def test_refused_native_leaves_memory():
    model = make_model(native=True)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.tx(1, far_native(request, 3), cycle=10)
    model.rx(1, completion(far_native(request, 3), HOST_B, status=CPL_UR), cycle=20)
    model.tx(0, atomic_cpl(request, None, status=CPL_UR), cycle=30)
    assert model.finish(40) == []
    assert model.atomics.memory_errors(1, TARGET + 0x40, old_at(0x40)) == []


def test_inflight_count_includes_atomics():
    model = make_model(native=True)
    model.rx(0, fetchadd(0x40, 1, 1), BAR_WINDOWS, cycle=1)
    model.rx(0, fetchadd(0x80, 1, 2, window=FABRIC_WINDOW), BAR_WINDOWS, cycle=2)
    assert model.inflight(0, 0) == 1 and model.inflight(0, 1) == 1


class LegalBridge:
    """A slow bridge that keeps every rule, with a far host that answers late, to feed the model."""

    def __init__(self, model, rng, memory):
        self.model = model
        self.rng = rng
        self.memory = memory
        self.cycle = 0
        self.events = []
        self.tags = list(range(8, 40))
        self.busy = {}
        self.waiting = []
        self.serial = 0

    def at(self, delay, action):
        self.serial += 1
        self.events.append((self.cycle + delay, self.serial, action))

    def step(self, cycles=1):
        for _ in range(cycles):
            self.cycle += 1
            self.try_issue()
            due = sorted((event for event in self.events if event[0] <= self.cycle), key=lambda e: e[:2])
            self.events = [event for event in self.events if event[0] > self.cycle]
            for _, _, action in due:
                action()

    def run_until_idle(self, limit=100000):
        while self.events or self.waiting:
            assert self.cycle < limit
            self.step()

    def accept(self, tlp):
        verdict = self.model.rx(0, tlp, BAR_WINDOWS, cycle=self.cycle)
        if tlp.kind == Kind.MWR:
            offset = tlp.addr - WINDOW
            self.memory[offset:offset + len(tlp.data)] = tlp.data
            self.model.tx(1, tlp.copy(req_id=BRIDGE_B, addr=TARGET + offset), cycle=self.cycle)
        else:
            self.waiting.append((tlp, verdict))

    def try_issue(self):
        for entry in list(self.waiting):
            tlp, verdict = entry
            line = verdict.out_addr & ~63
            earlier = [other for other in self.waiting[:self.waiting.index(entry)]
                       if other[1].out_addr & ~63 == line]
            if earlier or self.busy.get(line) or not self.tags:
                continue
            self.waiting.remove(entry)
            tag = self.tags.pop(0)
            if tlp.kind == Kind.MRD:
                self.read(tlp, verdict, tag)
            else:
                self.busy[line] = True
                fabric = verdict.window == 1
                if fabric:
                    self.emulated(tlp, verdict, tag, line)
                else:
                    self.native(tlp, verdict, tag, line)

    def read(self, tlp, verdict, tag):
        issued = Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_MEM, length=tlp.length, req_id=BRIDGE_B, tag=tag,
                     first_be=tlp.first_be, last_be=tlp.last_be, addr=verdict.out_addr)
        self.model.tx(1, issued, cycle=self.cycle)

        def answer():
            offset = verdict.out_addr - TARGET
            data = bytes(self.memory[offset:offset + 4 * tlp.len_dw])
            self.model.rx(1, completion(issued, HOST_B, data=data), cycle=self.cycle)
            self.tags.append(tag)
            self.at(2, lambda: self.model.tx(0, completion(tlp, BRIDGE_A, data=data), cycle=self.cycle))

        self.at(self.rng.randrange(2, 30), answer)

    def native(self, tlp, verdict, tag, line):
        issued = tlp.copy(req_id=BRIDGE_B, tag=tag, addr=verdict.out_addr)
        self.model.tx(1, issued, cycle=self.cycle)
        offset = verdict.out_addr - TARGET
        size = len(tlp.data) // 2 if tlp.kind == Kind.CAS else len(tlp.data)
        old = bytes(self.memory[offset:offset + size])
        self.memory[offset:offset + size] = operate(tlp.kind, old, bytes(tlp.data))[0]

        def answer():
            self.model.rx(1, completion(issued, HOST_B, data=old, byte_count=size), cycle=self.cycle)
            self.tags.append(tag)
            self.busy[line] = False
            self.at(3, lambda: self.model.tx(0, atomic_cpl(tlp, old), cycle=self.cycle))

        self.at(self.rng.randrange(2, 30), answer)

    def emulated(self, tlp, verdict, tag, line):
        offset = verdict.out_addr - TARGET
        size = len(tlp.data) // 2 if tlp.kind == Kind.CAS else len(tlp.data)
        read = far_read(offset, tag, size)
        self.model.tx(1, read, cycle=self.cycle)

        def answer():
            old = bytes(self.memory[offset:offset + size])
            self.model.rx(1, completion(read, HOST_B, data=old), cycle=self.cycle)
            self.tags.append(tag)
            new, written = operate(tlp.kind, old, bytes(tlp.data))

            def write():
                if written:
                    self.memory[offset:offset + size] = new
                    self.model.tx(1, mem_write(TARGET + offset, new, BRIDGE_B), cycle=self.cycle)
                self.busy[line] = False
                self.at(2, lambda: self.model.tx(0, atomic_cpl(tlp, old), cycle=self.cycle))

            self.at(self.rng.randrange(1, 4), write)

        self.at(self.rng.randrange(2, 30), answer)


class CarelessBridge(LegalBridge):
    """Ignores the line locks."""

    def try_issue(self):
        self.busy.clear()
        self.waiting.sort(key=lambda entry: -entry[1].out_addr)
        super().try_issue()


def random_trace(seed, bridge_class):
    rng = random.Random(seed)
    model = make_model(native=True)
    memory = bytearray(range(256)) + bytearray(0x1000 - 256)
    model.atomics.preset(1, TARGET + 256, bytes(0x1000 - 256))
    bridge = bridge_class(model, rng, memory)
    kinds = [(Kind.FETCHADD, 4), (Kind.FETCHADD, 8), (Kind.SWAP, 4), (Kind.SWAP, 8), (Kind.CAS, 4), (Kind.CAS, 8),
             (Kind.CAS, 16)]
    for index in range(120):
        bridge.step(rng.randrange(0, 3))
        roll = rng.random()
        offset_line = 64 * rng.randrange(3)
        tag = index % 200
        if roll < 0.6:
            kind, size = rng.choice(kinds)
            offset = offset_line + size * rng.randrange(64 // size)
            window = rng.choice((WINDOW, FABRIC_WINDOW))
            payload = bytes(rng.getrandbits(8) for _ in range(size))
            if kind == Kind.CAS:
                payload = (bytes(memory[offset:offset + size]) if rng.random() < 0.5 else payload) + payload
            bridge.accept(atomic(kind, window + offset, payload, HOST_A, tag))
        elif roll < 0.8:
            bridge.accept(mem_read(WINDOW + offset_line, 64, HOST_A, tag=tag))
        else:
            data = bytes(rng.getrandbits(8) for _ in range(8))
            bridge.accept(mem_write(WINDOW + 0x800 + 8 * rng.randrange(8), data, HOST_A))
        if rng.random() < 0.1:
            bridge.run_until_idle()
    bridge.run_until_idle()
    return model.finish(bridge.cycle + 10), model.atomics.memory_errors(1, TARGET, bytes(memory))


@pytest.mark.parametrize("seed", range(6))
def test_legal_random_traces_pass(seed):
    assert random_trace(seed, LegalBridge) == ([], [])


@pytest.mark.parametrize("seed", range(3))
def test_careless_random_traces_fail(seed):
    problems, _ = random_trace(seed, CarelessBridge)
    assert any("not finished" in text for text in problems)


def test_parked_atomic_sent_after_its_timeout():
    model = make_model(native=True)
    model.write_reg(0, 0x0010, 1)
    first = fetchadd(0x40, 1, 1)
    parked = fetchadd(0x40, 2, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, parked, BAR_WINDOWS, cycle=2)
    model.tx(1, far_native(first, 3), cycle=10)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=560)
    model.tx(0, atomic_cpl(parked, None, status=CPL_CA), cycle=561)
    model.tick(1000)
    model.rx(1, completion(far_native(first, 3), HOST_B, data=old_at(0x40), byte_count=8), cycle=1100)
    model.tx(1, far_native(parked, 4), cycle=1110)
    model.rx(1, completion(far_native(parked, 4), HOST_B, data=operate(Kind.FETCHADD, old_at(0x40), value(1))[0],
                           byte_count=8), cycle=1120)
    assert model.finish(1200) == []


def test_emulated_atomic_sent_after_its_timeout_holds_no_lock_entry():
    """A parked emulated atomic that times out has ended without a write, so its read, sent once
    its line is free, takes no lock entry from the atomics that follow."""
    model = make_model(n_lock=2)
    model.write_reg(0, 0x0010, 1)
    first = fetchadd(0x40, 1, 1, window=FABRIC_WINDOW)
    parked = fetchadd(0x48, 2, 2, window=FABRIC_WINDOW)
    model.rx(0, first, BAR_WINDOWS, cycle=1)
    model.rx(0, parked, BAR_WINDOWS, cycle=2)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=10)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=560)
    model.tx(0, atomic_cpl(parked, None, status=CPL_CA), cycle=561)
    model.tx(1, far_read(0x48, 8), cycle=600)
    later = [fetchadd(0x80 + 0x40 * index, 1, 4 + index, window=FABRIC_WINDOW) for index in range(2)]
    for index, request in enumerate(later):
        model.rx(0, request, BAR_WINDOWS, cycle=610 + index)
    for index in range(2):
        model.tx(1, far_read(0x80 + 0x40 * index, 9 + index), cycle=620 + index)
    assert not [text for text in model.errors if "hold lock entries" in text]


def test_forgotten_bytes_are_never_learned():
    model = make_model(native=True)
    model.atomics.forget(1, TARGET + 0xC0, 8)
    request = fetchadd(0xC0, 5, 2)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    model.tx(1, far_native(request, 11), cycle=10)
    model.rx(1, completion(far_native(request, 11), HOST_B, data=value(77), byte_count=8), cycle=30)
    model.tx(0, atomic_cpl(request, value(77)), cycle=40)
    again = fetchadd(0xC0, 5, 3)
    model.rx(0, again, BAR_WINDOWS, cycle=50)
    model.tx(1, far_native(again, 12), cycle=60)
    model.rx(1, completion(far_native(again, 12), HOST_B, data=value(1000), byte_count=8), cycle=70)
    model.tx(0, atomic_cpl(again, value(1000)), cycle=80)
    assert model.finish(90) == []


@pytest.mark.parametrize("status", [CPL_SC, CPL_CA])
def test_far_link_down_after_native_completion(status):
    model = make_model(native=True)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    issued = far_native(request, 3)
    model.tx(1, issued, cycle=10)
    model.rx(1, atomic_cpl(issued, old_at(0x40)).copy(req_id=BRIDGE_B, cpl_id=HOST_B), cycle=20)
    model.link_down(1, cycle=25)
    model.tx(0, atomic_cpl(request, old_at(0x40) if status == CPL_SC else None, status=status), cycle=40)
    assert model.errors == []


@pytest.mark.parametrize("status", [CPL_SC, CPL_CA])
def test_completion_under_way_waits_on_the_requester(status):
    """An old value that reached the bridge before the far link dropped may leave as data long after
    the containment bound, behind other completions, but an abort of it may not."""
    model = make_model(native=True)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    issued = far_native(request, 3)
    model.tx(1, issued, cycle=10)
    model.rx(1, atomic_cpl(issued, old_at(0x40)).copy(req_id=BRIDGE_B, cpl_id=HOST_B), cycle=20)
    model.link_down(1, cycle=25)
    for cycle in range(32, 640, 16):
        model.tick(cycle)
    model.tx(0, atomic_cpl(request, old_at(0x40) if status == CPL_SC else None, status=status), cycle=640)
    if status == CPL_SC:
        assert model.errors == []
    else:
        assert any("after its deadline" in text for text in model.errors)


def test_far_status_after_far_drop_may_leave_as_abort():
    """A far host's UR for a native atomic, followed by the far link's drop before the UR has left,
    may end as the link-down Completer Abort ahead of an earlier posted write."""
    model = make_model(native=True)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    issued = far_native(request, 3)
    model.tx(1, issued, cycle=10)
    program_window(model, 1, 0, WINDOW, 0x9_0000_0000, 30)
    model.rx(1, mem_write(WINDOW, bytes(16), HOST_B), BAR_WINDOWS, cycle=15)
    model.rx(1, atomic_cpl(issued, None, status=CPL_UR).copy(req_id=BRIDGE_B, cpl_id=HOST_B), cycle=20)
    model.link_down(1, cycle=25)
    model.tx(0, atomic_cpl(request, None, status=CPL_CA), cycle=40)
    assert model.errors == []


@pytest.mark.parametrize("status", [CPL_SC, CPL_CA])
def test_far_link_down_after_engine_write(status):
    model = make_model()
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=1)
    old = run_emulated(model, request, 7, 10)
    model.link_down(1, cycle=35)
    model.tx(0, atomic_cpl(request, old if status == CPL_SC else None, status=status), cycle=40)
    assert model.errors == []


@pytest.mark.parametrize("status", [CPL_SC, CPL_CA])
def test_atomic_beside_far_link_return(status):
    """An atomic received while the far side may still be in its down state is executed or
    refused as peer down."""
    model = make_model(native=True)
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=100)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=102)
    if status == CPL_SC:
        issued = far_native(request, 3)
        model.tx(1, issued, cycle=110)
        model.rx(1, completion(issued, HOST_B, data=old_at(0x40), byte_count=8), cycle=120)
        model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=130)
    else:
        model.tx(0, atomic_cpl(request, None, status=CPL_CA), cycle=110)
    assert model.finish(140) == []


def test_atomic_after_far_side_settled_must_run():
    model = make_model(native=True)
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=100)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=420)
    model.tx(0, atomic_cpl(request, None, status=CPL_CA), cycle=430)
    assert any("no cause" in text for text in model.errors)


def test_atomic_just_before_far_link_return_may_run():
    model = make_model(native=True)
    model.link_down(1, cycle=10)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=97)
    model.link_up(1, cycle=100)
    issued = far_native(request, 3)
    model.tx(1, issued, cycle=110)
    model.rx(1, completion(issued, HOST_B, data=old_at(0x40), byte_count=8), cycle=120)
    model.tx(0, atomic_cpl(request, old_at(0x40)), cycle=130)
    assert model.finish(140) == []


# Same-line atomics around a far side's down state
def swap(offset, operand, tag, size=8):
    return atomic(Kind.SWAP, FABRIC_WINDOW + offset, value(operand, size), HOST_A, tag)


def bounced_pair(kind=Kind.SWAP, first_payload=value(0x1111), later_payload=value(0x2222)):
    """Link B drops for four cycles. X comes just after it returns, Y of the same line and size
    150 cycles later, both while side B may still be in its down state."""
    model = make_model()
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=14)
    first = atomic(kind, FABRIC_WINDOW + 0x40, first_payload, HOST_A, 1)
    later = atomic(kind, FABRIC_WINDOW + 0x40, later_payload, HOST_A, 2)
    size = 8
    model.rx(0, first, BAR_WINDOWS, cycle=16)
    model.rx(0, later, BAR_WINDOWS, cycle=166)
    read = far_read(0x40, 7, size)
    model.tx(1, read, cycle=180)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40, size)), cycle=190)
    return model, first, later


def test_refused_atomic_leaves_the_read_to_a_later_one():
    model, first, later = bounced_pair()
    model.tx(1, mem_write(TARGET + 0x40, value(0x2222), BRIDGE_B), cycle=200)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=210)
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=211)
    assert model.finish(220) == []
    assert model.atomics.memory_errors(1, TARGET + 0x40, value(0x2222)) == []


def test_refusal_seen_before_the_read_data():
    model = make_model()
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=14)
    first, later = swap(0x40, 0x1111, 1), swap(0x40, 0x2222, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=16)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=100)
    model.rx(0, later, BAR_WINDOWS, cycle=166)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=180)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=190)
    model.tx(1, mem_write(TARGET + 0x40, value(0x2222), BRIDGE_B), cycle=200)
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=210)
    assert model.finish(220) == []


def test_refused_atomic_with_a_failed_cas_beside_it():
    model, first, later = bounced_pair(Kind.CAS, value(0x1111) + value(0x3333), value(0x2222) + value(0x4444))
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=200)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=201)
    assert model.finish(220) == []


def test_write_of_neither_atomic_is_caught():
    model, first, later = bounced_pair()
    model.tx(1, mem_write(TARGET + 0x40, value(0x3333), BRIDGE_B), cycle=200)
    assert any("carries" in text for text in model.errors)


def test_write_of_the_refused_atomic_is_caught():
    model, first, later = bounced_pair()
    model.tx(1, mem_write(TARGET + 0x40, value(0x1111), BRIDGE_B), cycle=200)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=210)
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=211)
    assert any("no cause" in text for text in model.errors)
    assert any("before the old value" in text for text in model.errors)


def test_wrong_old_value_of_the_later_atomic_is_caught():
    model, first, later = bounced_pair()
    model.tx(1, mem_write(TARGET + 0x40, value(0x2222), BRIDGE_B), cycle=200)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=210)
    model.tx(0, atomic_cpl(later, old_at(0x48)), cycle=211)
    assert any("old value" in text for text in model.errors)


def test_later_atomic_answered_before_its_write_is_caught():
    model, first, later = bounced_pair()
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=195)
    assert any("before the write left" in text for text in model.errors)


def test_failed_cas_leaves_the_write_to_a_later_swap():
    model = make_model()
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=14)
    first = atomic(Kind.CAS, FABRIC_WINDOW + 0x40, value(0x1111) + value(0x3333), HOST_A, 1)
    later = swap(0x40, 0x2222, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=16)
    model.rx(0, later, BAR_WINDOWS, cycle=166)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=180)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=190)
    model.tx(1, mem_write(TARGET + 0x40, value(0x2222), BRIDGE_B), cycle=200)
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=210)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=211)
    assert model.finish(220) == []


def test_each_atomic_keeps_its_own_read_when_both_run():
    """X is a CAS that fails, so its read is followed by the read and write of Y, and X is answered
    only after Y's write."""
    model = make_model()
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=14)
    first = atomic(Kind.CAS, FABRIC_WINDOW + 0x40, value(0x1111) + value(0x3333), HOST_A, 1)
    later = fetchadd(0x40, 5, 2, window=FABRIC_WINDOW)
    model.rx(0, first, BAR_WINDOWS, cycle=16)
    model.rx(0, later, BAR_WINDOWS, cycle=30)
    for index, cycle in enumerate((50, 100)):
        read = far_read(0x40, 7 + index)
        model.tx(1, read, cycle=cycle)
        model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=cycle + 10)
    new, _ = operate(Kind.FETCHADD, old_at(0x40), value(5))
    model.tx(1, mem_write(TARGET + 0x40, new, BRIDGE_B), cycle=120)
    model.tx(0, atomic_cpl(first, old_at(0x40)), cycle=130)
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=140)
    assert model.finish(150) == []


def test_refusal_shifts_every_later_read():
    """X is refused, and Y and Z, two failing CAS of the same line, run one after the other. The
    model first gives the two reads to X and Y."""
    model = make_model()
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=14)
    first = swap(0x40, 0x1111, 1)
    second = atomic(Kind.CAS, FABRIC_WINDOW + 0x40, value(0x2222) + value(0x4444), HOST_A, 2)
    third = atomic(Kind.CAS, FABRIC_WINDOW + 0x40, value(0x3333) + value(0x5555), HOST_A, 3)
    for cycle, request in ((16, first), (20, second), (24, third)):
        model.rx(0, request, BAR_WINDOWS, cycle=cycle)
    for index, cycle in enumerate((50, 100)):
        read = far_read(0x40, 7 + index)
        model.tx(1, read, cycle=cycle)
        model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=cycle + 10)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=130)
    model.tx(0, atomic_cpl(second, old_at(0x40)), cycle=131)
    model.tx(0, atomic_cpl(third, old_at(0x40)), cycle=132)
    assert model.finish(150) == []


# Atomics that a far link drop ended before they were sent
def cas(offset, compare, swap_value, tag):
    return atomic(Kind.CAS, FABRIC_WINDOW + offset, value(compare) + value(swap_value), HOST_A, tag)


def test_read_after_far_return_belongs_to_the_later_atomic():
    """X arrives just before link B drops for one cycle and is flushed. Y of the same line, size and
    failing compare arrives 30 cycles later and runs, so the read sent long after the drop is Y's,
    and X's abort may leave after it."""
    model = make_model()
    first, later = cas(0x40, 0x1111, 0x3333, 1), cas(0x40, 0x2222, 0x4444, 2)
    model.rx(0, first, BAR_WINDOWS, cycle=9)
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=11)
    model.rx(0, later, BAR_WINDOWS, cycle=40)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=76)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=77)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=88)
    model.tx(0, atomic_cpl(later, old_at(0x40)), cycle=119)
    assert model.finish(130) == []


def test_read_started_in_the_drop_slack_is_the_flushed_atomic():
    """After a one-cycle drop the bridge may still start X's read in the three cycles before it sees
    the drop, with the link already back. The read is X's, its data comes back unexpected and X
    ends with Completer Abort."""
    model = make_model()
    first = swap(0x40, 0x1111, 1)
    model.rx(0, first, BAR_WINDOWS, cycle=9)
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=11)
    read = far_read(0x40, 7)
    model.tx(1, read, cycle=13)
    model.rx(1, completion(read, HOST_B, data=old_at(0x40)), cycle=20)
    model.tx(0, atomic_cpl(first, None, status=CPL_CA), cycle=30)
    assert model.finish(40) == []


@pytest.mark.parametrize("native", [False, True])
def test_flushed_atomic_sent_after_far_return_is_caught(native):
    model = make_model(native=native)
    request = fetchadd(0x40, 1, 1)
    model.rx(0, request, BAR_WINDOWS, cycle=9)
    model.link_down(1, cycle=10)
    model.link_up(1, cycle=11)
    model.tx(1, far_native(request, 3) if native else far_read(0x40, 3), cycle=60)
    assert any("ended by the drop of link" in text for text in model.errors)
