"""Bit-accurate model of vb_eq, written from the arithmetic in doc/eq.rst."""
import math

CARRIERS = {0: 1705, 1: 6817}
DATA_CARRIERS = {0: 1512, 1: 6048}
LOG_COUNT = {0: 2704, 1: 3216}
LOG_NOISE_INIT = 20 * 256
WEIGHT_ONE = 1 << 16
REL_GAIN = 1541
MER_GAIN = 12330

RECIP_SEED = [round(2**16 / (1 + (i + 0.5) / 128)) for i in range(128)]
LOG2_FRAC = [round(256 * math.log2(1 + (i + 0.5) / 128)) for i in range(128)]

# Decision-error correction: levels per axis and mean power of each
# constellation, and the table layout (1/16 octave of MER per entry, 2^12 = 1)
AXIS_LEVELS = {0: (2, 2.0), 1: (4, 10.0), 2: (8, 42.0)}
NOISE_CORR_ENTRIES = 160
NOISE_CORR_LIMIT = 65535


def _phi(t):
    return 0.0 if math.isinf(t) else math.exp(-t * t / 2) / math.sqrt(2 * math.pi)


def _tail(t):
    """Probability that a standard normal lies above t."""
    return 0.5 * math.erfc(t / math.sqrt(2))


def slicer_powers(constellation, snr):
    """Expected decided power and decision-error power per point at Es/N0 snr."""
    levels, power = AXIS_LEVELS[constellation]
    sigma = math.sqrt(1 / (2 * snr))
    step = 2 / math.sqrt(power)
    points = [(i - (levels - 1) / 2) * step for i in range(levels)]
    decided = error = 0.0
    for sent in points:
        for index, level in enumerate(points):
            low = -math.inf if index == 0 else level - step / 2
            high = math.inf if index == levels - 1 else level + step / 2
            # z = sent + u with u ~ N(0, sigma^2), error z - level = u + offset
            a, b = (low - sent) / sigma, (high - sent) / sigma
            offset = sent - level
            mass = _tail(a) - _tail(b)
            first = sigma * (_phi(a) - _phi(b))
            second = sigma * sigma * (mass + (0 if math.isinf(a) else a * _phi(a)) -
                                      (0 if math.isinf(b) else b * _phi(b)))
            decided += mass * level * level
            error += second + 2 * offset * first + offset * offset * mass
    return 2 * decided / levels, 2 * error / levels


def noise_correction_row(constellation):
    row = []
    for index in range(NOISE_CORR_ENTRIES):
        target = (16 * index + 8) / 256
        low, high = -20.0, 80.0
        if math.log2(_mer(constellation, low)) >= target:
            low = high = -20.0
        for _ in range(80):
            middle = (low + high) / 2
            if math.log2(_mer(constellation, middle)) < target:
                low = middle
            else:
                high = middle
        snr = 10 ** ((low + high) / 20)
        error = slicer_powers(constellation, snr)[1]
        row.append(min(round(4096 / (snr * error)), NOISE_CORR_LIMIT))
    return row


def _mer(constellation, snr_db):
    decided, error = slicer_powers(constellation, 10 ** (snr_db / 10))
    return decided / error


NOISE_CORR = {c: noise_correction_row(c) for c in AXIS_LEVELS}

# Constellation levels and decision edges on the output scale (unit amplitude 512)
LEVELS = {
    0: ([362], []),
    1: ([162, 486], [324]),
    2: ([79, 237, 395, 553], [158, 316, 474]),
}


def saturate(value, limit):
    return max(-limit, min(limit, value))


def scale_estimate(value, exponent):
    """A transform-memory component brought to the carrier scale, value * 2^exponent."""
    if exponent < 0:
        shift = -exponent
        scaled = (value + (1 << (shift - 1))) >> shift
    else:
        scaled = value << exponent
    return saturate(scaled, (1 << 17) - 1)


def recip(mantissa):
    """2^31 / mantissa for a 16-bit mantissa with its top bit set."""
    seed = RECIP_SEED[(mantissa >> 8) & 127]
    product = mantissa * seed
    correction = ((1 << 32) - product + (1 << 14)) >> 15
    return (seed * correction + (1 << 15)) >> 16


def log2_fixed(value):
    if value == 0:
        return 0
    msb = value.bit_length() - 1
    if msb >= 7:
        index = (value >> (msb - 7)) & 127
    else:
        index = (value << (7 - msb)) & 127
    return msb * 256 + LOG2_FRAC[index]


def constellation_of(code):
    return 2 if code == 3 else code


def slice_component(value, constellation):
    levels, edges = LEVELS[constellation_of(constellation)]
    magnitude = abs(value)
    level = levels[0]
    for edge, outer in zip(edges, levels[1:]):
        if magnitude >= edge:
            level = outer
    return -level if value < 0 else level


def carrier_kinds(mode, phase, cp_list, tps_list):
    """Kind of every active carrier: 0 data, 1 scattered, 2 continual, 3 TPS."""
    count = CARRIERS[mode]
    cps = set(k for k in cp_list if k < count)
    tpss = set(k for k in tps_list if k < count)
    kinds = []
    for k in range(count):
        if k in cps:
            kinds.append(2)
        elif k in tpss:
            kinds.append(3)
        elif k % 12 == 3 * phase:
            kinds.append(1)
        else:
            kinds.append(0)
    return kinds


def bin_of(mode, k):
    size = 8192 if mode == 1 else 2048
    return (k - (CARRIERS[mode] - 1) // 2) % size


class EqModel:
    def __init__(self, branches):
        self.branches = branches
        self.noise = [0] * branches
        self.noise_valid = False
        self.dec_err = 0

    def prepare(self, mode):
        if not self.noise_valid:
            weights = [WEIGHT_ONE] if self.branches == 1 else [WEIGHT_ONE // 2] * 2
            return weights, LOG_NOISE_INIT
        if self.branches == 1:
            return [WEIGHT_ONE], log2_fixed(self.noise[0]) - LOG_COUNT[mode]
        total = self.noise[0] + self.noise[1]
        zeros = 48 - (total.bit_length() - 1)
        mantissa = (total << zeros) >> 33
        part = (self.noise[1] << zeros) >> 33
        weight = min((part * recip(mantissa) + (1 << 14)) >> 15, WEIGHT_ONE)
        log_noise = (log2_fixed(self.noise[0]) + log2_fixed(weight) - 16 * 256
                     - LOG_COUNT[mode])
        return [weight, WEIGHT_ONE - weight], log_noise

    def carrier(self, hs, ys, weights, log_noise, constellation):
        den = 0
        num_re = 0
        num_im = 0
        for (h_re, h_im), (y_re, y_im), weight in zip(hs, ys, weights):
            g_re = (weight * h_re + (1 << 15)) >> 16
            g_im = (weight * h_im + (1 << 15)) >> 16
            den += g_re * h_re + g_im * h_im
            num_re += g_re * y_re + g_im * y_im
            num_im += g_re * y_im - g_im * y_re
        assert den >= 0
        if den == 0:
            z_re = z_im = 0
        else:
            zeros = 36 - (den.bit_length() - 1)
            mantissa = (den << zeros) >> 21
            inverse = recip(mantissa)
            limit = (1 << 19) - 1
            norm_re = saturate(((num_re << zeros) + (1 << 20)) >> 21, limit)
            norm_im = saturate(((num_im << zeros) + (1 << 20)) >> 21, limit)
            z_re = saturate((norm_re * inverse + (1 << 21)) >> 22, 2047)
            z_im = saturate((norm_im * inverse + (1 << 21)) >> 22, 2047)
        product = (log2_fixed(den) - log_noise) * REL_GAIN
        rel = 0 if den == 0 or product < 0 else min((product + (1 << 15)) >> 16, 255)
        x_re = slice_component(z_re, constellation)
        x_im = slice_component(z_im, constellation)
        signal = x_re * x_re + x_im * x_im
        error = (z_re - x_re) ** 2 + (z_im - x_im) ** 2
        noise = []
        for (h_re, h_im), (y_re, y_im) in zip(hs, ys):
            p_re = h_re * x_re - h_im * x_im
            p_im = h_re * x_im + h_im * x_re
            e_re = saturate(y_re - ((p_re + 256) >> 9), (1 << 17) - 1)
            e_im = saturate(y_im - ((p_im + 256) >> 9), (1 << 17) - 1)
            noise.append(e_re * e_re + e_im * e_im)
        return (z_re, z_im), (x_re, x_im), rel, signal, error, noise

    def finish(self, noise_sums, signal, error, shift, constellation):
        ratio = log2_fixed(signal) - log2_fixed(max(error, 1))
        gain = NOISE_CORR[constellation_of(constellation)][min(max(ratio, 0) >> 4,
                                                              NOISE_CORR_ENTRIES - 1)]
        for branch in range(self.branches):
            measured = min((noise_sums[branch] * gain + (1 << 11)) >> 12, (1 << 48) - 1)
            if self.noise_valid:
                current = self.noise[branch]
                offset = (1 << (shift - 1)) if shift else 0
                value = current + ((measured - current + offset) >> shift)
            else:
                value = measured
            self.noise[branch] = max(value, 1)
        self.noise_valid = True
        product = ratio * MER_GAIN
        return 0 if product < 0 else min((product + (1 << 15)) >> 16, 65535)

    def symbol(self, job, kinds):
        """Run one job; returns (outputs, mer) and leaves the decision error in dec_err.

        A final pass gives (tdata, carrier, last) per data carrier. A first pass
        gives (tdata, carrier, last, kind, ys, hs) per active carrier, with hs on
        the carrier scale. A trial pass (final 2) gives nothing. Every pass sums
        the decision error of its data carriers.
        """
        final = job["final"] == 1
        trial = job["final"] == 2
        if job["noise_clear"]:
            self.noise_valid = False
        weights, log_noise = self.prepare(job["mode"])
        outputs = []
        signal = error = dec_err = 0
        noise_sums = [0] * self.branches
        data_index = 0
        for k, kind in enumerate(kinds):
            if kind != 0 and final:
                continue
            hs = []
            for b in range(self.branches):
                h_re, h_im = job["h"][b][k]
                exponent = job.get("est_exp", [0] * self.branches)[b]
                hs.append((scale_estimate(h_re, exponent), scale_estimate(h_im, exponent)))
            ys = [job["y"][b][k] for b in range(self.branches)]
            z, x, rel, sig, err, noise = self.carrier(hs, ys, weights, log_noise,
                                                      job["constellation"])
            if kind == 0:
                dec_err += err
            point = z if final else x
            tdata = (rel << 24) | ((point[1] & 0xFFF) << 12) | (point[0] & 0xFFF)
            if trial:
                continue
            if not final:
                outputs.append((tdata, k, int(k == len(kinds) - 1), kind, ys, hs))
                continue
            data_index += 1
            outputs.append((tdata, k, int(data_index == DATA_CARRIERS[job["mode"]])))
            signal += sig
            error += err
            for b in range(self.branches):
                noise_sums[b] += noise[b]
        mer = None
        if final:
            mer = self.finish(noise_sums, signal, error, job["avg_shift"], job["constellation"])
        self.dec_err = dec_err
        return outputs, mer
