from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from model import registers as regs
from model.readout import TYPE_SHOT
from model.records import RECORD_LENGTH, TYPE_DONE, TYPE_ERROR, Header, read_ring
from model.track import TYPE_TRACK

# AXI IDs of the rings (Interface specification, Ports)
RING_IDS = {regs.RING_TRACE: 1, regs.RING_REPORT: 2, regs.RING_READOUT: 3}
FIXED_LENGTH = {**RECORD_LENGTH, TYPE_TRACK: 3, 0x03: 3}


@dataclass
class WriteBurst:
    ident: int
    address: int
    beats: int
    issued: int  # cycle of the AW handshake
    words: list = field(default_factory=list)
    done: int = None  # cycle of the B handshake
    response: int = None
    last_beat: int = None  # cycle of the last W handshake

    def header(self):
        """The first word read as a record header, or None when it cannot be one."""
        if not self.words:
            return None
        return record_header(self.words[0])


def record_header(word):
    """A word read as a record header, or None when it cannot be one."""
    header = Header.from_word(word)
    if header.kind in FIXED_LENGTH and header.length != FIXED_LENGTH[header.kind]:
        return None
    if header.kind not in FIXED_LENGTH and header.kind not in (0x01, TYPE_SHOT):
        return None
    if header.length == 0:
        return None
    return header


class WriteWatch:
    """Every AXI write burst at the ports, with its data and the cycles of its address and response."""

    def __init__(self, dut, loop):
        self.dut = dut
        self.loop = loop
        self.bursts = []
        self._data = []  # bursts waiting for data, in address order
        self._words = []  # data beats not yet given to a burst, which may lead their address
        self._response = {}  # id -> bursts waiting for a response
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self._data.clear()
                self._words.clear()
                self._response.clear()
                continue
            cycle = self.loop.cycle
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                burst = WriteBurst(int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1, cycle)
                self.bursts.append(burst)
                self._data.append(burst)
                self._response.setdefault(burst.ident, []).append(burst)
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self._words.append((int(dut.m_axi_wdata.value), cycle))
            while self._data and self._words:
                burst = self._data[0]
                word, burst.last_beat = self._words.pop(0)
                burst.words.append(word)
                if len(burst.words) == burst.beats:
                    self._data.pop(0)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                waiting = self._response.get(int(dut.m_axi_bid.value), [])
                if waiting:
                    burst = waiting.pop(0)
                    burst.done = cycle
                    burst.response = int(dut.m_axi_bresp.value)

    def ring_bursts(self, ring):
        return [burst for burst in self.bursts if burst.ident == RING_IDS[ring]]

    def in_flight(self, ring=None):
        return [burst for burst in self.bursts if burst.done is None and (ring is None or burst.ident == RING_IDS[ring])]


def check_ring_order(board, records, tags, name, without_end=()):
    """Records of one ring, in ring order, for jobs that ran one after another.

    Each job's records must lie together, in push order, and end with its error record and
    then its done record, except for the tags in without_end, which must have neither.
    Returns the records of each tag.
    """
    runs = []
    for record in records:
        tag = record.header.tag
        if runs and runs[-1][0] == tag:
            runs[-1][1].append(record)
        else:
            runs.append((tag, [record]))
    seen = [tag for tag, _ in runs]
    expected = [tag for tag in tags if tag in seen]
    board.check(seen == expected, f"{name}: jobs on the ring in the order {[hex(t) for t in seen]}, pushed {[hex(t) for t in tags]}")
    per_tag = {}
    for tag, group in runs:
        per_tag.setdefault(tag, []).extend(group)
        kinds = [record.kind for record in group]
        if tag in without_end:
            board.check(TYPE_ERROR not in kinds and TYPE_DONE not in kinds, f"{name}: job {tag:#x}, which ends without end records, has records {[hex(k) for k in kinds]}")
            continue
        board.check(kinds[-2:] == [TYPE_ERROR, TYPE_DONE], f"{name}: job {tag:#x} records end with {[hex(k) for k in kinds[-4:]]}, expected error and done")
        board.check(kinds.count(TYPE_DONE) == 1 and kinds.count(TYPE_ERROR) == 1, f"{name}: job {tag:#x} has {kinds.count(TYPE_ERROR)} error and {kinds.count(TYPE_DONE)} done records")
    return per_tag


def check_no_late_writes(board, watch, ring, tags, name):
    """No write burst of a job's record completes after the burst of its done record."""
    done_at = {}
    for burst in watch.ring_bursts(ring):
        header = burst.header()
        if header is not None and header.kind == TYPE_DONE and burst.response == 0 and header.tag in tags:
            done_at.setdefault(header.tag, burst.done)
    late = []
    for burst in watch.ring_bursts(ring):
        header = burst.header()
        if header is None or header.tag not in done_at:
            continue
        if header.kind != TYPE_DONE and (burst.done is None or burst.done > done_at[header.tag]):
            late.append((header.tag, header.kind, hex(burst.address), burst.done, done_at[header.tag]))
    board.check(not late, f"{name}: records written after their job's done record (tag, type, address, response cycle, done cycle): {late}")
    return done_at


def end_fields(records):
    """Status of the done record and causes of the error record at the end of one job's records."""
    if len(records) < 2 or records[-1].kind != TYPE_DONE or records[-2].kind != TYPE_ERROR:
        return None, None
    # program error causes lie above the seven causes that Record.error() decodes
    return records[-1].done()["status"], records[-2].body[2] >> 34


async def side_run(apb, pulse):
    """(active, running tag, last tag, last status) of a side's RUN register."""
    value = await apb.read(regs.PULSE_RUN if pulse else regs.SWEEP_RUN)
    return bool(value & 0x100), value & 0xFF, (value >> 16) & 0xFF, (value >> 24) & 0xF


def answered_before(watch, ring, tag, cycle, kinds=None):
    """Records of a job whose writes were answered before a cycle, by their headers' types."""
    found = []
    for burst in watch.ring_bursts(ring):
        header = burst.header()
        if header is None or header.tag != tag or (kinds is not None and header.kind not in kinds):
            continue
        if burst.done is not None and burst.done < cycle:
            found.append(header.kind)
    return found


def ring_min_size(build, ring):
    """MIN_SIZE of a ring: twice its longest record, in bytes (Register map, Rings and bus)."""
    longest = {regs.RING_TRACE: build.num_slots + 1, regs.RING_REPORT: 7, regs.RING_READOUT: build.num_slots + 2}[ring]
    return 16 * longest


async def collect_ring(host, index, free=True):
    """New records of a ring since the last read, freeing them only when free is set.

    The host keeps its own read offset apart from the tail, so a ring that it leaves full is
    still read once per record, with sequence numbers checked.
    """
    ring = host.rings[index]
    start = getattr(ring, "read", ring.tail)
    head = await host.apb.read(regs.ring_base(index) + 8)
    records = read_ring(host.memory.word, ring.base, ring.size, start, head, ring.sequence)
    ring.sequence += len(records)
    ring.records += records
    ring.read = head
    if free:
        ring.tail = head
        await host.apb.write(regs.ring_base(index) + 12, head)
    return records
