"""TLP builders and a packer that lays TLPs onto the two-segment RX stream."""

from rx_parse_model import Beat, hdr_encode

FMT_3DW_NODATA, FMT_4DW_NODATA, FMT_3DW_DATA, FMT_4DW_DATA = range(4)


def header(fmt, typ, length=1, addr=0, first_be=0xF, last_be=0, td=0, ep=0, tag=0,
           req_id=0x0100, tc=0, attr=0, th=0, at=0, cpl_id=0, cpl_status=0, bcm=0, byte_count=0):
    return dict(fmt=fmt, typ=typ, tc=tc, attr=attr, th=th, td=td, ep=ep, at=at,
                length=length & 0x3FF, req_id=req_id, tag=tag, last_be=last_be,
                first_be=first_be, addr=addr, cpl_id=cpl_id, cpl_status=cpl_status,
                bcm=bcm, byte_count=byte_count)


def payload_words(rng, count):
    return [rng.getrandbits(32) for _ in range(count)]


def build(hdr, rng, payload_dw=None, extra_dw=0):
    """Header, payload of the length field (or payload_dw), digest when TD, extra dwords."""
    dws = hdr_encode(hdr)
    if payload_dw is None:
        payload_dw = (hdr["length"] or 1024) if hdr["fmt"] & 2 else 0
    dws += payload_words(rng, payload_dw)
    if hdr["td"]:
        dws.append(rng.getrandbits(32))
    dws += payload_words(rng, extra_dw)
    return dws


def mem_write(rng, addr, len_dw, four=None, td=0, first_be=0xF, last_be=None, ep=0):
    if four is None:
        four = addr >= (1 << 32)
    if last_be is None:
        last_be = 0 if len_dw == 1 else 0xF
    fmt = FMT_4DW_DATA if four else FMT_3DW_DATA
    return header(fmt, 0x00, len_dw, addr, first_be, last_be, td=td, ep=ep,
                  tag=rng.getrandbits(10), req_id=rng.getrandbits(16))


def mem_read(rng, addr, len_dw, four=None, td=0, first_be=0xF, last_be=None):
    if four is None:
        four = addr >= (1 << 32)
    if last_be is None:
        last_be = 0 if len_dw == 1 else 0xF
    fmt = FMT_4DW_NODATA if four else FMT_3DW_NODATA
    return header(fmt, 0x00, len_dw, addr, first_be, last_be, td=td,
                  tag=rng.getrandbits(10), req_id=rng.getrandbits(16))


def completion(rng, lower_addr, len_dw, td=0, status=0):
    fmt = FMT_3DW_DATA if len_dw else FMT_3DW_NODATA
    return header(fmt, 0x0A, len_dw, lower_addr & 0x7F, 0, 0, td=td,
                  tag=rng.getrandbits(10), req_id=rng.getrandbits(16),
                  cpl_id=rng.getrandbits(16), cpl_status=status, byte_count=rng.getrandbits(12))


def atomic(rng, typ, addr, len_dw, four=None, td=0):
    if four is None:
        four = addr >= (1 << 32)
    fmt = FMT_4DW_DATA if four else FMT_3DW_DATA
    return header(fmt, typ, len_dw, addr, 0, 0, td=td, tag=rng.getrandbits(10),
                  req_id=rng.getrandbits(16))


def message(rng, with_data=False, routing=0, len_dw=1):
    fmt = FMT_4DW_DATA if with_data else FMT_4DW_NODATA
    return header(fmt, 0x10 | routing, len_dw if with_data else 0, rng.getrandbits(48) << 2,
                  0, 0, req_id=rng.getrandbits(16))


class Stream:
    """Packs TLPs onto beats; a TLP starts at dword 0 or 8 of a beat."""

    def __init__(self, rng, gap_rate=0.0):
        self.rng = rng
        self.gap_rate = gap_rate
        self.beats = []
        self.pos = 16

    def _garbage(self):
        return [self.rng.getrandbits(32) for _ in range(16)]

    def _new_beat(self):
        self.beats.append(Beat(valid=1, data=self._garbage()))
        self.pos = 0

    def _gap(self):
        while self.gap_rate and self.rng.random() < self.gap_rate:
            self.beats.append(Beat(valid=0, data=self._garbage()))

    def idle(self, count=1):
        for _ in range(count):
            self.beats.append(Beat(valid=0, data=self._garbage()))
        self.pos = 16

    def link_down(self, count=1, noise=True):
        """Cycles with the link down; noise beats must be ignored."""
        for _ in range(count):
            beat = Beat(valid=int(noise and self.rng.random() < 0.5), data=self._garbage(), link_up=0)
            beat.sop = [self.rng.getrandbits(1), self.rng.getrandbits(1)]
            beat.eop = [self.rng.getrandbits(1), self.rng.getrandbits(1)]
            self.beats.append(beat)
        self.pos = 16

    def junk_beat(self):
        """A valid beat with no TLP in it; its data must be ignored."""
        self._new_beat()
        self.pos = 16

    def stray_eop(self, seg, eop_dw=3, err=0):
        if seg == 1 and self.pos == 8:
            beat = self.beats[-1]
        else:
            self._gap()
            self._new_beat()
            beat = self.beats[-1]
        beat.eop[seg] = 1
        beat.eop_dw[seg] = eop_dw
        beat.err[seg] = err
        self.pos = 16

    def tlp(self, dws, bar=0, err=0, seg=None, no_eop=False, gap_rate=None):
        """Places one TLP; seg picks the start segment, None packs it tightly."""
        gap_rate = self.gap_rate if gap_rate is None else gap_rate
        if seg is None:
            seg = 1 if (self.pos == 8 and self.rng.random() < 0.8) else 0
        if seg == 1 and self.pos == 8:
            pos = 8
        else:
            self._gap()
            self._new_beat()
            pos = 8 * seg
        last = len(dws) - 1
        for i, dw in enumerate(dws):
            if pos == 16:
                while gap_rate and self.rng.random() < gap_rate:
                    self.beats.append(Beat(valid=0, data=self._garbage()))
                self._new_beat()
                pos = 0
            beat = self.beats[-1]
            beat.data[pos] = dw
            if i == 0:
                beat.sop[pos // 8] = 1
                beat.bar[pos // 8] = bar
            if i == last and not no_eop:
                beat.eop[pos // 8] = 1
                beat.eop_dw[pos // 8] = pos % 8
                beat.err[pos // 8] = err
            pos += 1
        self.pos = 8 if pos <= 8 else 16
