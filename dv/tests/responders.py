"""Test-driven stand-ins for parts of the hosts: a completer with its timing and split under test
control, and a catcher for completions of raw reads."""

import dataclasses

import cocotb

from env.items import RxTlpItem
from model import Kind, Tlp
from model.tlp import CPL_SC, FMT_3DW_DATA, FMT_3DW_NODATA, TYPE_CPL

HOST_ID = 0x0000


@dataclasses.dataclass
class Chunk:
    begin: int
    end: int
    status: int = CPL_SC
    poison: bool = False


@dataclasses.dataclass
class PendingRead:
    tlp: Tlp
    cycle: int
    chunks: list
    sent: int = 0
    dropped: bool = False

    @property
    def finished(self):
        return self.dropped or self.sent >= len(self.chunks)


def enabled_runs(tlp):
    """(address, bytes) runs of the enabled bytes of a write."""
    runs = []
    data = bytes(tlp.data)
    for index in range(tlp.len_dw * 4):
        dword, lane = divmod(index, 4)
        if tlp.len_dw == 1:
            be = tlp.first_be
        elif dword == 0:
            be = tlp.first_be
        elif dword == tlp.len_dw - 1:
            be = tlp.last_be
        else:
            be = 0xF
        if be >> lane & 1:
            address = tlp.addr + index
            if runs and runs[-1][0] + len(runs[-1][1]) == address:
                runs[-1][1].append(data[index])
            else:
                runs.append([address, bytearray([data[index]])])
    return runs


def split_points(begin, end, limit, boundary, mode, rng=None):
    """Chunks of [begin, end) for completions: at most `limit` bytes, inner ends on `boundary`."""
    chunks = []
    cursor = begin
    while cursor < end:
        if mode == "rcb":
            stop = min(end, (cursor // boundary + 1) * boundary)
        else:
            reach = cursor + limit - (cursor & 3)
            if end <= reach:
                stop = end
            else:
                stop = reach // boundary * boundary
                if mode == "random" and rng is not None:
                    first = (cursor // boundary + 1) * boundary
                    stop = rng.randrange(first, stop + 1, boundary)
        chunks.append(Chunk(cursor, stop))
        cursor = stop
    return chunks


class Completer:
    """Serves the bridge's requests on one side from that host's memory.

    Writes land in host memory in arrival order, and reads are answered from it when the test
    lets them go, with the split, order, status and poison the test chooses.
    """

    def __init__(self, test, side, mode="max", hold=False, interleave=False, gap=0):
        self.test = test
        self.env = test.env
        self.side = side
        self.ctl = test.env.ctl[side]
        self.host = test.env.hosts[side]
        self.mode = mode
        self.hold = hold
        self.interleave = interleave
        self.gap = gap
        self.reads = []
        self.writes = []
        self.inbox = []
        self.other = self.ctl.tx_forward
        self.ctl.tx_forward = self.take
        self.rng = test.rng
        self.shape = None
        self.task = cocotb.start_soon(self.run())

    def detach(self):
        self.ctl.tx_forward = self.other
        self.task.cancel()

    def take(self, item):
        tlp = Tlp.from_words(item.words)
        if tlp.kind in (Kind.MRD, Kind.MWR):
            self.inbox.append((tlp, self.env.cycle))
        else:
            self.other(item)

    def boundary(self):
        return 128 if self.ctl.cfg.rcb_128 else 64

    def limit(self):
        return 128 << self.ctl.cfg.max_payload

    def plan(self, tlp, cycle):
        begin = (tlp.addr & ~3) + (tlp.byte_addr & 3)
        count = tlp.read_bytes
        chunks = split_points(begin, begin + count, self.limit(), self.boundary(), self.mode, self.rng)
        pending = PendingRead(tlp, cycle, chunks)
        if self.shape is not None:
            self.shape(pending)
        return pending

    async def run(self):
        while True:
            while self.inbox:
                tlp, cycle = self.inbox.pop(0)
                if tlp.kind == Kind.MWR:
                    self.writes.append(tlp)
                    if not tlp.ep:
                        for address, data in enabled_runs(tlp):
                            await self.host.mem_write(address, bytes(data))
                else:
                    self.reads.append(self.plan(tlp, cycle))
            if not self.hold:
                await self.release_some()
            await self.env.cycles(1)

    async def release_some(self, predicate=None, limit=None):
        """Send completions of pending reads, one chunk of each per round when interleaving."""
        sent = 0
        while limit is None or sent < limit:
            ready = [p for p in self.reads if not p.finished and (predicate is None or predicate(p))]
            if not ready:
                break
            for pending in ready if self.interleave else ready[:1]:
                await self.send_chunk(pending)
                sent += 1
                if self.gap:
                    await self.env.cycles(self.gap)
                if limit is not None and sent >= limit:
                    break
        return sent

    async def release(self, predicate=None, limit=None):
        return await self.release_some(predicate, limit)

    async def send_chunk(self, pending):
        chunk = pending.chunks[pending.sent]
        tlp = pending.tlp
        end = pending.chunks[-1].end
        remaining = end - chunk.begin
        if chunk.status != CPL_SC:
            cpl = Tlp(fmt=FMT_3DW_NODATA, typ=TYPE_CPL, tc=tlp.tc, attr=tlp.attr, req_id=tlp.req_id, tag=tlp.tag,
                      cpl_id=HOST_ID, status=chunk.status, byte_count=remaining & 0xFFF,
                      addr=chunk.begin & 0x7F)
            pending.sent = len(pending.chunks)
        else:
            start_dw = chunk.begin & ~3
            stop_dw = (chunk.end + 3) & ~3
            data = await self.host.mem_read(start_dw, stop_dw - start_dw)
            cpl = Tlp(fmt=FMT_3DW_DATA, typ=TYPE_CPL, tc=tlp.tc, attr=tlp.attr, ep=int(chunk.poison),
                      length=((stop_dw - start_dw) // 4) & 0x3FF, req_id=tlp.req_id, tag=tlp.tag, cpl_id=HOST_ID,
                      status=CPL_SC, byte_count=remaining & 0xFFF, addr=chunk.begin & 0x7F, data=bytes(data))
            pending.sent += 1
        self.ctl.send(RxTlpItem(words=cpl.to_words(), bar=7))

    def send_raw(self, cpl):
        return self.ctl.send(RxTlpItem(words=cpl.to_words(), bar=7))


class CompletionCatcher:
    """Takes completions for raw reads of one side before they reach that host's root complex."""

    def __init__(self, test, side, tags):
        self.env = test.env
        self.ctl = test.env.ctl[side]
        self.tags = set(tags)
        self.got = {tag: [] for tag in self.tags}
        self.other = self.ctl.tx_forward
        self.ctl.tx_forward = self.take

    def detach(self):
        self.ctl.tx_forward = self.other

    def take(self, item):
        tlp = Tlp.from_words(item.words)
        if tlp.is_cpl and tlp.tag in self.tags:
            self.got[tlp.tag].append((tlp, self.env.cycle))
        else:
            self.other(item)

    def done(self, tag):
        for tlp, _ in self.got[tag]:
            if tlp.status != CPL_SC or not tlp.has_data:
                return True
            if tlp.byte_count <= tlp.len_dw * 4 - (tlp.addr & 3) and tlp.byte_count != 0:
                return True
            if tlp.byte_count == 0 and tlp.len_dw == 1024:
                return True
        return False

    def all_done(self, tags=None):
        return all(self.done(tag) for tag in (tags if tags is not None else self.tags))

    def data(self, tag):
        """Bytes returned for a tag, in order, and whether every completion was successful."""
        out = bytearray()
        good = bool(self.got[tag])
        for tlp, _ in self.got[tag]:
            if tlp.status != CPL_SC:
                good = False
                continue
            first = tlp.addr & 3
            count = min(tlp.byte_count or 4096, tlp.len_dw * 4 - first)
            out += bytes(tlp.data[first:first + count])
        return bytes(out), good

    def status(self, tag):
        statuses = [tlp.status for tlp, _ in self.got[tag]]
        return statuses[-1] if statuses else None
