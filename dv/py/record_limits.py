"""What the channel and the estimator allow on a recorded run, per output symbol.

Usage: record_limits.py RUN_FOLDER (a folder with float_record.txt)
"""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_model  # noqa: E402
import top_float  # noqa: E402


def clipped(points):
    limit = top_float.OUTPUT_LIMIT
    return np.clip(points.real, -limit, limit) + 1j * np.clip(points.imag, -limit, limit)


def mer_db(points, sent, weight=None):
    weight = np.ones(sent.size) if weight is None else weight
    return top_float.decibels(np.sum(weight * np.abs(sent) ** 2) / np.sum(weight * np.abs(points - sent) ** 2))


def config_of(run, layout):
    size = layout.fft_size
    return float_model.EstimatorConfig(
        est_mode="1d" if run.est_1d else "2d", tap_cap=run.tap_cap, iteration_cap=run.iteration_cap,
        threshold_start=float(run.threshold_start), threshold_fall=run.threshold_fall / 65536.0,
        lse_threshold=run.lse_threshold * top_float.LSE_LSB / size ** 2,
        threshold_unit=top_float.THRESHOLD_LSB / size,
        gain_table=[w / top_float.GAIN_ONE for w in run.gain_words] if run.gain_words else None,
        search_window=run.search_window, gain_compensation=True, constellation=run.constellation)


def noiseless_errors(run, layout, tag, record, fit):
    """Tap and interpolated estimate errors on the recorded paths without noise, in dB of the channel power."""
    span = [tag + d for d in top_float.span_of(run, tag)]
    if any(s not in run.received for s in span) or any(record + s - tag not in run.taps for s in span):
        return None
    carriers = [fit.apply(top_float.path_shape(*run.taps[record + s - tag], layout), layout) *
                run.sent[record + s - tag] for s in span]
    truth = fit.apply(top_float.path_shape(*run.taps[record], layout), layout)
    receiver = float_model.FloatReceiver(run.mode, config_of(run, layout))
    receiver.config.tau_c = run.centre[tag][0]
    interpolated, taps = receiver.estimate(carriers, [run.received[s][0] for s in span], span.index(tag))[:2]
    power = np.mean(np.abs(truth) ** 2)
    return tuple(top_float.decibels(np.mean(np.abs(h - truth) ** 2) / power) for h in (taps, interpolated))


def main(folder):
    run = top_float.read_record(Path(folder) / "float_record.txt")
    layout = float_model.Layout(run.mode)
    variance = 10.0 ** (-run.snr_db / 10.0)
    print("tag window noise_db notch_db rtl_db genie_db rtl_weighted_db genie_weighted_db "
          "taps_noiseless_db interp_noiseless_db")
    for tag in sorted(run.outputs):
        record, output, _ = run.outputs[tag]
        if tag not in run.received or record < 0 or record not in run.taps:
            continue
        phase, window, _, received = run.received[tag]
        data = layout.data(phase)
        sent = run.sent[record][data]
        fit = top_float.fit_truth(received, run.sent[record],
                                  top_float.path_shape(*run.taps[record], layout), layout)
        truth = fit.apply(top_float.path_shape(*run.taps[record], layout), layout)[data]
        power = np.abs(truth) ** 2
        genie = clipped(received[data] / truth)
        noise = np.mean(np.abs(received[data] - truth * sent) ** 2)
        errors = noiseless_errors(run, layout, tag, record, fit) if tag in run.centre else None
        print(f"{tag} {window} {top_float.decibels(noise / variance):+.2f} "
              f"{top_float.decibels(power.min() / power.mean()):.1f} {mer_db(output, sent):.2f} "
              f"{mer_db(genie, sent):.2f} {mer_db(output, sent, power):.2f} {mer_db(genie, sent, power):.2f} " +
              (f"{errors[0]:.1f} {errors[1]:.1f}" if errors else "- -"))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
