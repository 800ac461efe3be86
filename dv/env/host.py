"""Hosts: a root complex per side and the bridge's function seen through the controller"""

import logging
import struct

import cocotb
from cocotb.queue import Queue
from cocotbext.pcie.core import Device, Endpoint, RootComplex
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from .items import RxTlpItem
from .regmap import (REG_WIN_BASE, REG_WIN_STRIDE, WIN_CTRL_ENABLE, WIN_CTRL_FABRIC_ONLY,
                     WIN_OFS_BASE_HI, WIN_OFS_BASE_LO, WIN_OFS_CTRL, WIN_OFS_XLAT_HI,
                     WIN_OFS_XLAT_LO)
from .tlp_stream import ATOMIC_TYPES, BAR_NONE, BAR_REGS, BAR_SYNC, BAR_WINDOWS

BAR_CODE = {0: BAR_REGS, 2: BAR_WINDOWS, 4: BAR_SYNC}

HIGH_MEMORY_BASE = 0x8_0000_0000
HIGH_MEMORY_SIZE = 0x4_0000_0000

REQUEST_TYPES = {
    TlpType.MEM_READ, TlpType.MEM_READ_64, TlpType.MEM_WRITE, TlpType.MEM_WRITE_64,
    TlpType.MEM_READ_LOCKED, TlpType.MEM_READ_LOCKED_64, TlpType.IO_READ, TlpType.IO_WRITE,
    *ATOMIC_TYPES,
}
COMPLETION_TYPES = {TlpType.CPL, TlpType.CPL_DATA, TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA}


class BridgeFunction(Endpoint):
    """Config space of the bridge on one side, held by the controller"""

    def __init__(self, bar2_log2, sync_kib, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.vendor_id = 0x1E70
        self.device_id = 0xED70
        self.class_code = 0x068000
        self.pcie_cap.max_payload_size_supported = 2
        self.pcie_cap.extended_tag_supported = True
        self.bar_size = {0: 64 * 1024, 2: 1 << bar2_log2, 4: sync_kib * 1024}
        self.configure_bar(0, self.bar_size[0], ext=True)
        self.configure_bar(2, self.bar_size[2], ext=True, prefetch=True)
        self.configure_bar(4, self.bar_size[4], ext=True)
        self.on_config_write = None

    def bar_hit(self, address):
        """BAR index that holds `address`, or None. The package's own match skips a
        64-bit BAR of 4 GiB or more, whose low mask dword is zero, so decode here.
        """
        for index, size in self.bar_size.items():
            base = (self.bar[index + 1] << 32 | self.bar[index]) & ~0xF
            if base and base <= address < base + size:
                return index
        return None

    async def write_config_register(self, reg, data, mask):
        await super().write_config_register(reg, data, mask)
        if self.on_config_write is not None:
            self.on_config_write()

    def sideband(self):
        """Config sideband values that follow the config space"""
        cap = self.pcie_cap
        return {
            "bus_master_en": int(self.bus_master_enable),
            "bdf": int(self.pcie_id),
            "max_payload": cap.max_payload_size,
            "max_read_req": cap.max_read_request_size,
            "rcb_128": int(cap.read_completion_boundary),
            "ext_tag_en": int(cap.extended_tag_field_enable),
            "atomic_req_en": int(cap.atomic_op_requester_enable),
        }


class ControllerDevice(Device):
    """The controller as its host sees it: requests go onto the RX stream and
    every good TLP from the TX stream goes up to the root complex.
    """

    def __init__(self, controller, function):
        super().__init__(eps=function)
        self.controller = controller
        self.function = function
        self.tx_queue = Queue()
        self.log = logging.getLogger(f"cocotb.host{controller.side}.dev")
        function.on_config_write = self.config_changed
        controller.cfg_source = function.sideband
        self.attach()
        cocotb.start_soon(self.forward_tx())

    def attach(self):
        """Send the controller's good TX TLPs up to the root complex again"""
        self.controller.tx_forward = self.tx_queue.put_nowait

    def config_changed(self):
        self.controller.cfg_dirty = True

    async def upstream_recv(self, tlp):
        kind = tlp.fmt_type
        if kind in {TlpType.CFG_READ_0, TlpType.CFG_WRITE_0}:
            self.bus_num = tlp.completer_id.bus
            await self.function.upstream_recv(tlp)
            self.controller.cfg_dirty = True
            return
        tlp.release_fc()
        if kind in COMPLETION_TYPES:
            self.controller.send(RxTlpItem.from_tlp(tlp, bar=BAR_NONE))
            return
        if kind in REQUEST_TYPES:
            bar = None
            if kind not in {TlpType.IO_READ, TlpType.IO_WRITE}:
                bar = self.function.bar_hit(tlp.address)
            code = BAR_CODE.get(bar, BAR_NONE)
            self.controller.send(RxTlpItem.from_tlp(tlp, bar=code))
            return
        self.log.warning("Dropped TLP the controller does not pass on: %r", tlp)

    async def forward_tx(self):
        while True:
            item = await self.tx_queue.get()
            tlp = item.tlp
            if not tlp.check():
                self.controller.error(f"TLP that the link would refuse: {item}")
                continue
            await self.upstream_send(tlp)


class HostRootComplex(RootComplex):
    """Root complex that also completes AtomicOps on its memory"""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        for kind in ATOMIC_TYPES:
            self.register_rx_tlp_handler(kind, self.handle_atomic_tlp)
        self.atomic_log = []

    async def handle_tlp(self, tlp):
        if tlp.fmt_type in COMPLETION_TYPES and tlp.tag >= len(self.rx_cpl_queues):
            self.log.error("Completion with tag %d that the host never issued: %r", tlp.tag, tlp)
            return
        await super().handle_tlp(tlp)

    async def handle_atomic_tlp(self, tlp):
        cas = tlp.fmt_type in (TlpType.CAS, TlpType.CAS_64)
        payload = bytes(tlp.data)
        size = len(payload) // 2 if cas else len(payload)
        address = tlp.address
        if size not in (4, 8, 16) or (cas is False and size == 16) or address % size:
            cpl = Tlp.create_completion_for_tlp(tlp, PcieId(0, 0, 0), status=CplStatus.UR)
            await self.send(cpl)
            return
        try:
            old = await self.mem_address_space.read(address, size)
        except Exception:
            cpl = Tlp.create_ca_completion_for_tlp(tlp, PcieId(0, 0, 0))
            await self.send(cpl)
            return
        old_value = int.from_bytes(old, "little")
        mask = (1 << (8 * size)) - 1
        if tlp.fmt_type in (TlpType.FETCH_ADD, TlpType.FETCH_ADD_64):
            new_value = (old_value + int.from_bytes(payload, "little")) & mask
        elif tlp.fmt_type in (TlpType.SWAP, TlpType.SWAP_64):
            new_value = int.from_bytes(payload, "little")
        else:
            compare = int.from_bytes(payload[:size], "little")
            swap = int.from_bytes(payload[size:], "little")
            new_value = swap if old_value == compare else old_value
        if new_value != old_value:
            await self.mem_address_space.write(address, new_value.to_bytes(size, "little"))
        self.atomic_log.append((tlp.fmt_type, address, old_value, new_value))
        cpl = Tlp.create_completion_data_for_tlp(tlp, PcieId(0, 0, 0))
        cpl.set_data(old)
        cpl.byte_count = size
        cpl.lower_address = address & 0x7F
        await self.send(cpl)


class Host:
    """One host: root complex, its memory and the bridge's function on its bus"""

    def __init__(self, side, controller, bar2_log2, sync_kib):
        self.side = side
        self.controller = controller
        self.log = logging.getLogger(f"cocotb.host{side}")
        self.rc = HostRootComplex()
        self.rc.max_payload_size = 2
        self.rc.max_read_request_size = 2
        self.function = BridgeFunction(bar2_log2, sync_kib)
        self.device = ControllerDevice(controller, self.function)
        self.rc.make_port().connect(self.device)
        self.dev = None
        self.bar_addr = [None] * 6
        self.bar_window = [None] * 6
        self.bar2_log2 = bar2_log2
        self.high_pool = None

    async def enumerate(self, max_payload=2, max_read_req=2, ext_tag=True, atomic_req=False,
                        rcb_128=False):
        self.rc.max_payload_size = max_payload
        self.rc.max_read_request_size = max_read_req
        await self.rc.enumerate()
        self.dev = self.rc.find_device(self.function.pcie_id)
        await self.dev.enable_device()
        await self.dev.set_master()
        await self.dev.set_readrq(max_read_req)
        cap = self.function.pcie_cap
        cap.extended_tag_field_enable = ext_tag
        cap.atomic_op_requester_enable = atomic_req
        cap.read_completion_boundary = rcb_128
        self.controller.cfg_dirty = True
        for index in (0, 2, 4):
            self.bar_addr[index] = self.dev.bar_addr[index]
            self.bar_window[index] = self.dev.bar_window[index]
        self.log.info("BAR0 %#x BAR2 %#x BAR4 %#x bdf %s", self.bar_addr[0], self.bar_addr[2],
                      self.bar_addr[4], self.function.pcie_id)

    # memory of this host

    def alloc(self, size, high=False):
        """Host memory aligned to its power-of-two size, below 4 GiB or, with high, at
        HIGH_MEMORY_BASE and up; returns (bus address, buffer)
        """
        if not high:
            return self.rc.alloc_region(size)
        if self.high_pool is None:
            self.high_pool = self.rc.mem_address_space.create_pool(HIGH_MEMORY_BASE, HIGH_MEMORY_SIZE)
        region = self.high_pool.alloc_region(size)
        return region.get_absolute_address(0), region.mem

    async def mem_read(self, address, length):
        return await self.rc.mem_address_space.read(address, length)

    async def mem_write(self, address, data):
        await self.rc.mem_address_space.write(address, data)

    # BAR0 registers

    async def reg_write(self, offset, value, timeout=20000):
        await self.bar_window[0].write(offset, struct.pack("<L", value & 0xFFFFFFFF))

    async def reg_write64(self, offset, value):
        await self.bar_window[0].write(offset, struct.pack("<Q", value & (2**64 - 1)))

    async def reg_read(self, offset, timeout=20000):
        data = await self.rc.mem_read(self.bar_addr[0] + offset, 4, timeout=timeout, timeout_unit="ns")
        return struct.unpack("<L", data)[0]

    async def reg_read64(self, offset, timeout=20000):
        data = await self.rc.mem_read(self.bar_addr[0] + offset, 8, timeout=timeout, timeout_unit="ns")
        return struct.unpack("<Q", data)[0]

    async def program_window(self, index, offset, translated, size_log2, enable=True,
                             fabric_only=False):
        """Window `index` covers BAR2 [offset, offset + 2**size_log2) and maps it to `translated`"""
        base = REG_WIN_BASE + REG_WIN_STRIDE * index
        await self.reg_write(base + WIN_OFS_BASE_LO, offset & 0xFFFFF000)
        await self.reg_write(base + WIN_OFS_BASE_HI, offset >> 32)
        await self.reg_write(base + WIN_OFS_XLAT_LO, translated & 0xFFFFF000)
        await self.reg_write(base + WIN_OFS_XLAT_HI, translated >> 32)
        ctrl = (size_log2 & 0x3F) << 8
        ctrl |= WIN_CTRL_ENABLE if enable else 0
        ctrl |= WIN_CTRL_FABRIC_ONLY if fabric_only else 0
        await self.reg_write(base + WIN_OFS_CTRL, ctrl)

    async def disable_window(self, index):
        await self.reg_write(REG_WIN_BASE + REG_WIN_STRIDE * index + WIN_OFS_CTRL, 0)

    # traffic through BAR2 and BAR4

    async def window_write(self, offset, data):
        await self.rc.mem_write(self.bar_addr[2] + offset, data)

    async def window_read(self, offset, length, timeout=100000):
        return await self.rc.mem_read(self.bar_addr[2] + offset, length, timeout=timeout,
                                      timeout_unit="ns")

    async def sync_write(self, offset, data):
        await self.rc.mem_write(self.bar_addr[4] + offset, data)

    async def sync_read(self, offset, length, timeout=100000):
        return await self.rc.mem_read(self.bar_addr[4] + offset, length, timeout=timeout,
                                      timeout_unit="ns")

    async def atomic(self, bar_index, offset, kind, operand, size=8, timeout=100000):
        """FetchAdd, Swap or CAS through BAR2 or BAR4; returns (status, old value)"""
        address = self.bar_addr[bar_index] + offset
        req = Tlp()
        wide = address > 0xFFFFFFFF
        names = {
            "fetchadd": (TlpType.FETCH_ADD, TlpType.FETCH_ADD_64),
            "swap": (TlpType.SWAP, TlpType.SWAP_64),
            "cas": (TlpType.CAS, TlpType.CAS_64),
        }
        req.fmt_type = names[kind][1 if wide else 0]
        req.requester_id = PcieId(0, 0, 0)
        req.address = address & ~3
        if kind == "cas":
            compare, swap = operand
            data = compare.to_bytes(size, "little") + swap.to_bytes(size, "little")
        else:
            data = operand.to_bytes(size, "little")
        req.first_be = 0xF
        req.last_be = 0xF if len(data) > 4 else 0
        req.set_data(data)
        cpls = await self.rc.perform_nonposted_operation(req, timeout, "ns")
        if not cpls:
            return None, None
        cpl = cpls[0]
        if cpl.status != CplStatus.SC:
            return cpl.status, None
        return cpl.status, int.from_bytes(bytes(cpl.data[:size]), "little")
