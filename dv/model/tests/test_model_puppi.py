import math

import numpy as np
import pytest

from gpf_model.generator import Generator, stream
from gpf_model import Model, Trace
from gpf_model.puppi import (LN, LN2_Q16, PROB, RECIP, UNIT_OFFSET_Q16, alpha, cone_sums, cone_term, weight,
                             weighted_pt)
from harness import cluster, run_event, track

# S is pt^2 / dR2 in (0.125 GeV)^2 / (pi/720 rad)^2 and units of 2^-16
S_UNIT = 2.0 ** -16 * 0.125 ** 2 / (math.pi / 720) ** 2


def physical_log(total):
    return math.log(total * S_UNIT)


def float_cone(record, tracks, pv, config):
    """Cone sum of one neutral in GeV^2 / rad^2 from the stored tracks, in floating point."""
    total, lanes = 0.0, 0
    for item, from_pv in zip(tracks, pv):
        dr2 = (item.placement.local_eta - record["eta"]) ** 2 + (item.placement.local_phi - record["phi"]) ** 2
        if from_pv and max(config["rmin_sq"], 1) <= dr2 <= config["r0_sq"] and item.obj.pt > 0:
            total += (item.obj.pt * 0.125) ** 2 / (dr2 * (math.pi / 720) ** 2)
            lanes += 1
    return total, lanes


def only_neutral(event):
    assert len(event.neutrals) == 1
    return event.neutrals[0]


# TABLES AGAINST THEIR FORMULAS
def rounding_margin(value):
    return abs(value - math.floor(value) - 0.5)


def test_recip_table():
    for m, entry in enumerate(RECIP):
        exact = 2 ** 20 / (1025 + 2 * m)
        assert abs(entry - exact) <= 0.5 and rounding_margin(exact) > 1e-6
        assert 0 <= entry < 1 << 10


def test_ln_table_and_constants():
    for q, entry in enumerate(LN):
        exact = 65536 * math.log((1025 + 2 * q) / 1024)
        assert abs(entry - exact) <= 0.5 and rounding_margin(exact) > 1e-6
    assert abs(LN2_Q16 - 65536 * math.log(2)) <= 0.5
    assert abs(UNIT_OFFSET_Q16 - 65536 * math.log(S_UNIT)) <= 0.5


def test_prob_table():
    for i, entry in enumerate(PROB):
        exact = 256 * math.erf(i / (128 * math.sqrt(2)))
        assert abs(entry - exact) <= 0.5 and rounding_margin(exact) > 1e-6
    assert PROB[0] == 0 and PROB[-1] == 256
    assert all(later >= earlier for earlier, later in zip(PROB, PROB[1:]))


# INTEGER STEPS AGAINST FLOATING POINT
def test_cone_term_against_float():
    rng = np.random.default_rng(1)
    for dr2, pt in zip(rng.integers(1, 1 << 21, 4000), rng.integers(1, 1 << 16, 4000)):
        dr2, pt = int(dr2), int(pt)
        exact = pt * pt / dr2 * 65536
        term = cone_term(dr2, pt)
        assert term < 1 << 48
        # Truncation of the final shift loses at most one unit
        assert abs(term - exact) <= 3e-3 * exact + 1, (dr2, pt)
    assert cone_term(100, 0) == 0


def test_alpha_against_float():
    rng = np.random.default_rng(2)
    totals = [int(value) for value in rng.integers(1, 1 << 53, 3000, dtype=np.int64)]
    totals += [1 << bit for bit in range(53)] + [(1 << 53) - 1, 3, 5242880]
    for total in totals:
        assert abs(alpha(total) / 256 - physical_log(total)) < 0.01, total
    assert alpha(0) is None


def test_vector_cone_sum_matches_scalar():
    rng = np.random.default_rng(3)
    for _ in range(200):
        neutrals = rng.integers(-512, 512, size=(2, int(rng.integers(0, 6))))
        lanes = rng.integers(-512, 512, size=(2, int(rng.integers(0, 33))))
        # Half of the lanes near one spot so that cones are not empty
        near = lanes.shape[1] // 2
        lanes[:, :near] = rng.integers(-80, 81, size=(2, near)) + rng.integers(-400, 400, size=(2, 1))
        if neutrals.shape[1]:
            neutrals[:, 0] = lanes[:, 0] + 3 if near else neutrals[:, 0]
        pts = rng.integers(0, 1 << 16, size=lanes.shape[1])
        rmin_sq, r0_sq = int(rng.integers(0, 20)), int(rng.integers(0, 30000))
        sums, cones = cone_sums((neutrals[0], neutrals[1]), (lanes[0], lanes[1]), pts, rmin_sq, r0_sq)
        for column in range(neutrals.shape[1]):
            dr2 = (lanes[0] - neutrals[0, column]) ** 2 + (lanes[1] - neutrals[1, column]) ** 2
            inside = [max(rmin_sq, 1) <= int(value) <= r0_sq for value in dr2]
            expected = sum(cone_term(int(value), int(pt)) for value, pt, flag in zip(dr2, pts, inside) if flag)
            assert sums[column] == expected
            assert list(cones[column]) == inside


# WEIGHT RULES
def test_weight_rules():
    # At the median d = 0 gives 0. With rms 1, L = 0 and inv = 65536, so i = (65536 d + 256) >> 9 = 128 d:
    # d = 1 gives PROB[128], d = 3 gives PROB[384] and d = 4 gives i = 512 and the full weight.
    assert weight(None, 0, 512) == 0
    assert weight(2000, 2000, 1) == 0
    assert weight(1999, 2000, 0) == 0
    assert weight(2001, 2000, 0) == 256
    assert abs(weight(2001, 2000, 1) - 256 * math.erf(1 / math.sqrt(2))) <= 0.5
    assert abs(weight(2003, 2000, 1) - 256 * math.erf(3 / math.sqrt(2))) <= 0.5
    assert weight(2003, 2000, 1) == 255
    assert weight(2004, 2000, 1) == 256
    # rms 512 and d = 1: i = (65536 + 2^17) >> 18 = 0
    assert weight(2001, 2000, 512) == 0
    rng = np.random.default_rng(4)
    for d, rms in zip(rng.integers(1, 40000, 3000), rng.integers(1, 1 << 16, 3000)):
        ratio = 128 * int(d) / int(rms)
        if abs(ratio - math.floor(ratio) - 0.5) < 0.02:
            continue
        index = math.floor(ratio + 0.5)
        expected = 256 if index >= 512 else math.floor(256 * math.erf(index / (128 * math.sqrt(2))) + 0.5)
        assert weight(int(d), 0, int(rms)) == expected, (d, rms)


def test_weighted_pt_rounds_half_up():
    assert weighted_pt(100, 256) == 100
    assert weighted_pt(1, 128) == 1          # 0.5 rounds up
    assert weighted_pt(3, 42) == 0           # 126 / 256
    assert weighted_pt(65535, 256) == 65535


# EDGES IN AN EVENT
def test_no_pv_track_gives_weight_zero():
    # Both tracks are 40 and 100 from the vertex in z0, far beyond dz_cut[0] = 8, so the cone has no lane
    event = run_event(tracks=[track(200, 30, 0, z0=40), track(200, 0, 30, z0=-100)],
                      hadronic=[cluster(500, 0, 0)], had_dr2_max=1)
    record = only_neutral(event)
    assert (record["sum"], record["alpha"], record["weight"], record["weighted_pt"]) == (0, None, 0, 0)
    assert event.suppressed == 3


def test_cone_limits_are_inclusive():
    # rmin_sq 5 and r0_sq 4225: lanes at dR2 5 (2, 1) and 4225 (65, 0) count, dR2 4 (2, 0) and 4226 (65, 1)
    # do not. had_dr2_max 1 keeps the tracks off the cluster.
    tracks = [track(64, 2, 1), track(800, 65, 0), track(64, 2, 0), track(800, 65, 1)]
    event = run_event(tracks=tracks, hadronic=[cluster(500, 0, 0)], had_dr2_max=1, r0_sq=4225)
    record = only_neutral(event)
    assert record["lanes"] == (0, 1)
    exact, lanes = float_cone(record, event.objects["TRK"], event.pv, event.config)
    assert lanes == 2
    assert abs(record["sum"] * 2.0 ** -16 - (64 ** 2 / 5 + 800 ** 2 / 4225)) <= 3e-3 * record["sum"] * 2.0 ** -16
    assert abs(record["alpha"] / 256 - math.log(exact)) < 0.01


def test_rms_zero_and_median_edge():
    tracks = [track(300, 20, 0), track(150, 0, -30)]
    base = only_neutral(run_event(tracks=tracks, hadronic=[cluster(500, 0, 0)], had_dr2_max=1))
    level = base["alpha"]
    assert level is not None and level > -32768
    # rms 0 gives 256 above the median and 0 exactly at it
    above = run_event(tracks=tracks, hadronic=[cluster(500, 0, 0)], had_dr2_max=1,
                      puppi_median=(level - 1, 0, 0, 0), puppi_rms=(0, 0, 0, 0))
    assert only_neutral(above)["weight"] == 256
    at = run_event(tracks=tracks, hadronic=[cluster(500, 0, 0)], had_dr2_max=1,
                   puppi_median=(level, 0, 0, 0), puppi_rms=(0, 0, 0, 0))
    assert only_neutral(at)["weight"] == 0
    # rms 1 and d = 4 reaches i = 512, d = 3 gives PROB[384] = 255
    far = run_event(tracks=tracks, hadronic=[cluster(500, 0, 0)], had_dr2_max=1,
                    puppi_median=(level - 4, 0, 0, 0), puppi_rms=(1, 0, 0, 0))
    near = run_event(tracks=tracks, hadronic=[cluster(500, 0, 0)], had_dr2_max=1,
                     puppi_median=(level - 3, 0, 0, 0), puppi_rms=(1, 0, 0, 0))
    assert only_neutral(far)["weight"] == 256 and only_neutral(near)["weight"] == 255


def test_band_registers_follow_neutral_eta():
    # A neutral at global eta 400 is in band 1 (344 <= 400 < 573) and uses median[1] and rms[1]
    tracks = [track(300, 420, 0)]
    event = run_event(tracks=tracks, hadronic=[cluster(500, 400, 0)], center_eta=300, had_dr2_max=1,
                      puppi_median=(-32768, 32767, -32768, -32768), puppi_rms=(0, 0, 0, 0))
    record = only_neutral(event)
    assert (record["band"], record["global_eta"], record["weight"]) == (1, 400, 0)


def test_largest_sum():
    # 32 PV tracks of pt 65535 at dR2 1 with rmin_sq 0. For one lane p = 65535^2, pe = 31, pm = p >> 20 = 4095,
    # e = 0, m = 0, RECIP[0] = round(2^20 / 1025) = 1023 and T = 4095 * 1023 << 26. S = 32 T = 4189185 << 31,
    # below 2^53.
    tracks = [track(65535, 0, 1) for _ in range(32)]
    event = run_event(tracks=tracks, hadronic=[cluster(1000, 0, 0)], had_dr2_max=1, rmin_sq=0)
    record = only_neutral(event)
    assert record["sum"] == 4189185 << 31 and record["sum"] < 1 << 53
    exact, lanes = float_cone(record, event.objects["TRK"], event.pv, event.config)
    assert lanes == 32
    assert abs(record["alpha"] / 256 - math.log(exact)) < 0.01
    assert record["weight"] == 256 and event.built == 33


@pytest.mark.parametrize("seed", ["jets", "pileup"])
def test_alpha_in_generated_events(seed):
    generator = Generator(seed)
    events = generator.mixed(0, 120)
    beats = stream(events, 30)
    result = Model().run(Trace(ready_cycle=0, beats=beats, end_cycle=30 + 48 * 124 + 260))
    checked = 0
    for event in result.events:
        for record in event.neutrals:
            exact, lanes = float_cone(record, event.objects["TRK"], event.pv, event.config)
            if lanes == 0:
                assert record["sum"] == 0 and record["weight"] == 0
                continue
            # Each lane term may lose one unit of 2^-16 in its final shift
            slack = lanes / (exact / S_UNIT)
            assert abs(record["alpha"] / 256 - math.log(exact)) < 0.01 + slack
            assert record["weighted_pt"] == (record["pt"] * record["weight"] + 128) >> 8
            checked += 1
    assert checked > 100
