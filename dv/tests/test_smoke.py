"""Smoke test: a posted write each way through a window, read back through the peer"""

import random

import pyuvm

from env.env import EdyBaseTest
from env.regmap import ID_VALUE, REG_ID

PREFERRED_WINDOW = 2
WINDOW_LOG2 = 20
WINDOW_OFFSET = 0x4000_0000
WRITE_OFFSET = 0x1F4
WRITE_BYTES = 300


@pyuvm.test(timeout_time=400, timeout_unit="us")
class SmokeTest(EdyBaseTest):
    async def body(self):
        env = self.env
        rng = random.Random(env.seed)
        hosts = env.hosts
        window = min(PREFERRED_WINDOW, env.params.n_win - 1)

        for side, host in hosts.items():
            value = await host.reg_read(REG_ID)
            assert value == ID_VALUE, f"side {side} ID reads {value:#010x}"

        # each host maps a window onto a buffer in the other host's memory, above 4 GiB
        # for host A so that one direction leaves with 64-bit addresses
        buffers = {}
        for side, peer in (("a", "b"), ("b", "a")):
            address, memory = hosts[peer].alloc(1 << WINDOW_LOG2, high=side == "a")
            buffers[side] = (address, memory)
            await hosts[side].program_window(window, WINDOW_OFFSET, address, WINDOW_LOG2)

        payload = {side: bytes(rng.getrandbits(8) for _ in range(WRITE_BYTES)) for side in hosts}
        for side, host in hosts.items():
            await host.window_write(WINDOW_OFFSET + WRITE_OFFSET, payload[side])
        await env.quiesce()

        for side in hosts:
            _, memory = buffers[side]
            landed = bytes(memory[WRITE_OFFSET:WRITE_OFFSET + WRITE_BYTES])
            assert landed == payload[side], f"write from {side} landed as {landed[:16].hex()}..."
            untouched = bytes(memory[WRITE_OFFSET - 4:WRITE_OFFSET]) + \
                bytes(memory[WRITE_OFFSET + WRITE_BYTES:WRITE_OFFSET + WRITE_BYTES + 4])
            assert untouched == bytes(8), f"write from {side} touched bytes around its range"

        for side, host in hosts.items():
            readback = await host.window_read(WINDOW_OFFSET + WRITE_OFFSET, WRITE_BYTES)
            assert readback == payload[side], f"read back by {side} returned {readback[:16].hex()}..."
        await env.quiesce()
