"""Bit-accurate model of the pilot unit, written from doc/pilot.rst."""
import math

LIMIT = (1 << 17) - 1
MODES = {0: (1705, 2048), 1: (6817, 8192)}
CFO_RANGE = 8


def q14(value):
    return math.floor(value * (1 << 14) + 0.5)


COARSE_COS = [q14(math.cos(2 * math.pi * i / 128)) for i in range(32)]
COARSE_SIN = [q14(math.sin(2 * math.pi * i / 128)) for i in range(32)]
FINE_COS = [q14(math.cos(2 * math.pi * i / 8192)) for i in range(64)]
FINE_SIN = [q14(math.sin(2 * math.pi * i / 8192)) for i in range(64)]


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value):
    return max(-LIMIT, min(LIMIT, value)), abs(value) > LIMIT


def sincos(angle):
    angle13 = ((angle + 4) & 0xFFFF) >> 3
    quadrant, coarse, fine = angle13 >> 11, (angle13 >> 6) & 31, angle13 & 63
    cos_c, sin_c = COARSE_COS[coarse], COARSE_SIN[coarse]
    for _ in range(quadrant):
        cos_c, sin_c = -sin_c, cos_c
    cos_v = (cos_c * FINE_COS[fine] - sin_c * FINE_SIN[fine] + 8192) >> 14
    sin_v = (sin_c * FINE_COS[fine] + cos_c * FINE_SIN[fine] + 8192) >> 14
    return cos_v, sin_v


def rotate(value, trig):
    (re, im), (cos_v, sin_v) = value, trig
    out_re, sat_re = sat((re * cos_v - im * sin_v + 8192) >> 14)
    out_im, sat_im = sat((re * sin_v + im * cos_v + 8192) >> 14)
    return (out_re, out_im), sat_re or sat_im


def normalize(mantissa, exponent, scale):
    left = max(-24, min(18, exponent + scale)) + 24
    out, flag = [], False
    for part in mantissa:
        wide = part << left
        value, part_sat = sat((wide >> 24) + ((wide >> 23) & 1))
        out.append(value)
        flag |= part_sat
    return tuple(out), flag


def half_product(upper, lower):
    """Upper band half times the conjugate of the lower, both scaled into 16 bits."""
    bits = 0
    for value in upper + lower:
        bits |= abs(value)
    shift = max(0, bits.bit_length() - 15)
    (ur, ui), (lr, li) = ([v >> shift for v in pair] for pair in (upper, lower))
    return [(ur * lr + ui * li + 1) >> 1, (ui * lr - ur * li + 1) >> 1]


class CarrierMap:
    """Kinds of every carrier of a mode, the order vb_cmap walks them in."""

    def __init__(self, mode, cp_table, tps_table):
        self.carriers, self.points = MODES[mode]
        self.center = (self.carriers - 1) // 2
        self.cp = {k for k in cp_table if k < self.carriers}
        self.tps = {k for k in tps_table if k < self.carriers} - self.cp
        self.stored = {k for k in range(self.carriers)
                       if k in self.tps or any(abs(k - c) <= CFO_RANGE for c in self.cp)}

    def bin(self, k):
        return (k - self.center) % self.points


class PilotModel:
    def __init__(self, cp_table, tps_table, signs):
        self.cp_table, self.tps_table, self.signs = cp_table, tps_table, signs
        self.reset()

    def reset(self):
        self.prev_valid, self.prev_mode, self.prev_offset = False, 0, 0
        self.prev_store = []
        self.prev_power = 0
        self.quadrant, self.quadrant_valid = 0, False

    def carriers(self, job, spectrum):
        cmap = CarrierMap(job["mode"], self.cp_table[:job["cp_count"]],
                          self.tps_table[:job["tps_count"]])
        values, flags = [], []
        for k in range(cmap.carriers):
            value, flag = normalize(spectrum[cmap.bin(k)], job["exp"], job["scale"])
            values.append(value)
            flags.append(flag)
        return cmap, values, flags

    def measure(self, job, spectrum):
        cmap, values, _ = self.carriers(job, spectrum)
        units = 65536 // cmap.points
        step = (((job["win"] - self.prev_offset) % 8192) * units) & 0xFFFF
        energy = [0] * 4
        cpe, upper, lower, tps, power = [0, 0], [0, 0], [0, 0], 0, 0
        cfo = [[0, 0] for _ in range(2 * CFO_RANGE + 1)]
        store = []
        votes, pilots = 0, 0
        for k, y in enumerate(values):
            if k % 3 == 0:
                energy[(k % 12) // 3] += (y[0] * y[0] + y[1] * y[1] + 4096) >> 13
            if k not in cmap.stored:
                continue
            rank = len(store)
            store.append(y)
            prev = self.prev_store[rank] if rank < len(self.prev_store) else (0, 0)
            ramp = ((k - cmap.center) * step) & 0xFFFF
            p, _ = rotate(prev, sincos(ramp))
            z = ((y[0] * p[0] + y[1] * p[1] + 4096) >> 13, (y[1] * p[0] - y[0] * p[1] + 4096) >> 13)
            if k in cmap.cp:
                cpe = [cpe[0] + z[0], cpe[1] + z[1]]
                power += (y[0] * y[0] + y[1] * y[1] + 4096) >> 13
                # Vote: the product turned by the last quadrant against both energies
                turned = (z[0], z[1], -z[0], -z[1])[self.quadrant]
                both = ((y[0] * y[0] + y[1] * y[1] + 4096) >> 13) + ((p[0] * p[0] + p[1] * p[1] + 4096) >> 13)
                votes += int(4 * turned > both)
                pilots += 1
                if k > cmap.center:
                    upper = [upper[0] + z[0], upper[1] + z[1]]
                if k < cmap.center:
                    lower = [lower[0] + z[0], lower[1] + z[1]]
            if k in cmap.tps:
                tps += z[0]
            for index in range(2 * CFO_RANGE + 1):
                if k + CFO_RANGE - index in cmap.cp:
                    cfo[index] = [cfo[index][0] + z[0], cfo[index][1] + z[1]]
        coherent = [[0, 0] for _ in range(4)]
        for k in range(12, cmap.carriers, 3):
            y, x = values[k], values[k - 12]
            pair = ((y[0] * x[0] + y[1] * x[1] + 4096) >> 13, (y[1] * x[0] - y[0] * x[1] + 4096) >> 13)
            sign = -1 if self.signs[k] != self.signs[k - 12] else 1
            coherent[(k % 12) // 3] = [coherent[(k % 12) // 3][part] + sign * pair[part]
                                       for part in range(2)]
        best = max(range(4), key=lambda phase: (energy[phase], -phase))
        cpe, upper, lower = ([wrap(v, 32) for v in pair] for pair in (cpe, upper, lower))
        quality = abs(cpe[0]) + abs(cpe[1])
        prev_valid = int(self.prev_valid and self.prev_mode == job["mode"])
        result = {
            "energy": [e & 0xFFFFFFFF for e in energy],
            "best": best,
            "mismatch": int(best != job["desc_phase"]),
            "cpe": cpe,
            "slope": half_product(upper, lower),
            "tps": wrap(tps, 32),
            "quality": quality,
            "power": power + self.prev_power,
            "cfo": [(abs(wrap(v[0], 32)) + abs(wrap(v[1], 32))) & 0xFFFFFFFF for v in cfo],
            "prev_valid": prev_valid,
            "votes": votes,
            "pilots": pilots,
            "votes_valid": int(prev_valid and self.quadrant_valid),
            "coherent": [part for pair in coherent for part in pair],
        }
        if abs(cpe[0]) >= abs(cpe[1]):
            self.quadrant = 2 if cpe[0] < 0 else 0
        else:
            self.quadrant = 3 if cpe[1] < 0 else 1
        self.quadrant_valid = bool(prev_valid)
        self.prev_valid, self.prev_mode, self.prev_offset = True, job["mode"], job["win"]
        self.prev_store = store
        self.prev_power = power
        return result

    def extract(self, job, spectrum):
        cmap, values, flags = self.carriers(job, spectrum)
        trig = sincos((-job["cpe"]) & 0xFFFF)
        data, pilots, saturated, grid_saturated = [], [], 0, 0
        for k, y in enumerate(values):
            derotated, flag = rotate(y, trig)
            saturated += int(flag or flags[k])
            if k % 3 == 0:
                grid_saturated += int(flag or flags[k])
            data.append(derotated)
            scattered = k % 12 == 3 * job["ext_phase"]
            continual = k in cmap.cp
            if k % 3 == 0 and (scattered or continual):
                sign = -1 if self.signs[k] else 1
                ls = tuple((3 * sign * v + 2) >> 2 for v in derotated)
                pilots.append((k // 3, int(scattered), int(continual), ls[0], ls[1]))
        return data, pilots, saturated, grid_saturated
