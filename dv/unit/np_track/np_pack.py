"""Bit layouts of the shared package's structs, first field in the most significant bits."""


class Struct:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(self._width(kind) for _, kind in fields)

    @staticmethod
    def _width(kind):
        return kind if isinstance(kind, int) else kind.width

    def pack(self, values):
        word = 0
        for name, kind in self.fields:
            width = self._width(kind)
            value = values.get(name, 0)
            if not isinstance(kind, int) and isinstance(value, dict):
                value = kind.pack(value)
            word = (word << width) | (value & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, kind in self.fields:
            width = self._width(kind)
            shift -= width
            value = (word >> shift) & ((1 << width) - 1)
            values[name] = value if isinstance(kind, int) else kind.unpack(value)
        return values


def pack_array(struct, items):
    word = 0
    for index, item in enumerate(items):
        word |= struct.pack(item) << (index * struct.width)
    return word


def unpack_array(struct, word, count):
    mask = (1 << struct.width) - 1
    return [struct.unpack((word >> (index * struct.width)) & mask) for index in range(count)]


TLP_HDR = Struct(
    ("fmt", 3), ("typ", 5), ("tc", 3), ("attr", 3), ("th", 1), ("td", 1), ("ep", 1), ("at", 2),
    ("length", 10), ("req_id", 16), ("tag", 10), ("last_be", 4), ("first_be", 4), ("addr", 64),
    ("cpl_id", 16), ("cpl_status", 3), ("bcm", 1), ("byte_count", 12),
)
RX_HDR = Struct(("hdr", TLP_HDR), ("kind", 4), ("bar", 3), ("extent_dw", 11), ("bad", 1), ("reason", 4))
XL_SLOT = Struct(
    ("hdr_valid", 1), ("info", RX_HDR), ("dest", 3), ("rej_status", 3), ("reason", 4), ("win", 3),
    ("lut_hit", 1), ("lut_idx", 8), ("fabric_only", 1), ("row_valid", 2), ("row", 1024), ("eop", 1),
    ("eop_bad", 1), ("eop_reason", 4),
)
NP_REQ = Struct(
    ("hdr", TLP_HDR), ("kind", 4), ("dest", 3), ("rej_status", 3), ("win", 3), ("lut_hit", 1),
    ("lut_idx", 8), ("fabric_only", 1), ("age", 4), ("operand", 256),
)
NP_OUT = Struct(("hdr", TLP_HDR), ("stamp", 32), ("operand", 256))
CPL_OUT = Struct(("hdr", TLP_HDR), ("stamp", 32), ("no_stamp", 1))
ERR_EVT = Struct(("valid", 1), ("typ", 4), ("hdr", TLP_HDR))
REG_REQ = Struct(("valid", 1), ("write", 1), ("wide", 1), ("addr", 16), ("wdata", 64))
CFG_SIDE = Struct(
    ("link_up", 1), ("bus_master_en", 1), ("bdf", 16), ("max_payload", 3), ("max_read_req", 3),
    ("rcb_128", 1), ("ext_tag_en", 1), ("atomic_req_en", 1),
)

# Encodings
FMT_3DW_NODATA, FMT_4DW_NODATA, FMT_3DW_DATA, FMT_4DW_DATA = 0, 1, 2, 3
TYPE_MEM, TYPE_CPL = 0x00, 0x0A
KIND_MWR, KIND_MRD, KIND_CPL, KIND_CPLD = 0, 1, 5, 6
DEST_CROSS, DEST_CPL = 0, 3
CPL_SC, CPL_UR, CPL_CRS, CPL_CA = 0, 1, 2, 4
ERR_POISONED, ERR_UNEXP_CPL, ERR_BAD_CPL, ERR_CPL_TIMEOUT, ERR_CPL_STATUS = 1, 5, 6, 7, 8
REG_WIN_BASE, REG_WIN_STRIDE, WIN_OFS_INFLIGHT = 0x100, 32, 0x14
