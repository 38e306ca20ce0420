#!/usr/bin/env python3
"""OFDM-like test signals for the vb_gisync testbench: gen.py OUTDIR SEED."""
import os
import sys

import numpy as np

USEFUL = {0: 2048, 1: 8192}
CARRIERS = {0: 1705, 1: 6817}
GUARD_DIV = [32, 16, 8, 4]
SNR_DB = 10.0
RMS_PER_COMPONENT = 400.0
SYMBOLS = 10
NOISE_ONLY_SAMPLES = 40000

FULL_SCALE_SAMPLES = 12000
FULL_SCALE_RMS = 1500.0
LINE_SHIFT = 4
LINE_MAX = 127
LAGS = (2048, 8192)

# Reset in mid-traffic: scenario index and the sample it comes before, in symbols
MID_RESET_SCENARIO = 3
MID_RESET_SYMBOLS = 2

# Forcing per scenario: 0 none, 1 mode and guard, 2 mode only, 3 guard only
FORCE_NONE, FORCE_BOTH, FORCE_MODE, FORCE_GUARD = range(4)

# WIN_CTRL.BACKOFF at reset
BACKOFF = 16

# The whole channel comes earlier in the middle of a useful part and stays: mode, guard, step in
# samples, echo delay and gain. Each step lies between BACKOFF and G/8, far enough beyond
# BACKOFF that the judging tolerance of G/32 tells a window that followed from one that did not.
STEPS = [(0, 3, 60, 20, 0.5), (1, 2, 120, 40, 0.5), (1, 3, 240, 40, 0.5)]
STEP_SYMBOL = 10
STEP_SYMBOLS = 28


def ofdm(rng, mode, guard, symbols):
    """Random QPSK on the active carriers, carrier k in bin (k - (K-1)/2) mod N, cyclic prefix."""
    size = USEFUL[mode]
    count = CARRIERS[mode]
    guard_len = size // GUARD_DIV[guard]
    bins = (np.arange(count) - (count - 1) // 2) % size
    out = []
    for _ in range(symbols):
        spectrum = np.zeros(size, dtype=complex)
        spectrum[bins] = (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)) / np.sqrt(2)
        body = np.fft.ifft(spectrum) * size / np.sqrt(count)
        out.append(np.concatenate([body[-guard_len:], body]))
    return np.concatenate(out)


def scenario_list(rng, gains, delays):
    """gains: echo amplitude range; delays: echo delay range as fractions of the guard."""
    cases = []
    for force_pass in range(2):
        for mode in (0, 1):
            for guard in range(4):
                force = FORCE_NONE if force_pass == 0 else [FORCE_BOTH, FORCE_MODE, FORCE_GUARD, FORCE_BOTH][guard]
                guard_len = USEFUL[mode] // GUARD_DIV[guard]
                low = max(1, int(guard_len * delays[0]))
                delay = int(rng.integers(low, max(low + 1, int(guard_len * delays[1])) + 1))
                gain = float(rng.uniform(*gains))
                cfo = float(rng.integers(-8, 9) + rng.uniform(-0.45, 0.45))
                cases.append(dict(mode=mode, guard=guard, force=force, delay=delay, gain=gain, cfo=cfo))
    return cases


def build(rng, case, branches, snr_db, symbols=SYMBOLS, step=0):
    """Each branch has its own echo phase and noise; the direct path and the offset are common.
    A step drops that many samples in the middle of the useful part of symbol STEP_SYMBOL."""
    mode, guard = case["mode"], case["guard"]
    size = USEFUL[mode]
    guard_len = size // GUARD_DIV[guard]
    period = size + guard_len
    tx = ofdm(rng, mode, guard, symbols + (2 if step else 1))
    delay = case["delay"]
    offset = int(rng.integers(0, period))
    n = np.arange(len(tx))
    out = []
    for _ in range(branches):
        echo = case["gain"] * np.exp(1j * rng.uniform(0, 2 * np.pi))
        rx = tx.copy()
        rx[delay:] += echo * tx[:-delay]
        rx *= np.exp(2j * np.pi * case["cfo"] * n / size)

        # Drop part of the first symbol so the stream starts at a random point
        rx = rx[offset:]
        if step:
            cut = (guard_len - offset) % period + STEP_SYMBOL * period + size // 2
            rx = np.concatenate([rx[:cut], rx[cut + step :]])
        rx = rx[: symbols * period]
        power = np.mean(np.abs(rx) ** 2)
        noise = np.sqrt(power / 10 ** (snr_db / 10) / 2) * (
            rng.standard_normal(len(rx)) + 1j * rng.standard_normal(len(rx))
        )
        out.append((rx + noise) * RMS_PER_COMPONENT / np.sqrt(np.mean(np.abs(rx + noise) ** 2) / 2))
    first_useful = (guard_len - offset) % period
    return out, first_useful, period


def quantize(values):
    re = np.clip(np.round(values.real), -2048, 2047).astype(int)
    im = np.clip(np.round(values.imag), -2048, 2047).astype(int)
    return re, im


def write_samples(stim, branches):
    parts = []
    for rx in branches:
        re, im = quantize(rx)
        parts += [re, im]
    stim.write("".join(" ".join(str(v) for v in row) + "\n" for row in zip(*[p.tolist() for p in parts])))
    return parts


def line_sample(x):
    """Delay-line precision: (x + 8) >>> 4, saturated to -127 .. +127."""
    return np.clip((x + (1 << (LINE_SHIFT - 1))) >> LINE_SHIFT, -LINE_MAX, LINE_MAX)


def write_front(front, parts, reset_at):
    """Expected 8-bit line samples and, for lags 2048 and 8192, c_L and e_L summed over the
    branches. A delayed sample counts as zero until L samples have entered since the restart
    at the scenario start or since the reset at reset_at (-1 for none)."""
    count = len(parts[0])
    line = [line_sample(p.astype(np.int64)) for p in parts]
    bounds = [0, count] if reset_at < 0 else [0, reset_at, count]
    columns = list(line)
    for lag in LAGS:
        c_re = np.zeros(count, dtype=np.int64)
        c_im = np.zeros(count, dtype=np.int64)
        energy = np.zeros(count, dtype=np.int64)
        for r_re, r_im in zip(line[0::2], line[1::2]):
            d_re = np.zeros(count, dtype=np.int64)
            d_im = np.zeros(count, dtype=np.int64)
            for begin, end in zip(bounds[:-1], bounds[1:]):
                if end - begin > lag:
                    d_re[begin + lag : end] = r_re[begin : end - lag]
                    d_im[begin + lag : end] = r_im[begin : end - lag]
            c_re += r_re * d_re + r_im * d_im
            c_im += r_im * d_re - r_re * d_im
            energy += r_re * r_re + r_im * r_im + d_re * d_re + d_im * d_im
        columns += [c_re, c_im, energy]
    front.write(f"{reset_at} {count}\n")
    row = " ".join(["%d"] * len(columns)) + "\n"
    front.write((row * count) % tuple(np.stack(columns, axis=1).ravel().tolist()))


def main(branches=1, snr_db=SNR_DB, gains=(0.3, 0.7), delays=(0.0, 0.25), steps=STEPS):
    outdir, seed = sys.argv[1], int(sys.argv[2])
    rng = np.random.default_rng(seed)
    cases = scenario_list(rng, gains, delays)
    with open(os.path.join(outdir, "gisync_stim.txt"), "w") as stim, \
            open(os.path.join(outdir, "gisync_front.txt"), "w") as front:
        stim.write(f"{len(cases) + 3 + len(steps)} {branches}\n")
        for index, case in enumerate(cases):
            rx, first_useful, period = build(rng, case, branches, snr_db)
            frac = case["cfo"] - np.round(case["cfo"])
            frac_units = int(np.round(frac * 65536))
            force_mode = case["force"] in (FORCE_BOTH, FORCE_MODE)
            force_guard = case["force"] in (FORCE_BOTH, FORCE_GUARD)
            # Header: samples, expect detection, mode, guard, force mode, force guard, forced mode,
            # forced guard, first useful sample, period, echo delay, cfo, step sample (-1 for none),
            # step, back-off
            stim.write(
                f"{len(rx[0])} 1 {case['mode']} {case['guard']} {int(force_mode)} {int(force_guard)} "
                f"{case['mode']} {case['guard']} {first_useful} {period} {case['delay']} {frac_units} "
                f"-1 0 {BACKOFF}\n"
            )
            parts = write_samples(stim, rx)
            write_front(front, parts, MID_RESET_SYMBOLS * period if index == MID_RESET_SCENARIO else -1)
            print(
                f"gen: mode {'8K' if case['mode'] else '2K'} guard 1/{GUARD_DIV[case['guard']]} "
                f"force {case['force']} echo {case['delay']} gain {case['gain']:.2f} cfo {case['cfo']:+.3f} "
                f"samples {len(rx[0])} first useful {first_useful}"
            )

        # A signal forced to the wrong guard must not be detected
        case = dict(mode=0, guard=2, force=FORCE_BOTH, delay=4, gain=0.5, cfo=0.2)
        rx, first_useful, period = build(rng, case, branches, snr_db)
        stim.write(f"{len(rx[0])} 0 0 2 1 1 0 1 {first_useful} {period} 4 0 -1 0 {BACKOFF}\n")
        write_front(front, write_samples(stim, rx), -1)
        print(f"gen: 2K 1/8 forced to 2K 1/16, samples {len(rx[0])}")

        # Noise alone must never be taken for a signal
        noise = [
            RMS_PER_COMPONENT * (rng.standard_normal(NOISE_ONLY_SAMPLES) + 1j * rng.standard_normal(NOISE_ONLY_SAMPLES))
            for _ in range(branches)
        ]
        stim.write(f"{NOISE_ONLY_SAMPLES} 0 0 0 0 0 0 0 0 1 0 0 -1 0 {BACKOFF}\n")
        write_front(front, write_samples(stim, noise), -1)
        print(f"gen: noise only, samples {NOISE_ONLY_SAMPLES}")

        # Every input code once in random order, then clipped noise at full scale, so the
        # delay-line rounding meets both saturation limits and every rounding tie
        loud = []
        for _ in range(branches):
            codes = np.arange(-2048, 2048)
            tail = FULL_SCALE_SAMPLES - len(codes)
            re = np.concatenate([rng.permutation(codes), FULL_SCALE_RMS * rng.standard_normal(tail)])
            im = np.concatenate([rng.permutation(codes), FULL_SCALE_RMS * rng.standard_normal(tail)])
            loud.append(re + 1j * im)
        stim.write(f"{FULL_SCALE_SAMPLES} 0 0 0 0 0 0 0 0 1 0 0 -1 0 {BACKOFF}\n")
        write_front(front, write_samples(stim, loud), -1)
        print(f"gen: full-scale noise with every input code, samples {FULL_SCALE_SAMPLES}")

        # A channel that comes earlier by more than the back-off, but by less than G/8
        for mode, guard, step, delay, gain in steps:
            case = dict(mode=mode, guard=guard, force=FORCE_NONE, delay=delay, gain=gain, cfo=0.3)
            rx, first_useful, period = build(rng, case, branches, snr_db, STEP_SYMBOLS, step)
            step_at = first_useful + STEP_SYMBOL * period + USEFUL[mode] // 2
            stim.write(
                f"{len(rx[0])} 1 {mode} {guard} 0 0 {mode} {guard} {first_useful} {period} {delay} "
                f"{int(np.round(0.3 * 65536))} {step_at} {step} {BACKOFF}\n"
            )
            write_front(front, write_samples(stim, rx), -1)
            print(
                f"gen: mode {'8K' if mode else '2K'} guard 1/{GUARD_DIV[guard]} echo {delay} gain {gain:.2f}, "
                f"{step} samples earlier from sample {step_at}, samples {len(rx[0])} first useful {first_useful}"
            )


if __name__ == "__main__":
    main()
