"""Reference model of one ingress side's ordering queues.

The model works at TLP level: it makes random TLPs, builds their address-aligned
rows, and decides from header and destination which queue each one belongs to,
how many rows that queue keeps and which credits the TLP holds.
"""

from dataclasses import dataclass, field

from oq_fields import (
    AGE_EXPIRED, DEST_CPL, DEST_CROSS, DEST_DROP, DEST_REG, DEST_REJECT, DEST_SYNC,
    FMT_3DW_DATA, FMT_3DW_NODATA, FMT_4DW_DATA, KIND_CAS, KIND_CPL, KIND_CPLD,
    KIND_FETCHADD, KIND_MRD, KIND_MSG, KIND_MWR, KIND_UNSUP_NP, TYPE_CAS, TYPE_CPL, TYPE_FETCHADD,
    TYPE_IO, TYPE_MEM, TYPE_MSG,
)

ROW_BYTES = 64


def has_data(fmt):
    return fmt in (FMT_3DW_DATA, FMT_4DW_DATA)


def credit_class(fmt, typ):
    if typ in (TYPE_CPL, TYPE_CPL | 1):
        return "CPL"
    if (typ == TYPE_MEM and has_data(fmt)) or (typ >> 3) == 0b10:
        return "P"
    return "NP"


@dataclass
class Tlp:
    """One received TLP as the translation stage hands it over."""
    hdr: dict
    kind: int
    dest: int
    win: int = 0
    lut_hit: int = 0
    rej_status: int = 0
    payload: bytes = b""
    eop_bad: int = 0
    rows: list = field(default_factory=list)
    index: int = 0

    @property
    def length_dw(self):
        return self.hdr["length"] or 1024

    @property
    def cls(self):
        return credit_class(self.hdr["fmt"], self.hdr["typ"])

    @property
    def data_credits(self):
        return (self.length_dw + 3) // 4 if has_data(self.hdr["fmt"]) else 0

    @property
    def start(self):
        return self.hdr["addr"] % ROW_BYTES

    @property
    def expected_rows(self):
        if not has_data(self.hdr["fmt"]):
            return 0
        return (self.start + self.length_dw * 4 + ROW_BYTES - 1) // ROW_BYTES

    @property
    def target(self):
        """Queue the contract sends this TLP to."""
        cls = self.cls
        if cls == "CPL":
            return "NONE"
        if cls == "P":
            if not has_data(self.hdr["fmt"]):
                return "DROP"
            if self.dest == DEST_CROSS:
                return "XP"
            if self.dest in (DEST_REG, DEST_SYNC):
                return "LP"
            return "DROP"
        if self.dest == DEST_CROSS:
            return "XN"
        if self.dest in (DEST_REG, DEST_SYNC, DEST_REJECT):
            return "LN"
        return "DROP"

    @property
    def stored_rows(self):
        """Rows the posted FIFO holds: capped at the header's count, at least one."""
        return max(1, min(len(self.rows), self.expected_rows))


def build_rows(tlp, rng, row_count=None):
    """Address-aligned rows of the payload; bytes outside the TLP are random."""
    n = tlp.expected_rows if row_count is None else row_count
    image = bytearray(rng.getrandbits(8) for _ in range(n * ROW_BYTES))
    for k, b in enumerate(tlp.payload):
        pos = tlp.start + k
        if pos < len(image):
            image[pos] = b
    tlp.rows = [int.from_bytes(image[r * ROW_BYTES:(r + 1) * ROW_BYTES], "little") for r in range(n)]


def row_matches(tlp, row_index, value):
    """Compare only the bytes of a row that belong to the TLP's payload."""
    expected = tlp.rows[row_index]
    for byte in range(ROW_BYTES):
        pos = row_index * ROW_BYTES + byte - tlp.start
        if 0 <= pos < len(tlp.payload):
            if ((value >> (8 * byte)) & 0xFF) != ((expected >> (8 * byte)) & 0xFF):
                return False
    return True


class TlpFactory:
    """Random TLPs of every class and destination the queues see."""

    def __init__(self, rng):
        self.rng = rng
        self.tag = 0
        self.count = 0

    def _hdr(self, fmt, typ, length, addr, first_be=0xF, last_be=0xF):
        self.tag = (self.tag + 1) % 1024
        return {
            "fmt": fmt, "typ": typ, "length": length % 1024, "addr": addr,
            "tag": self.tag, "req_id": self.rng.randrange(1 << 16),
            "first_be": first_be, "last_be": last_be if length > 1 else 0,
        }

    def _payload(self, length_dw):
        return bytes(self.rng.getrandbits(8) for _ in range(length_dw * 4))

    def posted(self, dest, length_dw=None, offset=None, win=None):
        rng = self.rng
        if length_dw is None:
            length_dw = rng.choice([1, 1, 2, 3, 4, 8, 16, 17, 31, 64, 68, 100, 128])
        if offset is None:
            offset = rng.randrange(0, 64, 4)
        addr = (rng.randrange(1 << 20) << 12) | (rng.randrange(64) << 6) | offset
        fmt = FMT_4DW_DATA if addr >> 32 else FMT_3DW_DATA
        tlp = Tlp(self._hdr(fmt, TYPE_MEM, length_dw, addr), KIND_MWR, dest,
                  win=rng.randrange(8) if win is None else win, payload=self._payload(length_dw))
        return tlp

    def message(self):
        rng = self.rng
        with_data = rng.random() < 0.5
        length = rng.choice([1, 2, 4]) if with_data else 0
        fmt = FMT_4DW_DATA if with_data else 1
        tlp = Tlp(self._hdr(fmt, TYPE_MSG | rng.randrange(8), length, 0), KIND_MSG, DEST_DROP,
                  payload=self._payload(length) if with_data else b"")
        if not with_data:
            tlp.hdr["length"] = 0
        return tlp

    def read(self, dest):
        rng = self.rng
        length = rng.choice([1, 2, 16, 128, 256, 0])
        addr = rng.randrange(1 << 30) << 2
        return Tlp(self._hdr(FMT_3DW_NODATA, TYPE_MEM, length, addr), KIND_MRD, dest,
                   win=rng.randrange(8), lut_hit=int(rng.random() < 0.1),
                   rej_status=rng.choice([0, 1, 4]) if dest == DEST_REJECT else 0)

    def atomic(self, dest):
        rng = self.rng
        typ, kind, size = rng.choice([
            (TYPE_FETCHADD, KIND_FETCHADD, 4), (TYPE_FETCHADD, KIND_FETCHADD, 8),
            (TYPE_CAS, KIND_CAS, 8), (TYPE_CAS, KIND_CAS, 16), (TYPE_CAS, KIND_CAS, 32),
        ])
        align = size // 2 if typ == TYPE_CAS else size
        addr = (rng.randrange(1 << 24) << 6) | rng.randrange(0, 64, max(align, 4))
        length = size // 4
        return Tlp(self._hdr(FMT_4DW_DATA, typ, length, addr), kind, dest, win=rng.randrange(8),
                   payload=self._payload(length))

    def io(self):
        return Tlp(self._hdr(FMT_3DW_DATA, TYPE_IO, 1, 0x100), KIND_UNSUP_NP, DEST_REJECT,
                   rej_status=1, payload=self._payload(1))

    def completion(self):
        rng = self.rng
        length = rng.choice([0, 1, 16, 128])
        fmt = FMT_3DW_DATA if length else FMT_3DW_NODATA
        tlp = Tlp(self._hdr(fmt, TYPE_CPL, length, rng.randrange(128)), KIND_CPLD if length else KIND_CPL,
                  DEST_CPL, payload=self._payload(length) if length else b"")
        if not length:
            tlp.hdr["length"] = 0
        return tlp

    def random(self, mix):
        """A TLP drawn from the named mix of destinations."""
        rng = self.rng
        pick = rng.choices(list(mix), weights=list(mix.values()))[0]
        if pick == "XP":
            tlp = self.posted(DEST_CROSS)
        elif pick == "LP":
            tlp = self.posted(rng.choice([DEST_REG, DEST_SYNC]), length_dw=rng.choice([1, 2, 2, 16, 33]))
        elif pick == "PDROP":
            tlp = self.posted(DEST_DROP)
        elif pick == "MSG":
            tlp = self.message()
        elif pick == "XN":
            tlp = self.read(DEST_CROSS) if rng.random() < 0.7 else self.atomic(DEST_CROSS)
        elif pick == "LN":
            choice = rng.random()
            if choice < 0.5:
                tlp = self.read(rng.choice([DEST_REG, DEST_SYNC, DEST_REJECT]))
            elif choice < 0.8:
                tlp = self.atomic(rng.choice([DEST_SYNC, DEST_REJECT]))
            else:
                tlp = self.io()
        elif pick == "NDROP":
            tlp = self.read(DEST_DROP)
        else:
            tlp = self.completion()
        self.count += 1
        tlp.index = self.count
        return tlp


def expected_operand(tlp):
    """Operand bytes the request must carry, in TLP byte order, at most 32."""
    return tlp.payload[:32]


def age_window(ticks):
    """Ages the tracker may see after this many ticks (one tick of slack)."""
    return max(0, min(ticks, AGE_EXPIRED) - 1), min(ticks, AGE_EXPIRED)
