"""Expected values for the reference-model arithmetic, computed from the specification in Python."""

import importlib.util
import shutil
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv" / "py"))
import dvbt  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "unit" / "pilot"))
import pilot_model  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "unit" / "eq"))
import eq_model  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "unit" / "fft"))
import fft_model  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "unit" / "tint"))
import tint_model  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "unit" / "fint"))
import fint_model  # noqa: E402

INGRESS = importlib.util.spec_from_file_location("ingress_gen", ROOT / "dv" / "unit" / "ingress" / "gen.py")
ingress_gen = importlib.util.module_from_spec(INGRESS)
INGRESS.loader.exec_module(ingress_gen)

MANT_MAX = 2**17 - 1


def saturate(value, width):
    limit = 2 ** (width - 1) - 1
    return max(-limit, min(limit, value)), int(abs(value) > limit)


def normalize(mantissa, shift):
    if shift >= 0:
        value = mantissa * 2**shift
    else:
        value = (mantissa + 2 ** (-shift - 1)) >> -shift
    return saturate(value, 18)


def pilot_ls(value, reference_bit):
    sign = -1 if reference_bit else 1
    return saturate((3 * value * sign + 2) >> 2, 18)


def main():
    out = Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    out.mkdir(parents=True, exist_ok=True)
    shutil.copy(dvbt.POSITIONS, out / "dvbt_positions.txt")

    # normalization, corner values first
    corners = [MANT_MAX, -MANT_MAX, -MANT_MAX - 1, 0, 1, -1, 2, -2, 3, -3]
    with open(out / "normalize.txt", "w") as f:
        rows = [(m, min(-m, MANT_MAX), e, s) for m in corners for e, s in ((0, 0), (-1, 0), (0, -2), (3, -1), (5, -4))]
        for _ in range(2000):
            rows.append((int(rng.integers(-MANT_MAX - 1, MANT_MAX + 1)),
                         int(rng.integers(-MANT_MAX - 1, MANT_MAX + 1)),
                         int(rng.integers(-32, 32)), int(rng.integers(-32, 32))))
        f.write(f"{len(rows)}\n")
        for re, im, exponent, scale in rows:
            (out_re, sat_re), (out_im, sat_im) = normalize(re, exponent + scale), normalize(im, exponent + scale)
            f.write(f"{re} {im} {exponent} {scale} {out_re} {out_im} {sat_re | sat_im}\n")

    # pilot LS
    with open(out / "pilot_ls.txt", "w") as f:
        rows = [(m, m, w) for m in corners for w in (0, 1)]
        for _ in range(2000):
            rows.append((int(rng.integers(-MANT_MAX, MANT_MAX + 1)), int(rng.integers(-MANT_MAX, MANT_MAX + 1)),
                         int(rng.integers(0, 2))))
        f.write(f"{len(rows)}\n")
        for re, im, w in rows:
            (out_re, sat_re), (out_im, sat_im) = pilot_ls(re, w), pilot_ls(im, w)
            f.write(f"{re} {im} {w} {out_re} {out_im} {sat_re + sat_im}\n")

    # carrier maps, kinds in the order continual, TPS, scattered, with the data
    # carriers checked against the transmitter
    for mode in ("2k", "8k"):
        tx = dvbt.Transmitter(mode, 32, "qpsk")
        continual, tps = set(tx.continual), set(tx.tps)
        for phase in range(4):
            standard = tx.carrier_kinds(phase)
            with open(out / f"map_{mode}_{phase}.txt", "w") as f:
                f.write(f"{standard.size}\n")
                for k in range(standard.size):
                    kind = (dvbt.KIND_CONTINUAL if k in continual else dvbt.KIND_TPS if k in tps
                            else dvbt.KIND_SCATTERED if k % 12 == 3 * phase else dvbt.KIND_DATA)
                    assert (kind == dvbt.KIND_DATA) == (standard[k] == dvbt.KIND_DATA)
                    f.write(f"{k} {kind} {tx.bins[k]}\n")

    # reference-sign words, bit j of word i is w of carrier 32 i + j
    prbs = dvbt.reference_prbs(6817)
    with open(out / "sign_words.txt", "w") as f:
        words = (6817 + 31) // 32
        f.write(f"{words}\n")
        for i in range(words):
            value = sum(int(prbs[32 * i + j]) << j for j in range(32) if 32 * i + j < 6817)
            f.write(f"{value:08x}\n")

    # output packing
    with open(out / "pack.txt", "w") as f:
        f.write("500\n")
        for _ in range(500):
            i, q = int(rng.integers(-2047, 2048)), int(rng.integers(-2047, 2048))
            rel, tag = int(rng.integers(0, 256)), int(rng.integers(0, 65536))
            sync, sym = int(rng.integers(0, 2)), int(rng.integers(0, 68))
            frame, last = int(rng.integers(0, 256)), int(rng.integers(0, 2))
            data = (i & 0xFFF) | ((q & 0xFFF) << 12) | (rel << 24)
            user = tag | (sync << 16) | (sym << 17) | (frame << 24)
            f.write(f"{i} {q} {rel} {tag} {sync} {sym} {frame} {last} {data:08x} {user:08x}\n")

    # TPS register words and sync matches
    with open(out / "tps.txt", "w") as f:
        f.write("40\n")
        for frame in range(40):
            if frame < 8:
                bits = dvbt.tps_bits(frame % 4, "8k" if frame & 4 else "2k", 8, "64qam")
                match = 1
            else:
                bits = rng.integers(0, 2, 68)
                sync = np.array([int(c) for c in dvbt.TPS_SYNC_WORD])
                match = int(np.array_equal(bits[1:17], sync) or np.array_equal(bits[1:17], 1 - sync))
            words = [sum(int(bits[32 * w + j]) << j for j in range(32) if 32 * w + j < 68) for w in range(3)]
            f.write("".join(str(int(b)) for b in bits) + f" {words[0]:08x} {words[1]:08x} {words[2]:08x} {match}\n")

    write_pilot_jobs(out, rng)
    write_phase_decisions(out)
    write_eq_jobs(out, rng)
    write_fft_jobs(out, rng)
    write_tint_jobs(out, rng)
    write_fint_jobs(out, rng)
    write_ingress_jobs(out, rng)


def spectrum_of(rng, mode, index, gain, saturate_some):
    """Mantissas of a received symbol: carriers through a random two-tap channel plus noise."""
    tx = dvbt.Transmitter(mode, 32, "64qam", dvbt.RandomSource(rng), first_symbol=index)
    record = tx.carriers(index)
    size = tx.fft_size
    delay = int(rng.integers(1, 40))
    echo = 0.4 * np.exp(2j * np.pi * rng.uniform())
    carriers = np.arange(tx.carrier_count) - (tx.carrier_count - 1) // 2
    response = np.exp(2j * np.pi * rng.uniform()) * (1 + echo * np.exp(-2j * np.pi * carriers * delay / size))
    spectrum = (rng.standard_normal(size) + 1j * rng.standard_normal(size)) * gain * 0.02
    spectrum[tx.bins] += gain * record.carriers * response
    if saturate_some:
        spectrum[rng.integers(0, size, 20)] *= 40
    limit = 2**17 - 1
    re = np.clip(np.round(spectrum.real), -limit - 1, limit).astype(int)
    im = np.clip(np.round(spectrum.imag), -limit - 1, limit).astype(int)
    return list(zip(re.tolist(), im.tolist()))


def wrap_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def coherent_sums(model, job, spectrum):
    """Coherent pilot correlation per class: g_k of carrier k against k - 12, signed by w_k xor w_(k-12)."""
    _, values, _ = model.carriers(job, spectrum)
    sums = [[0, 0] for _ in range(4)]
    for k in range(12, len(values), 3):
        y, x = values[k], values[k - 12]
        g_re = (y[0] * x[0] + y[1] * x[1] + 4096) >> 13
        g_im = (y[1] * x[0] - y[0] * x[1] + 4096) >> 13
        sign = -1 if model.signs[k] != model.signs[k - 12] else 1
        sums[(k % 12) // 3][0] += sign * g_re
        sums[(k % 12) // 3][1] += sign * g_im
    return [wrap_signed(v, 33) for pair in sums for v in pair]


def tournament(greater):
    """Winner and runner-up of four classes: 0 against 1 and 2 against 3, then the winners; ties go low."""
    first = 1 if greater(1, 0) else 0
    second = 3 if greater(3, 2) else 2
    if greater(second, first):
        winner, pair_loser, other = second, 5 - second, first
    else:
        winner, pair_loser, other = first, 1 - first, second
    return winner, pair_loser if greater(pair_loser, other) else other


def decide_phase(energy, coherent, tracking=0, expected=0):
    """Loops' phase decision: coherent winner by Q/E when clear, else the energy winner with its margin.

    coherent holds (re, im) pairs. An energy winner is refused at four times
    the energy of the weakest class. A refused symbol in tracking keeps the
    expected class when that class wins the ratios. Returns phase, clear and
    the coherent clear flag.
    """
    energy = [e & ((1 << 33) - 1) for e in energy]
    strength = []
    for re, im in coherent:
        a, b = abs(wrap_signed(re, 34)), abs(wrap_signed(im, 34))
        strength.append((max(a, b) + (min(a, b) >> 1)) & ((1 << 35) - 1))
    pc, rc = tournament(lambda a, b: strength[a] * energy[b] > strength[b] * energy[a])
    coherent_clear = (strength[pc] * energy[rc] >= 2 * strength[rc] * energy[pc]
                      and 5 * strength[pc] >= 2 * energy[pc])
    pe, re_ = tournament(lambda a, b: energy[a] > energy[b])
    if coherent_clear:
        return pc, 1, 1
    if energy[pe] >= 4 * min(energy):
        return (pc, 1, 0) if tracking and pc == expected else (pe, 0, 0)
    return pe, int(4 * energy[pe] >= 5 * energy[re_]), 0


def write_phase_decisions(out):
    """Branch sums on the edges of every compare, ties, extremes and random values."""
    rng = np.random.default_rng(12)
    cases = []
    for _ in range(3000):
        scale = 1 << int(rng.integers(0, 34))
        energy = [int(v) for v in rng.integers(0, min(scale, 1 << 33), 4)]
        coherent = [(int(rng.integers(-scale // 2, scale // 2 + 1)), int(rng.integers(-scale // 2, scale // 2 + 1)))
                    for _ in range(4)]
        kind = int(rng.integers(0, 8))
        p = int(rng.integers(0, 4))
        q = (p + int(rng.integers(1, 4))) % 4
        if kind == 1:
            # Coherent winner on both edges: twice the runner-up's ratio, and 2/5 of its energy
            half = int(rng.integers(1, 1 << 29))
            energy = [int(v) for v in rng.integers(1 << 31, 1 << 32, 4)]
            coherent = [(int(v), 0) for v in rng.integers(0, 1 << 20, 4)]
            coherent[p] = (2 * half, 0)
            energy[p] = 5 * half + int(rng.integers(-1, 2))
            # Runner-up ratio half that of p, or one step above: Q[q] E[p] against Q[p] E[q] / 2
            energy[q] = 2 * energy[p]
            coherent[q] = (0, -(2 * half + int(rng.integers(0, 2))))
        elif kind == 2:
            # Energies on the 5/4 margin, no coherent class
            base = 4 * int(rng.integers(1, 1 << 29))
            energy = [int(v) for v in rng.integers(0, base // 4 + 1, 4)]
            energy[p] = 5 * base // 4 + int(rng.integers(-1, 2))
            energy[q] = base
            coherent = [(0, 0)] * 4
        elif kind == 3:
            # Ties between classes
            energy[q] = energy[p]
            coherent[q] = coherent[p]
        elif kind == 4:
            # Magnitude with equal parts and odd minimum
            value = int(rng.integers(0, 1 << 32)) | 1
            coherent[p] = (value * (1 if rng.integers(0, 2) else -1), -value)
        elif kind in (5, 6):
            # Energy winner q on the edge of four times the weakest class p, whose
            # ratio is under the floor and ties the runner-up's (kind 6) or beats it
            low = int(rng.integers(1 << 20, 1 << 29))
            energy = [int(v) for v in rng.integers(low + 1, 2 * low, 4)]
            energy[p] = low
            energy[q] = 4 * low + int(rng.integers(-1, 2))
            coherent = [(int(v), 0) for v in rng.integers(0, low >> 5, 4)]
            runner = max(range(4), key=lambda c: -1 if c == p else coherent[c][0] / energy[c])
            share = coherent[runner][0] * energy[p]
            coherent[p] = (share // energy[runner] + int(rng.integers(0, 2)) * (kind == 6) + 2 * (kind == 5), 0)
        cases.append((energy, coherent, int(rng.integers(0, 2)),
                      p if kind >= 5 or rng.integers(0, 2) else int(rng.integers(0, 4))))

    # A symbol lost upstream with the sent class p in the notch: its ratio is
    # under the floor, the expected class x = p - 1 is not the weakest, and a
    # data class q at the peak holds 1.5 to 3.5 times the energy of x, which
    # is on or over four times the weakest
    for _ in range(200):
        p = int(rng.integers(0, 4))
        expected = (p - 1) % 4
        q = (p + int(rng.integers(1, 3))) % 4
        low = int(rng.integers(1 << 18, 1 << 28))
        energy = [int(v) for v in rng.integers(2 * low, 3 * low, 4)]
        energy[p] = low
        energy[q] = max(4 * low + int(rng.integers(-1, 2)), 5 * max(energy[c] for c in range(4) if c != q) // 4 + 1)
        energy[expected] = int(energy[q] / rng.uniform(1.5, 3.5))
        coherent = [(int(v), 0) for v in rng.integers(0, low >> 6, 4)]
        coherent[p] = (int(low * rng.uniform(0.1, 0.39)), int(rng.integers(-(low >> 4), low >> 4)))
        cases.append((energy, coherent, 1, expected))

    cases.append(([0] * 4, [(0, 0)] * 4, 1, 0))
    top = (1 << 33) - 1
    cases.append(([top] * 4, [(-(1 << 33), top)] * 4, 1, 3))
    cases.append(([top, 0, 0, 0], [(0, 0), (-(1 << 33), -(1 << 33)), (0, 0), (0, 0)], 0, 1))
    cases.append(([top, 0, 0, 0], [(0, 0), (-(1 << 33), -(1 << 33)), (0, 0), (0, 0)], 1, 1))
    with open(out / "phase_decisions.txt", "w") as f:
        f.write(f"{len(cases)}\n")
        for energy, coherent, tracking, expected in cases:
            phase, clear, coherent_clear = decide_phase(energy, coherent, tracking, expected)
            # Sums pass 32 bits, so they go as 64-bit two's complement in hexadecimal
            sums = energy + [v for pair in coherent for v in pair]
            f.write(" ".join(f"{v & (2**64 - 1):016x}" for v in sums)
                    + f" {tracking} {expected} {phase} {clear} {coherent_clear}\n")


def write_pilot_jobs(out, rng):
    signs = dvbt.reference_prbs(6817)
    continual, tps = dvbt.load_positions()
    model = pilot_model.PilotModel(list(continual), list(tps), list(signs))
    jobs = []
    for mode_name, mode in (("2k", 0), ("8k", 1), ("2k", 0)):
        win = int(rng.integers(0, 8192))
        for step in range(3):
            index = int(rng.integers(0, 272))
            exponent = int(rng.integers(-3, 4))
            # the last step of each mode lifts the scale so that strong carriers saturate
            scale = (1 if step == 2 else -2) - exponent
            spectrum = spectrum_of(rng, mode_name, index, 2.0**15, step == 2)
            win = (win + int(rng.integers(-6, 7))) % 8192
            job = dict(mode=mode, exp=exponent, scale=scale, win=win, desc_phase=(index + (step == 1)) % 4,
                       cp_count=len(continual), tps_count=len(tps),
                       cpe=int(rng.integers(0, 65536)), ext_phase=(index + step // 2) % 4)
            jobs.append(("measure", job, spectrum, model.measure(job, spectrum)))
            jobs.append(("extract", job, spectrum, model.extract(job, spectrum)))
    with open(out / "pilot_jobs.txt", "w") as f:
        f.write(f"{len(jobs)}\n")
        for kind, job, spectrum, result in jobs:
            f.write(f"{kind} {job['mode']} {job['exp']} {job['scale']} {job['win']} {job['desc_phase']} "
                    f"{job['cpe']} {job['ext_phase']}\n")
            for re, im in spectrum:
                f.write(f"{re} {im}\n")
            if kind == "measure":
                values = (result["energy"] + [result["best"], result["mismatch"]] + result["cpe"]
                          + result["slope"] + [result["tps"], result["quality"]] + result["cfo"]
                          + [result["prev_valid"]] + coherent_sums(model, job, spectrum))
                f.write(" ".join(str(v) for v in values) + "\n")
            else:
                data, pilots, saturated, grid_saturated = result
                f.write(f"{saturated} {grid_saturated} {len(data)} {len(pilots)}\n")
                for re, im in data:
                    f.write(f"{re} {im}\n")
                for grid, scattered, cont, re, im in pilots:
                    f.write(f"{grid} {scattered} {cont} {re} {im}\n")


def eq_branch(rng, mode, constellation, points, snr_db, corner):
    """Channel estimate and received carriers of one branch on the carrier scale."""
    count = dvbt.CARRIERS["8k" if mode else "2k"]
    carriers = np.arange(count)
    taps = int(rng.integers(1, 4))
    response = sum(rng.uniform(0.2, 1.0) * np.exp(2j * np.pi * (rng.uniform() - carriers * int(rng.integers(0, 300)) / 8192))
                   for _ in range(taps))
    h = response * 8192 * rng.uniform(0.3, 1.5)
    if corner:
        h[rng.integers(0, count, 10)] = 0
        h[rng.integers(0, count, 10)] = 1
        h[rng.integers(0, count, 10)] *= 100
    noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * 8192 * 10 ** (-snr_db / 20) / np.sqrt(2)
    y = h * points + noise
    if corner:
        y[rng.integers(0, count, 10)] = 2**17 - 1
    limit = 2**17 - 1
    clip = lambda v: np.clip(np.round(v), -limit, limit).astype(int).tolist()
    return list(zip(clip(h.real), clip(h.imag))), list(zip(clip(y.real), clip(y.imag)))


def write_eq_jobs(out, rng):
    continual, tps = dvbt.load_positions()
    jobs = []
    plan = [(1, 0, 2, 0, 4, 0), (1, 0, 2, 1, 4, 0), (1, 0, 1, 1, 0, 0), (1, 0, 0, 1, 15, 0),
            (1, 0, 3, 1, 3, 1), (1, 1, 2, 1, 4, 0), (2, 0, 2, 1, 4, 0), (2, 0, 2, 0, 4, 0),
            (2, 0, 1, 1, 2, 0), (2, 0, 2, 1, 4, 0), (2, 1, 0, 1, 1, 1)]
    models = {1: eq_model.EqModel(1), 2: eq_model.EqModel(2)}
    for branches, mode, constellation, final, shift, clear in plan:
        count = dvbt.CARRIERS["8k" if mode else "2k"]
        levels, divisor = dvbt.CONSTELLATIONS[("qpsk", "16qam", "64qam", "64qam")[constellation]]
        points = ((2 * rng.integers(0, levels, count) - levels + 1)
                  + 1j * (2 * rng.integers(0, levels, count) - levels + 1)) / divisor
        phase = int(rng.integers(0, 4))
        h, y = zip(*[eq_branch(rng, mode, constellation, points, float(rng.uniform(8, 35)), branch == 0 and clear == 0)
                     for branch in range(branches)])
        job = dict(mode=mode, constellation=constellation, final=final, avg_shift=shift,
                   noise_clear=clear, h=h, y=y)
        kinds = eq_model.carrier_kinds(mode, phase, list(continual), list(tps))
        outputs, mer = models[branches].symbol(job, kinds)
        jobs.append((branches, mode, phase, constellation, final, shift, clear, h, y, outputs, mer))
    with open(out / "eq_jobs.txt", "w") as f:
        f.write(f"{len(jobs)}\n")
        for branches, mode, phase, constellation, final, shift, clear, h, y, outputs, mer in jobs:
            f.write(f"{branches} {mode} {phase} {constellation} {final} {shift} {clear}\n")
            for b in range(branches):
                for (h_re, h_im), (y_re, y_im) in zip(h[b], y[b]):
                    f.write(f"{h_re} {h_im} {y_re} {y_im}\n")
            f.write(f"{len(outputs)} {-1 if mer is None else mer}\n")
            for output in outputs:
                tdata, carrier, last = output[:3]
                f.write(f"{tdata:08x} {carrier} {last}\n")


def write_fft_jobs(out, rng):
    jobs = []
    tx = dvbt.Transmitter("8k", 32, "64qam", dvbt.RandomSource(rng))
    samples, _ = tx.run(1)
    channel = dvbt.Channel(fft_size=8192)
    re, im = channel.adc(channel.propagate(samples))
    jobs.append((13, 0, re[256:256 + 8192], im[256:256 + 8192]))
    jobs.append((11, 0, rng.integers(-2048, 2048, 2048), rng.integers(-2048, 2048, 2048)))
    jobs.append((11, 1, rng.integers(-2**17, 2**17, 2048), rng.integers(-2**17, 2**17, 2048)))
    impulse = np.zeros(2048, dtype=np.int64)
    impulse[5] = 1000
    jobs.append((11, 1, impulse, np.zeros(2048, dtype=np.int64)))
    jobs.append((11, 0, np.zeros(2048, dtype=np.int64), np.zeros(2048, dtype=np.int64)))
    alternating = np.where(np.arange(2048) % 2 == 0, -2**17, 2**17 - 1)
    jobs.append((11, 0, alternating, -alternating - 1))
    jobs.append((13, 1, rng.integers(-2**17, 2**17, 8192), rng.integers(-2**17, 2**17, 8192)))
    with open(out / "fft_jobs.txt", "w") as f:
        f.write(f"{len(jobs)}\n")
        for log2_points, inverse, in_re, in_im in jobs:
            peak = fft_model.magnitude_peak(in_re, in_im)
            res_re, res_im, exponent, _ = fft_model.transform(in_re, in_im, log2_points, 13, bool(inverse), peak)
            f.write(f"{log2_points} {inverse}\n")
            for a, b in zip(np.asarray(in_re).tolist(), np.asarray(in_im).tolist()):
                f.write(f"{a} {b}\n")
            f.write(f"{exponent}\n")
            for a, b in zip(res_re.tolist(), res_im.tolist()):
                f.write(f"{a} {b}\n")


def write_tint_jobs(out, rng):
    continual, _ = dvbt.load_positions()
    model = tint_model.TintModel()
    lines = []
    base = 100

    def pilots_of(mode, phase):
        grids = tint_model.GRID[mode]
        cps = {k // 3 for k in continual if k < tint_model.CARRIERS[mode]}
        result = []
        for g in range(grids):
            scattered, cont = g % 4 == phase, g in cps
            if scattered or cont:
                value = (int(rng.integers(-60000, 60000)), int(rng.integers(-60000, 60000)))
                result.append((g, int(scattered), int(cont), value))
        return result

    def run(mode, plan):
        stored = []
        cps = [int(k) for k in continual]
        for step in plan:
            if step == "reset":
                model.reset()
                stored.clear()
                lines.append("reset")
                continue
            tag, epoch, win, est = step
            desc = dict(tag=tag, epoch=epoch, phase=tag % 4, win=win % 8192, mode=mode)
            pilots = pilots_of(mode, tag % 4)
            model.store(desc, pilots)
            stored.append(desc)
            lines.append(f"store {1 if mode == '8K' else 0} {tag} {epoch} {tag % 4} {win % 8192} 0 {len(pilots)}")
            lines.extend(f"{g} {sc} {cp} {v[0]} {v[1]}" for g, sc, cp, v in pilots)
            if len(stored) >= 4:
                target = stored[-4]
                values = model.interp(target, est, cps)
                lines.append(f"interp {1 if mode == '8K' else 0} {target['tag']} {target['epoch']} "
                             f"{target['phase']} {target['win']} {1 if est == '1D' else 0} {len(values)}")
                lines.extend(f"{g} {own} {valid} {v[0]} {v[1]}" for g, own, valid, v in values)

    run("2K", [(base + 0, 1, 20, "2D"), (base + 1, 1, 20, "2D"), (base + 2, 1, 20, "2D"),
               (base + 3, 1, 20, "2D"), (base + 4, 1, 20, "2D"), (base + 5, 1, 23, "2D"),
               (base + 6, 1, 23, "1D"), (base + 8, 2, 21, "2D"), (base + 9, 2, 21, "2D"),
               (base + 10, 2, 21, "2D"), (base + 13, 3, 8191, "2D"), (base + 14, 3, 5, "2D"),
               (base + 15, 3, 5, "2D"), (base + 16, 3, 5, "2D"), "reset", (7, 4, 40, "2D"),
               (8, 4, 40, "2D"), (9, 4, 42, "2D"), (10, 4, 42, "2D"), (11, 4, 42, "1D")])
    run("8K", [(65534, 5, 100, "2D"), (65535, 5, 100, "2D"), (0, 5, 800, "2D"), (1, 5, 800, "2D"),
               (2, 5, 798, "2D"), (3, 5, 798, "2D")])
    with open(out / "tint_jobs.txt", "w") as f:
        f.write(f"{sum(1 for line in lines if line[0].isalpha())}\n")
        f.write("\n".join(lines) + "\n")


def write_fint_jobs(out, rng):
    continual, _ = dvbt.load_positions()
    lagrange = fint_model.lagrange_rows()
    plan = [("2K", "2D", 1, 300, "lagrange", 0.0), ("2K", "1D", 2, -200, "random", 0.1),
            ("8K", "2D", 0, 1024, "lagrange", 0.02), ("2K", "1D", 0, 0, "random", 0.0),
            ("8K", "1D", 3, -4096, "random", 0.05), ("2K", "2D", 3, 4095, "lagrange", 0.3)]
    with open(out / "lagrange_words.txt", "w") as f:
        for row in lagrange:
            f.write(f"{(row[0] & 0xFFFF) | ((row[1] & 0xFFFF) << 16):08x}\n")
            f.write(f"{(row[2] & 0xFFFF) | ((row[3] & 0xFFFF) << 16):08x}\n")
    with open(out / "fint_jobs.txt", "w") as f:
        f.write(f"{len(plan)}\n")
        for mode, est, phase, tau, kind, invalid in plan:
            rows = lagrange if kind == "lagrange" else [list(rng.integers(-32768, 32768, 4)) for _ in range(64)]
            words = []
            for row in rows:
                words.append((int(row[0]) & 0xFFFF) | ((int(row[1]) & 0xFFFF) << 16))
                words.append((int(row[2]) & 0xFFFF) | ((int(row[3]) & 0xFFFF) << 16))
            cps = {k // 3 for k in continual if k < tint_model.CARRIERS[mode]}
            grids = tint_model.GRID[mode]
            amplitude = 131071 if kind == "random" and mode == "8K" else 20000
            delay = rng.uniform(0, 500)
            grid = []
            for g in range(grids):
                own = int(g % 4 == phase or g in cps)
                valid = int(rng.uniform() >= invalid)
                value = amplitude * np.exp(-2j * np.pi * 3 * g * delay / fint_model.FFT_SIZE[mode])
                value += rng.normal(0, 300) + 1j * rng.normal(0, 300)
                grid.append((own, valid, (int(np.clip(round(value.real), -131071, 131071)),
                                          int(np.clip(round(value.imag), -131071, 131071)))))
            image = fint_model.interpolate(mode, est, phase, tau, grid, rows)
            f.write(f"{1 if mode == '8K' else 0} {1 if est == '1D' else 0} {phase} {tau} {len(grid)}\n")
            f.write(" ".join(f"{w:08x}" for w in words) + "\n")
            for own, valid, (re, im) in grid:
                f.write(f"{own} {valid} {re} {im}\n")
            for re, im in image:
                f.write(f"{re} {im}\n")


def write_ingress_jobs(out, rng):
    plan = [("2k", 69632, 107374), ("8k", -12345, -107374), ("2k", 0, 0), ("8k", 8388607, 5000)]
    with open(out / "ingress_jobs.txt", "w") as f:
        f.write(f"{len(plan)}\n")
        for mode, cfo, sfo in plan:
            tx = dvbt.Transmitter(mode, 16, "64qam", dvbt.RandomSource(rng))
            samples, _ = tx.run(1)
            channel = dvbt.Channel(fft_size=dvbt.FFT_SIZE[mode], adc_gain=2.0 ** (17 if mode == "8k" else 16))
            re, im = channel.adc(channel.propagate(samples))
            inputs = list(zip(re.tolist()[:3000], im.tolist()[:3000]))
            outputs = ingress_gen.ingress_model(inputs, cfo, sfo)
            f.write(f"{cfo} {sfo} {len(inputs)} {len(outputs)}\n")
            for a, b in inputs:
                f.write(f"{a} {b}\n")
            for a, b in outputs:
                f.write(f"{a} {b}\n")


if __name__ == "__main__":
    main()
