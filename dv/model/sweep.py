from dataclasses import dataclass, field

from .point import FLAG_ADC_OVER, FLAG_DAC_CLIP, FLAG_FLAGGED, FLAG_GAP, FLAG_RETRIED, FLAG_UNLOCK, block_float

MAX_CLIP_RETRIES = 3

# Tone generator latency from a step's first settle cycle to its first DAC beat
D_TONE = 8

# SEGMENT VERDICTS
VERDICT_RELEASE = 0
VERDICT_RETRY_LOWER = 1
VERDICT_RELEASED_CLIPPED = 2
VERDICT_WAIT_LOCK = 3
VERDICT_REMEASURE = 4
VERDICT_RELEASED_GAP = 5


@dataclass
class Measurement:
    """One measured step of one attempt: accumulators and raw flags per slot position."""

    step: int
    attenuation: int
    acc: list  # (acc_i, acc_q) per slot position
    flags: int
    unlocked: bool


def clip_window(first_settle, settle, integrate):
    """Port cycles (first, stop) whose DAC clip sets a step's dac_clip flag.

    The window opens with the step's own first beat on the DAC port, D_TONE cycles after
    its first settle cycle, so the tones played before the step never reach its flag. With
    a settle shorter than D_TONE it opens with the dwell.
    """
    return first_settle + min(D_TONE, settle), first_settle + settle + integrate


def integrate(adc_i, adc_q, valid, over, cosine, sine):
    """Accumulate one point over the integrated beats. Returns acc_i, acc_q and raw flags."""
    keep = valid
    y_i = adc_i * cosine + adc_q * sine
    y_q = adc_q * cosine - adc_i * sine
    acc_i = int(y_i[keep].sum())
    acc_q = int(y_q[keep].sum())
    flags = 0
    if (over & keep).any():
        flags |= FLAG_ADC_OVER
    if not valid.all():
        flags |= FLAG_GAP
    return acc_i, acc_q, flags


@dataclass
class SegmentOutcome:
    first: int
    last: int
    attempts: list = field(default_factory=list)  # lists of Measurement
    verdicts: list = field(default_factory=list)
    released: list = None
    attenuation: int = 0
    clip_retries: int = 0
    gap_retries: int = 0
    clipped_seen: bool = False
    unlock_seen: bool = False
    gap_seen: bool = False
    problems: list = field(default_factory=list)


def verdict(segment, attempt):
    """Decision at the end of one attempt of a segment."""
    clipped = any(m.flags & (FLAG_ADC_OVER | FLAG_DAC_CLIP) for m in attempt)
    unlocked = any(m.unlocked for m in attempt)
    gap = any(m.flags & FLAG_GAP for m in attempt)
    if unlocked:
        return VERDICT_WAIT_LOCK
    if clipped:
        return VERDICT_RETRY_LOWER if segment.clip_retries < MAX_CLIP_RETRIES else VERDICT_RELEASED_CLIPPED
    if gap:
        return VERDICT_REMEASURE if segment.gap_retries < 1 else VERDICT_RELEASED_GAP
    return VERDICT_RELEASE


def resolve_segment(segment):
    """Walk the attempts through the verdict table and pick the released points."""
    for index, attempt in enumerate(segment.attempts):
        decision = verdict(segment, attempt)
        segment.verdicts.append(decision)
        segment.clipped_seen |= decision in (VERDICT_RETRY_LOWER, VERDICT_RELEASED_CLIPPED)
        segment.unlock_seen |= decision == VERDICT_WAIT_LOCK
        segment.gap_seen |= any(m.flags & FLAG_GAP for m in attempt)
        segment.attenuation = attempt[0].attenuation
        if decision == VERDICT_RETRY_LOWER:
            segment.clip_retries += 1
        elif decision == VERDICT_REMEASURE:
            segment.gap_retries += 1
        if decision in (VERDICT_RELEASE, VERDICT_RELEASED_CLIPPED, VERDICT_RELEASED_GAP):
            if index != len(segment.attempts) - 1:
                segment.problems.append(
                    f"segment {segment.first // 16} measured {len(segment.attempts)} times, the model releases attempt {index + 1} (verdicts {segment.verdicts})"
                )
                continue
            segment.released = attempt
            return decision
    if segment.attempts and segment.released is None:
        segment.problems.append(f"segment {segment.first // 16} never released by the model after {len(segment.attempts)} attempts (verdicts {segment.verdicts})")
        segment.released = segment.attempts[-1]
    return None


def released_points(segment, repeats_log2):
    """Points of the released attempt with their final flags, per step and slot position."""
    extra = 0
    if len(segment.attempts) > 1:
        extra |= FLAG_RETRIED
    if segment.verdicts and segment.verdicts[-1] in (VERDICT_RELEASED_CLIPPED, VERDICT_RELEASED_GAP):
        extra |= FLAG_FLAGGED
    result = []
    for measurement in segment.released:
        flags = measurement.flags | extra
        if segment.unlock_seen:
            flags |= FLAG_UNLOCK
        row = [block_float(acc_i, acc_q, measurement.attenuation, repeats_log2, flags) for acc_i, acc_q in measurement.acc]
        result.append((measurement.step, row))
    return result


def segment_word(segment):
    return (
        (segment.attenuation & 3)
        | ((segment.clip_retries & 3) << 2)
        | ((segment.gap_retries & 3) << 4)
        | ((segment.verdicts[-1] & 7) << 6)
        | (int(segment.clipped_seen) << 9)
        | (int(segment.unlock_seen) << 10)
        | (int(segment.gap_seen) << 11)
    )

