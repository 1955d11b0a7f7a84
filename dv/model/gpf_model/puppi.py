import math

import numpy as np

from .linking import dr2_matrix

WEIGHT_ONE = 256
TABLE_ENTRIES = 512
LN2_Q16 = 45426
UNIT_OFFSET_Q16 = -287060      # ln((0.125 GeV)^2 / (pi/720 rad)^2 / 2^16), times 65536


def round_half_up(value):
    return math.floor(value + 0.5)


# TABLES
RECIP = tuple(round_half_up(2 ** 20 / (1025 + 2 * m)) for m in range(TABLE_ENTRIES))
LN = tuple(round_half_up(65536 * math.log((1025 + 2 * q) / 1024)) for q in range(TABLE_ENTRIES))
PROB = tuple(round_half_up(256 * math.erf(i / (128 * math.sqrt(2)))) for i in range(TABLE_ENTRIES))
RECIP_ARRAY = np.array(RECIP, dtype=np.int64)


def floor_log2(values):
    """Exact floor(log2(x)) of positive int64 values below 2^53."""
    return np.frexp(values.astype(np.float64))[1].astype(np.int64) - 1


# CONE SUM
def cone_term(dr2, pt):
    """One lane, pt^2 / dR2 in units of 2^-16."""
    if pt == 0:
        return 0
    e = dr2.bit_length() - 1
    m = ((dr2 << 9) >> e) - 512
    p = pt * pt
    pe = p.bit_length() - 1
    pm = (p << 11) >> pe
    shift = pe - e - 5
    product = pm * RECIP[m]
    return product << shift if shift >= 0 else product >> -shift


def cone_sums(neutral_position, lane_position, lane_pt, rmin_sq, r0_sq):
    """Sum S per neutral over the PV lanes in its cone, and the lanes counted, as Python ints."""
    count = len(neutral_position[0])
    if count == 0:
        return [], []
    if len(lane_pt) == 0:
        return [0] * count, [np.zeros(0, dtype=bool)] * count
    dr2 = dr2_matrix(neutral_position, lane_position)
    in_cone = (dr2 >= max(rmin_sq, 1)) & (dr2 <= r0_sq)

    # LANE PT
    pt = lane_pt.astype(np.int64)
    p = np.maximum(pt * pt, 1)
    pe = floor_log2(p)
    pm = (p << 11) >> pe

    # TERMS
    safe = np.maximum(dr2, 1)
    e = floor_log2(safe)
    m = ((safe << 9) >> e) - 512
    shift = pe[None, :] - e - 5
    product = pm[None, :] * RECIP_ARRAY[m]
    term = np.where(shift >= 0, product << np.maximum(shift, 0), product >> np.maximum(-shift, 0))
    term = np.where(in_cone & (pt > 0)[None, :], term, 0)
    return [int(value) for value in term.sum(axis=1)], list(in_cone)


# ALPHA AND WEIGHT
def alpha(total):
    """Natural log of the cone sum in 1/256 units, None for an empty cone."""
    if total == 0:
        return None
    exponent = total.bit_length() - 1
    q = ((total << 9) >> exponent) - 512
    return (exponent * LN2_Q16 + LN[q] + UNIT_OFFSET_Q16 + 128) >> 8


def prob_index(distance, rms):
    shift = rms.bit_length() - 1
    inverse = (1 << (shift + 16)) // rms
    return (distance * inverse + (1 << (shift + 8))) >> (shift + 9)


def weight(alpha_value, median, rms):
    if alpha_value is None:
        return 0
    distance = alpha_value - median
    if distance <= 0:
        return 0
    if rms == 0:
        return WEIGHT_ONE
    index = prob_index(distance, rms)
    return WEIGHT_ONE if index >= TABLE_ENTRIES else PROB[index]


def weighted_pt(remainder, weight_value):
    return (remainder * weight_value + 128) >> 8
