"""Bit-accurate model of the one-dimensional tap-value job, written from doc/tapest.rst."""
import math

GRID = {"2K": 569, "8K": 2273}
CENTRE = {"2K": 852, "8K": 3408}
LOG2N = {"2K": 11, "8K": 13}
MANT_MAX = (1 << 17) - 1
PILOT_MAX = 746
TAP_MAX = 32
RECIP_FRAC = 20
SINE = [math.floor((1 << 14) * math.sin(2 * math.pi * i / 8192) + 0.5) for i in range(2049)]


def sat18(x):
    return max(-MANT_MAX, min(MANT_MAX, x))


def trig(index):
    """Sine and cosine of 2 pi index / 8192 in Q1.14, folded into one quadrant."""
    quadrant = (index >> 11) & 3
    low = index & 2047
    a = SINE[low]
    b = SINE[2048 - low]
    return [(a, b), (b, -a), (-a, -b), (-b, a)][quadrant]


def rotate(value, index):
    """value * exp(+j 2 pi index / 8192), rounded half up, saturated to 18 bits."""
    re, im = value
    s, c = trig(index % 8192)
    return (sat18((re * c - im * s + (1 << 13)) >> 14), sat18((re * s + im * c + (1 << 13)) >> 14))


def angle(mode, bin_index, delay):
    product = (bin_index * delay) % 8192
    return product if mode == "8K" else (product % 2048) << 2


def clamp_sweeps(sweeps, limit):
    return 1 if sweeps == 0 else min(sweeps, limit)


def to_cir_scale(value, shift):
    if shift >= 0:
        if shift >= 18:
            return 0 if value == 0 else (MANT_MAX if value > 0 else -MANT_MAX)
        return sat18(value << shift)
    rs = -shift
    return sat18((value + (1 << (rs - 1))) >> rs)


def pilot_ls(mode, sweeps, limit, cir_exp, delays, grid_stream):
    """Run one job.

    grid_stream holds (grid, own_pilot, valid, (re, im)) for every grid position
    in order. Returns the pilot count and the list writes as (index, (re, im)).
    """
    n_mask = (1 << LOG2N[mode]) - 1
    pilots = []
    for grid, own, valid, value in grid_stream:
        if own and valid and len(pilots) < PILOT_MAX:
            pilots.append(((3 * grid - CENTRE[mode]) & n_mask, value))
    count = len(pilots)
    taps = min(len(delays), TAP_MAX)
    if count == 0 or taps == 0:
        return count, []

    recip = (1 << RECIP_FRAC) // count
    residual = [value for _, value in pilots]
    values = [(0, 0)] * taps
    correction = (0, 0)
    correction_delay = 0
    for _ in range(clamp_sweeps(sweeps, limit)):
        for t in range(taps):
            acc_re = acc_im = 0
            for p, (bin_index, _) in enumerate(pilots):
                removed = rotate(correction, -angle(mode, bin_index, correction_delay))
                residual[p] = (sat18(residual[p][0] - removed[0]), sat18(residual[p][1] - removed[1]))
                turned = rotate(residual[p], angle(mode, bin_index, delays[t]))
                acc_re += turned[0]
                acc_im += turned[1]
            half = 1 << (RECIP_FRAC - 1)
            delta = (sat18((acc_re * recip + half) >> RECIP_FRAC),
                     sat18((acc_im * recip + half) >> RECIP_FRAC))
            values[t] = (sat18(values[t][0] + delta[0]), sat18(values[t][1] + delta[1]))
            correction = delta
            correction_delay = delays[t]

    # Values at half the CIR's LS scale, exponent e + 1
    shift = LOG2N[mode] - cir_exp - 1
    writes = [(t, (to_cir_scale(v[0], shift), to_cir_scale(v[1], shift))) for t, v in enumerate(values)]
    return count, writes

