import math
from dataclasses import replace

import numpy as np
import pytest

from model import circle_fit as cf

LO = 1_000_000  # about 6 GHz in the large build
LOWER = LO | cf.LOWER_SIDEBAND
LIMIT = 0x000CCCCD  # FIT_RESIDUAL_LIMIT at reset
DOWN = 1 << 31


def seeded_case(rng, points_per_linewidth=None, span=None, lower=None, downward=None):
    """A resonator and a window inside the envelope of the seeded accuracy targets."""
    lo = int(rng.integers(300_000, 1_500_000))
    if lower if lower is not None else rng.random() < 0.5:
        lo |= cf.LOWER_SIDEBAND
    ql = math.exp(rng.uniform(math.log(5_000), math.log(50_000)))
    d = rng.uniform(0.2, 0.9)
    resonator = cf.Resonator(
        f0=rng.uniform(-1e9, 1e9),
        ql=ql,
        qc_abs=ql / d,
        phi=rng.uniform(-0.5, 0.5),
        gain=2.0 ** rng.uniform(0, 40),
        alpha=rng.uniform(-math.pi, math.pi),
    )
    linewidth = abs(resonator.linewidth(lo))
    density = points_per_linewidth or rng.uniform(8, 16)
    points = max(32, round((span or rng.uniform(6, 10)) * density))
    step = max(1, round(linewidth / density))
    if downward if downward is not None else rng.random() < 0.5:
        step = -step & cf.WORD_MASK
    first = cf.centred_start(resonator.f0, points, step, rng.uniform(-0.5, 0.5) * linewidth)
    return resonator, first, step, points, lo


def fit_case(resonator, first, step, points, lo, noise=0.0, rng=None, limit=LIMIT, kind=cf.FIRST):
    words = cf.seeded_window(resonator, first, step, points, lo, noise, rng)
    return words, cf.fit_window(words, first, step, lo, limit, kind)


# QUANTIZATION

def test_point_words_are_normalized():
    rng = np.random.default_rng(1)
    for _ in range(2000):
        value = complex(*rng.standard_normal(2)) * 2.0 ** rng.uniform(-40, 60)
        mant_i, mant_q, exp, flags = cf.quantize(value)
        top = max(abs(mant_i), abs(mant_q))
        assert (1 << 22) <= top < (1 << 23)
        assert flags == 0
        assert abs(complex(mant_i, mant_q) * 2.0**exp - value) <= 2.0**exp
    assert cf.quantize(0j) == (0, 0, 0, 0)


# NOISE-FREE WINDOWS

def test_noise_free_meets_seeded_targets():
    rng = np.random.default_rng(2)
    worst = {"ql_rel": 0.0, "qc_rel": 0.0, "f0_linewidths": 0.0}
    for _ in range(200):
        resonator, first, step, points, lo = seeded_case(rng)
        _, result = fit_case(resonator, first, step, points, lo)
        assert result.status == 0, cf.status_text(result.status)
        errors = cf.seeded_errors(result, resonator, first, step, lo)
        for name in worst:
            worst[name] = max(worst[name], abs(errors[name]))
        assert abs(errors["ql_rel"]) <= 0.01 and abs(errors["qc_rel"]) <= 0.01, errors
        assert abs(errors["f0_linewidths"]) <= 0.02, errors
        assert result.ql_value > 0
    print(f"noise-free worst errors over 200 windows: {worst}")


def test_dense_window_recovers_seeded_closely():
    rng = np.random.default_rng(3)
    for _ in range(30):
        resonator, first, step, points, lo = seeded_case(rng, points_per_linewidth=64, span=8)
        _, result = fit_case(resonator, first, step, points, lo)
        assert result.status == 0, cf.status_text(result.status)
        errors = cf.seeded_errors(result, resonator, first, step, lo)
        assert abs(errors["ql_rel"]) < 2e-4 and abs(errors["qc_rel"]) < 2e-4, errors
        assert abs(errors["f0_linewidths"]) < 1e-4, errors
        assert result.d_value == pytest.approx(resonator.d, rel=1e-5)
        assert math.degrees(abs(cf.wrap(result.phi_value - resonator.phi))) < 0.01
        assert result.inv_qi_value == pytest.approx(resonator.inv_qi, abs=2e-4 / resonator.ql)
        gain = resonator.gain
        assert abs(result.p_mag_value - gain) < 1e-4 * gain


def test_scipy_fit_recovers_seeded_and_agrees():
    rng = np.random.default_rng(4)
    for _ in range(20):
        resonator, first, step, points, lo = seeded_case(rng)
        words, result = fit_case(resonator, first, step, points, lo)
        freqs, values = cf.window_points(words, first, step, lo)
        fit = cf.scipy_fit(freqs, values)
        f0_rf = cf.rf_frequency(resonator.f0, lo)
        linewidth = abs(resonator.linewidth(lo))
        assert fit.success
        assert abs(fit.f0 - f0_rf) < 1e-4 * linewidth
        assert fit.ql == pytest.approx(resonator.ql, rel=1e-5)
        assert fit.qc_abs == pytest.approx(resonator.qc_abs, rel=1e-5)
        assert abs(fit.phi - resonator.phi) < 1e-5
        assert fit.a == pytest.approx(resonator.gain, rel=1e-5)
        assert result.ql_value == pytest.approx(fit.ql, rel=0.01)
        assert result.qc_value == pytest.approx(fit.qc_abs, rel=0.01)


def test_sidebands_and_step_direction_give_one_resonance():
    resonator = cf.Resonator(f0=2.5e7, ql=12_000, qc_abs=20_000, phi=-0.35, gain=2.0**25, alpha=2.0)
    results = []
    for lo in (LO, LOWER):
        linewidth = abs(resonator.linewidth(lo))
        for downward in (False, True):
            step = round(linewidth / 9)
            step = -step & cf.WORD_MASK if downward else step
            first = cf.centred_start(resonator.f0, 80, step, 0.3 * linewidth)
            _, result = fit_case(resonator, first, step, 80, lo)
            assert result.status == 0, cf.status_text(result.status)
            assert result.ql_value > 0 and result.qc_value > 0 and result.qi_value > 0
            errors = cf.seeded_errors(result, resonator, first, step, lo)
            assert abs(errors["f0_linewidths"]) < 0.005, (lo, downward, errors)
            assert abs(errors["ql_rel"]) < 0.01, (lo, downward, errors)
            assert math.degrees(abs(cf.wrap(result.phi_value - resonator.phi))) < 0.1
            results.append(errors["f0_linewidths"])
    assert max(results) - min(results) < 0.005


def test_entry_position_follows_rf_order():
    resonator = cf.Resonator(f0=1e7, ql=8_000, qc_abs=16_000)
    linewidth = abs(resonator.linewidth(LOWER))
    step = round(linewidth / 10)
    first = cf.centred_start(resonator.f0, 64, step, 2 * step)
    _, upper = fit_case(resonator, first, step, 64, LO)
    _, lower = fit_case(resonator, first, step, 64, LOWER)
    assert upper.k0 == pytest.approx(30, abs=0.02)
    assert lower.k0 == pytest.approx(30, abs=0.02)
    assert upper.f0_word == lower.f0_word == (first + 29 * step) & cf.WORD_MASK or \
        upper.f0_word == lower.f0_word == (first + 30 * step) & cf.WORD_MASK


# NOISE

@pytest.mark.statistical
def test_noise_target_and_scipy_figures():
    rng = np.random.default_rng(5)
    cases = 200
    hits = 0
    scipy_hits = 0
    for _ in range(cases):
        resonator, first, step, points, lo = seeded_case(rng)
        words, result = fit_case(resonator, first, step, points, lo, noise=0.001, rng=rng)
        errors = cf.seeded_errors(result, resonator, first, step, lo)
        located = not result.status & (cf.NO_CROSSING | cf.DEGENERATE)
        hits += located and abs(errors["ql_rel"]) <= 0.02 and abs(errors["qc_rel"]) <= 0.02
        fit = cf.scipy_fit(*cf.window_points(words, first, step, lo))
        scipy_hits += abs(fit.ql / resonator.ql - 1) <= 0.02 and abs(fit.qc_abs / resonator.qc_abs - 1) <= 0.02
    print(f"noise 0.1%: circle fit {hits}/{cases}, least squares {scipy_hits}/{cases} within 2%")
    assert hits >= 0.95 * cases
    assert scipy_hits >= 0.95 * cases


# STATUSES

def base_window(points=64, lo=LO, **changes):
    values = dict(f0=2e7, ql=10_000, qc_abs=20_000, phi=0.2, gain=2.0**30, alpha=0.7)
    values.update(changes)
    resonator = cf.Resonator(**values)
    step = round(abs(resonator.linewidth(lo)) / 8)
    first = cf.centred_start(resonator.f0, points, step)
    words = cf.seeded_window(resonator, first, step, points, lo)
    return words, first, step


def test_clean_window_has_no_status():
    words, first, step = base_window()
    result = cf.fit_window(words, first, step, LO, LIMIT, cf.WIDE)
    assert result.status == 0
    assert result.window == cf.WIDE and result.points == 64


@pytest.mark.parametrize("flag", [1 << 7, 1 << 5, 1 << 4, 1 << 3, 1 << 1])
def test_flagged_points(flag):
    words, first, step = base_window()
    words[17] = words[17][:3] + (flag,)
    result = cf.fit_window(words, first, step, LO, LIMIT, cf.REMEASURE)
    assert result.status == cf.FLAGGED_POINTS
    assert result.fields == dict(cf.FitResult(status=cf.FLAGGED_POINTS, window=cf.REMEASURE, points=64).fields)


@pytest.mark.parametrize("flag", [1 << 6, 1 << 2, 1 << 0])
def test_other_flags_are_fitted(flag):
    words, first, step = base_window()
    words[17] = words[17][:3] + (flag,)
    assert cf.fit_window(words, first, step, LO, LIMIT, cf.FIRST).status == 0


def test_degenerate_constant_window():
    words = [(3_000_000, -4_000_000, 5, 0)] * 40
    result = cf.fit_window(words, 0, 1000, LO, LIMIT, cf.FIRST)
    assert result.fields == cf.FitResult(status=cf.DEGENERATE, points=40).fields


def test_degenerate_line():
    words = [cf.quantize(complex(1e6 + 1e4 * k, 2e5 - 3e3 * k)) for k in range(40)]
    result = cf.fit_window(words, 0, 1000, LO, 0, cf.FIRST)
    assert result.status == cf.DEGENERATE


def test_degenerate_small_circle():
    # d of 1e-4 leaves a radius near 2^8 at the common scale, below the floor of 2^11
    words, first, step = base_window(qc_abs=1e8)
    result = cf.fit_window(words, first, step, LO, LIMIT, cf.FIRST)
    assert result.status == cf.DEGENERATE
    words, first, step = base_window(qc_abs=1e6)
    assert cf.fit_window(words, first, step, LO, LIMIT, cf.FIRST).status & cf.DEGENERATE == 0


def test_no_crossing_off_resonance():
    resonator = cf.Resonator(f0=2e7, ql=10_000, qc_abs=20_000, gain=2.0**30)
    step = round(abs(resonator.linewidth(LO)) / 8)
    first = cf.centred_start(resonator.f0, 64, step, 20 * 8 * step)
    words = cf.seeded_window(resonator, first, step, 64, LO)
    result = cf.fit_window(words, first, step, LO, (1 << 32) - 1, cf.FIRST)
    assert result.status == cf.NO_CROSSING
    assert result.radius > 0 and result.exp != 0
    for name in ("f0_word", "f0_frac", "ql", "qc", "qi", "phi", "diameter", "p_mag"):
        assert getattr(result, name) == 0, name


def test_ambiguous_crossing():
    words, first, step = base_window()
    result = cf.fit_window(words, first, step, LO, LIMIT, cf.FIRST)
    middle = math.floor(result.crossings[0.0][0])
    words[middle], words[middle + 1] = words[middle + 1], words[middle]
    result = cf.fit_window(words, first, step, LO, (1 << 32) - 1, cf.FIRST)
    assert result.status == cf.AMBIGUOUS
    assert len(result.crossings[0.0]) == 3
    assert result.ql > 0


def test_qi_not_positive():
    words, first, step = base_window(qc_abs=8_000, phi=0.1)
    result = cf.fit_window(words, first, step, LO, LIMIT, cf.FIRST)
    assert result.status == cf.QI_NOT_POSITIVE
    assert result.qi == 0 and result.ql > 0 and result.qc > 0


def test_no_lo_frequency():
    for lo in (0, cf.LOWER_SIDEBAND):
        words, first, step = base_window(lo=LO)
        result = cf.fit_window(words, first, step, lo, LIMIT, cf.FIRST)
        assert result.status == cf.NO_LO
        assert result.ql == result.qc == result.qi == 0
        assert result.diameter > 0 and result.phi != 0 and result.f0_word != 0


def test_residual_high():
    resonator = cf.Resonator(f0=2e7, ql=10_000, qc_abs=15_000, gain=2.0**30)
    step = round(abs(resonator.linewidth(LO)) / 8)
    first = cf.centred_start(resonator.f0, 64, step)
    words = cf.seeded_window(resonator, first, step, 64, LO, noise=0.002, rng=np.random.default_rng(6))
    clean = cf.fit_window(words, first, step, LO, (1 << 32) - 1, cf.FIRST)
    assert clean.status == 0 and clean.residual > 0
    assert cf.fit_window(words, first, step, LO, clean.residual, cf.FIRST).status == 0
    assert cf.fit_window(words, first, step, LO, clean.residual - 1, cf.FIRST).status == cf.RESIDUAL_HIGH


def test_no_result():
    result = cf.no_result()
    assert result.status == cf.NO_RESULT
    assert all(value == 0 for name, value in result.fields.items() if name != "status")


# RECORDS AND COMPARISON

def test_record_round_trip():
    words, first, step = base_window(lo=LOWER, phi=-0.4)
    result = cf.fit_window(words, first, step, LOWER, LIMIT, cf.WIDE_REMEASURE)
    record = cf.record_words(result, slot=11, tag=0x5A)
    assert record[0] & 0xFF == cf.TYPE_FIT and (record[0] >> 8) & 0xFF == 7
    assert record[0] >> 58 == 0
    decoded = cf.decode_fit_record(record)
    assert decoded.fields == result.fields
    assert decoded.slot == 11
    errors = cf.compare(decoded, result, step)
    assert set(errors) == set(cf.TARGETS)
    assert all(error.ok for error in errors.values()), errors


def test_compare_catches_each_error():
    words, first, step = base_window()
    model = cf.fit_window(words, first, step, LO, LIMIT, cf.FIRST)
    exact = cf.decode_fit_record(cf.record_words(model, 0))
    changes = {
        "f0_steps": dict(f0_frac=(exact.f0_frac + 1000) & 0xFFFF),
        "ql_rel": dict(ql=round(exact.ql * 1.002)),
        "qc_rel": dict(qc=round(exact.qc * 0.998)),
        "d_rel": dict(diameter=round(exact.diameter * 1.0005)),
        "phi_deg": dict(phi=exact.phi + round(0.03 / 360 * 2**32)),
        "inv_qi_ql": dict(qi=round(exact.qi * 1.01)),
    }
    for name, change in changes.items():
        wrong = cf.with_values(replace(exact, **change))
        errors = cf.compare(wrong, model, step)
        failing = {key for key, error in errors.items() if not error.ok}
        assert name in failing, (name, errors)
