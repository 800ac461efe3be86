"""Cover points of the synchronization memory, the doorbells and the MSI-X port."""

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_section

from env.coverage import CoverageCollector
from env.env import SIDES
from model import Kind, Tlp
from model.regs import N_SPAD, REG_DB_MASK, REG_DB_RING, REG_DB_STATUS, REG_SPAD_IN, REG_SPAD_OUT
from model.tlp import atomic_operand_bytes

SYNC_OPS = ["MWR", "MRD", "FETCHADD4", "FETCHADD8", "SWAP4", "SWAP8", "CAS4", "CAS8", "CAS16"]
DOORBELL_REGS = ["ring", "mask", "status", "spad_out", "spad_in"]


def sync_op(tlp):
    if tlp.kind in (Kind.MWR, Kind.MRD):
        return tlp.kind.name
    return f"{tlp.kind.name}{atomic_operand_bytes(tlp)}"


def word_span(tlp):
    if tlp.kind not in (Kind.MWR, Kind.MRD):
        return "one"
    start = tlp.addr & ~3
    return "one" if start // 16 == (start + 4 * tlp.len_dw - 1) // 16 else "several"


def doorbell_reg(offset):
    offset &= 0xFFFC
    if offset == REG_DB_RING:
        return "ring"
    if offset == REG_DB_MASK:
        return "mask"
    if offset == REG_DB_STATUS:
        return "status"
    if REG_SPAD_OUT <= offset < REG_SPAD_OUT + 4 * N_SPAD:
        return "spad_out"
    if REG_SPAD_IN <= offset < REG_SPAD_IN + 4 * N_SPAD:
        return "spad_in"
    return None


sync_cover = coverage_section(
    CoverPoint("plan.sync.op", xf=lambda tlp, side: sync_op(tlp), bins=SYNC_OPS),
    CoverPoint("plan.sync.side", xf=lambda tlp, side: side, bins=list(SIDES)),
    CoverCross("plan.sync.op_x_side", items=["plan.sync.op", "plan.sync.side"]),
    CoverPoint("plan.sync.word_span", xf=lambda tlp, side: word_span(tlp), bins=["one", "several"]),
)

doorbell_cover = coverage_section(
    CoverPoint("plan.doorbell.reg", xf=lambda name, write, side: name, bins=DOORBELL_REGS),
    CoverPoint("plan.doorbell.access", xf=lambda name, write, side: write, bins=[True, False]),
    CoverCross("plan.doorbell.reg_x_access", items=["plan.doorbell.reg", "plan.doorbell.access"]),
)

msix_cover = coverage_section(
    CoverPoint("plan.msix.vector", xf=lambda item: item.vector, bins=list(range(33))),
    CoverPoint("plan.msix.side", xf=lambda item: item.side, bins=list(SIDES)),
)


@sync_cover
def sample_sync(tlp, side):
    pass


@doorbell_cover
def sample_doorbell(name, write, side):
    pass


@msix_cover
def sample_msix(item):
    pass


def on_rx(item):
    if item.truncated or item.dropped or item.bar not in (0, 4):
        return
    try:
        tlp = Tlp.from_words(item.words)
    except Exception:
        return
    if tlp.kind not in (Kind.MWR, Kind.MRD, Kind.FETCHADD, Kind.SWAP, Kind.CAS):
        return
    if item.bar == 4:
        sample_sync(tlp, item.side)
        return
    name = doorbell_reg(tlp.addr)
    if name is not None:
        sample_doorbell(name, tlp.kind == Kind.MWR, item.side)


class LocalCover:
    """Taps on every RX TLP and MSI-X request, made in the build phase and connected later."""

    def __init__(self, test):
        self.test = test
        self.taps = {side: (CoverageCollector(f"cover_local_rx_{side}", test, on_rx),
                            CoverageCollector(f"cover_local_msix_{side}", test, sample_msix)) for side in SIDES}

    def connect(self):
        for side, (rx, msix) in self.taps.items():
            ctl = self.test.env.ctl[side]
            ctl.rx_ap.connect(rx.analysis_export)
            ctl.msix_ap.connect(msix.analysis_export)
