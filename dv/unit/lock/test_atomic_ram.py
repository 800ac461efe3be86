"""The atomic engine's RAMs on the request path: accepts beside the engine's reads, read data
beside the ALU's read, and reads dropped while their register is full. Expected old values and
results come from the bench's far memory and its own AtomicOp model."""

import os

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from np_atomic import AtomicBench, atomic_result
from np_pack import CPL_SC, KIND_CAS, KIND_FETCHADD, KIND_SWAP

N_TAG = int(os.environ.get("NP_TAGS", "32"))
CASES = [(KIND_FETCHADD, 4), (KIND_FETCHADD, 8), (KIND_SWAP, 4), (KIND_SWAP, 8), (KIND_CAS, 4),
         (KIND_CAS, 8), (KIND_CAS, 16)]


def payload_for(rng, kind, size, old, hit):
    operand = bytes(rng.randrange(256) for _ in range(size))
    if kind != KIND_CAS:
        return operand
    compare = old if hit else bytes(rng.randrange(256) for _ in range(size))
    return compare + operand


class Collisions:
    """Counts of the cycles in which the engine's RAMs were asked for twice."""

    def __init__(self, dut):
        self.dut = dut
        self.accept_beside_read = 0
        self.data_beside_compute = 0
        self.dropped = 0
        self.push_beside_pop = 0
        self.fetch_delayed = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        engine = self.dut.u_atm
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            accept = int(engine.accept.value)
            if accept and (int(engine.issue_any.value) or int(engine.compute_any.value)):
                self.accept_beside_read += 1
            if int(engine.data_valid_q.value) and int(engine.compute_any.value):
                self.data_beside_compute += 1
            if (int(engine.issue_fetch_q.value) and not int(engine.issue_load.value)) or \
                    (int(engine.compute_fetch_q.value) and not int(engine.compute_load.value)):
                self.dropped += 1
            queue = engine.u_cplq
            push = int(queue.cplq_push.value)
            if push and int(queue.head_pop.value):
                self.push_beside_pop += 1
            if int(queue.fetch_owed.value) and not int(queue.fetch.value):
                self.fetch_delayed += 1


def add_batch(bench, count, base):
    """Emulated atomics on lines of their own, every op and size, with failing CAS among them."""
    expected = {}
    for index in range(count):
        kind, size = CASES[index % len(CASES)]
        address = base + 0x1000 * index + bench.rng.randrange(0, 64, size)
        old = bench.far_read(address, size)
        payload = payload_for(bench.rng, kind, size, old, index % 3 != 0)
        new = atomic_result(kind, size, int.from_bytes(old, "little"), payload)
        ident = bench.add_atomic(address, kind, payload, False, win=index % 8)
        expected[ident] = (address, size, old, new)
    return expected


def check_batch(bench, expected):
    for item in bench.atomics.values():
        if item["ident"] not in expected:
            continue
        address, size, old, new = expected[item["ident"]]
        assert item["status"] == CPL_SC, f"atomic {item['ident']} status {item['status']}"
        assert item["old"] == old, f"atomic {item['ident']} returned {item['old'].hex()}, expected {old.hex()}"
        after = bench.far_read(address, size)
        want = old if new is None else new.to_bytes(size, "little")
        assert after == want, f"atomic {item['ident']} left {after.hex()}, expected {want.hex()}"


@cocotb.test()
async def test_atomic_accept_beside_reads(dut):
    """Emulated atomics arrive back to back while earlier ones read the target and compute, so
    accepts that write the entry RAM fall in cycles the tracker's and the ALU's reads want it."""
    bench = AtomicBench(dut, seed=211, n_tag=N_TAG)
    await bench.reset()
    seen = Collisions(dut)
    expected = {}
    for turn in range(3):
        expected.update(add_batch(bench, 40, 0x1_0000_0000 + 0x100_0000 * turn))
        assert await bench.run_until(bench.all_done, 8000), "atomics did not finish"
    await bench.run(50)
    check_batch(bench, expected)
    assert seen.accept_beside_read > 0, "no accept fell beside a read"
    dut._log.info("completion queue: %d pushes beside a pop, %d head reads delayed by a pair write",
                  seen.push_beside_pop, seen.fetch_delayed)
    assert seen.push_beside_pop > 0, "no push fell beside a pop of the completion queue"
    assert seen.fetch_delayed > 0, "no pair write delayed the read of a head word"
    assert not bench.replay({}), bench.replay({})[:4]
    bench.finish()


@cocotb.test()
async def test_atomic_data_beside_compute(dut):
    """The far side answers fast and the far egress takes the engine's writes now and then, so
    read data writes the old-value RAM in cycles the ALU wants to read it, and reads made for a
    full ALU or read register are dropped and made again."""
    bench = AtomicBench(dut, seed=223, n_tag=N_TAG)
    await bench.reset()
    seen = Collisions(dut)
    stop = False

    async def egress():
        while not stop:
            await RisingEdge(dut.clk)
            bench.atm_post_ready = bench.rng.random() < 0.3

    cocotb.start_soon(egress())
    expected = add_batch(bench, 60, 0x2_0000_0000)
    assert await bench.run_until(bench.all_done, 20000), "atomics did not finish"
    stop = True
    bench.atm_post_ready = True
    await bench.run(50)
    check_batch(bench, expected)
    assert seen.data_beside_compute > 0, "no read data fell beside the ALU's read"
    assert seen.dropped > 0, "no read was dropped"
    dut._log.info("completion queue: %d pushes beside a pop, %d head reads delayed by a pair write",
                  seen.push_beside_pop, seen.fetch_delayed)
    assert seen.push_beside_pop > 0, "no push fell beside a pop of the completion queue"
    assert not bench.replay({}), bench.replay({})[:4]
    bench.finish()
