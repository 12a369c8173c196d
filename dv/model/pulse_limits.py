import math

from .build import Build
from .nco import PHASE_MASK, SAMPLE_MAX, SAMPLE_MIN, phasor_int
from .readout import MAX_LENGTH, readout_drop


# FULL-SCALE WINDOWS
def still_word(build: Build):
    """Frequency word whose base phase returns to itself every cycle, so each lane keeps its phasor."""
    return (1 << 32) // build.lanes & PHASE_MASK


def lane_phasors(build: Build, word, base=0):
    return [phasor_int((base + lane * word) & PHASE_MASK) for lane in range(build.lanes)]


def full_scale_beat(phasors, sign):
    """ADC lanes at full scale that push both lane sums of the mixed beat towards sign (+1 or -1).

    A lane whose phasor lies nearer the real axis drives I and Q straight, one nearer the
    imaginary axis drives them crossed, so the I and Q sums both reach full scale at once.
    """
    def rail(direction):
        return SAMPLE_MAX if direction > 0 else SAMPLE_MIN

    adc_i = []
    adc_q = []
    for cosine, sine in phasors:
        if abs(cosine) >= abs(sine):
            direction = sign * (1 if cosine >= 0 else -1)
            adc_i.append(rail(direction))
            adc_q.append(rail(direction))
        else:
            direction = sign * (1 if sine >= 0 else -1)
            adc_q.append(rail(direction))
            adc_i.append(rail(-direction))
    return adc_i, adc_q


def integral_bound(build: Build):
    """Largest |Z| of one component that the window limits allow: the rounded lane sum at
    full scale and the best phase, times the largest weight, over the longest window."""
    lane_sum = build.lanes * -SAMPLE_MIN * SAMPLE_MAX * math.sqrt(2)
    rounded = math.ceil(lane_sum / 2 ** readout_drop(build))
    return MAX_LENGTH * -SAMPLE_MIN * rounded


# SHOT RECORD DROPS
def engine_drop_fields(written, first_index=0):
    """Auxiliary field of each written shot record when the ring drops none.

    Every shot between two written records was then dropped in the engine and counts in
    the later record, saturating at 255.
    """
    fields = []
    previous = first_index - 1
    for index in written:
        fields.append(min(index - previous - 1, 255))
        previous = index
    return fields


def uncounted_drops(shots, written, shot_drops):
    """Shot records dropped and not counted in SHOT_DROPS, which counts drops in the engine and on the ring."""
    return shots - len(written) - shot_drops


# WINDOWS WITHOUT A VALID BEAT
class ZeroForEmptyWindow(dict):
    """Last integrals handed to acquisition_result: a window without a valid beat integrates to zero.

    The integral is the sum of the window's valid beats only, so no earlier window or sweep
    point shows through.
    """

    def get(self, slot, default=None):
        return (0, 0)
