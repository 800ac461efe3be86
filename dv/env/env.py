"""Top-level environment of the bridge: two controllers, two hosts, clock and reset"""

import logging
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer
from pyuvm import uvm_analysis_port, uvm_env, uvm_test

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from . import coverage
from .controller import ControllerSide, CycleEngine, RxDriver, RxSequencer
from .host import BAR_CODE, Host
from .items import RxTlpItem

CLOCK_PS = 1876
SIDES = ("a", "b")


class Params:
    """Design parameters of the build under test, from the runner's environment"""

    NAMES = {"N_WIN": 8, "N_LUT": 128, "N_TAG": 256, "N_LOCK": 32, "SYNC_KIB": 128,
             "BAR2_LOG2": 36}

    def __init__(self):
        for name, default in self.NAMES.items():
            setattr(self, name.lower(), int(os.environ.get(f"EDY_{name}", default)))

    def __str__(self):
        return " ".join(f"{name}={getattr(self, name.lower())}" for name in self.NAMES)


class EdyEnv(uvm_env):
    """Controllers "a" and "b" at the bridge's ports and a host behind each.

    Subscribers connect to ctl[side].rx_ap, tx_ap, msix_ap and cfg_ap.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.params = Params()
        self.seed = cocotb.RANDOM_SEED
        self.log = logging.getLogger("cocotb.env")
        logging.getLogger("cocotb.pcie").setLevel(os.environ.get("EDY_PCIE_LOG", "WARNING"))
        self.engine = CycleEngine(self.dut.clk)
        self.ctl = {}
        self.seqr = {}
        self.driver = {}
        for index, side in enumerate(SIDES):
            self.ctl[side] = ControllerSide(f"ctl{side}", self, side, self.dut, self.engine,
                                            self.seed * 7 + index)
            self.seqr[side] = RxSequencer(f"seqr{side}", self)
            self.driver[side] = RxDriver(f"driver{side}", self, self.ctl[side])
        self.cover = {
            "rx": coverage.CoverageCollector("cover_rx", self, coverage.sample_rx),
            "tx": coverage.CoverageCollector("cover_tx", self, coverage.sample_tx),
            "msix": coverage.CoverageCollector("cover_msix", self, coverage.sample_msix),
            "link": coverage.CoverageCollector("cover_link", self, coverage.sample_link),
        }
        self.hosts = {}
        self.reset_ap = uvm_analysis_port("reset_ap", self)

    def connect_phase(self):
        for side in SIDES:
            ctl = self.ctl[side]
            self.driver[side].seq_item_port.connect(self.seqr[side].seq_item_export)
            ctl.rx_ap.connect(self.cover["rx"].analysis_export)
            ctl.tx_ap.connect(self.cover["tx"].analysis_export)
            ctl.msix_ap.connect(self.cover["msix"].analysis_export)
            ctl.cfg_ap.connect(self.cover["link"].analysis_export)
            self.hosts[side] = Host(side, ctl, self.params.bar2_log2, self.params.sync_kib)

    # clock and reset

    def start_clock(self):
        if getattr(self, "clock_task", None) is None:
            self.dut.rst_n.value = 0
            # start low so that the first rising edge already sees rst_n asserted
            clock = Clock(self.dut.clk, CLOCK_PS, unit="ps")
            self.clock_task = clock.start(start_high=False)
            self.engine.start()

    async def reset(self, cycles=10, flush=False):
        """Assert rst_n for `cycles` cycles; controllers drop their flow-control state and,
        with flush, the TLPs still queued for RX
        """
        if getattr(self, "clock_task", None) is None:
            # A falling edge of rst_n before the first clock edge resets every flop at once,
            # so the checkers never sample the random start state
            self.dut.rst_n.value = 1
            await Timer(1, unit="ps")
            self.dut.rst_n.value = 0
            await Timer(1, unit="ps")
        self.start_clock()
        for ctl in self.ctl.values():
            ctl.enter_reset()
            if flush:
                ctl.flush_rx()
        self.dut.rst_n.value = 0
        await self.engine.wait(cycles)
        self.dut.rst_n.value = 1
        for ctl in self.ctl.values():
            ctl.leave_reset()
        self.reset_ap.write(self.engine.cycle)

    async def wait_init(self, timeout=2000):
        def done():
            return all(ctl.init_done.get() for ctl in self.ctl.values())
        if not await self.engine.wait_until(done, timeout):
            raise AssertionError(f"init_done not raised within {timeout} cycles of reset")

    async def start(self, enumerate_hosts=True, **host_options):
        """Clock, reset, init_done on both sides, then both hosts enumerate"""
        self.log.info("parameters %s, seed %d", self.params, self.seed)
        await self.reset()
        await self.wait_init()
        if enumerate_hosts:
            for side in SIDES:
                await self.hosts[side].enumerate(**host_options)
            await self.engine.wait(4)

    async def cycles(self, count):
        await self.engine.wait(count)

    @property
    def cycle(self):
        return self.engine.cycle

    # raw TLPs for the RX stream, addressed into a BAR of the given side

    def mem_write_item(self, side, bar_index, offset, data, requester=0, tag=0, **fields):
        host = self.hosts[side]
        address = host.bar_addr[bar_index] + offset
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_WRITE_64 if address > 0xFFFFFFFF else TlpType.MEM_WRITE
        tlp.requester_id = PcieId.from_int(requester)
        tlp.tag = tag
        tlp.set_addr_be_data(address, data)
        for name, value in fields.items():
            setattr(tlp, name, value)
        return RxTlpItem.from_tlp(tlp, bar=BAR_CODE[bar_index])

    def mem_read_item(self, side, bar_index, offset, length, requester=0, tag=0, **fields):
        host = self.hosts[side]
        address = host.bar_addr[bar_index] + offset
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ_64 if address > 0xFFFFFFFF else TlpType.MEM_READ
        tlp.requester_id = PcieId.from_int(requester)
        tlp.tag = tag
        tlp.set_addr_be(address, length)
        for name, value in fields.items():
            setattr(tlp, name, value)
        return RxTlpItem.from_tlp(tlp, bar=BAR_CODE[bar_index])

    # status

    def idle(self):
        for ctl in self.ctl.values():
            if not ctl.rx_idle_now() or not ctl.tx_idle_now():
                return False
            if ctl.tx_valid.get():
                return False
        return all(host.device.tx_queue.empty() for host in self.hosts.values())

    def credits_home(self):
        return all(not any(ctl.credits.outstanding().values()) for ctl in self.ctl.values())

    async def quiesce(self, timeout=20000, settle=64, credits=True):
        """Wait until both streams are idle for `settle` cycles and, by default, every RX
        credit has come back; raises on timeout.
        """
        start = self.engine.cycle
        quiet = 0
        while quiet < settle:
            if self.engine.cycle - start > timeout:
                outstanding = {side: ctl.credits.outstanding() for side, ctl in self.ctl.items()}
                raise AssertionError(f"not quiet after {timeout} cycles, credits out {outstanding}")
            busy = not self.idle() or (credits and not self.credits_home())
            quiet = 0 if busy else quiet + 1
            await self.engine.wait(1)

    def errors(self):
        found = []
        for ctl in self.ctl.values():
            found += ctl.errors
        return found


class EdyBaseTest(uvm_test):
    """Builds the environment, brings both sides up and runs body().

    A test overrides body() and may override build_scoreboard() to add its own
    components; env errors and a failed body() fail the test.
    """

    start_options = {}
    check_credits_at_end = True

    def build_phase(self):
        self.env = EdyEnv("env", self)
        self.build_scoreboard()

    def build_scoreboard(self):
        pass

    async def body(self):
        pass

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.env.start(**self.start_options)
            await self.body()
        finally:
            # A test that fails in its body never reaches the extract phase,
            # so what it exercised is written here as well
            self.write_coverage()
            self.drop_objection()

    def extract_phase(self):
        self.write_coverage()

    def write_coverage(self):
        # The database holds every test of the module so far, so one file per
        # module is rewritten after each test and the last write has it all.
        # It is written ahead of the checks, so a test that fails them still
        # counts what it exercised.
        build = Path(os.environ.get("EDY_RESULTS_DIR", "."))
        module = os.environ.get("COCOTB_TEST_MODULES", "tests").replace(",", "_")
        coverage.report(logging.getLogger("cocotb.coverage").info, build / f"coverage_{module}.yml")

    def check_phase(self):
        errors = self.env.errors()
        if errors:
            raise AssertionError(f"{len(errors)} controller checks failed, first: {errors[0]}")
