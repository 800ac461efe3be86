"""Cover points of the top-level testbench"""

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section
from pyuvm import uvm_subscriber

from .tlp_stream import DW_PER_SEG, has_data, length_dw


def kind_of(words):
    dw0 = words[0]
    fmt = (dw0 >> 29) & 7
    typ = (dw0 >> 24) & 0x1F
    if typ in (0x0A, 0x0B):
        return "cpld" if fmt & 2 else "cpl"
    if typ & 0x10:
        return "msg"
    if typ == 0x00:
        return "mwr" if fmt & 2 else "mrd"
    if typ in (0x0C, 0x0D, 0x0E):
        return "atomic"
    return "other"


def size_bin(words):
    if not has_data(words[0]):
        return "none"
    length = length_dw(words[0])
    if length <= 2:
        return "1-2"
    if length <= 16:
        return "3-16"
    if length <= 64:
        return "17-64"
    if length <= 128:
        return "65-128"
    return "129+"


KINDS = ["mwr", "mrd", "cpl", "cpld", "atomic", "msg", "other"]
SIZES = ["none", "1-2", "3-16", "17-64", "65-128", "129+"]

rx_cover = coverage_section(
    CoverPoint("top.rx.kind", xf=lambda item: kind_of(item.words), bins=KINDS),
    CoverPoint("top.rx.bar", xf=lambda item: item.bar, bins=[0, 2, 4, 7]),
    CoverPoint("top.rx.size", xf=lambda item: size_bin(item.words), bins=SIZES),
    CoverPoint("top.rx.side", xf=lambda item: item.side, bins=["a", "b"]),
    CoverPoint("top.rx.outcome",
               xf=lambda item: "err" if item.err else ("truncated" if item.truncated else
                                                        ("dropped" if item.dropped else "sent")),
               bins=["sent", "err", "truncated", "dropped"]),
    CoverPoint("top.rx.short", xf=lambda item: len(item.words) <= DW_PER_SEG, bins=[True, False]),
    CoverPoint("top.rx.start", xf=lambda item: "behind" if item.second_in_beat else
               f"segment{item.start_segment}", bins=["segment0", "segment1", "behind"]),
    CoverCross("top.rx.kind_x_bar", items=["top.rx.kind", "top.rx.bar"]),
)

tx_cover = coverage_section(
    CoverPoint("top.tx.kind", xf=lambda item: kind_of(item.words), bins=KINDS),
    CoverPoint("top.tx.size", xf=lambda item: size_bin(item.words), bins=SIZES),
    CoverPoint("top.tx.side", xf=lambda item: item.side, bins=["a", "b"]),
    CoverPoint("top.tx.nullified", xf=lambda item: item.nullified, bins=[True, False]),
    CoverPoint("top.tx.segment", xf=lambda item: item.start_segment, bins=[0, 1]),
    CoverCross("top.tx.kind_x_side", items=["top.tx.kind", "top.tx.side"]),
)

msix_cover = coverage_section(
    CoverPoint("top.msix.side", xf=lambda item: item.side, bins=["a", "b"]),
)

link_cover = coverage_section(
    CoverPoint("top.link.event", xf=lambda item: (item.side, item.link_up),
               bins=[("a", False), ("a", True), ("b", False), ("b", True)]),
)


@rx_cover
def sample_rx(item):
    pass


@tx_cover
def sample_tx(item):
    pass


@msix_cover
def sample_msix(item):
    pass


@link_cover
def sample_link(item):
    pass


class CoverageCollector(uvm_subscriber):
    """Samples every item written to the port it is connected to"""

    def __init__(self, name, parent, sampler):
        super().__init__(name, parent)
        self.sampler = sampler

    def write(self, item):
        self.sampler(item)


def report(logger, path=None):
    for name in sorted(coverage_db):
        if name.count(".") == 2:
            item = coverage_db[name]
            logger(f"cover {name}: {item.coverage}/{item.size} ({item.cover_percentage:.0f}%)")
    if path:
        coverage_db.export_to_yaml(filename=str(path))
