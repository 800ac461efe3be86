"""Cover points of the test plan, sampled from the model's verdicts and the streams."""

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_section

from model import Dest, Err, Kind

KINDS = [kind.name for kind in Kind]
DESTS = [dest.name for dest in Dest]
ERRORS = ["none"] + [err.name for err in Err if err != Err.CPL_OVERRUN]
SIZES = ["1", "2-4", "5-16", "17-64", "65-128", "129-256", "257+"]
STARVED = ["p", "np", "cpl"]


def size_bin(tlp):
    length = tlp.len_dw
    for limit, name in ((1, "1"), (4, "2-4"), (16, "5-16"), (64, "17-64"), (128, "65-128"), (256, "129-256")):
        if length <= limit:
            return name
    return "257+"


def pair_bin(item):
    return "pair" if getattr(item, "second_in_beat", False) else "single"


verdict_cover = coverage_section(
    CoverPoint("plan.rx.kind", xf=lambda verdict, item: verdict.tlp.kind.name, bins=KINDS),
    CoverPoint("plan.rx.dest", xf=lambda verdict, item: verdict.dest.name, bins=DESTS),
    CoverCross("plan.rx.kind_x_dest", items=["plan.rx.kind", "plan.rx.dest"]),
    CoverPoint("plan.rx.size", xf=lambda verdict, item: size_bin(verdict.tlp), bins=SIZES),
    CoverPoint("plan.rx.row_offset", xf=lambda verdict, item: verdict.tlp.addr >> 2 & 15, bins=list(range(16))),
    CoverPoint("plan.rx.segments", xf=lambda verdict, item: pair_bin(item), bins=["single", "pair"]),
    CoverPoint("plan.rx.side", xf=lambda verdict, item: verdict.side, bins=[0, 1]),
)

# Errors are sampled as the model logs them, because completion errors are
# found after classification and timeouts belong to no received TLP
error_cover = coverage_section(
    CoverPoint("plan.rx.error", xf=lambda error, side: error, bins=ERRORS),
    CoverPoint("plan.rx.error_side", xf=lambda error, side: side, bins=[0, 1]),
    CoverCross("plan.rx.error_x_side", items=["plan.rx.error", "plan.rx.error_side"]),
)

starve_cover = coverage_section(
    CoverPoint("plan.credit.starved", xf=lambda cls: cls, bins=STARVED),
)

link_cover = coverage_section(
    CoverPoint("plan.link.mid_tlp", xf=lambda item, open_tlp: (item.link_up, open_tlp),
               bins=[(False, False), (False, True), (True, False)]),
)

@verdict_cover
def _sample(verdict, item):
    pass


def sample_verdict(verdict, item):
    _sample(verdict, item)


@error_cover
def sample_error(error, side):
    pass


@starve_cover
def sample_starved(cls):
    pass


@link_cover
def _sample_link(item, open_tlp):
    pass


def sample_link(item, open_tlp=False):
    _sample_link(item, open_tlp)
