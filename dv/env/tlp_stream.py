"""TLP encoding on the 512-bit transaction-layer stream"""

import struct

from cocotbext.pcie.core.tlp import Tlp, TlpFmt, TlpType

DW_PER_BEAT = 16
DW_PER_SEG = 8
N_SEG = 2

# BAR hit codes of the RX sideband
BAR_REGS = 0
BAR_WINDOWS = 2
BAR_SYNC = 4
BAR_NONE = 7

# Flow-control classes
FC_P = "p"
FC_NP = "np"
FC_CPL = "cpl"

ECRC_FILLER = 0x0ECC0ECC


def header_size_dw(dw0):
    return 4 if (dw0 >> 29) & 1 else 3


def has_data(dw0):
    return bool((dw0 >> 30) & 1)


def length_dw(dw0):
    length = dw0 & 0x3FF
    return 1024 if length == 0 else length


def fc_class(dw0):
    """Credit class of a TLP from its first header dword"""
    fmt = (dw0 >> 29) & 0x7
    typ = (dw0 >> 24) & 0x1F
    if typ in (0x0A, 0x0B):
        return FC_CPL
    if typ & 0x10:
        return FC_P
    if typ == 0x00 and fmt in (TlpFmt.THREE_DW_DATA, TlpFmt.FOUR_DW_DATA):
        return FC_P
    return FC_NP


def data_credits(dw0):
    return (length_dw(dw0) + 3) // 4 if has_data(dw0) else 0


def tlp_to_dwords(tlp, ecrc=None):
    """Stream dwords of a TLP: header dwords as values, payload little-endian"""
    header = tlp.pack_header()
    words = [int.from_bytes(header[k:k + 4], "big") for k in range(0, len(header), 4)]
    if tlp.has_data():
        data = bytes(tlp.data)
        if len(data) % 4:
            data += bytes(4 - len(data) % 4)
        words += [int.from_bytes(data[k:k + 4], "little") for k in range(0, len(data), 4)]
    if tlp.td:
        words.append(ECRC_FILLER if ecrc is None else ecrc)
    return words


def dwords_to_tlp(words):
    """Rebuild a Tlp from stream dwords; raises ValueError on a bad frame"""
    if not words:
        raise ValueError("empty TLP")
    dw0 = words[0]
    hdr_dw = header_size_dw(dw0)
    if len(words) < hdr_dw:
        raise ValueError(f"TLP of {len(words)} dwords shorter than its header")
    header = b"".join(struct.pack(">L", w) for w in words[:hdr_dw])
    tlp = Tlp.unpack_header(header)
    body = words[hdr_dw:]
    if tlp.td:
        if not body:
            raise ValueError("TD set without an ECRC dword")
        body = body[:-1]
    if has_data(dw0):
        if len(body) != length_dw(dw0):
            raise ValueError(f"payload of {len(body)} dwords against length {length_dw(dw0)}")
        tlp.data = bytearray(b"".join(w.to_bytes(4, "little") for w in body))
    elif body:
        raise ValueError(f"{len(body)} dwords after a header without data")
    return tlp


def describe(words):
    """Short text of a TLP for logs"""
    try:
        tlp = dwords_to_tlp(words)
        text = f"{tlp.fmt_type.name} len={tlp.length} tag={tlp.tag:#x} rid={tlp.requester_id}"
        if tlp.is_completion():
            text += f" st={tlp.status.name} bc={tlp.byte_count} la={tlp.lower_address:#x}"
        else:
            text += f" addr={tlp.address:#x} be={tlp.first_be:x}/{tlp.last_be:x}"
        return text
    except Exception:
        return "raw " + " ".join(f"{w:08x}" for w in words[:4])


def is_fmt_type(tlp, *types):
    try:
        return tlp.fmt_type in types
    except ValueError:
        return False


ATOMIC_TYPES = (TlpType.FETCH_ADD, TlpType.FETCH_ADD_64, TlpType.SWAP, TlpType.SWAP_64,
                TlpType.CAS, TlpType.CAS_64)
