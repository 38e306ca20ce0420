"""Reference samples from dv/py/dvbt.py for the SystemVerilog transmitter and channel."""

import shutil
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv" / "py"))
import dvbt  # noqa: E402

GUARD_CODE = {32: 0, 16: 1, 8: 2, 4: 3}
CONSTELLATION_CODE = {"qpsk": 0, "16qam": 1, "64qam": 2}


def cases(seed):
    rng = np.random.default_rng(seed)
    sinusoids = 4
    relative = np.array([0, -int(rng.integers(1, 40)), int(rng.integers(1, 500)), 1])
    yield dict(
        mode="2k", guard=4, constellation="16qam", first=66, symbols=4, dropped=1, repeated=-1,
        pattern=int(rng.integers(1, 2**31 - 1)),
        delays=list(relative - relative.min()),
        gains=list(np.exp(1j * rng.uniform(0, 2 * np.pi, 4)) * [0.8, 0.3, 0.4, 0.2]),
        doppler=float(rng.uniform(0.01, 0.1)),
        angles=rng.uniform(0, 2 * np.pi, (4, sinusoids)),
        phases=rng.uniform(0, 2 * np.pi, (4, sinusoids)),
        cfo=float(rng.uniform(-8, 8)), cfo_phase=float(rng.uniform(0, 2 * np.pi)),
        ppm=float(rng.uniform(-100, 100)), start=float(rng.uniform(0, 1)), adc_gain=2.0**14,
    )
    yield dict(
        mode="8k", guard=32, constellation="64qam", first=135, symbols=3, dropped=-1, repeated=-1,
        pattern=int(rng.integers(1, 2**31 - 1)),
        delays=[0], gains=[0.9 + 0.1j], doppler=0.0, angles=np.zeros((1, 0)), phases=np.zeros((1, 0)),
        cfo=-5.1, cfo_phase=0.0, ppm=-90.0, start=0.0, adc_gain=2.0**15,
    )
    yield dict(
        mode="2k", guard=8, constellation="qpsk", first=271, symbols=3, dropped=-1, repeated=1,
        pattern=int(rng.integers(1, 2**31 - 1)),
        delays=[0], gains=[1.0 + 0.0j], doppler=0.0, angles=np.zeros((1, 0)), phases=np.zeros((1, 0)),
        cfo=0.0, cfo_phase=0.0, ppm=0.0, start=0.0, adc_gain=2.0**14,
    )


def write_case(out, number, case):
    tx = dvbt.Transmitter(case["mode"], case["guard"], case["constellation"],
                          dvbt.PatternSource(case["pattern"]), case["first"])
    samples, _ = tx.run(case["symbols"], dropped=(case["dropped"],), repeated=(case["repeated"],))
    channel = dvbt.Channel(
        fft_size=dvbt.FFT_SIZE[case["mode"]], delays=[int(d) for d in case["delays"]],
        gains=list(case["gains"]), doppler=case["doppler"], angles=case["angles"],
        phases=case["phases"], cfo=case["cfo"], cfo_phase=case["cfo_phase"], ppm=case["ppm"],
        start_time=case["start"], adc_gain=case["adc_gain"],
    )
    received = channel.propagate(samples)
    re, im = channel.adc(received)

    with open(out / f"params_{number}.txt", "w") as f:
        f.write(f"mode {1 if case['mode'] == '8k' else 0}\n")
        f.write(f"guard {GUARD_CODE[case['guard']]}\n")
        f.write(f"constellation {CONSTELLATION_CODE[case['constellation']]}\n")
        f.write(f"first {case['first']}\nsymbols {case['symbols']}\npattern {case['pattern']}\n")
        f.write(f"dropped {case['dropped']}\nrepeated {case['repeated']}\n")
        f.write(f"taps {len(channel.delays)}\nsinusoids {channel.angles.shape[1]}\n")
        for tap, delay in enumerate(channel.delays):
            g = complex(channel.gains[tap])
            f.write(f"tap {delay} {g.real:.17g} {g.imag:.17g}\n")
            for a, p in zip(channel.angles[tap], channel.phases[tap]):
                f.write(f"path {a:.17g} {p:.17g}\n")
        for key in ("doppler", "cfo", "cfo_phase", "ppm", "start", "adc_gain"):
            f.write(f"{key} {case[key]:.17g}\n")
        f.write(f"ref_scale {channel.ref_scale()}\n")
        for frame in tx.tps_frames:
            words = [sum(int(frame[32 * w + j]) << j for j in range(32) if 32 * w + j < 68) for w in range(3)]
            f.write("tps " + " ".join(f"{word:08x}" for word in words) + "\n")

    scaled = received * channel.adc_gain
    with open(out / f"ref_{number}.txt", "w") as f:
        f.write(f"samples {received.size}\n")
        for n in range(received.size):
            f.write(f"{scaled[n].real:.17g} {scaled[n].imag:.17g} {re[n]} {im[n]}\n")


RESPONSE_TIME = 1000.5


def write_corners(out):
    with open(out / "corners.txt", "w") as f:
        rows = [(name, mode) for mode in ("2k", "8k") for name in dvbt.CORNER_CHANNELS]
        f.write(f"{len(rows)}\n")
        for name, mode in rows:
            channel = dvbt.corner_channel(name, mode)
            size = channel.fft_size
            bins = [0, 1, 100, size // 2, size - 1]
            f.write(f"{name} {1 if mode == '8k' else 0} {len(channel.delays)} {channel.angles.shape[1]} {len(bins)}\n")
            for tap, delay in enumerate(channel.delays):
                g = complex(channel.gains[tap])
                f.write(f"{delay} {g.real:.17g} {g.imag:.17g}\n")
                for a, p in zip(channel.angles[tap], channel.phases[tap]):
                    f.write(f"{a:.17g} {p:.17g}\n")
            response = channel.response(RESPONSE_TIME)
            for b in bins:
                f.write(f"{b} {response[b].real:.17g} {response[b].imag:.17g}\n")


def main():
    out = Path(sys.argv[1])
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    out.mkdir(parents=True, exist_ok=True)
    shutil.copy(dvbt.POSITIONS, out / "dvbt_positions.txt")
    count = 0
    for number, case in enumerate(cases(seed)):
        write_case(out, number, case)
        count += 1
    (out / "cases.txt").write_text(f"{count}\n")
    write_corners(out)


if __name__ == "__main__":
    main()
