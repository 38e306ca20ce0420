"""Fixed-point model of the transform engine, written from doc/fft.rst."""
import numpy as np

TWIDDLE_FRAC = 16


def twiddle_octant(lmax):
    points = 1 << lmax
    m = np.arange(points // 8 + 1)
    cos_table = np.floor(65536 * np.cos(2 * np.pi * m / points) + 0.5).astype(np.int64)
    sin_table = np.floor(65536 * np.sin(2 * np.pi * m / points) + 0.5).astype(np.int64)
    return cos_table, sin_table


def twiddle(index, lmax):
    """Real and imaginary part of exp(-j 2 pi index / 2^lmax), as the hardware forms it."""
    cos_table, sin_table = twiddle_octant(lmax)
    points = 1 << lmax
    quadrant = (index >> (lmax - 2)) & 3
    residue = index & (points // 4 - 1)
    low = residue <= points // 8
    folded = np.where(low, residue, points // 4 - residue)
    c = np.where(low, cos_table[folded], sin_table[folded])
    s = np.where(low, sin_table[folded], cos_table[folded])
    real = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    imag = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-s, -c, s], c)
    return real, imag


def magnitude_peak(re, im):
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if re.size == 0:
        return 0
    return int(max(np.where(re >= 0, re, ~re).max(), np.where(im >= 0, im, ~im).max()))


def input_shift(peak, radix2, clamp):
    shift = int(peak).bit_length() - (15 if radix2 else 14)
    return max(shift, 0) if clamp else shift


def scale(x, shift):
    if shift <= 0:
        return x << (-shift)
    return (x + (1 << (shift - 1))) >> shift


def position(k, log2_points):
    """Storage position of natural index k after an in-place transform."""
    k = np.asarray(k, dtype=np.int64)
    pos = np.zeros_like(k)
    for d in range(log2_points // 2):
        pos |= ((k >> (2 * d)) & 3) << (log2_points - 2 - 2 * d)
    if log2_points & 1:
        pos |= (k >> (log2_points - 1)) & 1
    return pos


def bank(pos, lmax):
    pos = np.asarray(pos, dtype=np.int64)
    total = np.zeros_like(pos)
    if lmax & 1:
        total += pos & 1
        rest = pos >> 1
    else:
        rest = pos
    while np.any(rest):
        total += rest & 3
        rest >>= 2
    return total & 3


def transform(re, im, log2_points, lmax, inverse, first_peak):
    """Returns (re, im) in natural order, the exponent and the per-pass shifts."""
    points = 1 << log2_points
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    if inverse:
        re, im = im, re
    radix4_passes = log2_points // 2
    passes = radix4_passes + (log2_points & 1)
    peak = first_peak
    exponent = 0
    shifts = []
    for p in range(passes):
        radix2 = p == radix4_passes
        shift = input_shift(peak, radix2, p > 0)
        shifts.append(shift)
        exponent += shift
        ar = scale(re, shift)
        ai = scale(im, shift)
        out_re = np.zeros_like(ar)
        out_im = np.zeros_like(ai)
        if radix2:
            even = np.arange(0, points, 2)
            out_re[even] = ar[even] + ar[even + 1]
            out_im[even] = ai[even] + ai[even + 1]
            out_re[even + 1] = ar[even] - ar[even + 1]
            out_im[even + 1] = ai[even] - ai[even + 1]
        else:
            digit = log2_points - 2 - 2 * p
            count = np.arange(points // 4)
            low = count & ((1 << digit) - 1)
            base = ((count >> digit) << (digit + 2)) | low
            idx = [base + (m << digit) for m in range(4)]
            a = [(ar[i], ai[i]) for i in idx]
            b0 = (a[0][0] + a[2][0], a[0][1] + a[2][1])
            b1 = (a[1][0] + a[3][0], a[1][1] + a[3][1])
            b2 = (a[0][0] - a[2][0], a[0][1] - a[2][1])
            b3 = (a[1][1] - a[3][1], a[3][0] - a[1][0])
            y = [(b0[0] + b1[0], b0[1] + b1[1]), (b2[0] + b3[0], b2[1] + b3[1]),
                 (b0[0] - b1[0], b0[1] - b1[1]), (b2[0] - b3[0], b2[1] - b3[1])]
            for k in range(4):
                w_re, w_im = twiddle((k * low) << (lmax - 2 - digit), lmax)
                half = 1 << (TWIDDLE_FRAC - 1)
                out_re[idx[k]] = (y[k][0] * w_re - y[k][1] * w_im + half) >> TWIDDLE_FRAC
                out_im[idx[k]] = (y[k][0] * w_im + y[k][1] * w_re + half) >> TWIDDLE_FRAC
        re, im = out_re, out_im
        peak = magnitude_peak(re, im)
    if inverse:
        re, im = im, re
    order = position(np.arange(points), log2_points)
    return re[order], im[order], exponent, shifts


def error_bound(log2_points, shifts):
    """Worst-case l2 norm of the output error, in units of the input LSB.

    Rounding at a pass input is at most half an LSB per component, and its
    error passes through sub-transforms of length L, whose norm is sqrt(L). A
    twiddle is off by at most half of 2^-16 per component, and |y| stays
    within sqrt(2) 2^16 LSB by the headroom rule, which gives one LSB per
    point, plus half an LSB per component for the product rounding.
    """
    points = 1 << log2_points
    radix4_passes = log2_points // 2
    exponent = 0
    total = 0.0
    for p, shift in enumerate(shifts):
        exponent += shift
        lsb = 2.0 ** exponent
        radix2 = p == radix4_passes
        length = points >> (2 * p)
        if shift > 0:
            total += np.sqrt(length) * np.sqrt(points) * (np.sqrt(2) / 2) * lsb
        if not radix2:
            total += np.sqrt(length // 4) * np.sqrt(points) * (1 + np.sqrt(2) / 2) * lsb
    return total
