from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from model.descriptor import Descriptor

# JOBS
@CoverPoint("top.job.type", xf=lambda job, outcome: job.job_type, bins=[0, 1, 2, 3])
@CoverPoint("top.job.comb", xf=lambda job, outcome: int(job.comb), bins=[0, 1])
@CoverPoint("top.job.divide", xf=lambda job, outcome: int(job.divide), bins=[0, 1])
@CoverPoint("top.job.trace_normalized", xf=lambda job, outcome: int(job.trace_normalized), bins=[0, 1])
@CoverPoint("top.job.repeats_log2", xf=lambda job, outcome: job.repeats_log2, bins=[0, 1, 2, 3, 4])
@CoverPoint(
    "top.job.points",
    xf=lambda job, outcome: job.points,
    bins=[(1, 63), (64, 255), (256, 512), (513, 1024)],
    rel=lambda value, limits: limits[0] <= value <= limits[1],
)
@CoverPoint(
    "top.job.dwell",
    xf=lambda job, outcome: job.dwell,
    bins=[(1, 15), (16, 64), (65, 4095), (4096, 4096)],
    rel=lambda value, limits: limits[0] <= value <= limits[1],
)
@CoverPoint("top.job.status", xf=lambda job, outcome: outcome, bins=[0, 1, 2, 3, 4, 5])
@CoverCross("top.job.type_x_status", items=["top.job.type", "top.job.status"])
def sample_job(job: Descriptor, outcome: int):
    pass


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
    if 0x100 <= address < 0x13C:
        return "config"
    if 0x138 <= address < 0x264:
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
