"""Reset of the synthesized bridge from unknown flops and RAMs"""

import random

import cocotb
from cocotb.triggers import FallingEdge
from pyuvm import uvm_root

from env.env import EdyBaseTest
from env.regmap import ID_VALUE, REG_ID

SIDES = ("a", "b")
WINDOW = 1
WINDOW_LOG2 = 16
WINDOW_OFFSET = 0x1000_0000
WRITE_OFFSET = 0x40
WRITE_BYTES = 64

# Outputs that the controllers act on in every cycle, whatever the data
CONTROL_OUTPUTS = [
    f"edy_ctl{side}_{name}"
    for side in SIDES
    for name in (
        "tx_valid",
        "tx_sop",
        "tx_eop",
        "tx_nullify",
        "rx_init_done",
        "rx_ph_init",
        "rx_pd_init",
        "rx_nph_init",
        "rx_npd_init",
        "rx_ph_return",
        "rx_pd_return",
        "rx_nph_return",
        "rx_npd_return",
        "msix_valid",
    )
]


class UnknownWatch:
    """Samples the control outputs in the middle of every cycle once reset is released."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = {name: getattr(dut, name) for name in CONTROL_OUTPUTS}
        self.cycles = 0
        self.first_unknown = None
        self.running = True

    async def run(self):
        released = False
        while self.running:
            await FallingEdge(self.dut.clk)
            if not released:
                released = self.dut.rst_n.value.is_resolvable and int(self.dut.rst_n.value) == 1
                if not released:
                    continue
            self.cycles += 1
            if self.first_unknown is None:
                for name, handle in self.handles.items():
                    value = handle.value
                    if not value.is_resolvable:
                        self.first_unknown = (self.cycles, name, str(value))
                        break


class FirstTransfer(EdyBaseTest):
    """Both hosts read their ID register, then write 64 bytes through a window and read them back."""

    async def body(self):
        env = self.env
        rng = random.Random(env.seed)
        hosts = env.hosts

        for side, host in hosts.items():
            value = await host.reg_read(REG_ID)
            assert value == ID_VALUE, f"side {side} ID reads {value:#010x}"

        buffers = {}
        for side, peer in (("a", "b"), ("b", "a")):
            address, memory = hosts[peer].alloc(1 << WINDOW_LOG2)
            buffers[side] = memory
            await hosts[side].program_window(WINDOW, WINDOW_OFFSET, address, WINDOW_LOG2)

        payload = {side: bytes(rng.getrandbits(8) for _ in range(WRITE_BYTES)) for side in hosts}
        for side, host in hosts.items():
            await host.window_write(WINDOW_OFFSET + WRITE_OFFSET, payload[side])
        await env.quiesce()

        for side, host in hosts.items():
            landed = bytes(buffers[side][WRITE_OFFSET:WRITE_OFFSET + WRITE_BYTES])
            assert landed == payload[side], f"write from {side} landed as {landed[:16].hex()}..."
            readback = await host.window_read(WINDOW_OFFSET + WRITE_OFFSET, WRITE_BYTES)
            assert readback == payload[side], f"read back by {side} returned {readback[:16].hex()}..."
        await env.quiesce()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_from_x(dut):
    # The simulator starts every flop and RAM word at X, so the only known
    # state is what reset sets
    watch = UnknownWatch(dut)
    cocotb.start_soon(watch.run())
    await uvm_root().run_test(FirstTransfer)
    watch.running = False

    assert watch.cycles > 0, "the control outputs were never sampled after reset"
    if watch.first_unknown is not None:
        cycle, name, value = watch.first_unknown
        raise AssertionError(f"{name} is {value} in cycle {cycle} after reset")
    dut._log.info("control outputs known in all %d cycles after reset", watch.cycles)
