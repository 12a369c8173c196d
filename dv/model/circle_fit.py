import math
from dataclasses import dataclass, field, replace

import numpy as np

from .nco import to_signed

WORD_MASK = 0xFFFFFFFF
TYPE_FIT = 0x08
FIT_WORDS = 7

# STATUS BITS
FLAGGED_POINTS = 1 << 0
DEGENERATE = 1 << 1
NO_CROSSING = 1 << 2
AMBIGUOUS = 1 << 3
QI_NOT_POSITIVE = 1 << 4
NO_LO = 1 << 5
RESIDUAL_HIGH = 1 << 6
NO_RESULT = 1 << 7

STATUS_NAMES = {
    FLAGGED_POINTS: "flagged points",
    DEGENERATE: "degenerate",
    NO_CROSSING: "no crossing",
    AMBIGUOUS: "ambiguous crossing",
    QI_NOT_POSITIVE: "Qi not positive",
    NO_LO: "no LO frequency",
    RESIDUAL_HIGH: "residual high",
    NO_RESULT: "no result",
}

# WINDOW KINDS
FIRST = 0
REMEASURE = 1
WIDE = 2
WIDE_REMEASURE = 3

# adc_over, gap, unlock, clamp and flagged
FIT_FLAG_MASK = (1 << 7) | (1 << 5) | (1 << 4) | (1 << 3) | (1 << 1)
LOWER_SIDEBAND = 1 << 31
LO_MASK = (1 << 31) - 1
LO_UNIT = 1 << 16

# RECORD FORMATS
Q_FRAC = 8
D_FRAC = 30
RHO_FRAC = 24
F0_FRAC = 16
MANT_BITS = 24
U32_MAX = WORD_MASK
UMANT_MAX = (1 << MANT_BITS) - 1
SMANT_MIN = -(1 << (MANT_BITS - 1))
SMANT_MAX = (1 << (MANT_BITS - 1)) - 1

# Determinant floor relative to the squared mean second moment, and the
# radius floor in mantissa units at the common scale (2^-12 of full scale)
DET_FLOOR = 2.0**-20
RADIUS_FLOOR = 2.0**11

LEVELS = (math.pi / 2, 0.0, -math.pi / 2)

# Targets of the fit against the double-precision fit
TARGETS = {
    "f0_steps": 0.01,
    "ql_rel": 0.001,
    "qc_rel": 0.001,
    "d_rel": 0.0003,
    "phi_deg": 0.02,
    "inv_qi_ql": 0.001,
}


def status_text(status):
    names = [name for bit, name in STATUS_NAMES.items() if status & bit]
    return ", ".join(names) if names else "ok"


def wrap(angle):
    """Angle taken into [-pi, pi)."""
    return (angle + math.pi) % (2 * math.pi) - math.pi


def round_half_up(value):
    return math.floor(value + 0.5)


def unsigned_field(value, fraction_bits, maximum=U32_MAX):
    return min(maximum, max(0, round_half_up(value * 2.0**fraction_bits)))


def signed_field(value, bits):
    limit = 1 << (bits - 1)
    return min(limit - 1, max(-limit, round_half_up(value)))


@dataclass
class FitResult:
    status: int = 0
    window: int = 0
    points: int = 0
    f0_word: int = 0
    f0_frac: int = 0
    ql: int = 0
    qc: int = 0
    qi: int = 0
    phi: int = 0
    diameter: int = 0
    p_mag: int = 0
    residual: int = 0
    radius: int = 0
    centre_i: int = 0
    centre_q: int = 0
    exp: int = 0
    slot: int = 0

    # Values before rounding, or the values that the fields stand for
    k0: float = 0.0  # entry position of the resonance
    f0_offset: float = 0.0  # k0 minus the whole steps in f0_word, in steps
    ql_value: float = 0.0
    qc_value: float = 0.0
    qi_value: float = 0.0
    inv_qi_value: float = 0.0
    phi_value: float = 0.0  # radians
    d_value: float = 0.0
    residual_value: float = 0.0
    radius_value: float = 0.0  # in point word units
    p_mag_value: float = 0.0
    centre_value: complex = 0j
    p_value: complex = 0j

    # Intermediate values of the model
    scale: int = 0
    width_steps: float = 0.0
    theta_r: float = 0.0
    tangent: float = 0.0
    crossings: dict = field(default_factory=dict)

    @property
    def fields(self):
        return {name: getattr(self, name) for name in RECORD_FIELDS}


RECORD_FIELDS = (
    "status", "window", "points", "f0_word", "f0_frac", "ql", "qc", "qi", "phi",
    "diameter", "p_mag", "residual", "radius", "centre_i", "centre_q", "exp",
)


def no_result():
    return FitResult(status=NO_RESULT)


# WINDOW ORDER

def lower_sideband(lo_freq):
    return bool(lo_freq & LOWER_SIDEBAND)


def rf_reversed(lo_freq, step):
    return lower_sideband(lo_freq) != bool(step & (1 << 31))


def rf_frequency(word, lo_freq):
    """RF frequency in frequency words of a baseband word read as signed."""
    sign = -1 if lower_sideband(lo_freq) else 1
    return LO_UNIT * (lo_freq & LO_MASK) + sign * word


# FIT

def fit_window(words, first_freq, step, lo_freq, residual_limit, window_kind):
    """Double-precision circle fit of one window of point words in step order.

    Each word is (mant_i, mant_q, exp, flags) as in a trace point word, not
    yet conjugated for the lower sideband.
    """
    count = len(words)
    result = FitResult(window=window_kind & 3, points=count)
    if any(flags & FIT_FLAG_MASK for _, _, _, flags in words):
        result.status = FLAGGED_POINTS
        return result

    # COMMON SCALE
    scale = max(exp for _, _, exp, _ in words)
    values = np.array([complex(i, q) * 2.0 ** (exp - scale) for i, q, exp, _ in words])
    if lower_sideband(lo_freq):
        values = np.conj(values)
    reversed_order = rf_reversed(lo_freq, step)
    z = values[::-1] if reversed_order else values
    result.scale = scale
    result.exp = scale + 1

    # MEAN AND MOMENTS
    mean = z.mean()
    u = (z - mean).real
    v = (z - mean).imag
    w = u * u + v * v
    suu, svv, suv = np.sum(u * u), np.sum(v * v), np.sum(u * v)
    suw, svw = np.sum(u * w), np.sum(v * w)

    # CENTRE
    det = suu * svv - suv * suv
    if det <= DET_FLOOR * ((suu + svv) / 2) ** 2:
        return _degenerate(result)
    centre = mean + complex((svv * suw - suv * svw) / (2 * det), (suu * svw - suv * suw) / (2 * det))

    # RADIUS AND RESIDUAL
    offsets = z - centre
    radii = np.abs(offsets)
    angles = np.angle(offsets)
    radius = float(radii.mean())
    if radius <= RADIUS_FLOOR:
        return _degenerate(result)
    rho = math.sqrt(max(0.0, float(np.mean(radii * radii)) - radius * radius)) / radius
    result.radius_value = radius * 2.0**scale
    result.centre_value = centre * 2.0**scale
    result.residual_value = rho
    result.radius = min(UMANT_MAX, round_half_up(radius / 2))
    result.centre_i = signed_field(centre.real / 2, MANT_BITS)
    result.centre_q = signed_field(centre.imag / 2, MANT_BITS)
    result.residual = unsigned_field(rho, RHO_FRAC)
    if result.residual > residual_limit:
        result.status |= RESIDUAL_HIGH

    # REFERENCE ANGLE
    theta_r = angles[0] + wrap(angles[-1] - angles[0]) / 2 + math.pi
    psi = np.array([wrap(angle - theta_r) for angle in angles])
    result.theta_r = theta_r

    # CROSSINGS
    firsts = []
    for level in LEVELS:
        found = []
        for t in range(count - 1):
            a, b = psi[t], psi[t + 1]
            if ((a >= level > b) or (a < level <= b)) and abs(a - b) < math.pi:
                found.append(t + (a - level) / (a - b))
        result.crossings[level] = found
        firsts.append(found[0] if found else None)
    if any(len(found) > 1 for found in result.crossings.values()):
        result.status |= AMBIGUOUS
    if None in firsts or not firsts[0] < firsts[1] < firsts[2]:
        result.status |= NO_CROSSING
        return result
    p_minus, p_mid, p_plus = firsts

    # CLOSED FORM
    span = p_plus - p_minus
    bend = p_plus + p_minus - 2 * p_mid
    tangent = -bend / span
    width = span * (1 - tangent**2) / (1 + tangent**2)
    p0 = p_mid + tangent * width / 2
    theta_res = theta_r - 2 * math.atan(tangent)
    p_point = centre - radius * complex(math.cos(theta_res), math.sin(theta_res))
    result.tangent = tangent
    result.width_steps = width
    result.p_value = p_point * 2.0**scale

    # RESONANCE FREQUENCY
    k0 = (count - 1 - p0) if reversed_order else p0
    rounded = round_half_up(k0 * 2**F0_FRAC)
    whole = rounded >> F0_FRAC
    result.k0 = k0
    result.f0_offset = k0 - whole
    result.f0_word = (first_freq + whole * step) & WORD_MASK
    result.f0_frac = rounded & ((1 << F0_FRAC) - 1)

    # QUALITY FACTORS
    step_signed = to_signed(step, 32)
    fwhm = width * abs(step_signed)
    f0_rf = rf_frequency(to_signed(first_freq, 32) + k0 * step_signed, lo_freq)
    p_mag = abs(p_point)
    d = 2 * radius / p_mag
    phi = float(np.angle((p_point - centre) / p_point))
    qi_denominator = 1 - d * math.cos(phi)
    result.p_mag_value = p_mag * 2.0**scale
    result.p_mag = min(UMANT_MAX, round_half_up(p_mag / 2))
    result.d_value = d
    result.diameter = unsigned_field(d, D_FRAC)
    result.phi_value = phi
    result.phi = to_signed(round_half_up(phi / (2 * math.pi) * 2.0**32), 32)
    if qi_denominator <= 0:
        result.status |= QI_NOT_POSITIVE
    if not lo_freq & LO_MASK:
        result.status |= NO_LO
        return result

    ql = f0_rf / fwhm
    qc = ql / d
    result.ql_value = ql
    result.qc_value = qc
    result.inv_qi_value = 1 / ql - math.cos(phi) / qc
    result.ql = unsigned_field(ql, Q_FRAC)
    result.qc = unsigned_field(qc, Q_FRAC)
    if qi_denominator > 0:
        result.qi_value = ql / qi_denominator
        result.qi = unsigned_field(result.qi_value, Q_FRAC)
    return result


def _degenerate(result):
    cleared = FitResult(status=DEGENERATE, window=result.window, points=result.points, scale=result.scale)
    return cleared


# FIT RECORD

def record_words(result, slot, tag=0):
    """The seven words of a FIT record, sequence number left zero."""
    info = (result.status & 0xFF) | ((result.window & 3) << 8)
    header = TYPE_FIT | (FIT_WORDS << 8) | ((tag & 0xFF) << 16) | ((slot & 0xFF) << 24) | (info << 48)
    return [
        header,
        (result.f0_word & WORD_MASK) | ((result.f0_frac & 0xFFFF) << 32) | ((result.points & 0x7FF) << 48),
        (result.ql & WORD_MASK) | ((result.qc & WORD_MASK) << 32),
        (result.qi & WORD_MASK) | ((result.phi & WORD_MASK) << 32),
        (result.diameter & WORD_MASK) | ((result.p_mag & UMANT_MAX) << 32),
        (result.residual & WORD_MASK) | ((result.radius & UMANT_MAX) << 32),
        ((result.centre_i & UMANT_MAX) << 40) | ((result.centre_q & UMANT_MAX) << 16) | ((result.exp & 0xFF) << 8),
    ]


def decode_fit_record(words):
    """FitResult of the seven words of a FIT record, header first."""
    if len(words) != FIT_WORDS:
        raise ValueError(f"a FIT record has {FIT_WORDS} words, got {len(words)}")
    header = words[0]
    if header & 0xFF != TYPE_FIT or (header >> 8) & 0xFF != FIT_WORDS:
        raise ValueError(f"not a FIT record header: {header:#018x}")
    info = header >> 48
    result = FitResult(
        status=info & 0xFF,
        window=(info >> 8) & 3,
        slot=(header >> 24) & 0xFF,
        f0_word=words[1] & WORD_MASK,
        f0_frac=(words[1] >> 32) & 0xFFFF,
        points=(words[1] >> 48) & 0x7FF,
        ql=words[2] & WORD_MASK,
        qc=words[2] >> 32,
        qi=words[3] & WORD_MASK,
        phi=to_signed(words[3] >> 32, 32),
        diameter=words[4] & WORD_MASK,
        p_mag=(words[4] >> 32) & UMANT_MAX,
        residual=words[5] & WORD_MASK,
        radius=(words[5] >> 32) & UMANT_MAX,
        centre_i=to_signed(words[6] >> 40, MANT_BITS),
        centre_q=to_signed(words[6] >> 16, MANT_BITS),
        exp=to_signed(words[6] >> 8, 8),
    )
    return with_values(result)


def with_values(result):
    """The result with the values that its integer fields stand for."""
    unit = 2.0**result.exp
    ql = result.ql / 2**Q_FRAC
    qc = result.qc / 2**Q_FRAC
    qi = result.qi / 2**Q_FRAC
    phi = result.phi / 2.0**32 * 2 * math.pi
    if qi > 0:
        inv_qi = 1 / qi
    elif ql > 0 and qc > 0:
        inv_qi = 1 / ql - math.cos(phi) / qc
    else:
        inv_qi = 0.0
    return replace(
        result,
        f0_offset=result.f0_frac / 2**F0_FRAC,
        ql_value=ql,
        qc_value=qc,
        qi_value=qi,
        inv_qi_value=inv_qi,
        phi_value=phi,
        d_value=result.diameter / 2**D_FRAC,
        residual_value=result.residual / 2**RHO_FRAC,
        radius_value=result.radius * unit,
        p_mag_value=result.p_mag * unit,
        centre_value=complex(result.centre_i, result.centre_q) * unit,
        scale=result.exp - 1,
    )


# COMPARISON

@dataclass
class Error:
    value: float
    limit: float

    @property
    def ok(self):
        return abs(self.value) <= self.limit


def compare(design, model, step):
    """Errors of a design result against the model, in the units of the accuracy targets.

    Only the fields that both results carry are compared. Each entry holds the
    error and its limit.
    """
    errors = {}
    located = not model.status & (FLAGGED_POINTS | DEGENERATE | NO_CROSSING)
    located = located and not design.status & (FLAGGED_POINTS | DEGENERATE | NO_CROSSING)
    if not located:
        return errors

    step_signed = to_signed(step, 32)
    if step_signed:
        word_steps = to_signed((design.f0_word - model.f0_word) & WORD_MASK, 32) / step_signed
        errors["f0_steps"] = Error(word_steps + design.f0_offset - model.f0_offset, TARGETS["f0_steps"])
    errors["d_rel"] = Error(_relative(design.d_value, model.d_value), TARGETS["d_rel"])
    errors["phi_deg"] = Error(math.degrees(wrap(design.phi_value - model.phi_value)), TARGETS["phi_deg"])
    if model.ql_value > 0 and not (design.status | model.status) & NO_LO:
        errors["ql_rel"] = Error(_relative(design.ql_value, model.ql_value), TARGETS["ql_rel"])
        errors["qc_rel"] = Error(_relative(design.qc_value, model.qc_value), TARGETS["qc_rel"])
        errors["inv_qi_ql"] = Error((design.inv_qi_value - model.inv_qi_value) * model.ql_value, TARGETS["inv_qi_ql"])
    return errors


def _relative(value, reference):
    return (value - reference) / reference if reference else math.inf


# NOTCH MODEL

def notch_s21(f, f0, ql, qc_abs, phi, a=1.0, alpha=0.0):
    """Notch resonator transmission with the cable delay removed."""
    f = np.asarray(f, dtype=float)
    detuning = (f - f0) / f0
    return a * np.exp(1j * alpha) * (1 - (ql / qc_abs) * np.exp(1j * phi) / (1 + 2j * ql * detuning))


@dataclass
class NotchFit:
    f0: float
    ql: float
    qc_abs: float
    phi: float
    a: float
    alpha: float
    cost: float = 0.0
    success: bool = True


def scipy_fit(freqs, points):
    """Least-squares fit of the full notch model to complex points, no circle fit inside.

    freqs are RF frequencies in any unit, points are S21 in that orientation.
    """
    from scipy.optimize import least_squares

    freqs = np.asarray(freqs, dtype=float)
    points = np.asarray(points, dtype=complex)
    order = np.argsort(freqs)
    freqs, points = freqs[order], points[order]

    # START VALUES
    far = (points[0] + points[-1]) / 2
    distance = np.abs(points - far)
    deepest = int(np.argmax(distance))
    f_start = freqs[deepest]
    inside = freqs[distance >= distance[deepest] / math.sqrt(2)]
    width = max(inside[-1] - inside[0], abs(freqs[1] - freqs[0]))
    ql_start = f_start / width
    depth = min(0.95, distance[deepest] / abs(far))
    qc_start = ql_start / depth
    gain = abs(far)

    # The offset is fitted in units of the start linewidth and the gain
    # relative to the data, which keeps every parameter near unity.
    def model(params):
        offset, log_ql, log_qc, phi, gain_i, gain_q = params
        f0 = f_start + offset * width
        return notch_s21(freqs, f0, math.exp(log_ql), math.exp(log_qc), phi, 1.0) * complex(gain_i, gain_q) * gain

    def residuals(params):
        error = (model(params) - points) / gain
        return np.concatenate([error.real, error.imag])

    start = [0.0, math.log(ql_start), math.log(qc_start), 0.0, far.real / gain, far.imag / gain]
    fit = least_squares(residuals, start, method="lm", xtol=1e-14, ftol=1e-14, gtol=1e-14, max_nfev=20000)
    offset, log_ql, log_qc, phi, gain_i, gain_q = fit.x
    a = complex(gain_i, gain_q) * gain
    return NotchFit(
        f0=f_start + offset * width,
        ql=math.exp(log_ql),
        qc_abs=math.exp(log_qc),
        phi=wrap(phi),
        a=abs(a),
        alpha=float(np.angle(a)),
        cost=float(fit.cost),
        success=bool(fit.success),
    )


# SEEDED WINDOWS

@dataclass
class Resonator:
    f0: float  # baseband frequency word of the resonance
    ql: float
    qc_abs: float
    phi: float = 0.0
    gain: float = 2.0**30  # off-resonance magnitude in point word units
    alpha: float = 0.0

    @property
    def d(self):
        return self.ql / self.qc_abs

    @property
    def inv_qi(self):
        return 1 / self.ql - math.cos(self.phi) / self.qc_abs

    def linewidth(self, lo_freq):
        """Linewidth in baseband frequency words."""
        return rf_frequency(self.f0, lo_freq) / self.ql


def quantize(value, flags=0):
    """Point word of a complex value, the larger mantissa magnitude in [2^22, 2^23)."""
    top = max(abs(value.real), abs(value.imag))
    if top == 0:
        return (0, 0, 0, flags)
    exp = math.floor(math.log2(top)) - 22
    while True:
        scale = 2.0**-exp
        mant_i = round_half_up(value.real * scale)
        mant_q = round_half_up(value.imag * scale)
        if max(abs(mant_i), abs(mant_q)) < (1 << 23):
            break
        exp += 1
    return (mant_i, mant_q, exp, flags)


def window_freqs(first_freq, step, points):
    """Baseband words of the window entries, read as signed and without wrap."""
    return to_signed(first_freq, 32) + np.arange(points) * to_signed(step, 32)


def centred_start(f0, points, step, offset=0.0):
    """Start word of a window whose middle entry lies offset words past f0."""
    return round(f0 + offset - (points // 2) * to_signed(step, 32)) & WORD_MASK


def seeded_values(resonator, first_freq, step, points, lo_freq):
    """Measured points z1 of a window in step order, before quantization."""
    baseband = window_freqs(first_freq, step, points)
    rf = rf_frequency(baseband.astype(float), lo_freq)
    f0_rf = rf_frequency(resonator.f0, lo_freq)
    s21 = notch_s21(rf, f0_rf, resonator.ql, resonator.qc_abs, resonator.phi, resonator.gain, resonator.alpha)
    return np.conj(s21) if lower_sideband(lo_freq) else s21


def seeded_window(resonator, first_freq, step, points, lo_freq, noise=0.0, rng=None):
    """Point words of a window in step order.

    noise is the standard deviation of each of I and Q as a fraction of the
    off-resonance magnitude |P|.
    """
    values = seeded_values(resonator, first_freq, step, points, lo_freq)
    if noise:
        sigma = noise * resonator.gain
        values = values + sigma * (rng.standard_normal(points) + 1j * rng.standard_normal(points))
    return [quantize(complex(value)) for value in values]


def window_points(words, first_freq, step, lo_freq):
    """RF frequencies in words and the S21 values of a window, for the least-squares fit."""
    baseband = window_freqs(first_freq, step, len(words))
    rf = rf_frequency(baseband.astype(float), lo_freq)
    values = np.array([complex(i, q) * 2.0**exp for i, q, exp, _ in words])
    return rf, (np.conj(values) if lower_sideband(lo_freq) else values)


def entry_position(result, first_freq, step):
    """Entry position k0 of the resonance that the f0 word and its fraction give."""
    whole = to_signed((result.f0_word - first_freq) & WORD_MASK, 32) / to_signed(step, 32)
    return round(whole) + result.f0_offset


def seeded_errors(result, resonator, first_freq, step, lo_freq):
    """Errors of a fit against the seeded resonator: f0 in linewidths, Ql and |Qc| relative."""
    step_signed = to_signed(step, 32)
    f0 = to_signed(first_freq, 32) + entry_position(result, first_freq, step) * step_signed
    linewidth = abs(resonator.linewidth(lo_freq))
    return {
        "f0_linewidths": (f0 - resonator.f0) / linewidth,
        "ql_rel": result.ql_value / resonator.ql - 1,
        "qc_rel": result.qc_value / resonator.qc_abs - 1,
    }
