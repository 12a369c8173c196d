from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model import registers as regs
from model.descriptor import JOB_READOUT, Descriptor
from model.records import STATUS_DESCRIPTOR, TYPE_DONE

from .job_end import RING_IDS, record_header

# JOBS
@CoverPoint("top.job.type", xf=lambda job_type, status: job_type, bins=[0, 1, 2, 3])
@CoverPoint("top.job.status", xf=lambda job_type, status: status, bins=[0, 1, 2, 3, 4, 5, 7])
@CoverCross("top.job.type_x_status", items=["top.job.type", "top.job.status"])
def sample_job_end(job_type, status):
    pass


@CoverPoint("top.job.comb", xf=lambda job: int(job.comb), bins=[0, 1])
@CoverPoint("top.job.divide", xf=lambda job: int(job.divide), bins=[0, 1])
@CoverPoint("top.job.trace_normalized", xf=lambda job: int(job.trace_normalized), bins=[0, 1])
@CoverPoint("top.job.repeats_log2", xf=lambda job: job.repeats_log2, bins=[0, 1, 2, 3, 4])
@CoverPoint(
    "top.job.points",
    xf=lambda job: job.points,
    bins=[(1, 63), (64, 255), (256, 512), (513, 1024)],
    rel=lambda value, limits: limits[0] <= value <= limits[1],
)
@CoverPoint(
    "top.job.dwell",
    xf=lambda job: job.dwell,
    bins=[(1, 15), (16, 64), (65, 4095), (4096, 4096)],
    rel=lambda value, limits: limits[0] <= value <= limits[1],
)
def sample_sweep_job(job: Descriptor):
    pass


def sweep_descriptor(words):
    control = words[0]
    return Descriptor(
        job_type=control & 3,
        comb=bool(control >> 2 & 1),
        divide=bool(control >> 3 & 1),
        trace_normalized=bool(control >> 4 & 1),
        tag=control >> 8 & 0xFF,
        repeats_log2=control >> 16 & 7,
        points=words[1] >> 16 & 0x7FF,
        dwell=words[4] >> 16 & 0x1FFF,
    )


SWEEP = "sweep"
PULSE = "pulse"
RUN_REGISTERS = {regs.SWEEP_RUN: SWEEP, regs.PULSE_RUN: PULSE}
END_RINGS = {regs.RING_REPORT: SWEEP, regs.RING_READOUT: PULSE}
END_RING_IDS = {RING_IDS[ring]: side for ring, side in END_RINGS.items()}
SETTLE_CYCLES = 16  # margin around a dispatch that the ports only bound


@dataclass
class PushedJob:
    words: list
    side: str
    pushed: float  # ns
    done_answered: float = None  # the memory answered its done record's write
    done_handed: float = None  # that answer has left the memory's queue
    doubtful: bool = False  # a flush may have removed it

    @property
    def tag(self):
        return self.words[0] >> 8 & 0xFF


class JobMonitor:
    """Samples every job end seen at the ports with the descriptor the host pushed for it.

    The descriptor is taken from the APB writes to DESC0 to DESC7, byte by byte under the
    strobes, and PUSH. An end is a done record read from a ring, or a new tag and status in
    a side's RUN register, which is the only trace of a job whose records cannot be written
    (a bus fault). The end is matched to the oldest pushed job of its side with that tag,
    and older jobs of the side are dropped, because a side ends its jobs in order and a
    lost job leaves no end.

    A flush removes the jobs that have not started, so the monitor drops them at the flush.
    Which jobs had started is replayed from the dispatch rules: the queue starts its head
    once the head's side is idle and nothing overtakes it. A side is taken as busy until
    the memory has answered the write of its job's done record. A job whose start lies
    within SETTLE_CYCLES of the flush is kept as doubtful, and an end that could belong to
    it or to a later job of the same tag is counted in unattributed and not sampled.
    """

    def __init__(self, read_word=None, clock_ns=10.4):
        self.read_word = read_word
        self.settle_ns = SETTLE_CYCLES * clock_ns
        self.reset()

    def reset(self):
        self.staged = [0] * 8
        self.queue = []  # pushed jobs of both sides whose end has not been seen, in push order
        self.last_end = {SWEEP: (0, 0), PULSE: (0, 0)}
        self.unattributed = 0

    async def watch_reset(self, rst_n):
        while True:
            await FallingEdge(rst_n)
            self.reset()

    def side_jobs(self, side):
        return [job for job in self.queue if job.side == side]

    # APB
    def apb_access(self, write, address, data, error, strobe):
        if error:
            return
        if write and regs.DESC <= address < regs.DESC + 32 and address % 4 == 0:
            index = (address - regs.DESC) // 4
            mask = sum(0xFF << 8 * byte for byte in range(4) if strobe >> byte & 1)
            self.staged[index] = (self.staged[index] & ~mask | data & mask) & 0xFFFFFFFF
        elif write and address == regs.PUSH:
            side = PULSE if self.staged[0] & 3 >= JOB_READOUT else SWEEP
            self.queue.append(PushedJob(list(self.staged), side, get_sim_time(unit="ns")))
        elif write and address == regs.CMD and strobe & 1 and data & regs.CMD_FLUSH:
            self.flush(get_sim_time(unit="ns"))
        elif not write and address in RUN_REGISTERS:
            side = RUN_REGISTERS[address]
            end = (data >> 16 & 0xFF, data >> 24 & 0xF)
            if end != self.last_end[side]:
                self.job_end(side, *end)

    # AXI
    def write_answered(self, ident, address, beats, response, handed):
        """A write burst answered by the memory. A done record in it marks its job's done."""
        side = END_RING_IDS.get(ident)
        if side is None or response != 0 or self.read_word is None:
            return
        offset = 0
        while offset < beats:
            header = record_header(self.read_word(address + 8 * offset))
            if header is None:
                return
            if header.kind == TYPE_DONE:
                self.done_answered(side, header.tag, handed)
            offset += header.length

    def done_answered(self, side, tag, handed):
        now = get_sim_time(unit="ns")
        jobs = [job for job in self.side_jobs(side) if job.done_answered is None]
        tags = [job.tag for job in jobs]
        if tag not in tags:
            return
        index = tags.index(tag)
        if jobs[index].doubtful and tag in tags[index + 1 :]:
            return  # either of them may have ended
        for ended in jobs[:index]:
            # ended before it without a done record
            ended.done_answered = ended.done_handed = now
        job = jobs[index]
        job.done_answered = now

        async def hand_over():
            await handed()
            job.done_handed = get_sim_time(unit="ns")

        cocotb.start_soon(hand_over())

    # FLUSH
    def flush(self, now):
        kept = []
        last = {SWEEP: None, PULSE: None}  # latest job of each side that started or may have
        blocked = False  # a job that surely waited: nothing behind it started
        doubt = False  # a job that may have waited
        head_ready = 0.0
        for job in self.queue:
            previous = last[job.side]
            if job.done_answered is not None:
                kept.append(job)
                last[job.side] = job
                head_ready = job.pushed
                continue
            if blocked or previous is not None and previous.done_answered is None:
                blocked = True
                continue
            ready = max(job.pushed, head_ready)
            if previous is not None:
                ready = None if previous.done_handed is None else max(ready, previous.done_handed)
            if doubt or ready is None or now - ready < self.settle_ns:
                job.doubtful = True
                doubt = True
            kept.append(job)
            last[job.side] = job
            head_ready = job.pushed if ready is None else ready
        self.queue = kept

    # JOB ENDS
    def ring_records(self, ring, records):
        side = END_RINGS.get(ring)
        if side is None:
            return
        for record in records:
            if record.kind == TYPE_DONE:
                self.job_end(side, record.header.tag, record.done()["status"])

    def job_end(self, side, tag, status):
        self.last_end[side] = (tag, status)
        jobs = self.side_jobs(side)
        for index, job in enumerate(jobs):
            if job.tag != tag:
                continue
            for ended in jobs[: index + 1]:
                self.queue.remove(ended)
            if job.doubtful and job.done_answered is None and any(later.tag == tag for later in jobs[index + 1 :]):
                self.unattributed += 1
                return
            sample_job_end(job.words[0] & 3, status)
            if side == SWEEP and status != STATUS_DESCRIPTOR:
                sample_sweep_job(sweep_descriptor(job.words))
            return


# APB
@CoverPoint("top.apb.kind", xf=lambda write, group, error: int(write), bins=[0, 1])
@CoverPoint(
    "top.apb.group",
    xf=lambda write, group, error: group,
    bins=["control", "queue", "status", "config", "ring", "tone", "memory", "unmapped"],
)
@CoverPoint("top.apb.error", xf=lambda write, group, error: int(error), bins=[0, 1])
@CoverCross("top.apb.kind_x_group_x_error", items=["top.apb.kind", "top.apb.group", "top.apb.error"])
def sample_apb(write, group, error):
    pass


def register_group(address):
    if address < 0x020:
        return "control"
    if address < 0x050:
        return "queue"
    if address < 0x070:
        return "status"
    if 0x100 <= address < 0x13C or 0x140 <= address < 0x154:
        return "config"
    if 0x138 <= address < 0x268:
        return "ring"
    if 0x400 <= address < 0x700:
        return "tone"
    if 0x800 <= address < 0x80C:
        return "memory"
    return "unmapped"


# AXI
@CoverPoint("top.axi.response", xf=lambda write, response: response, bins=[0, 2, 3])
@CoverPoint("top.axi.direction", xf=lambda write, response: int(write), bins=[0, 1])
@CoverCross("top.axi.direction_x_response", items=["top.axi.direction", "top.axi.response"])
def sample_axi(write, response):
    pass


# SEGMENTS AND POINTS
@CoverPoint("top.segment.verdict", xf=lambda word: (word >> 6) & 7, bins=[0, 2, 5])
@CoverPoint("top.segment.clip_retries", xf=lambda word: (word >> 2) & 3, bins=[0, 1, 2, 3])
@CoverPoint("top.segment.unlock_seen", xf=lambda word: (word >> 10) & 1, bins=[0, 1])
@CoverPoint("top.segment.gap_seen", xf=lambda word: (word >> 11) & 1, bins=[0, 1])
def sample_segment(word):
    pass


@CoverPoint(
    "top.point.flag",
    xf=lambda flags: [name for bit, name in POINT_FLAGS if flags >> bit & 1] or ["none"],
    rel=lambda names, flag: flag in names,
    bins=["none", "adc_over", "dac_clip", "gap", "unlock", "clamp", "retried", "flagged"],
    inj=False,
)
def sample_point(flags):
    pass


POINT_FLAGS = [(7, "adc_over"), (6, "dac_clip"), (5, "gap"), (4, "unlock"), (3, "clamp"), (2, "retried"), (1, "flagged")]


# FIT RECORDS
FIT_STATUS = [(0, "flagged_points"), (1, "degenerate"), (2, "no_crossing"), (3, "ambiguous"), (4, "qi_not_positive"), (5, "no_lo"), (6, "residual_high"), (7, "no_result")]
FIT_WINDOWS = ["first", "remeasure", "wide", "wide_remeasure"]


@CoverPoint(
    "top.fit.status",
    xf=lambda status, kind, lower, downward: [name for bit, name in FIT_STATUS if status >> bit & 1] or ["none"],
    rel=lambda names, status: status in names,
    bins=["none", "flagged_points", "degenerate", "no_crossing", "ambiguous", "qi_not_positive", "no_lo", "residual_high", "no_result"],
    inj=False,
)
@CoverPoint("top.fit.window", xf=lambda status, kind, lower, downward: FIT_WINDOWS[kind], bins=FIT_WINDOWS)
@CoverPoint("top.fit.sideband", xf=lambda status, kind, lower, downward: "lower" if lower else "upper", bins=["upper", "lower"])
@CoverPoint("top.fit.step", xf=lambda status, kind, lower, downward: "downward" if downward else "upward", bins=["upward", "downward"])
def sample_fit(status, kind, lower, downward):
    pass


# RINGS AND EVENTS
@CoverPoint(
    "top.event",
    xf=lambda name: name,
    bins=[
        "ring_wrap_pad",
        "trace_ring_full",
        "queue_full",
        "host_abort",
        "watchdog",
        "reset_mid_apb",
        "reset_mid_axi",
        "lo_unlock",
        "adc_gap",
        "near_zero_reference",
        "close_resonances",
        "bus_fault",
        "track_hold",
        "track_retune",
        "track_lost",
        "track_wide_research",
        "track_unlock_remeasure",
    ],
)
def sample_event(name):
    pass


def export(path):
    coverage_db.export_to_yaml(filename=str(path))
