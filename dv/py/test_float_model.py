"""Checks of the floating-point estimation model against the true channel of dvbt.py."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel_set  # noqa: E402
import dvbt  # noqa: E402
import float_model  # noqa: E402

SNR_DB = 25.0
SYMBOLS = 9

# Bounds, derived in the functions that use them
MSE_MARGIN_DB = 10.0
MER_LOSS_DB = 1.0
WEAK_TAP = 0.02


def noiseless_symbols(mode, delays, gains, count=8):
    transmitter = dvbt.Transmitter(mode, 8, "64qam", dvbt.RandomSource(np.random.default_rng(5)))
    layout = float_model.Layout(mode)
    phase = -2j * np.pi * np.outer(layout.offsets, np.array(delays, dtype=float)) / layout.fft_size
    truth = np.exp(phase) @ np.array(gains, dtype=complex)
    records = [transmitter.carriers(s) for s in range(count)]
    return layout, truth, [r.carriers * truth for r in records], [r.symbol_in_frame % 4 for r in records]


def test_pilot_ls_exact():
    layout, truth, carriers, phases = noiseless_symbols("2k", [0, 7], [1.0, 0.5j])
    for values, phase in zip(carriers, phases):
        ls = float_model.pilot_ls(values, layout, phase)
        own = layout.own_pilots(phase)
        assert np.max(np.abs(ls[own] - truth[own])) < 1e-12
        assert np.all(np.isnan(ls[~own]))


def test_linear_time_interpolation():
    # A channel that changes linearly from symbol to symbol is met exactly by
    # linear interpolation between pilots four symbols apart, at every grid position.
    layout = float_model.Layout("2k")
    transmitter = dvbt.Transmitter("2k", 8, "qpsk", dvbt.RandomSource(np.random.default_rng(9)))
    start = np.exp(1j * np.linspace(0.0, 3.0, layout.count))
    slope = 0.05 * np.exp(-1j * np.linspace(0.0, 5.0, layout.count))
    records = [transmitter.carriers(s) for s in range(12)]
    truth = [start + s * slope for s in range(12)]
    ls = [float_model.pilot_ls(r.carriers * h, layout, r.symbol_in_frame % 4)
          for r, h in zip(records, truth)]
    phases = [r.symbol_in_frame % 4 for r in records]
    for target in range(4, 8):
        grid = float_model.time_interpolate(ls, phases, target, layout)
        error = np.max(np.abs(grid - truth[target][::3]))
        assert error < 1e-12, f"symbol {target}: {error}"


def test_centred_path_is_exact():
    # A path at exactly tau_c is constant after the pre-rotation, so cubic
    # interpolation must return it unchanged, whichever grid is used.
    for mode, tau in (("8k", 1024), ("8k", -300), ("2k", 400)):
        layout, truth, carriers, phases = noiseless_symbols(mode, [tau], [0.8 - 0.6j])
        ls = [float_model.pilot_ls(c, layout, p) for c, p in zip(carriers, phases)]
        grid = float_model.time_interpolate(ls, phases, 3, layout)
        estimate = float_model.frequency_interpolate(grid, 3, 0, layout, tau)
        assert np.max(np.abs(estimate - truth)) < 1e-9, f"{mode} grid 3"
        first = 3 * phases[3]
        estimate = float_model.frequency_interpolate(ls[3][first::12], 12, first, layout, tau)
        assert np.max(np.abs(estimate - truth)) < 1e-9, f"{mode} grid 12"
        # The same path with the centring turned the wrong way is far off
        wrong = float_model.frequency_interpolate(grid, 3, 0, layout, -tau)
        assert np.mean(np.abs(wrong - truth) ** 2) > 1e-3, f"{mode} sign"


def test_interpolator_gain():
    # The architecture chapter gives 0.75 for a path 1,024 samples from tau_c in 8K
    gain = float_model.interpolator_gain(1024, 3, 8192)
    assert abs(gain - 0.75) < 0.01, gain
    assert abs(float_model.interpolator_gain(0, 3, 8192) - 1.0) < 1e-12


def test_single_tap_search_exact():
    layout, truth, _, _ = noiseless_symbols("8k", [130], [0.3 + 0.4j])
    shape = float_model.kernel(layout)
    config = float_model.EstimatorConfig(tau_c=100, lse_threshold=1e-12)
    receiver = float_model.FloatReceiver("8k", config)
    result = float_model.tap_search(float_model.to_cir(truth, layout), receiver.grid_span(), shape, config)
    assert result.delays == [130], result.delays
    assert abs(result.values[0] - (0.3 + 0.4j)) < 1e-9
    assert result.lse[-1] < 1e-12


def test_search_matches_integer_model():
    # The float search on a grid response must pick the delays that the
    # bit-exact model of the tap estimator picks from the same response turned
    # into mantissas, and values within the mantissas' rounding.
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "tapest"))
    import gen as tapest_gen
    import tapest_model

    rng = np.random.default_rng(4)
    for name in ("adjacent_8k", "wrapped_pre_echo_8k", "guard_end_8k", "pre_echo_2k"):
        drawn = channel_set.draw(channel_set.case(name))
        response, layout, tau_c = tapest_gen.grid_response(drawn, 30.0, rng)
        mantissas, exponent = tapest_gen.quantize_cir(response, layout, with_exponent=True)
        mode = tapest_gen.MODE[drawn.case.mode]
        size = layout.fft_size
        length = tapest_model.GRID_SPAN[mode]
        registers = tapest_gen.registers(mantissas, mode, (tau_c - (length >> 1)) % size, length,
                                         0.05, int(0.9 * 65536), 0.01)
        estimator = tapest_model.TapEstimator()
        estimator.load(0, mantissas)
        exact = estimator.search(tapest_model.OP_SEARCH_GRID, mode, tau_c, 32, 48, 0,
                                 registers["thresh_start"], registers["thresh_fall"],
                                 registers["lse_thresh"], tapest_model.kernel_table(mode), 0)

        # One mantissa LSB in the float model's units. Tap values are held at
        # half the CIR scale, so a value LSB is worth two of them.
        unit = 2.0 ** exponent / (tapest_gen.CARRIER_SCALE * size)
        config = float_model.EstimatorConfig(
            tau_c=tau_c, threshold_start=registers["thresh_start"] * unit,
            threshold_fall=registers["thresh_fall"] / 65536.0,
            lse_threshold=(registers["lse_thresh"] << 16) * unit ** 2)
        receiver = float_model.FloatReceiver(drawn.case.mode, config)
        search = float_model.tap_search(float_model.to_cir(response, layout), receiver.grid_span(),
                                        receiver.shape, config)
        committed = [entry.delay for entry in exact.log if entry.commit]
        rejected = [entry.delay for entry in exact.log if not entry.commit]
        assert search.delays == committed and search.rejected == rejected, \
            f"{name}: float {search.delays} {search.rejected}, exact {committed} {rejected}"
        assert search.stop == exact.stop, f"{name}: stop {search.stop} {exact.stop}"
        for delay, value in zip(search.delays, search.values):
            entry = next(e for e in exact.log if e.delay == delay)
            error = abs(complex(*entry.value) * 2 * unit - value)
            assert error < 1e-3 * abs(value) + 8 * unit, f"{name}: tap {delay} {value} {entry.value}"


def test_tapest_arithmetic_loss():
    # The bit-exact tap estimator (search, values with the gain table) and the
    # float search with the same registers must give channel estimates whose
    # MSE against the true channel differs by at most the 0.5 dB that the
    # specification allows the RTL against the float model.
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "unit" / "tapest"))
    import gen as tapest_gen
    import tapest_model

    rng = np.random.default_rng(7)
    variance = 10.0 ** (-SNR_DB / 10.0)
    for name in ("flat_8k", "adjacent_8k", "wrapped_pre_echo_8k", "guard_end_8k", "pre_echo_2k",
                 "dense32_8k"):
        drawn = channel_set.draw(channel_set.case(name))
        response, layout, tau_c = tapest_gen.grid_response(drawn, SNR_DB, rng)
        truth = channel_set.true_response(drawn, 0, layout.bins)
        mantissas, exponent = tapest_gen.quantize_cir(response, layout, with_exponent=True)
        mode = tapest_gen.MODE[drawn.case.mode]
        size = layout.fft_size
        unit = 2.0 ** exponent / (tapest_gen.CARRIER_SCALE * size)
        grid_noise = 0.5 * variance * layout.count / size ** 2
        start = min(int(4.0 * np.sqrt(grid_noise) / unit), 65535)
        fall = int(0.9 * 65536)
        lse = int(1.2 * grid_noise * tapest_model.GRID_SPAN[mode] / unit ** 2) >> 16

        estimator = tapest_model.TapEstimator()
        estimator.load(0, mantissas)
        estimator.search(tapest_model.OP_SEARCH_GRID, mode, tau_c, 32, 48, 0, start, fall, lse,
                         tapest_model.kernel_table(mode), 0)
        estimator.values(mode, tau_c, tapest_model.kernel_table(mode), tapest_gen.gain_table(mode), 0)
        exact = float_model.taps_to_response([d for d, _ in estimator.taps],
                                             [complex(*v) * 2 * unit for _, v in estimator.taps],
                                             layout)

        config = float_model.EstimatorConfig(tau_c=tau_c, threshold_start=start * unit,
                                             threshold_fall=fall / 65536.0,
                                             lse_threshold=(lse << 16) * unit ** 2)
        receiver = float_model.FloatReceiver(drawn.case.mode, config)
        search = float_model.tap_search(float_model.to_cir(response, layout), receiver.grid_span(),
                                        receiver.shape, config)
        float_model.reestimate(search, receiver.shape)
        floating = float_model.taps_to_response(*receiver.write_taps(search, True), layout)

        loss = 10.0 * np.log10(np.mean(np.abs(exact - truth) ** 2) / np.mean(np.abs(floating - truth) ** 2))
        print(f"{name}: bit-exact estimate {loss:+.2f} dB of MSE against the float search")
        assert abs(loss) <= 0.5, f"{name}: {loss:+.2f} dB"


def invariants(search, config):
    if search is None:
        return
    assert all(b <= a * (1 + 1e-12) + 1e-18 for a, b in zip(search.lse, search.lse[1:])), "LSE rose"
    assert search.iterations <= config.iteration_cap
    assert len(search.delays) <= config.tap_cap
    picked = search.delays + search.rejected
    assert len(picked) == len(set(picked)), "delay picked twice"


def registers_for(drawn, est_mode, registers):
    """Register values a firmware would load for this mode and SNR.

    An impulse-response sample of the grid estimate carries about half the
    carrier noise times K / N^2, and one of the decision-directed LS about 2.7
    times it for 64-QAM (the mean of 1/|x|^2). The threshold starts at four
    times that RMS and falls by 0.9. With registers "noise" the searches stop
    once the span holds 1.2 times its noise energy. With registers "tail" they
    stop at 1% of the energy that a unit-power channel puts into the impulse
    response (K/N), which is above the tails that the 33-word kernel leaves
    (about 0.6% of a tap's energy).
    """
    size = drawn.fft_size
    count = dvbt.CARRIERS[drawn.case.mode]
    variance = 10.0 ** (-SNR_DB / 10.0)
    grid_noise = 0.5 * variance * count / size ** 2
    dd_noise = 2.7 * variance * count / size ** 2
    window = drawn.guard + drawn.guard // 4
    if registers == "noise":
        grid_lse, dd_lse = 1.2 * grid_noise * -(-size // 3), 1.2 * dd_noise * window
    else:
        grid_lse = dd_lse = 0.01 * count / size
    return float_model.EstimatorConfig(
        est_mode=est_mode, tau_c=round(drawn.centre_delay()), dd_pass=True,
        threshold_start=4.0 * np.sqrt(grid_noise), threshold_fall=0.9, lse_threshold=grid_lse,
        search_window=window, dd_threshold_start=4.0 * np.sqrt(dd_noise), dd_lse_threshold=dd_lse)


def run_case(name, domain, est_mode, registers="tail"):
    entry = channel_set.case(name)
    drawn = channel_set.draw(entry)
    source = dvbt.RandomSource(np.random.default_rng(entry.seed))
    transmitter = dvbt.Transmitter(entry.mode, entry.guard_divisor, "64qam", source)
    rng = np.random.default_rng(1000 + entry.seed)
    symbols = channel_set.receive(drawn, transmitter, SYMBOLS, SNR_DB, rng, domain)
    config = registers_for(drawn, est_mode, registers)
    receiver = float_model.FloatReceiver(entry.mode, config)
    results = receiver.run([s[0] for s in symbols], [s[2].symbol_in_frame % 4 for s in symbols])
    return symbols, results, config, 10.0 ** (-SNR_DB / 10.0)


def genie_mer(carriers, truth, record, layout):
    data = record.kind == dvbt.KIND_DATA
    equalized = carriers[data] / truth[data]
    decided = float_model.slice_points(equalized, "64qam")
    return 10.0 * np.log10(np.sum(np.abs(decided) ** 2) / np.sum(np.abs(equalized - decided) ** 2))


def check_bounds(name, domain, est_mode, mer_bound=True):
    """Channel estimate and MER of symbols after the first against the true channel.

    Every tap value is an LS estimate over all active carriers, so its error
    variance is at most the carrier noise over K, and 32 taps add at most
    32 / 1,705 of the carrier noise (-17 dB) in 2K. A tap also takes the
    kernel tail of every other tap more than 16 samples away, at most
    N / (pi K D) of that tap's amplitude at distance D. For the paths of these
    cases (48 samples or more apart, or 4 or more channel-set taps within the
    guard) that stays under -17 dB of the noise at 25 dB SNR. The estimate
    must therefore sit at least 10 dB under the noise per carrier, and the MER
    may lose at most 1 dB against equalizing with the true channel. The MER
    bound is left out under Doppler, where we have no derivation for it.
    """
    symbols, results, config, variance = run_case(name, domain, est_mode)
    powers = np.abs(np.array(channel_set.draw(channel_set.case(name)).channel.gains)) ** 2
    allowed = variance * 10.0 ** (-MSE_MARGIN_DB / 10.0) + np.sum(powers[powers < WEAK_TAP])
    bound = 10.0 * np.log10(allowed / variance)
    layout = float_model.Layout(channel_set.case(name).mode)
    lines = []
    for result in results:
        invariants(result.first, config)
        invariants(result.second, config)
        if result.target < 2:
            continue
        carriers, truth, record = symbols[result.target]
        mse = {key: 10.0 * np.log10(np.mean(np.abs(h - truth) ** 2) / variance)
               for key, h in (("interp", result.h_interp), ("h1", result.h1), ("h2", result.h2))}
        genie = genie_mer(carriers, truth, record, layout)
        lines.append(f"{name} {domain} {est_mode} symbol {result.target}: MSE over noise "
                     f"interp {mse['interp']:.1f} H1 {mse['h1']:.1f} H2 {mse['h2']:.1f} dB, "
                     f"MER {result.mer_db:.1f} dB, true-channel MER {genie:.1f} dB")
        lines[-1] += f", bound {bound:.1f} dB"
        assert mse["h1"] < bound and mse["h2"] < bound, lines[-1]
        assert not mer_bound or result.mer_db > genie - MER_LOSS_DB, lines[-1]
    print("\n".join(lines))


def test_flat():
    check_bounds("flat_8k", "frequency", "2d")


def test_wrapped_pre_echo():
    check_bounds("wrapped_pre_echo_8k", "frequency", "2d")


def test_echo_at_guard_end():
    check_bounds("guard_end_8k", "frequency", "2d")


def test_pre_echo_2k():
    check_bounds("pre_echo_2k", "time", "2d")


def test_highway_2k_one_dimensional():
    check_bounds("highway_2k", "time", "1d", mer_bound=False)


def test_adjacent_echoes_found():
    symbols, results, _, _ = run_case("adjacent_8k", "frequency", "2d")
    for result in results:
        assert {0, 1, 40} <= set(result.first.delays), result.first.delays


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
