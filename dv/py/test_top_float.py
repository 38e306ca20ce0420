"""Checks of the top-level float comparison on records written here, with and without faults."""

import sys
import tempfile
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import dvbt  # noqa: E402
import float_model  # noqa: E402
import top_float  # noqa: E402

SNR_DB = 25.0
SYMBOLS = 12
DELAYS = np.array([0, 40])
GAINS = np.array([0.8 + 0.2j, -0.3 + 0.45j])


class Signal:
    """Received 2K QPSK carriers through two paths, and the float estimate of each symbol."""

    def __init__(self, seed=3):
        rng = np.random.default_rng(seed)
        transmitter = dvbt.Transmitter("2k", 8, "qpsk", dvbt.RandomSource(rng))
        self.layout = float_model.Layout("2k")
        self.records = [transmitter.carriers(s) for s in range(SYMBOLS)]
        phase = -2j * np.pi * np.outer(self.layout.offsets, DELAYS) / self.layout.fft_size
        truth = np.exp(phase) @ GAINS
        sigma = np.sqrt(10.0 ** (-SNR_DB / 10.0) / 2.0)
        self.received = []
        for record in self.records:
            noise = sigma * (rng.standard_normal(truth.size) + 1j * rng.standard_normal(truth.size))
            self.received.append(quantize(truth * record.carriers + noise))
        self.phases = [r.symbol_in_frame % 4 for r in self.records]
        config = float_model.EstimatorConfig(tap_cap=0, constellation="qpsk")
        receiver = float_model.FloatReceiver("2k", config)
        self.estimates = {}
        for tag in range(3, SYMBOLS - 3):
            span = list(range(tag - 3, tag + 4))
            self.estimates[tag] = quantize(receiver.estimate([self.received[s] for s in span],
                                                             [self.phases[s] for s in span], 3)[0])


def quantize(values):
    return np.round(values * top_float.CARRIER_UNIT) / top_float.CARRIER_UNIT


def integers(values):
    words = np.round(values * top_float.CARRIER_UNIT).astype(complex)
    return " ".join(f"{int(w.real)} {int(w.imag)}" for w in words)


def write_record(folder, signal, estimate_gain=1.0, output_gain=1.0, reliability=None,
                 record_shift=0, name="float_record", exponent=0, exponent_error=0):
    """A record as the testbench writes it, with the RTL's estimate and outputs made from the float ones."""
    lines = [f"P {name} echo 0 8 25.00 0 0 4 0.000 0 0 48 8192 0 58982 0 0 1 0 0 0"]
    noise_sum = int(10.0 ** (-SNR_DB / 10.0) * 1512 * top_float.CARRIER_UNIT ** 2)
    for tag, values in enumerate(signal.received):
        lines.append(f"Y {tag} 0 {signal.phases[tag]} 0 1 {integers(values)}")
    for tag, estimate in signal.estimates.items():
        data = signal.layout.data(signal.phases[tag])
        estimate = estimate * estimate_gain
        lines.append(f"F {tag} 0 0")
        words = integers(estimate * 2.0 ** -exponent)
        lines.append(f"H {tag} 1 {noise_sum} {exponent + exponent_error} {words}")
        points = np.clip(np.round(signal.received[tag][data] / estimate[data] * top_float.OUTPUT_UNIT *
                                  output_gain), -2047, 2047)
        rel = reliability[tag] if reliability is not None else np.zeros(points.size, dtype=int)
        words = " ".join(f"{int(a.real)} {int(a.imag)} {int(r)}" for a, r in zip(points, rel))
        lines.append(f"O {tag} {tag + record_shift} {points.size} {words}")
    for record, sent in enumerate(r.carriers for r in signal.records):
        lines.append(f"X {record} {sent.size} " + " ".join(f"{v.real:.9e} {v.imag:.9e}" for v in sent))
        lines.append(f"C {record} {DELAYS.size} " +
                     " ".join(f"{d} {g.real:.9e} {g.imag:.9e}" for d, g in zip(DELAYS, GAINS)))
    path = Path(folder) / "float_record.txt"
    path.write_text("\n".join(lines) + "\n")
    return path


def judged(signal, **faults):
    with tempfile.TemporaryDirectory() as folder:
        run = top_float.read_record(write_record(folder, signal, **faults))
        figures = top_float.compare(run)
        return figures, top_float.judge(run, figures)


SIGNAL = None


def signal():
    global SIGNAL
    if SIGNAL is None:
        SIGNAL = Signal()
    return SIGNAL


def float_reliability():
    figures, _ = judged(signal())
    return figures.float_reliability


def test_float_itself_passes():
    figures, failures = judged(signal(), reliability=float_reliability())
    print(top_float.summary_line(top_float.Run(name="itself", channel="echo"), figures))
    assert not failures, failures
    assert abs(figures.residual_db) < 0.3, figures.residual_db
    assert abs(figures.mse_rtl_db - figures.mse_float_db) < 0.05
    assert figures.decision_errors == 0.0


def test_estimate_error_fails():
    # 0.5 dB of gain on the estimate alone puts its MSE far above the float model's
    _, failures = judged(signal(), estimate_gain=10.0 ** (0.5 / 20.0), reliability=float_reliability())
    assert any("MSE" in f for f in failures), failures


def test_estimate_exponent():
    # Words of a tap-list estimate come with their exponent, and one step off
    # doubles or halves the estimate
    for exponent in (-3, 2):
        figures, failures = judged(signal(), reliability=float_reliability(), exponent=exponent)
        assert not failures, (exponent, failures)
        assert abs(figures.mse_rtl_db - figures.mse_float_db) < 0.05, exponent
    _, failures = judged(signal(), reliability=float_reliability(), exponent=-3, exponent_error=1)
    assert any("MSE" in f for f in failures), failures


def test_output_error_fails():
    _, failures = judged(signal(), output_gain=0.9, reliability=float_reliability())
    assert any("output MER" in f for f in failures), failures
    assert not any("MSE" in f for f in failures), failures


def test_ideal_bound_fails():
    # A random run is also held to the float model on ideal reception, which
    # a float run only reports
    _, failures = judged(signal(), output_gain=0.9, reliability=float_reliability(), name="rand_x")
    assert any("ideal reception" in f for f in failures), failures
    _, failures = judged(signal(), output_gain=0.9, reliability=float_reliability())
    assert not any("ideal reception" in f for f in failures), failures


def test_reliability_error_fails():
    # Two LSB is one dB, against the float equalizer and against the log scale

    shifted = {tag: values + 2 for tag, values in float_reliability().items()}
    _, failures = judged(signal(), reliability=shifted)
    assert any("against the float equalizer" in f for f in failures), failures
    assert any("against the log scale" in f for f in failures), failures


def test_wrong_record_fails():
    _, failures = judged(signal(), record_shift=1, reliability=float_reliability())
    assert any("wrong symbol" in f for f in failures), failures


def test_missing_neighbours_fail():
    short = Signal()
    short.estimates = {tag: value for tag, value in short.estimates.items() if tag == 3}
    short.received = short.received[:6]
    _, failures = judged(short)
    assert any("neighbours" in f for f in failures), failures


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
