"""Reference model of the read path: request splitting, far completer and requester-side checks."""

from np_pack import CPL_CA, CPL_SC

# Engine completions without data that may take the rewriter ahead of one waiting tracker command
ENGINE_END_RUN = 4


def memory_byte(address):
    """Contents of the far host's memory."""
    return (address * 131 + (address >> 8) * 7 + (address >> 16) * 3 + 0x5A) & 0xFF


def first_byte_offset(first_be):
    for bit in range(4):
        if first_be >> bit & 1:
            return bit
    return 0


def read_byte_count(len_dw, first_be, last_be):
    """Bytes of a memory read, as the completer reports them in its first byte count."""
    if len_dw == 1:
        if first_be == 0:
            return 1
        low = first_byte_offset(first_be)
        high = max(bit for bit in range(4) if first_be >> bit & 1)
        return high - low + 1
    tail_skip = 0
    for bit in (3, 2, 1, 0):
        if last_be >> bit & 1:
            break
        tail_skip += 1
    return len_dw * 4 - first_byte_offset(first_be) - tail_skip


def piece_limit(max_read_req_code):
    return min(512, 128 << max_read_req_code)


def split_request(address, len_dw, first_be, last_be, limit_bytes):
    """Pieces of at most limit_bytes. A read that fits one piece from its start stays whole,
    a longer one is cut at 128-byte boundaries so that every completion toward the requester
    but the last can end on its RCB."""
    pieces = []
    step = limit_bytes // 4
    offset = 0
    while offset < len_dw:
        if len_dw - offset <= step:
            piece_len = len_dw - offset
        else:
            cut = (address + offset * 4 + limit_bytes) // 128 * 128
            piece_len = (cut - (address + offset * 4)) // 4
        first = offset == 0
        last = offset + piece_len == len_dw
        if piece_len == 1:
            fbe = first_be if first else last_be
            lbe = 0
        else:
            fbe = first_be if first else 0xF
            lbe = last_be if last else 0xF
        pieces.append(dict(addr=address + offset * 4, len=piece_len, first_be=fbe, last_be=lbe))
        offset += piece_len
    return pieces


def completer_split(piece, rcb, policy, rng):
    """Completions of one piece as a far completer may send them: (lower address, byte count,
    length in dwords, payload dwords as bytes)."""
    start = piece["addr"] + first_byte_offset(piece["first_be"])
    if piece["len"] == 1 and piece["first_be"] == 0:
        start = piece["addr"]
    total = read_byte_count(piece["len"], piece["first_be"], piece["last_be"])
    end = start + total
    # Cut points at RCB boundaries inside the piece
    boundaries = [b for b in range((start // rcb + 1) * rcb, end, rcb)]
    if policy == "whole":
        cuts = []
    elif policy == "rcb":
        cuts = boundaries
    else:
        cuts = sorted(rng.sample(boundaries, rng.randint(0, len(boundaries)))) if boundaries else []
    points = [start] + cuts + [end]
    completions = []
    for begin, finish in zip(points, points[1:]):
        dword_start = begin & ~3
        len_dw = (finish - dword_start + 3) // 4
        payload = bytes(memory_byte(dword_start + i) for i in range(len_dw * 4))
        completions.append(dict(lower=begin & 0x7F, byte_count=end - begin, len=len_dw,
                                payload=payload, address=begin))
    return completions


class RequestCheck:
    """Expected completion stream of one original read toward its requester."""

    def __init__(self, request, expect_status=CPL_SC, status_at=None, poisoned_from=None):
        self.request = request
        hdr = request["hdr"]
        self.zero_length = request["len"] == 1 and hdr["first_be"] == 0
        start = hdr["addr"] + first_byte_offset(hdr["first_be"])
        self.total = read_byte_count(request["len"], hdr["first_be"], hdr["last_be"])
        self.addresses = list(range(start, start + self.total))
        self.expect_status = expect_status
        self.status_at = status_at
        self.poisoned_from = poisoned_from
        # A read that may time out while it waits in the bridge ends with CA after any amount
        self.abort_anywhere = False
        self.received = 0
        self.done = False
        self.done_cycle = None
        self.errors = []

    def expected_end(self):
        return self.status_at if self.expect_status != CPL_SC else self.total

    def accept(self, cycle, hdr, payload, bdf, mps, rcb):
        """Check one completion toward the requester; payload starts at its lower address."""
        name = f"request {self.request['id']}"
        if self.done:
            self.errors.append(f"{name}: completion after the last one at cycle {cycle}")
            return
        if hdr["req_id"] != self.request["hdr"]["req_id"] or hdr["tag"] != self.request["hdr"]["tag"]:
            self.errors.append(f"{name}: wrong requester ID or tag")
        if hdr["cpl_id"] != bdf:
            self.errors.append(f"{name}: completer ID {hdr['cpl_id']:#x}, expected {bdf:#x}")
        if hdr["tc"] != self.request["hdr"]["tc"] or hdr["attr"] != self.request["hdr"]["attr"]:
            self.errors.append(f"{name}: TC or attributes changed")
        remaining = self.total - self.received
        expected_bc = remaining & 0xFFF
        next_address = self.addresses[self.received] if self.received < self.total else None
        if hdr["byte_count"] != expected_bc:
            self.errors.append(f"{name}: byte count {hdr['byte_count']}, expected {expected_bc}")
        if hdr["cpl_status"] != CPL_SC:
            if self.abort_anywhere and hdr["cpl_status"] == CPL_CA:
                pass
            elif self.expect_status == CPL_SC or self.received != self.status_at:
                self.errors.append(f"{name}: status {hdr['cpl_status']} after {self.received} bytes, "
                                   f"expected {self.expect_status} after {self.status_at}")
            elif hdr["cpl_status"] != self.expect_status:
                self.errors.append(f"{name}: status {hdr['cpl_status']}, expected {self.expect_status}")
            if hdr["length"] != 0 or hdr["fmt"] != 0:
                self.errors.append(f"{name}: status completion carries data")
            if next_address is not None and hdr["addr"] & 0x7F != next_address & 0x7F:
                self.errors.append(f"{name}: status lower address {hdr['addr'] & 0x7F:#x}, "
                                   f"expected {next_address & 0x7F:#x}")
            self.done = True
            self.done_cycle = cycle
            return
        if hdr["fmt"] != 2:
            self.errors.append(f"{name}: successful completion without data")
            return
        lower = hdr["addr"] & 0x7F
        if next_address is None or lower != next_address & 0x7F:
            self.errors.append(f"{name}: lower address {lower:#x}, expected "
                               f"{(next_address or 0) & 0x7F:#x}")
            return
        len_dw = hdr["length"] or 1024
        carried = min(remaining, len_dw * 4 - (lower & 3))
        if len_dw * 4 > mps:
            self.errors.append(f"{name}: {len_dw} dwords over max payload {mps}")
        final = carried == remaining
        if final and (lower & 3) + remaining > len_dw * 4 or not final and (lower & 3) + carried != len_dw * 4:
            self.errors.append(f"{name}: length {len_dw} does not fit {carried} bytes")
        end_address = next_address + carried
        if not final and end_address % rcb:
            self.errors.append(f"{name}: completion ends at {end_address:#x}, not on RCB {rcb}")
        if self.expect_status != CPL_SC and self.received + carried > self.status_at:
            self.errors.append(f"{name}: data past the failing piece")
        expect_poison = self.poisoned_from is not None and self.received + carried > self.poisoned_from
        if hdr["ep"] != int(expect_poison):
            self.errors.append(f"{name}: EP {hdr['ep']} after {self.received} bytes, expected {int(expect_poison)}")
        for k in range(carried):
            address = self.addresses[self.received + k]
            seen = payload[k] if k < len(payload) else None
            if not self.zero_length and seen != memory_byte(address):
                self.errors.append(f"{name}: byte at {address:#x} is {seen}, expected "
                                   f"{memory_byte(address)}")
                break
        self.received += carried
        if final:
            if self.expect_status != CPL_SC:
                self.errors.append(f"{name}: all data arrived, expected status {self.expect_status}")
            self.done = True
            self.done_cycle = cycle
