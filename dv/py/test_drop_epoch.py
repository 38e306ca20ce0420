"""Pilot-store epochs across dropped windows, in floating point."""

import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_model as fm  # noqa: E402

SNR_DB = 30.0
SAMPLE_RATE = 64e6 / 7
LOCK_SYMBOLS = 8
KEPT_SYMBOLS = 24
TRIALS = 3

# Registers of the drop case: EST_CTRL 8 | 16 << 8 | 683 << 16,
# TAP_THRESH 2,728 | 55,705 << 16, LSE_THRESH 546
TAP_CAP = 8
ITERATION_CAP = 16
SEARCH_WINDOW = 683
THRESHOLD_START = 2728
THRESHOLD_FALL = 55705
LSE_THRESHOLD = 546
BACKOFF = 16


class Store:
    """Pilot store of the pilot-store chapter on the third-carrier grid, no window moves.

    Slots are taken in turn, the latest scattered pilot is kept per position
    with its tag and epoch, and the writer and reader rules follow the two
    tables of the chapter. NaN marks an invalid entry.
    """

    def __init__(self, layout):
        self.layout = layout
        grid = np.arange(layout.grid_count)
        self.grid_phase = grid % 4
        self.grid_continual = layout.continual[3 * grid]
        self.slots = []
        self.latest = np.full(layout.grid_count, np.nan + 0j)
        self.latest_tag = np.zeros(layout.grid_count, dtype=int)
        self.latest_epoch = np.full(layout.grid_count, -1)
        self.epoch_phases = {}

    def store(self, tag, epoch, ls):
        phase = tag % 4
        values = np.full(self.layout.grid_count, np.nan + 0j)
        own = (self.grid_phase == phase) | self.grid_continual
        values[own] = ls[3 * np.flatnonzero(own)]
        self.epoch_phases.setdefault(epoch, set()).add(phase)
        symbol = dict(tag=tag, epoch=epoch, phase=phase, values=values,
                      phases_so_far=set(self.epoch_phases[epoch]))

        scattered = np.flatnonzero(self.grid_phase == phase)
        newer = ls[3 * scattered]
        older = self.latest[scattered]
        known = ~np.isnan(older)
        partner = known & (self.latest_epoch[scattered] == epoch) & \
            (self.latest_tag[scattered] == tag - 4)
        others = ~self.grid_continual[scattered]
        for slot in reversed(self.slots[-3:]):
            if slot["phase"] == phase:
                break
            j = tag - slot["tag"]
            entry = np.full(scattered.size, np.nan + 0j)
            if 1 <= j <= 3:
                blend = (j * older + (4 - j) * newer) / 4.0
                entry = np.where(partner, blend, entry)
                if slot["epoch"] == epoch:
                    entry = np.where(~partner, newer, entry)
            held = known & (self.latest_epoch[scattered] == slot["epoch"]) & np.isnan(entry)
            entry = np.where(held, older, entry)
            slot["values"][scattered[others]] = entry[others]

        self.latest[scattered] = newer
        self.latest_tag[scattered] = tag
        self.latest_epoch[scattered] = epoch
        self.slots = (self.slots + [symbol])[-4:]

    def grid(self):
        """Grid of the output symbol, the fourth newest stored."""
        target = self.slots[0]
        values = target["values"].copy()
        own = (self.grid_phase == target["phase"]) | self.grid_continual
        for r in (1, 2, 3):
            select = ~own & (self.grid_phase == (target["phase"] + r) % 4)
            writers = [s for s in self.slots[1:] if s["phase"] == (target["phase"] + r) % 4]
            if writers:
                continue
            same = select & (self.latest_epoch == target["epoch"])
            values[same] = self.latest[same]
            values[select & ~same] = np.nan
        return target, values

    def whole_by_phases(self):
        """The sequencer's rule: the output symbol's epoch carries all four phases in the
        symbols stored up to it and in those at most three tags after it."""
        if len(self.slots) < 4:
            return False
        target = self.slots[0]
        phases = set(target["phases_so_far"])
        for slot in self.slots[1:]:
            if slot["epoch"] == target["epoch"] and slot["tag"] - target["tag"] <= 3:
                phases.add(slot["phase"])
        return len(phases) == 4


def hold_invalid(points, layout, tau_c):
    """Invalid filter points take the last valid point before them after pre-rotation."""
    turn = fm.rotation(layout, tau_c)[3 * np.arange(points.size)]
    centred = points * turn
    last = 0j
    for index, value in enumerate(centred):
        if np.isnan(value):
            centred[index] = last
        else:
            last = value
    return centred / turn


def channel_at(layout, delay, echo, time_s, doppler_hz, fading):
    """Two paths, 0.9 at 0 and 0.45 at delay, turned to the window start at BACKOFF.

    With doppler_hz each path gain is a sum of eight sinusoids at the maximum
    Doppler times the cosine of a random angle, so the two paths fade apart.
    """
    gains = [0.9, 0.45 * echo]
    if doppler_hz:
        gains = [g * np.sum(f["weight"] * np.exp(1j * (2 * np.pi * doppler_hz * f["cosines"] *
                                                       time_s + f["phases"])))
                 for g, f in zip(gains, fading)]
    size = layout.fft_size
    response = np.zeros(layout.count, dtype=complex)
    for gain, tau in zip(gains, (BACKOFF, BACKOFF + delay)):
        response += gain * np.exp(-2j * np.pi * layout.offsets * tau / size)
    return response


def config_for(layout, tau_c, tap_cap):
    size = layout.fft_size
    return fm.EstimatorConfig(
        est_mode="2d", tau_c=tau_c, tap_cap=tap_cap, iteration_cap=ITERATION_CAP,
        threshold_start=float(THRESHOLD_START), threshold_fall=THRESHOLD_FALL / 65536.0,
        lse_threshold=LSE_THRESHOLD * 2.0 ** 32 / 8192.0 ** 2 / size ** 2,
        threshold_unit=2.0 ** 8 / 8192.0 / size, search_window=SEARCH_WINDOW,
        constellation="16qam")


def run_case(delay, steps, rule, tap_cap, doppler_hz=0.0, seed=1, lock_symbols=LOCK_SYMBOLS,
             slip_at=None):
    """MER in dB of each judged output symbol.

    steps gives the tag step from each kept symbol to the next after lock, and
    slip_at the index of a kept symbol that starts an epoch as a slip once did.
    rule "keep" is the loops' rule (a drop keeps the epoch), "phases" an earlier
    one (a drop starts an epoch until the epoch has carried all four phases)
    and "gap" the first one (every gap starts an epoch).
    """
    tags = list(range(lock_symbols))
    for step in steps:
        tags.append(tags[-1] + step)
    kept = []
    epoch = 0
    phases = set()
    previous = None
    for index, tag in enumerate(tags):
        gap = previous is not None and tag != previous + 1
        if index == slip_at or (gap and (rule == "gap" or (rule == "phases" and len(phases) < 4))):
            epoch += 1
            phases = set()
        phases.add(tag % 4)
        previous = tag
        kept.append(dict(tag=tag, epoch=epoch))
    results = run_kept(delay, kept, tap_cap, doppler_hz, seed, lock_symbols + 3)
    return np.array([mer for _, mer in results])


def run_kept(delay, kept, tap_cap, doppler_hz=0.0, seed=1, first_judged=LOCK_SYMBOLS + 3):
    """(tag, MER in dB) of each judged output symbol of a list of kept symbols.

    Every kept symbol has a tag and an epoch, and one with a "sent" tag was
    numbered wrong by a false slip: its extraction takes the scattered pilots of
    its tag's class from carriers that hold data of the sent symbol. The MER
    counts the estimate error and the noise enhancement against the true
    channel of the output symbol.
    """
    rng = np.random.default_rng(seed)
    layout = fm.Layout("2k")
    size = layout.fft_size
    symbol_s = (size + size // 8) / SAMPLE_RATE
    variance = 10.0 ** (-SNR_DB / 10.0)
    fading = [dict(weight=np.full(8, 1 / np.sqrt(8)), cosines=np.cos(rng.uniform(0, 2 * np.pi, 8)),
                   phases=rng.uniform(0, 2 * np.pi, 8)) for _ in range(2)]
    echo = np.exp(1j * rng.uniform(0, 2 * np.pi))
    middle = BACKOFF + delay / 2.0
    receiver = fm.FloatReceiver("2k", config_for(layout, middle, tap_cap))
    receiver.config.tau_c_1d = middle

    store = Store(layout)
    truth = {}
    results = []
    for index, symbol in enumerate(kept):
        tag = symbol["tag"]
        sent = symbol.get("sent", tag)
        response = channel_at(layout, delay, echo, sent * symbol_s, doppler_hz, fading)
        truth[tag] = response
        noise = rng.standard_normal(layout.count) + 1j * rng.standard_normal(layout.count)
        ls = response + noise * np.sqrt(variance / 2.0) * fm.PILOT_LS_FACTOR
        if sent % 4 != tag % 4:
            data = ~layout.own_pilots(sent % 4)
            points = (rng.choice([-3, -1, 1, 3], layout.count) +
                      1j * rng.choice([-3, -1, 1, 3], layout.count)) / np.sqrt(10.0)
            ls[data] = (response * points)[data] * fm.PILOT_LS_FACTOR + \
                noise[data] * np.sqrt(variance / 2.0) * fm.PILOT_LS_FACTOR
        store.store(tag, symbol["epoch"], ls)
        if len(store.slots) < 4 or index < first_judged:
            continue

        target, grid = store.grid()
        phase = target["tag"] % 4
        own = layout.own_pilots(phase)
        ls_target = np.full(layout.count, np.nan + 0j)
        ls_target[3 * np.arange(layout.grid_count)] = target["values"]
        centre = receiver.config.tau_c if tap_cap else BACKOFF
        h_grid = fm.frequency_interpolate(hold_invalid(grid, layout, centre), 3, 0, layout,
                                          centre)
        h_grid[own] = ls_target[own]
        estimate = h_grid
        whole = store.whole_by_phases()
        assert not (whole and np.isnan(grid).any()), "a grid taken for whole has empty phases"
        if tap_cap and whole:
            first = fm.tap_search(fm.to_cir(h_grid, layout), receiver.grid_span(), receiver.shape,
                                  receiver.config)
            if first.delays:
                fm.reestimate(first, receiver.shape)
                delays, values = receiver.write_taps(first, True)
                estimate = fm.taps_to_response(delays, values, layout)
        elif tap_cap:
            points = grid[phase::4]
            estimate = fm.frequency_interpolate(points, 12, 3 * phase, layout, middle)
            estimate[own] = ls_target[own]

        data = layout.data(phase)
        true = truth[target["tag"]][data]
        error = np.mean(np.abs(estimate[data] - true) ** 2 / np.abs(true) ** 2)
        error += variance * np.mean(1.0 / np.abs(true) ** 2)
        results.append((target["tag"], -10.0 * np.log10(error)))
    return results


def drop_steps(rng, count):
    """Tag steps of the far-echo drop tests' backpressure, about ten drops per eight kept symbols."""
    return list(rng.choice([1, 2, 3], size=count, p=[0.15, 0.45, 0.40]))


def mean_mer(delay, steps, rule, tap_cap, doppler_hz=0.0):
    return np.concatenate([run_case(delay, steps, rule, tap_cap, doppler_hz, seed)
                           for seed in range(1, TRIALS + 1)])


def compare(name, delay, steps, tap_cap, doppler_hz=0.0):
    """Both rules with drops and the same channel without drops, as mean MER in dB."""
    figures = dict(none=mean_mer(delay, NO_DROPS, "keep", tap_cap, doppler_hz),
                   gap=mean_mer(delay, steps, "gap", tap_cap, doppler_hz),
                   keep=mean_mer(delay, steps, "keep", tap_cap, doppler_hz))
    print(f"{name}: without drops {figures['none'].mean():.1f} dB, with drops "
          f"{figures['gap'].mean():.1f} dB (lowest {figures['gap'].min():.1f}) when every gap "
          f"starts an epoch, {figures['keep'].mean():.1f} dB (lowest "
          f"{figures['keep'].min():.1f}) when a drop keeps it")
    return {name: value.mean() for name, value in figures.items()}


STEPS = drop_steps(np.random.default_rng(7), KEPT_SYMBOLS)
NO_DROPS = [1] * KEPT_SYMBOLS
ALTERNATE = [2] * KEPT_SYMBOLS


def test_static_cap_0():
    # The far-echo channel at TAP_CAP 0: a lone symbol reads a few dB, pilots
    # held across the gap give the figure without drops back
    for delay in (155, 205, 240):
        figures = compare(f"cap 0, static echo at {delay}", delay, STEPS, 0)
        assert figures["gap"] < 10.0, "a symbol alone in its epoch should read wrong"
        assert figures["keep"] > figures["none"] - 0.5, "held pilots should fill the grid"


def test_static_tap_path():
    for delay in (155, 217):
        figures = compare(f"tap path, static echo at {delay}", delay, STEPS, TAP_CAP)
        assert figures["gap"] < 10.0, "own pilots should alias a path beyond N/24"
        assert figures["keep"] > figures["none"] - 0.5, "the grid search should find both paths"


def test_static_alternate():
    # Two pilot phases never arrive again and are held from before the drops
    figures = compare("cap 0, static echo at 205, every other window dropped", 205, ALTERNATE, 0)
    assert figures["keep"] > figures["none"] - 0.5


def test_drops_from_lock():
    # Drops from the second kept symbol on, so the epoch fills its phases under
    # drops or never does, and no grid with empty phases is taken for whole
    # (run_case asserts it)
    for rule in ("gap", "phases", "keep"):
        run_case(155, ALTERNATE, rule, TAP_CAP, lock_symbols=1)
        run_case(155, STEPS, rule, TAP_CAP, lock_symbols=2)


def test_slip_under_drops():
    # A lost symbol in the middle of sustained drops, with tag steps of 2, 2, 2,
    # 2, 3, 3 and 3 after it. When the slip starts an epoch, the new epoch
    # collects its four phases again over the kept symbols after it and the
    # first five miss. Under the earlier phase rule every later kept symbol is
    # alone in its epoch. A slip that keeps the epoch reads as without drops.
    slip_at = LOCK_SYMBOLS + 12
    for tap_cap in (0, TAP_CAP):
        none = mean_mer(205, NO_DROPS, "keep", tap_cap).mean()
        for seed in range(1, TRIALS + 1):
            phases = run_case(205, STEPS, "phases", tap_cap, seed=seed, slip_at=slip_at)
            start = run_case(205, STEPS, "keep", tap_cap, seed=seed, slip_at=slip_at)
            keep = run_case(205, STEPS, "keep", tap_cap, seed=seed)
            print(f"slip under drops, cap {tap_cap}, seed {seed}: without drops {none:.1f} dB, "
                  f"last four outputs {np.round(phases[-4:], 1)} dB under the phase rule, "
                  f"{np.sum(start < 15.0)} of {start.size} under 15 dB when the slip starts an "
                  f"epoch, {np.sum(keep < 15.0)} (lowest {keep.min():.1f} dB) when it keeps it")
            assert np.all(phases[-4:] < 15.0), "the earlier rule should leave lone symbols"
            assert np.all(start[-4:] > none - 0.5), "a new epoch should fill its grid again"
            assert np.sum(start < 15.0) >= 3, "a new epoch under drops should miss a few grids"
            assert np.all(keep > none - 0.5), "a slip that keeps the epoch should lose nothing"


def slip_epochs(events, rule):
    """Kept symbols with the epochs of a slip rule, from (tag, sent symbol, slip) triples.

    rule "start" starts an epoch at every slip, "keep" never does. Drops keep
    the epoch under both.
    """
    kept = []
    epoch = 0
    for index, (tag, sent, slip) in enumerate(events):
        if index and slip and rule == "start":
            epoch += 1
        kept.append(dict(tag=tag, sent=sent, epoch=epoch))
    return kept


def real_slip_events(step, slip_step, lock_symbols=LOCK_SYMBOLS, before=6, after=14):
    """A lost (slip_step = step + 1) or repeated (step + 3) symbol amid tag steps of step."""
    tags = list(range(lock_symbols))
    for _ in range(before):
        tags.append(tags[-1] + step)
    slip_tag = tags[-1] + slip_step
    tags.append(slip_tag)
    for _ in range(after):
        tags.append(tags[-1] + step)
    return [(tag, tag, tag == slip_tag) for tag in tags]


def false_slip_events(step, wrong, doubts, lock_symbols=LOCK_SYMBOLS, before=8, after=14):
    """A symbol numbered wrong + its tag by a false slip, amid tag steps of step.

    The doubts symbols after it are measured with an unclear phase and keep the
    wrong numbering, and the next one slips back, which leaves the tags 4 ahead
    of the sent symbols.
    """
    events = [(tag, tag, False) for tag in range(lock_symbols)]
    sent = lock_symbols - 1
    for _ in range(before):
        sent += step
        events.append((sent, sent, False))
    sent += step
    events.append((sent + wrong, sent, True))
    for _ in range(doubts):
        sent += step
        events.append((sent + wrong, sent, False))
    sent += step
    events.append((sent + 4, sent, True))
    for _ in range(after):
        sent += step
        events.append((sent + 4, sent, False))
    return events


def test_lost_symbol_steady_drops():
    # The case of a symbol lost or repeated upstream while every other window
    # is dropped. The kept symbols after the slip carry the two phases that the
    # symbols before it did not, so a new epoch there never has a whole grid
    for tap_cap in (0, TAP_CAP):
        none = mean_mer(205, NO_DROPS, "keep", tap_cap).mean()
        for name, step, slip_step in (("a lost symbol", 2, 3), ("a repeated symbol", 2, 5),
                                       ("a lost symbol", 1, 2)):
            events = real_slip_events(step, slip_step)
            figures = {rule: np.array([mer for _, mer in run_kept(205, slip_epochs(events, rule),
                                                                  tap_cap)])
                       for rule in ("start", "keep")}
            print(f"{name}, tag steps of {step}, cap {tap_cap}: without drops "
                  f"{none:.1f} dB, {np.sum(figures['start'] < 15.0)} of "
                  f"{figures['start'].size} under 15 dB (lowest {figures['start'].min():.1f}) "
                  f"when the slip starts an epoch, lowest {figures['keep'].min():.1f} dB when "
                  f"it keeps it")
            assert np.all(figures["keep"] > none - 0.5), "a kept epoch should bridge the slip"
            if step == 2:
                assert np.sum(figures["start"] < 15.0) >= figures["start"].size // 2


def test_false_slip():
    # What a false slip costs, counted over the correctly numbered outputs at
    # TAP_CAP 0 (the wrongly numbered symbols are lost under any rule). Without
    # drops a kept epoch loses up to three symbols around the false one, as its
    # garbage pilots enter their grids. With every other window dropped both
    # rules lose every later output while the drops last, unless the wrong
    # class is one that the kept symbols carry (a false slip of 2)
    for step in (1, 2):
        for wrong in (1, 2, 3):
            for doubts in (0, 1):
                events = false_slip_events(step, wrong, doubts)
                numbered_wrong = {tag for tag, sent, _ in events if tag % 4 != sent % 4}
                lost = {}
                for rule in ("start", "keep"):
                    results = run_kept(205, slip_epochs(events, rule), 0)
                    lost[rule] = [tag for tag, mer in results
                                  if mer < 15.0 and tag not in numbered_wrong]
                print(f"false slip of {wrong}, {doubts} doubtful after it, tag steps of {step}: "
                      f"{len(lost['start'])} outputs under 15 dB when a slip starts an epoch, "
                      f"{len(lost['keep'])} when it keeps it")
                if step == 1:
                    assert not lost["start"]
                    assert len(lost["keep"]) <= 3, "a false slip should cost its neighbours only"
                else:
                    assert len(lost["keep"]) <= len(lost["start"]) + 1


def test_fading():
    # Held pilots help a slow fade and lose against the lone symbol at 100 Hz,
    # where neither rule comes near the same channel without drops
    slow = compare("cap 0, echo at 155, 10 Hz", 155, STEPS, 0, 10.0)
    assert slow["keep"] > slow["gap"] + 6.0
    fast = compare("cap 0, echo at 155, 100 Hz", 155, STEPS, 0, 100.0)
    assert max(fast["keep"], fast["gap"]) < fast["none"] - 10.0
    assert fast["keep"] < fast["gap"]


if __name__ == "__main__":
    from checks import run_tests

    sys.exit(run_tests(globals()))
